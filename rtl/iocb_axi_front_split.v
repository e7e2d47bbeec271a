// Address channel of the front end: burst queue, head decode and line splitting.
module iocb_axi_front_split #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter INDEX_WIDTH = 7,
    parameter R_INDEX_WIDTH = 8,
    parameter WRITE = 1
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_id,
    s_addr,
    s_len,
    s_size,
    s_burst,
    s_user,
    s_stamp,
    stamp_floor,
    map_addr,
    map_type,
    pending_valid,
    pending_id,
    pending_stamp,
    pending_page,
    other_valid,
    other_id,
    other_stamp,
    m_key_load,
    m_key_id,
    m_key_tag,
    m_key_ido,
    m_key_opcode,
    m_key_rtype,
    m_key_line,
    m_key_stamp,
    m_line_valid,
    m_line_ready,
    m_line_id,
    m_line_tag,
    m_line_relaxed,
    m_line_ido,
    m_line_poison,
    m_line_nosnoop,
    m_line_opcode,
    m_line_rtype,
    m_line_line,
    m_line_mask,
    m_line_stamp,
    m_line_bidx,
    m_line_drop,
    m_line_offset,
    m_line_size,
    m_line_wrap,
    m_line_beats,
    m_line_rbidx,
    m_line_span,
    m_line_last,
    partial,
    atomic_waiting,
    m_rrecord_valid,
    m_rrecord_ready,
    m_rrecord_lines,
    m_rrecord_resp,
    m_rrecord_index,
    local_bsent,
    m_burst_valid,
    m_burst_ready,
    m_burst_id,
    m_burst_addr,
    m_burst_len,
    m_burst_size,
    m_burst_burst,
    m_burst_lines,
    m_burst_resp,
    m_burst_atomic,
    m_burst_index,
    drop_ready,
    err_valid,
    err_taken,
    err_type,
    err_addr,
    err_id,
    err_tag
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam PAGE_LINE_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET;
  localparam LINE_COUNT_WIDTH = PAGE_LINE_WIDTH + 1;
  localparam BUS_SIZE = $clog2(DATA_WIDTH / 8);
  localparam PENDING = 4;  // active burst, two queue slots, input
  localparam SPAN_WIDTH = IOCB_PAGE_OFFSET + IOCB_AXI_SIZE_WIDTH + 1;
  localparam INCR_END_WIDTH = IOCB_LINE_OFFSET + LINE_COUNT_WIDTH;
  localparam WRAP_MAX_BEATS = 16;
  localparam WRAP_SPAN_WIDTH = IOCB_LINE_OFFSET + $clog2(WRAP_MAX_BEATS);
  localparam WRAP_LINE_WIDTH = WRAP_SPAN_WIDTH - IOCB_LINE_OFFSET;
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH;

  localparam [IOCB_LINE_OFFSET-1:0] LINE_LAST_BYTE = {IOCB_LINE_OFFSET{1'b1}};
  localparam [PAGE_LINE_WIDTH-1:0] PAGE_LINE_MASK = {PAGE_LINE_WIDTH{1'b1}};
  localparam [IOCB_AXI_SIZE_WIDTH-1:0] BUS_SIZE_CODE = BUS_SIZE[IOCB_AXI_SIZE_WIDTH-1:0];
  localparam [IOCB_AXI_LEN_WIDTH-1:0] WRAP_LEN_2 = 8'd1;
  localparam [IOCB_AXI_LEN_WIDTH-1:0] WRAP_LEN_4 = 8'd3;
  localparam [IOCB_AXI_LEN_WIDTH-1:0] WRAP_LEN_8 = 8'd7;
  localparam [IOCB_AXI_LEN_WIDTH-1:0] WRAP_LEN_16 = 8'd15;

  input wire clk;
  input wire rst_n;

  // BURST IN
  input wire s_valid;
  output wire s_ready;
  input wire [ID_WIDTH-1:0] s_id;
  input wire [ADDR_WIDTH-1:0] s_addr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_len;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_size;
  input wire [IOCB_AXI_BURST_WIDTH-1:0] s_burst;
  input wire [IOCB_AXUSER_WIDTH-1:0] s_user;
  input wire [IOCB_STAMP_WIDTH-1:0] s_stamp;
  input wire [IOCB_STAMP_WIDTH-1:0] stamp_floor;

  // ADDRESS MAP
  output wire [ADDR_WIDTH-1:0] map_addr;
  input wire [IOCB_RTYPE_WIDTH-1:0] map_type;

  // BURSTS STILL TO SPLIT, THIS CHANNEL AND THE OTHER
  output wire [PENDING-1:0] pending_valid;
  output wire [PENDING*ID_WIDTH-1:0] pending_id;
  output wire [PENDING*IOCB_STAMP_WIDTH-1:0] pending_stamp;
  output wire [PENDING*PAGE_WIDTH-1:0] pending_page;
  input wire [PENDING-1:0] other_valid;
  input wire [PENDING*ID_WIDTH-1:0] other_id;
  input wire [PENDING*IOCB_STAMP_WIDTH-1:0] other_stamp;

  // NEXT LINE, FOR THE ORDERING TABLE'S KEY COPIES
  output wire m_key_load;  // the line register takes a new line
  output wire [ID_WIDTH-1:0] m_key_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_key_tag;
  output wire m_key_ido;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_key_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] m_key_rtype;
  output wire [LINE_ADDR_WIDTH-1:0] m_key_line;
  output wire [IOCB_STAMP_WIDTH-1:0] m_key_stamp;  // every cycle

  // LINE OPERATIONS
  output wire m_line_valid;
  input wire m_line_ready;
  output wire [ID_WIDTH-1:0] m_line_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_line_tag;
  output wire m_line_relaxed;
  output wire m_line_ido;
  output wire m_line_poison;
  output wire m_line_nosnoop;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_line_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] m_line_rtype;
  output wire [LINE_ADDR_WIDTH-1:0] m_line_line;
  output wire [IOCB_LINE_BYTES-1:0] m_line_mask;
  output wire [IOCB_STAMP_WIDTH-1:0] m_line_stamp;
  output wire [INDEX_WIDTH-1:0] m_line_bidx;
  output wire m_line_drop;  // barrier, W beats are dropped
  output wire [IOCB_LINE_OFFSET-1:0] m_line_offset;  // first beat address in the line
  output wire [IOCB_AXI_SIZE_WIDTH-1:0] m_line_size;
  output wire [IOCB_LINE_OFFSET-1:0] m_line_wrap;  // offset bits that step between beats
  output wire [BEAT_COUNT_WIDTH-1:0] m_line_beats;  // beats in the line minus one
  output wire [R_INDEX_WIDTH-1:0] m_line_rbidx;  // R record of an atomic
  output wire [IOCB_AXI_SIZE_WIDTH-1:0] m_line_span;  // operand bytes of an atomic, as a size
  output wire m_line_last;  // last line of its burst

  // ATOMICS
  output wire partial;  // some lines of the active burst have left
  output wire atomic_waiting;
  output wire m_rrecord_valid;
  input wire m_rrecord_ready;
  output wire [LINE_COUNT_WIDTH-1:0] m_rrecord_lines;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_rrecord_resp;
  input wire [R_INDEX_WIDTH-1:0] m_rrecord_index;
  input wire local_bsent;  // B handshake of a locally completed atomic

  // BURST RECORDS
  output wire m_burst_valid;
  input wire m_burst_ready;
  output wire [ID_WIDTH-1:0] m_burst_id;
  output wire [IOCB_PAGE_OFFSET-1:0] m_burst_addr;
  output wire [IOCB_AXI_LEN_WIDTH-1:0] m_burst_len;
  output wire [IOCB_AXI_SIZE_WIDTH-1:0] m_burst_size;
  output wire [IOCB_AXI_BURST_WIDTH-1:0] m_burst_burst;
  output wire [LINE_COUNT_WIDTH-1:0] m_burst_lines;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_burst_resp;
  output wire m_burst_atomic;
  input wire [INDEX_WIDTH-1:0] m_burst_index;
  input wire drop_ready;

  // LOCAL ERRORS
  output wire err_valid;
  input wire err_taken;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [ADDR_WIDTH-1:0] err_addr;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;

  // The sign of the stamp difference gives the order across the wrap. This
  // holds because AW stamps are raised to the read floor, so every stamp in
  // the front end lies within a few ARs of it. An AW shares its stamp with
  // the last AR before it, so an AR is older than an AW on an equal stamp.
  function automatic [PENDING-1:0] older_entries;
    input [PENDING-1:0] valid;
    input [PENDING*IOCB_STAMP_WIDTH-1:0] stamps;
    input [IOCB_STAMP_WIDTH-1:0] reference;
    reg [IOCB_STAMP_WIDTH-1:0] distance;
    integer entry;
    begin
      older_entries = {PENDING{1'b0}};
      for (entry = 0; entry < PENDING; entry = entry + 1) begin
        distance = reference - stamps[entry*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
        older_entries[entry] = valid[entry] && !distance[IOCB_STAMP_WIDTH-1] &&
            (WRITE != 0 || distance != {IOCB_STAMP_WIDTH{1'b0}});
      end
    end
  endfunction

  // A stamp below the floor is older than every AR still to come, and the
  // floor stands in for it, so a write that waits long never wraps.
  function automatic [IOCB_STAMP_WIDTH-1:0] raised;
    input [IOCB_STAMP_WIDTH-1:0] stamp;
    reg [IOCB_STAMP_WIDTH-1:0] distance;
    begin
      distance = stamp_floor - stamp;
      raised = (distance != {IOCB_STAMP_WIDTH{1'b0}} && !distance[IOCB_STAMP_WIDTH-1]) ?
          stamp_floor : stamp;
    end
  endfunction

  function automatic [IOCB_LINE_BYTES-1:0] byte_range;
    input [IOCB_LINE_OFFSET-1:0] low;
    input [IOCB_LINE_OFFSET-1:0] high;
    reg [IOCB_LINE_BYTES-1:0] ones;
    begin
      ones = {IOCB_LINE_BYTES{1'b1}};
      byte_range = (ones << low) & (ones >> (LINE_LAST_BYTE - high));
    end
  endfunction

  // BURST QUEUE
  localparam QUEUE_WIDTH = ID_WIDTH + ADDR_WIDTH + IOCB_AXI_LEN_WIDTH + IOCB_AXI_SIZE_WIDTH +
      IOCB_AXI_BURST_WIDTH + IOCB_AXUSER_WIDTH + IOCB_STAMP_WIDTH;

  reg slot0_valid_reg;
  reg slot0_valid_next;
  reg slot1_valid_reg;
  reg slot1_valid_next;
  reg [QUEUE_WIDTH-1:0] slot0_reg;
  reg [QUEUE_WIDTH-1:0] slot0_next;
  reg [QUEUE_WIDTH-1:0] slot1_reg;
  reg [QUEUE_WIDTH-1:0] slot1_next;
  reg s_ready_reg;

  wire s_fire;
  wire [QUEUE_WIDTH-1:0] s_packed;
  wire head_valid;
  wire [QUEUE_WIDTH-1:0] head_packed;
  wire head_pop;

  assign s_fire = s_valid && s_ready_reg;
  assign s_packed = {s_id, s_addr, s_len, s_size, s_burst, s_user, s_stamp};

  // Every stamp is raised before the queue picks, which keeps the floor
  // compare off the path from the pop.
  wire [QUEUE_WIDTH-1:0] s_raised;
  wire [QUEUE_WIDTH-1:0] slot0_raised;
  wire [QUEUE_WIDTH-1:0] slot1_raised;

  assign s_raised = {s_packed[QUEUE_WIDTH-1:IOCB_STAMP_WIDTH], raised(s_stamp)};
  assign slot0_raised = {
    slot0_reg[QUEUE_WIDTH-1:IOCB_STAMP_WIDTH], raised(slot0_reg[IOCB_STAMP_WIDTH-1:0])
  };
  assign slot1_raised = {
    slot1_reg[QUEUE_WIDTH-1:IOCB_STAMP_WIDTH], raised(slot1_reg[IOCB_STAMP_WIDTH-1:0])
  };

  // An empty queue passes the input straight to the head. This keeps the first
  // line of an idle AR one cycle after its handshake.
  assign head_valid = slot0_valid_reg || s_fire;
  assign head_packed = slot0_valid_reg ? slot0_reg : s_packed;

  always @* begin
    slot0_valid_next = slot0_valid_reg;
    slot1_valid_next = slot1_valid_reg;
    slot0_next = slot0_raised;
    slot1_next = slot1_raised;

    if (slot0_valid_reg) begin
      if (head_pop) begin
        slot0_valid_next = slot1_valid_reg || s_fire;
        slot0_next = slot1_valid_reg ? slot1_raised : s_raised;
        slot1_valid_next = 1'b0;
      end else if (s_fire) begin
        slot1_valid_next = 1'b1;
        slot1_next = s_raised;
      end
    end else if (s_fire && !head_pop) begin
      slot0_valid_next = 1'b1;
      slot0_next = s_raised;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot0_valid_reg <= 1'b0;
      slot1_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
    end else begin
      slot0_valid_reg <= slot0_valid_next;
      slot1_valid_reg <= slot1_valid_next;
      s_ready_reg <= !slot1_valid_next;
    end
  end

  always @(posedge clk) begin
    slot0_reg <= slot0_next;
    slot1_reg <= slot1_next;
  end

  assign s_ready = s_ready_reg;

  // HEAD FIELDS
  wire [ID_WIDTH-1:0] head_id;
  wire [ADDR_WIDTH-1:0] head_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] head_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] head_size;
  wire [IOCB_AXI_BURST_WIDTH-1:0] head_burst;
  wire [IOCB_AXUSER_WIDTH-1:0] head_user;
  wire [IOCB_STAMP_WIDTH-1:0] head_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] head_raised_stamp;
  wire [IOCB_OPCODE_WIDTH-1:0] head_opcode;

  assign {head_id, head_addr, head_len, head_size, head_burst, head_user, head_stamp} = head_packed;
  assign head_raised_stamp = slot0_valid_reg ? slot0_raised[IOCB_STAMP_WIDTH-1:0] :
      s_raised[IOCB_STAMP_WIDTH-1:0];
  assign head_opcode = head_user[IOCB_AXUSER_OPCODE_LSB+:IOCB_OPCODE_WIDTH];
  assign map_addr = head_addr;

  // BURST GEOMETRY
  wire [IOCB_LINE_OFFSET-1:0] head_offset;
  wire [IOCB_LINE_OFFSET-1:0] size_mask;
  wire [IOCB_LINE_OFFSET-1:0] aligned_offset;
  wire [SPAN_WIDTH-1:0] len_span;
  wire [INCR_END_WIDTH-1:0] incr_end;
  wire [SPAN_WIDTH-IOCB_PAGE_OFFSET-1:0] page_overflow;
  wire [IOCB_PAGE_OFFSET-1:0] page_end_unused;
  wire [WRAP_SPAN_WIDTH-1:0] wrap_mask;
  wire [WRAP_LINE_WIDTH-1:0] wrap_lines;
  wire is_incr;
  wire is_wrap;
  wire wrap_in_line;
  wire is_barrier;

  assign head_offset = head_addr[IOCB_LINE_OFFSET-1:0];
  assign size_mask = ~(LINE_LAST_BYTE << head_size);
  assign aligned_offset = head_offset & ~size_mask;
  assign len_span = {{(SPAN_WIDTH - IOCB_AXI_LEN_WIDTH) {1'b0}}, head_len} << head_size;
  assign incr_end = {{(INCR_END_WIDTH - IOCB_LINE_OFFSET) {1'b0}}, aligned_offset | size_mask} +
      len_span[INCR_END_WIDTH-1:0];
  assign {page_overflow, page_end_unused} = {{(SPAN_WIDTH - IOCB_PAGE_OFFSET) {1'b0}},
                                             head_addr[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET],
                                             aligned_offset | size_mask} + len_span;
  assign wrap_mask = len_span[WRAP_SPAN_WIDTH-1:0] |
      {{(WRAP_SPAN_WIDTH - IOCB_LINE_OFFSET) {1'b0}}, size_mask};
  assign wrap_lines = wrap_mask[WRAP_SPAN_WIDTH-1:IOCB_LINE_OFFSET];
  assign is_incr = head_burst == IOCB_BURST_INCR;
  assign is_wrap = head_burst == IOCB_BURST_WRAP;
  assign wrap_in_line = wrap_lines == {WRAP_LINE_WIDTH{1'b0}};
  assign is_barrier = (WRITE != 0) && head_opcode == IOCB_AXOP_BARRIER;

  // ATOMIC FORM
  wire is_atomic;
  wire is_cas;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] head_span;
  wire [IOCB_LINE_OFFSET-1:0] span_mask;
  wire atomic_size_bad;
  wire atomic_bad;
  wire atomic_device;

  assign is_atomic = (WRITE != 0) && iocb_is_atomic(head_opcode);
  assign is_cas = head_opcode == IOCB_AXOP_ATOMIC_CAS;
  assign head_span = head_size + {{(IOCB_AXI_SIZE_WIDTH - 1) {1'b0}}, is_cas};
  assign span_mask = ~(LINE_LAST_BYTE << head_span);
  assign atomic_size_bad = is_cas ? (head_size < 3'd2 || head_size > 3'd4) :
      (head_size < 3'd2 || head_size > 3'd3);
  assign atomic_bad = is_atomic && (head_len != {IOCB_AXI_LEN_WIDTH{1'b0}} || !is_incr ||
      atomic_size_bad || head_span > BUS_SIZE_CODE ||
      (head_offset & span_mask) != {IOCB_LINE_OFFSET{1'b0}});
  assign atomic_device = is_atomic && map_type == IOCB_RTYPE_DEVICE;

  // LOCAL ERROR CHECKS
  wire opcode_bad;
  wire device_refused;
  wire wrap_len_bad;
  wire shape_bad;
  wire unmapped;
  wire local_error;

  generate
    if (WRITE != 0) begin : g_write_opcodes
      assign opcode_bad = head_opcode != IOCB_AXOP_NORMAL && head_opcode != IOCB_AXOP_BARRIER &&
          !is_atomic;
    end else begin : g_read_opcodes
      assign opcode_bad = head_opcode != IOCB_AXOP_NORMAL &&
          head_opcode != IOCB_AXOP_CLEAN && head_opcode != IOCB_AXOP_INVALIDATE;
    end
  endgenerate

  assign wrap_len_bad = head_len != WRAP_LEN_2 && head_len != WRAP_LEN_4 &&
      head_len != WRAP_LEN_8 && head_len != WRAP_LEN_16;
  // Maintenance and atomics need a cacheable line, so a device region refuses them.
  assign device_refused = map_type == IOCB_RTYPE_DEVICE && !is_barrier &&
      head_opcode != IOCB_AXOP_NORMAL;
  assign shape_bad = opcode_bad || device_refused || head_size > BUS_SIZE_CODE ||
      (!is_incr && !is_wrap) ||
      (is_wrap && wrap_len_bad) ||
      (is_incr && page_overflow != {(SPAN_WIDTH - IOCB_PAGE_OFFSET) {1'b0}}) || atomic_bad ||
      atomic_device;
  assign unmapped = !is_barrier && map_type == IOCB_RTYPE_UNMAPPED;
  assign local_error = shape_bad || unmapped;

  // FIRST LINE OF THE HEAD
  reg [LINE_COUNT_WIDTH-1:0] head_lines_after;  // lines after the first
  reg [BEAT_COUNT_WIDTH-1:0] head_first_beats;
  reg [IOCB_LINE_OFFSET-1:0] head_first_low;
  reg [IOCB_LINE_OFFSET-1:0] head_last_high;
  reg [PAGE_LINE_WIDTH-1:0] head_line_step;
  reg [IOCB_LINE_OFFSET-1:0] head_beat_wrap;
  wire [BEAT_COUNT_WIDTH-1:0] beats_to_line_end;

  assign beats_to_line_end = {{(BEAT_COUNT_WIDTH - IOCB_LINE_OFFSET) {1'b0}},
                              ~aligned_offset >> head_size};

  always @* begin
    head_lines_after = incr_end[IOCB_LINE_OFFSET+:LINE_COUNT_WIDTH];
    head_first_low = head_offset;
    head_last_high = incr_end[IOCB_LINE_OFFSET-1:0];
    head_line_step = PAGE_LINE_MASK;
    head_beat_wrap = LINE_LAST_BYTE;

    if (is_wrap && wrap_in_line) begin
      head_lines_after = {LINE_COUNT_WIDTH{1'b0}};
      head_first_low = aligned_offset & ~wrap_mask[IOCB_LINE_OFFSET-1:0];
      head_last_high = aligned_offset | wrap_mask[IOCB_LINE_OFFSET-1:0];
      head_beat_wrap = wrap_mask[IOCB_LINE_OFFSET-1:0];
    end else if (is_wrap) begin
      // A wrap that starts inside a line comes back to that line at the end,
      // which costs one more line operation.
      head_lines_after = {{(LINE_COUNT_WIDTH - WRAP_LINE_WIDTH) {1'b0}}, wrap_lines} +
          {{(LINE_COUNT_WIDTH - 1) {1'b0}}, aligned_offset != {IOCB_LINE_OFFSET{1'b0}}};
      head_first_low = aligned_offset;
      head_last_high = aligned_offset - 1'b1;
      head_line_step = {{(PAGE_LINE_WIDTH - WRAP_LINE_WIDTH) {1'b0}}, wrap_lines};
    end

    if (is_barrier) begin
      head_lines_after = {LINE_COUNT_WIDTH{1'b0}};
    end

    if (head_lines_after == {LINE_COUNT_WIDTH{1'b0}}) begin
      head_first_beats = head_len;
    end else begin
      head_first_beats = beats_to_line_end;
    end
  end

  // ORDER AGAINST THE OTHER CHANNEL
  wire [PENDING-1:0] older_than_head;
  wire [PENDING-1:0] same_id_as_head;
  wire order_block;
  wire head_device_wait;

  assign older_than_head = older_entries(other_valid, other_stamp, head_stamp);

  genvar slot;
  generate
    for (slot = 0; slot < PENDING; slot = slot + 1) begin : g_same_id
      assign same_id_as_head[slot] = other_id[slot*ID_WIDTH+:ID_WIDTH] == head_id;
    end
  endgenerate

  // A read waits at the head for older writes of its ID to finish splitting,
  // and an atomic for older reads of its ID, so that R records of one ID
  // reach the reorder unit in order of acceptance.
  assign order_block = ((WRITE == 0) || is_atomic) && |(older_than_head & same_id_as_head);
  assign head_device_wait = map_type == IOCB_RTYPE_DEVICE && !is_barrier && !local_error &&
      |older_than_head;

  // ACTIVE BURST
  reg [ID_WIDTH-1:0] id_reg;
  reg [ADDR_WIDTH-1:0] addr_reg;
  reg [IOCB_AXI_LEN_WIDTH-1:0] len_reg;
  reg [IOCB_AXI_SIZE_WIDTH-1:0] size_reg;
  reg [IOCB_AXI_BURST_WIDTH-1:0] burst_reg;
  reg [IOCB_AXUSER_WIDTH-1:0] user_reg;
  reg [IOCB_STAMP_WIDTH-1:0] stamp_reg;
  reg [IOCB_STAMP_WIDTH-1:0] line_stamp_reg;  // copy of stamp_reg for m_line_stamp
  reg barrier_reg;
  reg [LINE_COUNT_WIDTH-1:0] lines_after_reg;
  reg [IOCB_LINE_OFFSET-1:0] last_high_reg;
  reg [PAGE_LINE_WIDTH-1:0] line_step_reg;
  reg [IOCB_LINE_OFFSET-1:0] beat_wrap_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] rtype_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_reg;
  reg atomic_reg;
  reg [IOCB_AXI_SIZE_WIDTH-1:0] span_reg;
  reg device_wait_reg;
  reg device_wait_next;
  reg err_valid_reg;
  reg err_valid_next;

  // LINE REGISTER
  reg line_valid_reg;
  reg line_valid_next;
  reg [PAGE_LINE_WIDTH-1:0] line_reg;
  reg [PAGE_LINE_WIDTH-1:0] line_next;
  reg [IOCB_LINE_OFFSET-1:0] low_reg;
  reg [IOCB_LINE_OFFSET-1:0] low_next;
  reg [IOCB_LINE_OFFSET-1:0] high_reg;
  reg [IOCB_LINE_OFFSET-1:0] high_next;
  reg [IOCB_LINE_OFFSET-1:0] offset_reg;
  reg [IOCB_LINE_OFFSET-1:0] offset_next;
  reg [BEAT_COUNT_WIDTH-1:0] beats_reg;
  reg [BEAT_COUNT_WIDTH-1:0] beats_next;
  reg [PAGE_LINE_WIDTH-1:0] next_line_reg;
  reg [PAGE_LINE_WIDTH-1:0] next_line_next;
  reg [LINE_COUNT_WIDTH-1:0] lines_left_reg;  // lines not yet in the line register
  reg [LINE_COUNT_WIDTH-1:0] lines_left_next;

  // BURST RECORD
  reg record_valid_reg;
  reg record_valid_next;
  reg [INDEX_WIDTH-1:0] index_reg;

  // R RECORD OF AN ATOMIC
  // A locally completed atomic holds its R record until its B handshake,
  // which keeps its R beat behind the B without any state in the reorder unit.
  reg rrecord_valid_reg;
  reg rrecord_valid_next;
  reg rrecord_wait_reg;
  reg rrecord_wait_next;
  reg [R_INDEX_WIDTH-1:0] rindex_reg;
  reg partial_reg;
  wire rrecord_fire;

  wire line_fire;
  wire record_fire;
  wire line_free;
  wire burst_done;
  wire load;
  wire advance;
  wire last_of_burst;
  wire [IOCB_LINE_OFFSET-1:0] full_beats;
  wire [IOCB_LINE_OFFSET-1:0] last_beats;

  assign line_free = !line_valid_reg || line_fire;
  assign burst_done = lines_left_reg == {LINE_COUNT_WIDTH{1'b0}};
  assign load = head_valid && !order_block && line_free && burst_done &&
      (!record_valid_reg || record_fire) && (!rrecord_valid_reg || rrecord_fire) &&
      (!err_valid_reg || err_taken);
  assign advance = !burst_done && line_free;
  assign head_pop = load;
  assign last_of_burst = lines_left_reg == {{(LINE_COUNT_WIDTH - 1) {1'b0}}, 1'b1};
  assign full_beats = LINE_LAST_BYTE >> size_reg;
  assign last_beats = last_high_reg >> size_reg;

  // NEXT LINE
  always @* begin
    line_valid_next = line_valid_reg;
    line_next = line_reg;
    low_next = low_reg;
    high_next = high_reg;
    offset_next = offset_reg;
    beats_next = beats_reg;
    next_line_next = next_line_reg;
    lines_left_next = lines_left_reg;
    device_wait_next = device_wait_reg;
    err_valid_next = err_valid_reg;
    record_valid_next = record_valid_reg;
    rrecord_valid_next = rrecord_valid_reg;
    rrecord_wait_next = rrecord_wait_reg;

    if (rrecord_fire) begin
      rrecord_valid_next = 1'b0;
    end

    if (local_bsent) begin
      rrecord_wait_next = 1'b0;
    end

    if (line_fire) begin
      line_valid_next = 1'b0;
    end

    if (record_fire) begin
      record_valid_next = 1'b0;
    end

    if (err_taken) begin
      err_valid_next = 1'b0;
    end

    if (device_wait_reg) begin
      device_wait_next = |older_entries(other_valid, other_stamp, stamp_reg);
    end

    if (load) begin
      line_valid_next = !local_error;
      line_next = head_addr[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET];
      low_next = head_first_low;
      high_next = (head_lines_after == {LINE_COUNT_WIDTH{1'b0}}) ? head_last_high : LINE_LAST_BYTE;
      offset_next = aligned_offset;
      beats_next = head_first_beats;
      next_line_next = (head_addr[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET] & ~head_line_step) |
          ((head_addr[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET] + 1'b1) & head_line_step);
      lines_left_next = local_error ? {LINE_COUNT_WIDTH{1'b0}} : head_lines_after;
      device_wait_next = head_device_wait;
      err_valid_next = local_error;
      record_valid_next = 1'b1;
      rrecord_valid_next = is_atomic;
      rrecord_wait_next = is_atomic && local_error;
    end else if (advance) begin
      line_valid_next = 1'b1;
      line_next = next_line_reg;
      low_next = {IOCB_LINE_OFFSET{1'b0}};
      high_next = last_of_burst ? last_high_reg : LINE_LAST_BYTE;
      offset_next = {IOCB_LINE_OFFSET{1'b0}};
      beats_next = {{(BEAT_COUNT_WIDTH - IOCB_LINE_OFFSET) {1'b0}},
                    last_of_burst ? last_beats : full_beats};
      next_line_next = (next_line_reg & ~line_step_reg) |
          ((next_line_reg + 1'b1) & line_step_reg);
      lines_left_next = lines_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= 1'b0;
      lines_left_reg <= {LINE_COUNT_WIDTH{1'b0}};
      device_wait_reg <= 1'b0;
      err_valid_reg <= 1'b0;
      record_valid_reg <= 1'b0;
      rrecord_valid_reg <= 1'b0;
      rrecord_wait_reg <= 1'b0;
      partial_reg <= 1'b0;
    end else begin
      rrecord_valid_reg <= rrecord_valid_next;
      rrecord_wait_reg <= rrecord_wait_next;
      if (load) begin
        partial_reg <= 1'b0;
      end else if (line_fire) begin
        partial_reg <= !burst_done;
      end
      line_valid_reg <= line_valid_next;
      lines_left_reg <= lines_left_next;
      device_wait_reg <= device_wait_next;
      err_valid_reg <= err_valid_next;
      record_valid_reg <= record_valid_next;
    end
  end

  always @(posedge clk) begin
    line_reg <= line_next;
    low_reg <= low_next;
    high_reg <= high_next;
    offset_reg <= offset_next;
    beats_reg <= beats_next;
    next_line_reg <= next_line_next;

    if (record_fire) begin
      index_reg <= m_burst_index;
    end

    if (rrecord_fire) begin
      rindex_reg <= m_rrecord_index;
    end

    stamp_reg <= load ? head_raised_stamp : raised(stamp_reg);

    // The ordering table compares m_line_stamp in every entry, so it gets a
    // register apart from the stamp of the read frontier. The copy holds
    // through its own feedback, because synthesis would merge two registers
    // with the same input.
    line_stamp_reg <= load ? head_raised_stamp : raised(line_stamp_reg);

    if (load) begin
      id_reg <= head_id;
      addr_reg <= head_addr;
      len_reg <= head_len;
      size_reg <= head_size;
      burst_reg <= head_burst;
      user_reg <= head_user;
      barrier_reg <= is_barrier;
      atomic_reg <= is_atomic;
      span_reg <= head_span;
      lines_after_reg <= head_lines_after;
      last_high_reg <= head_last_high;
      line_step_reg <= head_line_step;
      beat_wrap_reg <= head_beat_wrap;
      rtype_reg <= is_barrier ? IOCB_RTYPE_COHERENT : map_type;
      resp_reg <= shape_bad ? IOCB_RESP_SLVERR : (unmapped ? IOCB_RESP_DECERR : IOCB_RESP_OKAY);
    end
  end

  // PENDING BURSTS
  wire [PAGE_WIDTH-1:0] page;
  wire active_busy;

  assign page = addr_reg[ADDR_WIDTH-1:IOCB_PAGE_OFFSET];
  assign active_busy = line_valid_reg || !burst_done || record_valid_reg || rrecord_valid_reg;
  assign pending_valid = {s_fire, slot1_valid_reg, slot0_valid_reg, active_busy};
  assign pending_id = {s_id, slot1_reg[QUEUE_WIDTH-1-:ID_WIDTH],
                       slot0_reg[QUEUE_WIDTH-1-:ID_WIDTH], id_reg};
  assign pending_stamp = {s_stamp, slot1_reg[IOCB_STAMP_WIDTH-1:0],
                          slot0_reg[IOCB_STAMP_WIDTH-1:0], stamp_reg};
  assign pending_page = {s_addr[ADDR_WIDTH-1:IOCB_PAGE_OFFSET],
                         slot1_reg[QUEUE_WIDTH-ID_WIDTH-1-:PAGE_WIDTH],
                         slot0_reg[QUEUE_WIDTH-ID_WIDTH-1-:PAGE_WIDTH], page};

  // KEY OUTPUTS
  // The values the line register holds after this edge, so that the ordering
  // table can compare the offered line from registers of its own.
  wire [IOCB_AXUSER_WIDTH-1:0] key_user;
  wire [PAGE_WIDTH-1:0] key_page;
  wire [IOCB_STAMP_WIDTH-1:0] key_stamp;

  assign key_user = load ? head_user : user_reg;
  assign key_page = load ? head_addr[ADDR_WIDTH-1:IOCB_PAGE_OFFSET] : page;
  assign key_stamp = load ? head_raised_stamp : raised(line_stamp_reg);
  assign m_key_load = load || advance;
  assign m_key_id = load ? head_id : id_reg;
  assign m_key_tag = key_user[IOCB_AXUSER_TAG_LSB+:IOCB_TAG_WIDTH];
  assign m_key_ido = key_user[IOCB_AXUSER_IDO_BIT];
  assign m_key_opcode = key_user[IOCB_AXUSER_OPCODE_LSB+:IOCB_OPCODE_WIDTH];
  assign m_key_rtype = load ? (is_barrier ? IOCB_RTYPE_COHERENT : map_type) : rtype_reg;
  assign m_key_line = {key_page, line_next};
  assign m_key_stamp = key_stamp;

  // OUTPUTS
  // The line of an atomic leaves a cycle after its R record, because the
  // reorder unit links a line only to a burst already in its table.
  assign m_line_valid = line_valid_reg && !device_wait_reg &&
      (!record_valid_reg || m_burst_ready) && drop_ready && (!atomic_reg || !rrecord_valid_reg);
  assign line_fire = m_line_valid && m_line_ready;
  assign m_line_id = id_reg;
  assign m_line_tag = user_reg[IOCB_AXUSER_TAG_LSB+:IOCB_TAG_WIDTH];
  assign m_line_relaxed = user_reg[IOCB_AXUSER_RO_BIT];
  assign m_line_ido = user_reg[IOCB_AXUSER_IDO_BIT];
  assign m_line_poison = user_reg[IOCB_AXUSER_POISON_BIT];
  assign m_line_nosnoop = user_reg[IOCB_AXUSER_NOSNOOP_BIT];
  assign m_line_opcode = user_reg[IOCB_AXUSER_OPCODE_LSB+:IOCB_OPCODE_WIDTH];
  assign m_line_rtype = rtype_reg;
  assign m_line_line = {page, line_reg};
  assign m_line_mask = byte_range(low_reg, high_reg);
  assign m_line_stamp = line_stamp_reg;
  assign m_line_bidx = record_valid_reg ? m_burst_index : index_reg;
  assign m_line_drop = barrier_reg;
  assign m_line_offset = offset_reg;
  assign m_line_size = size_reg;
  assign m_line_wrap = beat_wrap_reg;
  assign m_line_beats = beats_reg;
  assign m_line_rbidx = rindex_reg;
  assign m_line_span = span_reg;
  assign m_line_last = burst_done;
  assign partial = partial_reg;
  assign atomic_waiting = line_valid_reg && atomic_reg && !device_wait_reg;

  assign m_rrecord_valid = rrecord_valid_reg && !rrecord_wait_reg;
  assign rrecord_fire = m_rrecord_valid && m_rrecord_ready;
  assign m_rrecord_lines = (resp_reg == IOCB_RESP_OKAY) ? {{(LINE_COUNT_WIDTH - 1) {1'b0}}, 1'b1} :
      {LINE_COUNT_WIDTH{1'b0}};
  assign m_rrecord_resp = resp_reg;

  assign m_burst_valid = record_valid_reg && (resp_reg == IOCB_RESP_OKAY || drop_ready);
  assign record_fire = m_burst_valid && m_burst_ready;
  assign m_burst_id = id_reg;
  assign m_burst_addr = addr_reg[IOCB_PAGE_OFFSET-1:0];
  assign m_burst_len = len_reg;
  assign m_burst_size = size_reg;
  assign m_burst_burst = burst_reg;
  assign m_burst_lines = (resp_reg == IOCB_RESP_OKAY) ? lines_after_reg + 1'b1 :
      {LINE_COUNT_WIDTH{1'b0}};
  assign m_burst_resp = resp_reg;
  assign m_burst_atomic = atomic_reg;

  assign err_valid = err_valid_reg;
  assign err_type = (resp_reg == IOCB_RESP_DECERR) ? IOCB_ERR_UNMAPPED : IOCB_ERR_UNSUPPORTED;
  assign err_addr = addr_reg;
  assign err_id = id_reg;
  assign err_tag = user_reg[IOCB_AXUSER_TAG_LSB+:IOCB_TAG_WIDTH];

endmodule
