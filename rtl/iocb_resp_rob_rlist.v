// R burst table, per-burst line lists and the pick of the next burst to start.
module iocb_resp_rob_rlist #(
    parameter ID_WIDTH = 8,
    parameter READ_TRACKERS = 256,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_rburst_valid,
    s_rburst_ready,
    s_rburst_id,
    s_rburst_addr,
    s_rburst_len,
    s_rburst_size,
    s_rburst_burst,
    s_rburst_lines,
    s_rburst_resp,
    s_rburst_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_rbidx,
    rt_ready,
    m_start_valid,
    m_start_ready,
    m_start_burst,
    m_start_tracker,
    m_start_local,
    m_start_id,
    m_start_addr,
    m_start_len,
    m_start_size,
    m_start_wrap,
    m_start_wrap_mask,
    m_start_resp,
    line_tracker,
    line_next_valid,
    line_next_tracker,
    done_valid,
    done_burst,
    retire_valid,
    retire_burst
);

  `include "iocb_defs.vh"

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;
  localparam PICK_GROUP = 16;
  localparam STAGE_DEPTH = 4;  // one start per cycle through the two pick stages
  localparam STAGE_COUNT_WIDTH = $clog2(STAGE_DEPTH + 1);
  localparam [STAGE_COUNT_WIDTH-1:0] STAGE_LIMIT = STAGE_DEPTH;
  localparam PARAM_WIDTH = ID_WIDTH + IOCB_PAGE_OFFSET + IOCB_AXI_LEN_WIDTH + IOCB_AXI_SIZE_WIDTH +
      IOCB_AXI_BURST_WIDTH + IOCB_AXI_RESP_WIDTH;
  localparam START_WIDTH = R_INDEX_WIDTH + RT_INDEX_WIDTH + 1 + ID_WIDTH + IOCB_PAGE_OFFSET +
      IOCB_AXI_LEN_WIDTH + IOCB_AXI_SIZE_WIDTH + 1 + IOCB_PAGE_OFFSET + IOCB_AXI_RESP_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire s_rburst_valid;
  output wire s_rburst_ready;
  input wire [ID_WIDTH-1:0] s_rburst_id;
  input wire [IOCB_PAGE_OFFSET-1:0] s_rburst_addr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_rburst_len;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_rburst_size;
  input wire [IOCB_AXI_BURST_WIDTH-1:0] s_rburst_burst;
  input wire [LINE_COUNT_WIDTH-1:0] s_rburst_lines;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_rburst_resp;
  output wire [R_INDEX_WIDTH-1:0] s_rburst_index;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  input wire [READ_TRACKERS-1:0] rt_ready;
  output wire m_start_valid;
  input wire m_start_ready;
  output wire [R_INDEX_WIDTH-1:0] m_start_burst;
  output wire [RT_INDEX_WIDTH-1:0] m_start_tracker;
  output wire m_start_local;
  output wire [ID_WIDTH-1:0] m_start_id;
  output wire [IOCB_PAGE_OFFSET-1:0] m_start_addr;
  output wire [IOCB_AXI_LEN_WIDTH-1:0] m_start_len;
  output wire [IOCB_AXI_SIZE_WIDTH-1:0] m_start_size;
  output wire m_start_wrap;
  output wire [IOCB_PAGE_OFFSET-1:0] m_start_wrap_mask;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_start_resp;
  input wire [RT_INDEX_WIDTH-1:0] line_tracker;
  output wire line_next_valid;
  output wire [RT_INDEX_WIDTH-1:0] line_next_tracker;
  input wire done_valid;
  input wire [R_INDEX_WIDTH-1:0] done_burst;
  input wire retire_valid;
  input wire [R_INDEX_WIDTH-1:0] retire_burst;

  // BURST VECTORS
  wire [R_BURSTS-1:0] burst_valid;
  wire [R_BURSTS-1:0] burst_head;
  wire [R_BURSTS-1:0] burst_started;
  wire [R_BURSTS-1:0] burst_local;
  wire [R_BURSTS-1:0] burst_older_valid;
  wire [R_BURSTS*R_INDEX_WIDTH-1:0] burst_older_flat;
  wire [R_BURSTS-1:0] burst_any_line;
  wire [R_BURSTS*RT_INDEX_WIDTH-1:0] burst_last_flat;
  wire [R_BURSTS*RT_INDEX_WIDTH-1:0] burst_first_flat;
  wire [R_BURSTS-1:0] burst_older_first_valid;
  wire [R_BURSTS*RT_INDEX_WIDTH-1:0] burst_older_first_flat;
  wire [R_BURSTS-1:0] id_hit;
  wire [R_BURSTS-1:0] first_line_hit;
  wire [R_BURSTS-1:0] event_hit;

  // TRACKER VECTORS
  wire [READ_TRACKERS-1:0] head_first;  // first line of a burst that may start
  wire [READ_TRACKERS-1:0] follow_now;  // first line whose older burst starts now
  wire [READ_TRACKERS-1:0] next_valid;
  wire [READ_TRACKERS*RT_INDEX_WIDTH-1:0] next_flat;
  wire [READ_TRACKERS*R_INDEX_WIDTH-1:0] owner_flat;

  // PICK STAGES
  reg picked_valid_reg;
  reg picked_local_reg;
  reg [RT_INDEX_WIDTH-1:0] picked_tracker_reg;
  reg [R_INDEX_WIDTH-1:0] picked_local_burst_reg;
  reg fetched_valid_reg;
  reg fetched_local_reg;
  reg [RT_INDEX_WIDTH-1:0] fetched_tracker_reg;
  reg [R_INDEX_WIDTH-1:0] fetched_burst_reg;
  reg [R_INDEX_WIDTH-1:0] picked_burst;
  wire event_valid;
  wire [READ_TRACKERS-1:0] line_grant_taken;
  wire [R_BURSTS-1:0] local_grant_taken;

  // BURST ALLOCATION
  wire free_valid;
  wire [R_INDEX_WIDTH-1:0] free_index;
  wire burst_alloc;
  wire alloc_head;
  wire [R_INDEX_WIDTH-1:0] alloc_older;
  reg alloc_older_first_valid;
  reg [RT_INDEX_WIDTH-1:0] alloc_older_first;
  integer select;
  integer shift;

  assign burst_alloc = s_rburst_valid & free_valid;

  // A burst leaves the table when its last beat is read, and its entry is
  // freed at the handshake of that beat.
  iocb_free_list #(
      .ENTRIES(R_BURSTS)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .take(burst_alloc),
      .freed({{(R_BURSTS-1){1'b0}}, retire_valid} << retire_burst),
      .head_valid(free_valid),
      .head_index(free_index)
  );

  iocb_onehot_encoder #(
      .N(R_BURSTS)
  ) u_older_encoder (
      .onehot(id_hit),
      .index (alloc_older)
  );

  // A burst may start once the older burst of its ID has started, because R
  // then serves the two in that order.
  assign alloc_head = ~|(id_hit & ~burst_started & ~event_hit);

  // The first line of the older burst may be allocated in this very cycle,
  // which is the usual case for back-to-back bursts of one ID.
  always @* begin
    alloc_older_first_valid = |(id_hit & (burst_any_line | first_line_hit));
    alloc_older_first = {RT_INDEX_WIDTH{1'b0}};
    for (select = 0; select < R_BURSTS; select = select + 1) begin
      alloc_older_first = alloc_older_first |
          (burst_first_flat[select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
           {RT_INDEX_WIDTH{id_hit[select] & burst_any_line[select]}}) |
          (rt_alloc_index & {RT_INDEX_WIDTH{id_hit[select] & first_line_hit[select]}});
    end
  end

  // LINE ALLOCATION
  wire alloc_burst_head;
  wire alloc_burst_older_valid;
  wire [R_INDEX_WIDTH-1:0] alloc_burst_older;
  wire alloc_burst_any_line;
  wire [RT_INDEX_WIDTH-1:0] alloc_burst_last;
  wire alloc_burst_older_first_valid;
  wire [RT_INDEX_WIDTH-1:0] alloc_burst_older_first;
  wire alloc_first_line;
  wire alloc_line_head;
  wire follow_valid;

  assign alloc_burst_head = burst_head[rt_alloc_rbidx];
  assign alloc_burst_older_valid = burst_older_valid[rt_alloc_rbidx];
  assign alloc_burst_older = burst_older_flat[rt_alloc_rbidx*R_INDEX_WIDTH+:R_INDEX_WIDTH];
  assign alloc_burst_any_line = burst_any_line[rt_alloc_rbidx];
  assign alloc_burst_last = burst_last_flat[rt_alloc_rbidx*RT_INDEX_WIDTH+:RT_INDEX_WIDTH];
  assign alloc_burst_older_first_valid = burst_older_first_valid[rt_alloc_rbidx];
  assign alloc_burst_older_first = burst_older_first_flat[rt_alloc_rbidx*RT_INDEX_WIDTH+:RT_INDEX_WIDTH];

  assign alloc_first_line = ~alloc_burst_any_line;

  // A line pick in stage one starts the bursts that wait for that line at
  // once, so one ID can start a burst every cycle.
  assign follow_valid = picked_valid_reg & ~picked_local_reg;
  assign alloc_line_head = alloc_burst_head |
      (event_valid & alloc_burst_older_valid & (alloc_burst_older == picked_burst)) |
      (follow_valid & alloc_burst_older_first_valid & (alloc_burst_older_first == picked_tracker_reg));

  // BURSTS
  genvar burst;
  generate
    for (burst = 0; burst < R_BURSTS; burst = burst + 1) begin : g_burst
      localparam [R_INDEX_WIDTH-1:0] BURST_INDEX = burst;
      reg valid_reg;
      reg [ID_WIDTH-1:0] id_reg;
      reg tail_reg;  // youngest burst of its ID
      reg head_reg;  // older burst of its ID has started
      reg started_reg;
      reg local_reg;  // local error, no lines
      reg older_valid_reg;
      reg [R_INDEX_WIDTH-1:0] older_reg;
      reg any_line_reg;
      reg [RT_INDEX_WIDTH-1:0] last_reg;
      reg [RT_INDEX_WIDTH-1:0] first_reg;
      reg older_first_valid_reg;  // first line of the older burst is known
      reg [RT_INDEX_WIDTH-1:0] older_first_reg;
      wire alloc_hit;
      wire line_hit;
      wire older_event;
      wire older_first_hit;

      assign alloc_hit = burst_alloc & (free_index == BURST_INDEX);
      assign line_hit = rt_alloc_valid & (rt_alloc_rbidx == BURST_INDEX);
      assign older_event = event_valid & older_valid_reg & (older_reg == picked_burst);
      assign older_first_hit = rt_alloc_valid & alloc_first_line & older_valid_reg &
          (older_reg == rt_alloc_rbidx);
      assign id_hit[burst] = valid_reg & tail_reg & (id_reg == s_rburst_id);
      assign first_line_hit[burst] = line_hit & ~any_line_reg;
      assign event_hit[burst] = event_valid & (picked_burst == BURST_INDEX);

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          tail_reg <= 1'b0;
          head_reg <= 1'b0;
          started_reg <= 1'b0;
          older_valid_reg <= 1'b0;
          any_line_reg <= 1'b0;
          older_first_valid_reg <= 1'b0;
        end else if (alloc_hit) begin
          valid_reg <= 1'b1;
          tail_reg <= 1'b1;
          head_reg <= alloc_head;
          started_reg <= 1'b0;
          older_valid_reg <= ~alloc_head;
          any_line_reg <= 1'b0;
          older_first_valid_reg <= alloc_older_first_valid;
        end else if (done_valid & (done_burst == BURST_INDEX)) begin
          valid_reg <= 1'b0;
          tail_reg <= 1'b0;
          head_reg <= 1'b0;
          older_valid_reg <= 1'b0;
        end else begin
          if (burst_alloc & id_hit[burst]) begin
            tail_reg <= 1'b0;
          end
          if (older_event) begin
            head_reg <= 1'b1;
            older_valid_reg <= 1'b0;
          end
          if (local_grant_taken[burst] | event_hit[burst]) begin
            started_reg <= 1'b1;
          end
          if (older_first_hit) begin
            older_first_valid_reg <= 1'b1;
          end
          if (line_hit) begin
            any_line_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          id_reg <= {ID_WIDTH{1'b0}};
          local_reg <= 1'b0;
          older_reg <= {R_INDEX_WIDTH{1'b0}};
          last_reg <= {RT_INDEX_WIDTH{1'b0}};
          first_reg <= {RT_INDEX_WIDTH{1'b0}};
          older_first_reg <= {RT_INDEX_WIDTH{1'b0}};
        end else if (alloc_hit) begin
          id_reg <= s_rburst_id;
          local_reg <= s_rburst_lines == {LINE_COUNT_WIDTH{1'b0}};
          older_reg <= alloc_older;
          older_first_reg <= alloc_older_first;
        end else begin
          if (line_hit) begin
            last_reg <= rt_alloc_index;
          end
          if (line_hit & ~any_line_reg) begin
            first_reg <= rt_alloc_index;
          end
          if (older_first_hit) begin
            older_first_reg <= rt_alloc_index;
          end
        end
      end

      assign burst_valid[burst] = valid_reg;
      assign burst_head[burst] = head_reg;
      assign burst_started[burst] = started_reg;
      assign burst_local[burst] = local_reg;
      assign burst_older_valid[burst] = older_valid_reg;
      assign burst_older_flat[burst*R_INDEX_WIDTH+:R_INDEX_WIDTH] = older_reg;
      assign burst_any_line[burst] = any_line_reg;
      assign burst_last_flat[burst*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] = last_reg;
      assign burst_first_flat[burst*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] = first_reg;
      assign burst_older_first_valid[burst] = older_first_valid_reg;
      assign burst_older_first_flat[burst*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] = older_first_reg;
    end
  endgenerate

  // TRACKERS
  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] TRACKER_INDEX = tracker;
      reg [R_INDEX_WIDTH-1:0] owner_reg;  // burst of this line
      reg next_valid_reg;
      reg [RT_INDEX_WIDTH-1:0] next_reg;
      reg head_first_reg;
      reg wait_valid_reg;  // first line waiting for an older burst to start
      reg [R_INDEX_WIDTH-1:0] wait_burst_reg;
      reg follow_valid_reg;  // the older burst has a first line to follow
      reg [RT_INDEX_WIDTH-1:0] follow_reg;
      wire alloc_hit;
      wire link_hit;
      wire wait_event;

      // The last line of the burst may have been read and released already.
      // Lines of a burst are allocated before any line of a later burst, so
      // such a tracker comes back only as the line now linked, and its own
      // allocation then clears the link.
      assign alloc_hit = rt_alloc_valid & (rt_alloc_index == TRACKER_INDEX);
      assign link_hit = rt_alloc_valid & alloc_burst_any_line & (alloc_burst_last == TRACKER_INDEX);
      assign wait_event = event_valid & wait_valid_reg & (wait_burst_reg == picked_burst);
      assign follow_now[tracker] = follow_valid & follow_valid_reg & (follow_reg == picked_tracker_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          next_valid_reg   <= 1'b0;
          head_first_reg   <= 1'b0;
          wait_valid_reg   <= 1'b0;
          follow_valid_reg <= 1'b0;
        end else if (alloc_hit) begin
          next_valid_reg   <= 1'b0;
          head_first_reg   <= alloc_first_line & alloc_line_head;
          wait_valid_reg   <= alloc_first_line & ~alloc_line_head;
          follow_valid_reg <= alloc_first_line & ~alloc_line_head & alloc_burst_older_first_valid;
        end else begin
          if (link_hit) begin
            next_valid_reg <= 1'b1;
          end
          if (line_grant_taken[tracker]) begin
            head_first_reg <= 1'b0;
          end else if (wait_event | follow_now[tracker]) begin
            head_first_reg <= 1'b1;
          end
          if (wait_event | follow_now[tracker]) begin
            wait_valid_reg   <= 1'b0;
            follow_valid_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          owner_reg <= {R_INDEX_WIDTH{1'b0}};
          next_reg <= {RT_INDEX_WIDTH{1'b0}};
          wait_burst_reg <= {R_INDEX_WIDTH{1'b0}};
          follow_reg <= {RT_INDEX_WIDTH{1'b0}};
        end else if (alloc_hit) begin
          owner_reg <= rt_alloc_rbidx;
          wait_burst_reg <= alloc_burst_older;
          follow_reg <= alloc_burst_older_first;
        end else if (link_hit) begin
          next_reg <= rt_alloc_index;
        end
      end

      assign head_first[tracker] = head_first_reg;
      assign next_valid[tracker] = next_valid_reg;
      assign next_flat[tracker*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] = next_reg;
      assign owner_flat[tracker*R_INDEX_WIDTH+:R_INDEX_WIDTH] = owner_reg;
    end
  endgenerate

  // START PICK
  // Ready first lines and local errors, alternating when both wait
  reg [READ_TRACKERS-1:0] above_last_reg;
  reg prefer_local_reg;
  wire [STAGE_COUNT_WIDTH-1:0] stage_count;
  wire [READ_TRACKERS-1:0] line_candidate;
  wire [READ_TRACKERS-1:0] upper_request;
  reg [READ_TRACKERS-1:0] upper_below;  // requests below each tracker
  reg [READ_TRACKERS-1:0] lower_below;
  wire [READ_TRACKERS-1:0] upper_grant;
  wire [READ_TRACKERS-1:0] lower_grant;
  wire [READ_TRACKERS-1:0] line_grant;
  wire [R_BURSTS-1:0] local_grant;
  wire upper_valid;
  wire line_any;
  wire local_any;
  wire stage_ready;
  wire stage_room;
  wire pick;
  wire pick_local;
  wire [RT_INDEX_WIDTH-1:0] line_index;
  wire [R_INDEX_WIDTH-1:0] local_index;

  assign line_candidate = (head_first | follow_now) & rt_ready;
  assign upper_request = line_candidate & above_last_reg;

  iocb_priority_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_upper_picker (
      .request(upper_request),
      .grant  (upper_grant),
      .valid  (upper_valid)
  );

  iocb_priority_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_lower_picker (
      .request(line_candidate),
      .grant  (lower_grant),
      .valid  (line_any)
  );

  assign line_grant = upper_valid ? upper_grant : lower_grant;

  // The trackers above the granted one are those with a request below them,
  // so the next round's mask is a prefix OR of the requests. It runs beside
  // the pickers and keeps the grant encoder and a shift off that path.
  always @* begin
    upper_below = upper_request << 1;
    lower_below = line_candidate << 1;
    for (shift = 1; shift < READ_TRACKERS; shift = shift * 2) begin
      upper_below = upper_below | (upper_below << shift);
      lower_below = lower_below | (lower_below << shift);
    end
  end

  iocb_onehot_encoder #(
      .N(READ_TRACKERS)
  ) u_line_encoder (
      .onehot(line_grant),
      .index (line_index)
  );

  iocb_priority_picker #(
      .N(R_BURSTS),
      .GROUP(PICK_GROUP)
  ) u_local_picker (
      .request(burst_valid & burst_head & ~burst_started & burst_local),
      .grant  (local_grant),
      .valid  (local_any)
  );

  iocb_onehot_encoder #(
      .N(R_BURSTS)
  ) u_local_encoder (
      .onehot(local_grant),
      .index (local_index)
  );

  assign stage_room = stage_ready & ({{(STAGE_COUNT_WIDTH - 1) {1'b0}}, picked_valid_reg} +
      {{(STAGE_COUNT_WIDTH - 1) {1'b0}}, fetched_valid_reg} + stage_count) < STAGE_LIMIT;
  assign pick = stage_room & (line_any | local_any);
  assign pick_local = local_any & (~line_any | prefer_local_reg);
  assign line_grant_taken = line_grant & {READ_TRACKERS{pick & ~pick_local}};
  assign local_grant_taken = local_grant & {R_BURSTS{pick & pick_local}};

  always @(posedge clk) begin
    if (!rst_n) begin
      above_last_reg   <= {READ_TRACKERS{1'b1}};
      prefer_local_reg <= 1'b0;
    end else if (pick) begin
      prefer_local_reg <= ~pick_local;
      if (~pick_local) begin
        above_last_reg <= upper_valid ? upper_below : lower_below;
      end
    end
  end

  // STAGE ONE
  // Burst lookup and pick event
  reg [R_INDEX_WIDTH-1:0] picked_owner;

  always @(posedge clk) begin
    if (!rst_n) begin
      picked_valid_reg <= 1'b0;
      picked_local_reg <= 1'b0;
      picked_tracker_reg <= {RT_INDEX_WIDTH{1'b0}};
      picked_local_burst_reg <= {R_INDEX_WIDTH{1'b0}};
    end else begin
      picked_valid_reg <= pick;
      picked_local_reg <= pick_local;
      picked_tracker_reg <= line_index;
      picked_local_burst_reg <= local_index;
    end
  end

  always @* begin
    picked_owner = owner_flat[picked_tracker_reg*R_INDEX_WIDTH+:R_INDEX_WIDTH];
    picked_burst = picked_local_reg ? picked_local_burst_reg : picked_owner;
  end

  assign event_valid = picked_valid_reg;

  // BURST FIELDS RAM
  wire [PARAM_WIDTH-1:0] param_read;

  iocb_ram_1r1w #(
      .WIDTH(PARAM_WIDTH),
      .DEPTH(R_BURSTS)
  ) u_param_ram (
      .clk(clk),
      .wr_en(burst_alloc),
      .wr_addr(free_index),
      .wr_data({
        s_rburst_resp, s_rburst_burst, s_rburst_size, s_rburst_len, s_rburst_addr, s_rburst_id
      }),
      .wr_mask({PARAM_WIDTH{1'b1}}),
      .rd_en(picked_valid_reg),
      .rd_addr(picked_burst),
      .rd_data(param_read)
  );

  // STAGE TWO
  wire [ID_WIDTH-1:0] fetched_id;
  wire [IOCB_PAGE_OFFSET-1:0] fetched_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] fetched_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] fetched_size;
  wire [IOCB_AXI_BURST_WIDTH-1:0] fetched_burst_type;
  wire [IOCB_AXI_RESP_WIDTH-1:0] fetched_resp;
  wire [IOCB_PAGE_OFFSET-1:0] fetched_span;
  wire [IOCB_PAGE_OFFSET-1:0] fetched_size_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_valid_reg   <= 1'b0;
      fetched_local_reg   <= 1'b0;
      fetched_tracker_reg <= {RT_INDEX_WIDTH{1'b0}};
      fetched_burst_reg   <= {R_INDEX_WIDTH{1'b0}};
    end else begin
      fetched_valid_reg   <= picked_valid_reg;
      fetched_local_reg   <= picked_local_reg;
      fetched_tracker_reg <= picked_tracker_reg;
      fetched_burst_reg   <= picked_burst;
    end
  end

  assign {fetched_resp, fetched_burst_type, fetched_size, fetched_len, fetched_addr, fetched_id} = param_read;

  // Wrap mask from (len + 1) << size
  assign fetched_size_mask = ~({IOCB_PAGE_OFFSET{1'b1}} << fetched_size);
  assign fetched_span = ({{(IOCB_PAGE_OFFSET - IOCB_AXI_LEN_WIDTH) {1'b0}}, fetched_len} << fetched_size) |
      fetched_size_mask;

  iocb_fifo #(
      .WIDTH(START_WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_start_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fetched_valid_reg),
      .s_ready(stage_ready),
      .s_data({
        fetched_burst_reg,
        fetched_tracker_reg,
        fetched_local_reg,
        fetched_id,
        fetched_addr,
        fetched_len,
        fetched_size,
        fetched_burst_type == IOCB_BURST_WRAP,
        fetched_span,
        fetched_resp
      }),
      .m_valid(m_start_valid),
      .m_ready(m_start_ready),
      .m_data({
        m_start_burst,
        m_start_tracker,
        m_start_local,
        m_start_id,
        m_start_addr,
        m_start_len,
        m_start_size,
        m_start_wrap,
        m_start_wrap_mask,
        m_start_resp
      }),
      .count(stage_count)
  );

  // NEXT LINE
  assign line_next_valid = next_valid[line_tracker];
  assign line_next_tracker = next_flat[line_tracker*RT_INDEX_WIDTH+:RT_INDEX_WIDTH];
  assign s_rburst_ready = free_valid;
  assign s_rburst_index = free_index;

endmodule
