// Ordering table: allocation compare, stream lists and commit eligibility.
module iocb_order_table #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_wkey_load,
    s_wkey_id,
    s_wkey_tag,
    s_wkey_line,
    s_wkey_opcode,
    s_wkey_rtype,
    s_wkey_stamp,
    s_rkey_load,
    s_rkey_id,
    s_rkey_tag,
    s_rkey_ido,
    s_rkey_line,
    s_rkey_stamp,
    s_wline_valid,
    s_wline_ready,
    s_wline_id,
    s_wline_tag,
    s_wline_relaxed,
    s_wline_ido,
    s_wline_poison,
    s_wline_nosnoop,
    s_wline_opcode,
    s_wline_rtype,
    s_wline_line,
    s_wline_stamp,
    s_wline_bidx,
    s_wline_rbidx,
    s_wline_hold,
    s_wline_index,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_relaxed,
    s_rline_ido,
    s_rline_nosnoop,
    s_rline_opcode,
    s_rline_rtype,
    s_rline_line,
    s_rline_mask,
    s_rline_stamp,
    s_read_frontier,
    s_rline_rbidx,
    s_rline_hold,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_line,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_alloc_nosnoop,
    wt_alloc_poison,
    wt_alloc_bidx,
    wt_alloc_rt_index,
    wt_alloc_id,
    wt_alloc_tag,
    bar_alloc_valid,
    bar_alloc_bidx,
    bar_bdone_valid,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_mask,
    rt_alloc_rbidx,
    rt_alloc_wt_index,
    rt_alloc_id,
    rt_alloc_tag,
    rt_alloc_may_issue,
    rt_alloc_order_point,
    rt_link_valid,
    rt_link_line,
    rt_link_may_issue,
    wt_line_flat,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    wt_barrier_blocked,
    wt_may_request,
    wt_reads_in,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    rt_may_issue,
    rt_order_point,
    wt_id_flat,
    wt_tag_flat,
    rt_id_flat,
    rt_tag_flat
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);

  input wire clk;
  input wire rst_n;
  input wire s_wkey_load;  // the write line register takes a new line
  input wire [ID_WIDTH-1:0] s_wkey_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_wkey_tag;
  input wire [LINE_ADDR_WIDTH-1:0] s_wkey_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_wkey_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_wkey_rtype;
  input wire [IOCB_STAMP_WIDTH-1:0] s_wkey_stamp;  // next stamp, every cycle
  input wire s_rkey_load;
  input wire [ID_WIDTH-1:0] s_rkey_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_rkey_tag;
  input wire s_rkey_ido;
  input wire [LINE_ADDR_WIDTH-1:0] s_rkey_line;
  input wire [IOCB_STAMP_WIDTH-1:0] s_rkey_stamp;
  input wire s_wline_valid;
  output wire s_wline_ready;
  input wire [ID_WIDTH-1:0] s_wline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input wire s_wline_relaxed;
  input wire s_wline_ido;
  input wire s_wline_poison;
  input wire s_wline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_wline_line;
  input wire [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input wire [B_INDEX_WIDTH-1:0] s_wline_bidx;
  input wire [R_INDEX_WIDTH-1:0] s_wline_rbidx;  // atomics only
  input wire s_wline_hold;  // an atomic may not be taken
  output wire [WT_INDEX_WIDTH-1:0] s_wline_index;
  input wire s_rline_valid;
  output wire s_rline_ready;
  input wire [ID_WIDTH-1:0] s_rline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input wire s_rline_relaxed;
  input wire s_rline_ido;
  input wire s_rline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input wire [IOCB_LINE_BYTES-1:0] s_rline_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;  // compared through its key copy
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [IOCB_STAMP_WIDTH-1:0] s_read_frontier;  // no read still to come is older
  input wire [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  input wire s_rline_hold;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  output wire wt_alloc_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  output wire wt_alloc_nosnoop;
  output wire wt_alloc_poison;
  output wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  output wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  output wire [ID_WIDTH-1:0] wt_alloc_id;
  output wire [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  output wire bar_alloc_valid;
  output wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  input wire bar_bdone_valid;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  output wire rt_alloc_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  output wire rt_alloc_nosnoop;
  output wire rt_alloc_relaxed;
  output wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  output wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  output wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  output wire [ID_WIDTH-1:0] rt_alloc_id;
  output wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;
  output wire rt_alloc_may_issue;
  output wire rt_alloc_order_point;
  output wire rt_link_valid;
  output wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  output wire rt_link_may_issue;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  output wire [WRITE_TRACKERS-1:0] wt_may_request;
  output wire [WRITE_TRACKERS-1:0] wt_reads_in;
  output wire [WRITE_TRACKERS-1:0] wt_may_commit;
  output wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  output wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  output wire [READ_TRACKERS-1:0] rt_may_issue;
  output wire [READ_TRACKERS-1:0] rt_order_point;
  output wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  output wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  output wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  output wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;

  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;
  localparam LIST_LINE = 2;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;
  localparam LIST_STAMP_WIDTH = LISTS * IOCB_STAMP_WIDTH;
  localparam BARRIER_COUNT_WIDTH = $clog2(IOCB_BARRIERS + 1);
  localparam [BARRIER_COUNT_WIDTH-1:0] BARRIERS_FULL = IOCB_BARRIERS[BARRIER_COUNT_WIDTH-1:0];
  localparam GROUP_ROWS = 16;
  localparam WRITE_GROUPS = (WRITE_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;

  function automatic stamp_older;
    input [IOCB_STAMP_WIDTH-1:0] first;
    input [IOCB_STAMP_WIDTH-1:0] second;
    reg [IOCB_STAMP_WIDTH-1:0] distance;
    begin
      distance = second - first;
      stamp_older = (distance != {IOCB_STAMP_WIDTH{1'b0}}) && !distance[IOCB_STAMP_WIDTH-1];
    end
  endfunction

  function automatic [WRITE_TRACKERS-1:0] write_decode;
    input [WT_INDEX_WIDTH-1:0] index;
    begin
      write_decode = {{(WRITE_TRACKERS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // KEY COPIES
  // Each copy follows the splitter's line register, so it holds the offered
  // line whether it is taken or not. A copy serves one group of rows.
  wire [WRITE_GROUPS*ID_WIDTH-1:0] wkey_id_reg;
  wire [WRITE_GROUPS*IOCB_TAG_WIDTH-1:0] wkey_tag_reg;
  wire [WRITE_GROUPS*LINE_ADDR_WIDTH-1:0] wkey_line_reg;
  wire [WRITE_GROUPS*ID_WIDTH-1:0] rkey_id_reg;
  wire [WRITE_GROUPS*IOCB_TAG_WIDTH-1:0] rkey_tag_reg;
  wire [WRITE_GROUPS-1:0] rkey_ido_reg;
  wire [WRITE_GROUPS*LINE_ADDR_WIDTH-1:0] rkey_line_reg;
  wire [WRITE_GROUPS*IOCB_STAMP_WIDTH-1:0] rkey_stamp_reg;
  wire [WRITE_GROUPS*IOCB_STAMP_WIDTH-1:0] frontier_reg;
  wire [WRITE_GROUPS-1:0] unlink_group_valid_reg;
  wire [WRITE_GROUPS-1:0] read_link_ido_reg;
  wire read_link_load;
  wire [WRITE_GROUPS*WT_INDEX_WIDTH-1:0] unlink_group_index_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] wkey_opcode_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] wkey_rtype_reg;
  reg [IOCB_STAMP_WIDTH-1:0] wkey_stamp_reg;

  genvar group;

  generate
    for (group = 0; group < WRITE_GROUPS; group = group + 1) begin : g_key
      iocb_copy_reg #(
          .WIDTH(ID_WIDTH + IOCB_TAG_WIDTH + LINE_ADDR_WIDTH)
      ) u_write_key (
          .clk(clk),
          .rst_n(rst_n),
          .load(s_wkey_load),
          .d({s_wkey_id, s_wkey_tag, s_wkey_line}),
          .q({
            wkey_id_reg[group*ID_WIDTH+:ID_WIDTH],
            wkey_tag_reg[group*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH],
            wkey_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]
          })
      );

      iocb_copy_reg #(
          .WIDTH(ID_WIDTH + IOCB_TAG_WIDTH + 1 + LINE_ADDR_WIDTH + IOCB_STAMP_WIDTH)
      ) u_read_key (
          .clk(clk),
          .rst_n(rst_n),
          .load(s_rkey_load),
          .d({s_rkey_id, s_rkey_tag, s_rkey_ido, s_rkey_line, s_rkey_stamp}),
          .q({
            rkey_id_reg[group*ID_WIDTH+:ID_WIDTH],
            rkey_tag_reg[group*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH],
            rkey_ido_reg[group],
            rkey_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH],
            rkey_stamp_reg[group*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]
          })
      );

      iocb_copy_reg #(
          .WIDTH(IOCB_STAMP_WIDTH)
      ) u_frontier (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(s_read_frontier),
          .q(frontier_reg[group*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH])
      );

      iocb_copy_reg #(
          .WIDTH(WT_INDEX_WIDTH)
      ) u_unlink_index (
          .clk(clk),
          .rst_n(rst_n),
          .load(wt_retire_valid),
          .d(wt_retire_index),
          .q(unlink_group_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH])
      );

      iocb_copy_reg #(
          .WIDTH(1)
      ) u_read_link_ido (
          .clk(clk),
          .rst_n(rst_n),
          .load(read_link_load),
          .d(s_rline_ido),
          .q(read_link_ido_reg[group])
      );

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_unlink_valid (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(wt_retire_valid),
          .q(unlink_group_valid_reg[group])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (s_wkey_load) begin
      wkey_opcode_reg <= s_wkey_opcode;
      wkey_rtype_reg  <= s_wkey_rtype;
    end
    wkey_stamp_reg <= s_wkey_stamp;
  end

  // RETIRE REGISTER
  // The decoded retire selects the retiring row for the unlink reduce, which
  // keeps the write tracker's commit choice out of the reduce.
  reg unlink_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] unlink_index_reg;
  reg [WRITE_TRACKERS-1:0] unlink_onehot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unlink_valid_reg  <= 1'b0;
      unlink_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      unlink_valid_reg  <= wt_retire_valid;
      unlink_onehot_reg <= write_decode(wt_retire_index) & {WRITE_TRACKERS{wt_retire_valid}};
    end
  end

  always @(posedge clk) begin
    unlink_index_reg <= wt_retire_index;
  end

  // LEAVE REGISTERS
  // The retiring row's fields are registered and applied one cycle later.
  // They are loaded with the row's next state: a neighbour leaving in this
  // cycle is replaced by its own neighbour, and a write linked behind the
  // row in this cycle becomes its successor.
  localparam LEAVE_COPIES = WRITE_GROUPS + 1;  // one per group, one for the link
  localparam LINK_COPY = WRITE_GROUPS;
  localparam LEAVE_WIDTH = WT_INDEX_WIDTH + 5 * LISTS + 2 * LIST_INDEX_WIDTH + LIST_STAMP_WIDTH;

  reg [WRITE_TRACKERS-1:0] leave_onehot_reg;
  wire [LEAVE_COPIES-1:0] leave_valid_reg;
  wire [LEAVE_COPIES*WT_INDEX_WIDTH-1:0] leave_index_reg;
  wire [LEAVE_COPIES*LISTS-1:0] leave_pred_valid_reg;
  wire [LEAVE_COPIES*LIST_INDEX_WIDTH-1:0] leave_pred_index_reg;
  wire [LEAVE_COPIES*LIST_STAMP_WIDTH-1:0] leave_pred_stamp_reg;
  wire [LEAVE_COPIES*LISTS-1:0] leave_pred_aged_reg;
  wire [LEAVE_COPIES*LISTS-1:0] leave_succ_valid_reg;
  wire [LEAVE_COPIES*LIST_INDEX_WIDTH-1:0] leave_succ_index_reg;
  wire [LEAVE_COPIES*LISTS-1:0] leave_succ_chainable_reg;
  wire [LEAVE_COPIES*LISTS-1:0] leave_tail_reg;
  reg [LEAVE_COPIES*LISTS-1:0] leave_pred_aged;  // aged again with this cycle's frontier

  wire link_leave_valid;
  wire [WT_INDEX_WIDTH-1:0] link_leave_index;
  wire [LISTS-1:0] link_leave_pred_valid;
  wire [LIST_INDEX_WIDTH-1:0] link_leave_pred_index;
  wire [LIST_STAMP_WIDTH-1:0] link_leave_pred_stamp;
  wire [LISTS-1:0] link_leave_pred_aged;
  wire [LISTS-1:0] link_leave_succ_valid;
  wire [LIST_INDEX_WIDTH-1:0] link_leave_succ_index;
  wire [LISTS-1:0] link_leave_succ_chainable;
  wire [LISTS-1:0] link_leave_tail;

  assign link_leave_valid = leave_valid_reg[LINK_COPY];
  assign link_leave_index = leave_index_reg[LINK_COPY*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign link_leave_pred_valid = leave_pred_valid_reg[LINK_COPY*LISTS+:LISTS];
  assign link_leave_pred_index = leave_pred_index_reg[LINK_COPY*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH];
  assign link_leave_pred_stamp = leave_pred_stamp_reg[LINK_COPY*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH];
  assign link_leave_pred_aged = leave_pred_aged[LINK_COPY*LISTS+:LISTS];
  assign link_leave_succ_valid = leave_succ_valid_reg[LINK_COPY*LISTS+:LISTS];
  assign link_leave_succ_index = leave_succ_index_reg[LINK_COPY*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH];
  assign link_leave_succ_chainable = leave_succ_chainable_reg[LINK_COPY*LISTS+:LISTS];
  assign link_leave_tail = leave_tail_reg[LINK_COPY*LISTS+:LISTS];

  // WRITE LINK STAGE
  reg link_write_valid_reg;
  reg link_write_barrier_reg;
  reg link_write_atomic_reg;
  reg [WT_INDEX_WIDTH-1:0] link_write_index_reg;
  reg [ID_WIDTH-1:0] link_write_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] link_write_tag_reg;
  reg link_write_ido_reg;
  reg link_write_relaxed_reg;
  reg [LINE_ADDR_WIDTH-1:0] link_write_line_reg;
  reg [IOCB_STAMP_WIDTH-1:0] link_write_stamp_reg;
  reg [B_INDEX_WIDTH-1:0] link_write_bidx_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] link_write_opcode_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] link_write_rtype_reg;
  reg link_write_nosnoop_reg;
  reg [R_INDEX_WIDTH-1:0] link_write_rbidx_reg;
  reg write_pending_reg;  // last allocation not yet on wt_busy
  reg [WT_INDEX_WIDTH-1:0] write_last_index_reg;
  reg [BARRIER_COUNT_WIDTH-1:0] barrier_count_reg;  // allocated, no bdone yet

  // WRITE LINKED IN THE LAST CYCLE
  wire [WT_INDEX_WIDTH-1:0] previous_write_index_reg;

  // TRANSFER
  // Every ready comes from registers of the previous cycle. The class of the
  // offered write is taken from its key copy.
  wire read_link_valid;
  wire read_link_device;
  wire write_is_barrier;
  wire write_is_device;
  wire write_is_atomic;
  wire barrier_in_link;
  wire barrier_waiting;
  wire atomic_in_link;
  wire device_hold;
  wire atomic_ready;
  wire read_take;
  wire write_take;
  wire write_alloc;

  assign write_is_barrier = wkey_opcode_reg == IOCB_AXOP_BARRIER;
  assign write_is_device = wkey_rtype_reg == IOCB_RTYPE_DEVICE;
  assign write_is_atomic = iocb_is_atomic(wkey_opcode_reg);
  assign barrier_in_link = link_write_valid_reg && link_write_barrier_reg;
  assign barrier_waiting = barrier_in_link &&
      (write_pending_reg || barrier_count_reg == BARRIERS_FULL);
  assign atomic_in_link = link_write_valid_reg && link_write_atomic_reg;

  // A device write waits while a device read is in the link stage, because
  // the maintenance unit orders device accesses by their allocation pulses.
  // An older device read is never offered together with a device write, as
  // the front end hands over a device burst only after the older bursts of
  // the other channel.
  assign device_hold = write_is_device && read_link_valid && read_link_device;

  // A write is also held in the cycle its barrier leaves, because the
  // maintenance unit does not block a write allocated with the barrier. An
  // atomic takes the read free-list head in the link stage, so nothing may
  // pop it in the transfer cycle. The front end refuses atomics in device
  // regions.
  assign atomic_ready = wt_free_valid && !barrier_in_link && !atomic_in_link && rt_free_valid &&
      !read_link_valid && !s_wline_hold;
  assign s_wline_ready = write_is_barrier ? !barrier_waiting :
      write_is_atomic ? atomic_ready : (wt_free_valid && !barrier_in_link && !device_hold);
  assign s_rline_ready = rt_free_valid && !s_rline_hold && !(read_link_valid && atomic_in_link);
  assign write_take = s_wline_valid && s_wline_ready;
  assign write_alloc = write_take && !write_is_barrier;
  assign read_take = s_rline_valid && s_rline_ready;
  assign s_wline_index = wt_free_index;

  // WRITE ALLOCATION
  assign wt_alloc_valid = write_alloc;
  assign wt_alloc_index = wt_free_index;
  assign wt_alloc_line = s_wline_line;
  assign wt_alloc_opcode = s_wline_opcode;
  assign wt_alloc_rtype = s_wline_rtype;
  assign wt_alloc_nosnoop = s_wline_nosnoop;
  assign wt_alloc_poison = s_wline_poison;
  assign wt_alloc_bidx = s_wline_bidx;
  assign wt_alloc_rt_index = rt_free_index;
  assign wt_alloc_id = s_wline_id;
  assign wt_alloc_tag = s_wline_tag;

  // BYPASS COMPARES
  // The write in the link stage is not a row yet, and the read may be taken
  // with an older write. Both compares use the key copies and are
  // registered like the row hits.
  reg [LISTS-1:0] write_bypass_next;
  reg read_bypass_wait_reg;
  reg read_bypass_line_reg;
  reg read_pair_wait_reg;
  reg read_pair_line_reg;

  wire link_write_live;
  wire [ID_WIDTH-1:0] write_key_id;
  wire [IOCB_TAG_WIDTH-1:0] write_key_tag;
  wire [LINE_ADDR_WIDTH-1:0] write_key_line;
  wire [ID_WIDTH-1:0] read_key_id;
  wire [IOCB_TAG_WIDTH-1:0] read_key_tag;
  wire read_key_ido;
  wire [LINE_ADDR_WIDTH-1:0] read_key_line;
  wire [IOCB_STAMP_WIDTH-1:0] read_key_stamp;
  wire link_id_match;
  wire link_same_wait;
  wire pair_same_wait;

  assign link_write_live = link_write_valid_reg && !link_write_barrier_reg;
  assign write_key_id = wkey_id_reg[ID_WIDTH-1:0];
  assign write_key_tag = wkey_tag_reg[IOCB_TAG_WIDTH-1:0];
  assign write_key_line = wkey_line_reg[LINE_ADDR_WIDTH-1:0];
  assign read_key_id = rkey_id_reg[ID_WIDTH-1:0];
  assign read_key_tag = rkey_tag_reg[IOCB_TAG_WIDTH-1:0];
  assign read_key_ido = rkey_ido_reg[0];
  assign read_key_line = rkey_line_reg[LINE_ADDR_WIDTH-1:0];
  assign read_key_stamp = rkey_stamp_reg[IOCB_STAMP_WIDTH-1:0];
  assign link_id_match = write_key_id == link_write_id_reg;
  assign link_same_wait = link_write_id_reg == read_key_id &&
      (!read_key_ido || link_write_tag_reg == read_key_tag);
  assign pair_same_wait = write_key_id == read_key_id &&
      (!read_key_ido || write_key_tag == read_key_tag);

  // The pair bits carry the take of the write themselves, so that the read
  // side does not load link_write_live, which reaches every row.
  wire pair_write_alloc;

  assign pair_write_alloc = write_alloc && !barrier_waiting;

  always @* begin
    write_bypass_next[LIST_ID] = link_write_live && link_id_match;
    write_bypass_next[LIST_TAG] = link_write_live && link_id_match &&
        write_key_tag == link_write_tag_reg;
    write_bypass_next[LIST_LINE] = link_write_live && write_key_line == link_write_line_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_bypass_wait_reg <= 1'b0;
      read_bypass_line_reg <= 1'b0;
      read_pair_wait_reg <= 1'b0;
      read_pair_line_reg <= 1'b0;
    end else begin
      read_bypass_wait_reg <= link_write_live && link_same_wait &&
          stamp_older(link_write_stamp_reg, read_key_stamp);
      read_bypass_line_reg <= link_write_live && link_write_line_reg == read_key_line &&
          stamp_older(link_write_stamp_reg, read_key_stamp);
      read_pair_wait_reg <= pair_write_alloc && pair_same_wait &&
          stamp_older(wkey_stamp_reg, read_key_stamp);
      read_pair_line_reg <= pair_write_alloc && write_key_line == read_key_line &&
          stamp_older(wkey_stamp_reg, read_key_stamp);
    end
  end

  // ROW REDUCTIONS
  // entry_live is read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_TRACKERS-1:0] entry_live;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_pred_index;
  wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_pred_stamp;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_aged;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_succ_index;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_chainable;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_tail;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_valid;
  wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_write_found_index;
  wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_write_found_stamp;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_aged;
  wire [WRITE_TRACKERS-1:0] entry_read_found_wait_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_wait_index;
  wire [WRITE_TRACKERS-1:0] entry_read_found_line_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_line_index;
  wire [WRITE_TRACKERS-1:0] entry_read_wait_answer;
  wire [WRITE_TRACKERS-1:0] entry_read_wait_answer_leaving;
  wire [WRITE_TRACKERS-1:0] entry_read_line_answer;
  wire [WRITE_TRACKERS-1:0] entry_read_line_answer_leaving;
  wire [WRITE_TRACKERS*LISTS-1:0] entry_head_retiring;
  wire [WRITE_GROUPS*LISTS-1:0] retired_head;

  wire [LISTS-1:0] unlink_pred_valid;
  wire [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  wire [LIST_STAMP_WIDTH-1:0] unlink_pred_stamp;
  wire [LISTS-1:0] unlink_pred_aged;
  wire [LISTS-1:0] unlink_succ_valid;
  wire [LIST_INDEX_WIDTH-1:0] unlink_succ_index;
  wire [LISTS-1:0] unlink_succ_chainable;
  wire [LISTS-1:0] unlink_tail;
  wire [LISTS-1:0] write_found_valid;
  wire [LIST_INDEX_WIDTH-1:0] write_found_index;
  wire [LIST_STAMP_WIDTH-1:0] write_found_stamp;
  wire [LISTS-1:0] write_found_aged;
  wire any_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] any_wait_index;
  wire any_line_valid;
  wire [WT_INDEX_WIDTH-1:0] any_line_index;
  wire wait_answer;
  wire wait_answer_leaving;
  wire line_answer;
  wire line_answer_leaving;

  iocb_order_table_rows #(
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_rows (
      .unlink_onehot(unlink_onehot_reg),
      .entry_pred_valid(entry_pred_valid),
      .entry_pred_index(entry_pred_index),
      .entry_pred_stamp(entry_pred_stamp),
      .entry_pred_aged(entry_pred_aged),
      .entry_succ_valid(entry_succ_valid),
      .entry_succ_index(entry_succ_index),
      .entry_succ_chainable(entry_succ_chainable),
      .entry_tail(entry_tail),
      .entry_write_found_valid(entry_write_found_valid),
      .entry_write_found_index(entry_write_found_index),
      .entry_write_found_stamp(entry_write_found_stamp),
      .entry_write_found_aged(entry_write_found_aged),
      .entry_read_found_wait_valid(entry_read_found_wait_valid),
      .entry_read_found_wait_index(entry_read_found_wait_index),
      .entry_read_found_line_valid(entry_read_found_line_valid),
      .entry_read_found_line_index(entry_read_found_line_index),
      .entry_read_wait_answer(entry_read_wait_answer),
      .entry_read_wait_answer_leaving(entry_read_wait_answer_leaving),
      .entry_read_line_answer(entry_read_line_answer),
      .entry_read_line_answer_leaving(entry_read_line_answer_leaving),
      .unlink_pred_valid(unlink_pred_valid),
      .unlink_pred_index(unlink_pred_index),
      .unlink_pred_stamp(unlink_pred_stamp),
      .unlink_pred_aged(unlink_pred_aged),
      .unlink_succ_valid(unlink_succ_valid),
      .unlink_succ_index(unlink_succ_index),
      .unlink_succ_chainable(unlink_succ_chainable),
      .unlink_tail(unlink_tail),
      .write_found_valid(write_found_valid),
      .write_found_index(write_found_index),
      .write_found_stamp(write_found_stamp),
      .write_found_aged(write_found_aged),
      .read_found_wait_valid(any_wait_valid),
      .read_found_wait_index(any_wait_index),
      .read_found_line_valid(any_line_valid),
      .read_found_line_index(any_line_index),
      .read_wait_answer(wait_answer),
      .read_wait_answer_leaving(wait_answer_leaving),
      .read_line_answer(line_answer),
      .read_line_answer_leaving(line_answer_leaving)
  );

  // WRITE LINK
  // The write linked at the end of the transfer cycle wins over the table.
  // The predecessor found may be the write leaving in this cycle, in which
  // case the new write goes behind that write's own predecessor. Each group
  // of rows gets the answer from its own copies of the bypass and leave
  // registers, because the answer is written into the new row in this cycle.
  // The last copy serves the leave register load and the read side.
  wire [LEAVE_COPIES*LISTS-1:0] bypass_copy;
  wire [LEAVE_COPIES*WT_INDEX_WIDTH-1:0] previous_index_copy;
  wire [LEAVE_COPIES*IOCB_STAMP_WIDTH-1:0] previous_stamp_copy;
  wire [LEAVE_COPIES-1:0] previous_aged_copy;
  reg [LEAVE_COPIES*LISTS-1:0] copy_pred_valid;
  reg [LEAVE_COPIES*LIST_INDEX_WIDTH-1:0] copy_pred_index;
  // The last copy's stamps and age bits have no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEAVE_COPIES*LIST_STAMP_WIDTH-1:0] copy_pred_stamp;
  reg [LEAVE_COPIES*LISTS-1:0] copy_pred_aged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire previous_aged_next;

  assign previous_aged_next = stamp_older(link_write_stamp_reg, frontier_reg[IOCB_STAMP_WIDTH-1:0]);

  generate
    for (group = 0; group < LEAVE_COPIES; group = group + 1) begin : g_link
      localparam PRED = group * LISTS;
      integer list;

      iocb_copy_reg #(
          .WIDTH(LISTS),
          .RESET(1)
      ) u_bypass (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(write_bypass_next),
          .q(bypass_copy[PRED+:LISTS])
      );

      iocb_copy_reg #(
          .WIDTH(WT_INDEX_WIDTH + IOCB_STAMP_WIDTH + 1)
      ) u_previous (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({link_write_index_reg, link_write_stamp_reg, previous_aged_next}),
          .q({
            previous_index_copy[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH],
            previous_stamp_copy[group*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH],
            previous_aged_copy[group]
          })
      );

      always @* begin
        copy_pred_valid[PRED+:LISTS] = write_found_valid | bypass_copy[PRED+:LISTS];
        copy_pred_index[PRED*WT_INDEX_WIDTH+:LIST_INDEX_WIDTH] = write_found_index;
        copy_pred_stamp[PRED*IOCB_STAMP_WIDTH+:LIST_STAMP_WIDTH] = write_found_stamp;
        copy_pred_aged[PRED+:LISTS] = write_found_aged;

        for (list = 0; list < LISTS; list = list + 1) begin
          if (bypass_copy[PRED+list]) begin
            copy_pred_index[(PRED+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
                previous_index_copy[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
            copy_pred_stamp[(PRED+list)*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
                previous_stamp_copy[group*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
            copy_pred_aged[PRED+list] = previous_aged_copy[group];
          end else if (write_found_valid[list] && leave_valid_reg[group] &&
              write_found_index[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] ==
              leave_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]) begin
            copy_pred_valid[PRED+list] = leave_pred_valid_reg[PRED+list];
            copy_pred_index[(PRED+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
                leave_pred_index_reg[(PRED+list)*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
            copy_pred_stamp[(PRED+list)*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
                leave_pred_stamp_reg[(PRED+list)*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
            copy_pred_aged[PRED+list] = leave_pred_aged[PRED+list];
          end
        end
      end
    end
  endgenerate

  wire [LISTS-1:0] link_pred_valid;
  wire [LIST_INDEX_WIDTH-1:0] link_pred_index;
  reg [LISTS-1:0] link_chainable;

  assign previous_write_index_reg = previous_index_copy[LINK_COPY*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign link_pred_valid = copy_pred_valid[LINK_COPY*LISTS+:LISTS];
  assign link_pred_index = copy_pred_index[LINK_COPY*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH];

  always @* begin
    link_chainable[LIST_ID]   = !link_write_ido_reg && !link_write_relaxed_reg;
    link_chainable[LIST_TAG]  = link_write_ido_reg && !link_write_relaxed_reg;
    link_chainable[LIST_LINE] = 1'b0;
  end

  // LEAVE REGISTER LOAD
  reg [LISTS-1:0] leave_pred_valid_next;
  reg [LIST_INDEX_WIDTH-1:0] leave_pred_index_next;
  reg [LIST_STAMP_WIDTH-1:0] leave_pred_stamp_next;
  reg [LISTS-1:0] leave_pred_aged_next;
  reg [LISTS-1:0] leave_succ_valid_next;
  reg [LIST_INDEX_WIDTH-1:0] leave_succ_index_next;
  reg [LISTS-1:0] leave_succ_chainable_next;
  reg [LISTS-1:0] leave_tail_next;
  integer leave_list;

  always @* begin
    leave_pred_valid_next = unlink_pred_valid;
    leave_pred_index_next = unlink_pred_index;
    leave_pred_stamp_next = unlink_pred_stamp;
    leave_pred_aged_next = unlink_pred_aged;
    leave_succ_valid_next = unlink_succ_valid;
    leave_succ_index_next = unlink_succ_index;
    leave_succ_chainable_next = unlink_succ_chainable;
    leave_tail_next = unlink_tail;

    for (leave_list = 0; leave_list < LISTS; leave_list = leave_list + 1) begin
      if (link_leave_valid && unlink_pred_valid[leave_list] &&
          unlink_pred_index[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == link_leave_index) begin
        leave_pred_valid_next[leave_list] = link_leave_pred_valid[leave_list];
        leave_pred_index_next[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
            link_leave_pred_index[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        leave_pred_stamp_next[leave_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
            link_leave_pred_stamp[leave_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
        leave_pred_aged_next[leave_list] = link_leave_pred_aged[leave_list];
      end

      if (link_write_live && link_pred_valid[leave_list] &&
          link_pred_index[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == unlink_index_reg) begin
        leave_succ_valid_next[leave_list] = 1'b1;
        leave_succ_index_next[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] = link_write_index_reg;
        leave_succ_chainable_next[leave_list] = link_chainable[leave_list];
        leave_tail_next[leave_list] = 1'b0;
      end else if (link_leave_valid && unlink_succ_valid[leave_list] &&
          unlink_succ_index[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == link_leave_index) begin
        leave_succ_valid_next[leave_list] = link_leave_succ_valid[leave_list];
        leave_succ_index_next[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
            link_leave_succ_index[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        leave_succ_chainable_next[leave_list] = link_leave_succ_chainable[leave_list];
        leave_tail_next[leave_list] = unlink_tail[leave_list] || link_leave_tail[leave_list];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      leave_onehot_reg <= unlink_onehot_reg;
    end
  end

  generate
    for (group = 0; group < LEAVE_COPIES; group = group + 1) begin : g_leave
      localparam FRONTIER_GROUP = group == LINK_COPY ? 0 : group;
      integer aged_list;

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_leave_valid (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(unlink_valid_reg),
          .q(leave_valid_reg[group])
      );

      iocb_copy_reg #(
          .WIDTH(LEAVE_WIDTH)
      ) u_leave (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d({
            unlink_index_reg,
            leave_pred_valid_next,
            leave_pred_index_next,
            leave_pred_stamp_next,
            leave_pred_aged_next,
            leave_succ_valid_next,
            leave_succ_index_next,
            leave_succ_chainable_next,
            leave_tail_next
          }),
          .q({
            leave_index_reg[group*WT_INDEX_WIDTH+:WT_INDEX_WIDTH],
            leave_pred_valid_reg[group*LISTS+:LISTS],
            leave_pred_index_reg[group*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH],
            leave_pred_stamp_reg[group*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH],
            leave_pred_aged_reg[group*LISTS+:LISTS],
            leave_succ_valid_reg[group*LISTS+:LISTS],
            leave_succ_index_reg[group*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH],
            leave_succ_chainable_reg[group*LISTS+:LISTS],
            leave_tail_reg[group*LISTS+:LISTS]
          })
      );

      always @* begin
        for (aged_list = 0; aged_list < LISTS; aged_list = aged_list + 1) begin
          leave_pred_aged[group*LISTS+aged_list] = leave_pred_aged_reg[group*LISTS+aged_list] ||
              stamp_older(leave_pred_stamp_reg[(group*LISTS+aged_list)*IOCB_STAMP_WIDTH+:
                                               IOCB_STAMP_WIDTH],
                          frontier_reg[FRONTIER_GROUP*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]);
        end
      end
    end
  endgenerate

  // BARRIER
  assign bar_alloc_valid = barrier_in_link && !barrier_waiting;
  assign bar_alloc_bidx = link_write_bidx_reg;

  // STAGE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      link_write_valid_reg <= 1'b0;
      link_write_barrier_reg <= 1'b0;
      link_write_atomic_reg <= 1'b0;
      write_pending_reg <= 1'b0;
      write_last_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      barrier_count_reg <= {BARRIER_COUNT_WIDTH{1'b0}};
    end else begin
      if (!barrier_waiting) begin
        link_write_valid_reg   <= write_take;
        link_write_barrier_reg <= write_is_barrier;
        link_write_atomic_reg  <= write_is_atomic;
      end
      if (write_alloc) begin
        write_pending_reg <= 1'b1;
        write_last_index_reg <= wt_free_index;
      end else if (wt_busy[write_last_index_reg]) begin
        write_pending_reg <= 1'b0;
      end
      if (bar_alloc_valid && !bar_bdone_valid) begin
        barrier_count_reg <= barrier_count_reg + 1'b1;
      end else if (!bar_alloc_valid && bar_bdone_valid) begin
        barrier_count_reg <= barrier_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!barrier_waiting) begin
      link_write_index_reg <= wt_free_index;
      link_write_id_reg <= s_wline_id;
      link_write_tag_reg <= s_wline_tag;
      link_write_ido_reg <= s_wline_ido;
      link_write_relaxed_reg <= s_wline_relaxed;
      link_write_line_reg <= s_wline_line;
      link_write_stamp_reg <= s_wline_stamp;
      link_write_bidx_reg <= s_wline_bidx;
      link_write_opcode_reg <= s_wline_opcode;
      link_write_rtype_reg <= s_wline_rtype;
      link_write_nosnoop_reg <= s_wline_nosnoop;
      link_write_rbidx_reg <= s_wline_rbidx;
    end
  end

  // ROW SELECTS
  wire [WRITE_TRACKERS-1:0] link_select;
  reg [WRITE_TRACKERS*LISTS-1:0] link_behind;
  integer behind_list;
  integer behind_row;

  assign link_select = write_decode(link_write_index_reg);

  always @* begin
    for (behind_row = 0; behind_row < WRITE_TRACKERS; behind_row = behind_row + 1) begin
      for (behind_list = 0; behind_list < LISTS; behind_list = behind_list + 1) begin
        link_behind[behind_row*LISTS+behind_list] = link_write_live &&
            copy_pred_valid[(behind_row/GROUP_ROWS)*LISTS+behind_list] &&
            copy_pred_index[((behind_row/GROUP_ROWS)*LISTS+behind_list)*WT_INDEX_WIDTH+:
                            WT_INDEX_WIDTH] == behind_row[WT_INDEX_WIDTH-1:0];
      end
    end
  end

  // RETIRED HEADS
  generate
    for (group = 0; group < WRITE_GROUPS; group = group + 1) begin : g_heads
      iocb_order_table_heads #(
          .WRITE_TRACKERS(WRITE_TRACKERS)
      ) u_heads (
          .entry_head_retiring(entry_head_retiring),
          .retired_head(retired_head[group*LISTS+:LISTS])
      );
    end
  endgenerate

  // WRITE ENTRIES
  genvar entry;

  generate
    for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin : g_write_entry
      localparam GROUP = entry / GROUP_ROWS;
      localparam [WT_INDEX_WIDTH-1:0] ROW_INDEX = entry;

      iocb_order_table_write_entry #(
          .ADDR_WIDTH(ADDR_WIDTH),
          .ID_WIDTH(ID_WIDTH),
          .WRITE_TRACKERS(WRITE_TRACKERS)
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .own_index(ROW_INDEX),
          .entry_line(wt_line_flat[entry*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .barrier_blocked(wt_barrier_blocked[entry]),
          .write_key_id(wkey_id_reg[GROUP*ID_WIDTH+:ID_WIDTH]),
          .write_key_tag(wkey_tag_reg[GROUP*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .write_key_line(wkey_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .read_key_id(rkey_id_reg[GROUP*ID_WIDTH+:ID_WIDTH]),
          .read_key_tag(rkey_tag_reg[GROUP*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .read_key_ido(rkey_ido_reg[GROUP]),
          .read_key_line(rkey_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]),
          .read_key_stamp(rkey_stamp_reg[GROUP*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]),
          .read_found_ido(read_link_ido_reg[GROUP]),
          .read_frontier(frontier_reg[GROUP*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]),
          .link_valid(link_write_live),
          .link_select(link_select[entry]),
          .link_index(link_write_index_reg),
          .link_id(link_write_id_reg),
          .link_tag(link_write_tag_reg),
          .link_ido(link_write_ido_reg),
          .link_relaxed(link_write_relaxed_reg),
          .link_stamp(link_write_stamp_reg),
          .link_pred_valid(copy_pred_valid[GROUP*LISTS+:LISTS]),
          .link_pred_index(copy_pred_index[GROUP*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .link_pred_stamp(copy_pred_stamp[GROUP*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .link_pred_aged(copy_pred_aged[GROUP*LISTS+:LISTS]),
          .link_chainable(link_chainable),
          .link_behind(link_behind[entry*LISTS+:LISTS]),
          .unlink_valid(leave_valid_reg[GROUP]),
          .unlink_self(leave_onehot_reg[entry]),
          .unlink_index(leave_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .unlink_pred_valid(leave_pred_valid_reg[GROUP*LISTS+:LISTS]),
          .unlink_pred_index(leave_pred_index_reg[GROUP*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .unlink_pred_stamp(leave_pred_stamp_reg[GROUP*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .unlink_pred_aged(leave_pred_aged[GROUP*LISTS+:LISTS]),
          .unlink_succ_valid(leave_succ_valid_reg[GROUP*LISTS+:LISTS]),
          .unlink_succ_index(leave_succ_index_reg[GROUP*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .unlink_succ_chainable(leave_succ_chainable_reg[GROUP*LISTS+:LISTS]),
          .unlink_tail(leave_tail_reg[GROUP*LISTS+:LISTS]),
          .retired_self(unlink_onehot_reg[entry]),
          .retired_valid(unlink_group_valid_reg[GROUP]),
          .retired_index(unlink_group_index_reg[GROUP*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .retired_head(retired_head[GROUP*LISTS+:LISTS]),
          .live(entry_live[entry]),
          .id(wt_id_flat[entry*ID_WIDTH+:ID_WIDTH]),
          .tag(wt_tag_flat[entry*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH]),
          .pred_valid(entry_pred_valid[entry*LISTS+:LISTS]),
          .pred_index(entry_pred_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .pred_stamp(entry_pred_stamp[entry*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .pred_aged(entry_pred_aged[entry*LISTS+:LISTS]),
          .succ_valid(entry_succ_valid[entry*LISTS+:LISTS]),
          .succ_index(entry_succ_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .succ_chainable(entry_succ_chainable[entry*LISTS+:LISTS]),
          .tail(entry_tail[entry*LISTS+:LISTS]),
          .write_found_valid(entry_write_found_valid[entry*LISTS+:LISTS]),
          .write_found_index(entry_write_found_index[entry*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]),
          .write_found_stamp(entry_write_found_stamp[entry*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]),
          .write_found_aged(entry_write_found_aged[entry*LISTS+:LISTS]),
          .read_found_wait_valid(entry_read_found_wait_valid[entry]),
          .read_found_wait_index(entry_read_found_wait_index[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .read_found_line_valid(entry_read_found_line_valid[entry]),
          .read_found_line_index(entry_read_found_line_index[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]),
          .read_wait_answer(entry_read_wait_answer[entry]),
          .read_wait_answer_leaving(entry_read_wait_answer_leaving[entry]),
          .read_line_answer(entry_read_line_answer[entry]),
          .read_line_answer_leaving(entry_read_line_answer_leaving[entry]),
          .head_retiring(entry_head_retiring[entry*LISTS+:LISTS]),
          .reads_in(wt_reads_in[entry]),
          .may_request(wt_may_request[entry]),
          .may_commit(wt_may_commit[entry]),
          .chain_valid(wt_chain_valid[entry]),
          .chain_index(wt_chain_index_flat[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH])
      );
    end
  endgenerate

  // READ SIDE
  // atomic_alloc and read_link_leave are read only by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire atomic_alloc;
  wire read_link_leave;
  /* verilator lint_on UNUSEDSIGNAL */

  iocb_order_table_reads #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .R_BURSTS(R_BURSTS)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .read_take(read_take),
      .s_rline_id(s_rline_id),
      .s_rline_tag(s_rline_tag),
      .s_rline_relaxed(s_rline_relaxed),
      .s_rline_ido(s_rline_ido),
      .s_rline_nosnoop(s_rline_nosnoop),
      .s_rline_opcode(s_rline_opcode),
      .s_rline_rtype(s_rline_rtype),
      .s_rline_line(s_rline_line),
      .s_rline_mask(s_rline_mask),
      .s_rline_rbidx(s_rline_rbidx),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
      .pair_wait(read_pair_wait_reg),
      .pair_line(read_pair_line_reg),
      .bypass_wait(read_bypass_wait_reg),
      .bypass_line(read_bypass_line_reg),
      .link_write_atomic(atomic_in_link),
      .link_write_index(link_write_index_reg),
      .link_write_id(link_write_id_reg),
      .link_write_tag(link_write_tag_reg),
      .link_write_line(link_write_line_reg),
      .link_write_opcode(link_write_opcode_reg),
      .link_write_rtype(link_write_rtype_reg),
      .link_write_nosnoop(link_write_nosnoop_reg),
      .link_write_rbidx(link_write_rbidx_reg),
      .previous_write_index(previous_write_index_reg),
      .table_wait_valid(any_wait_valid),
      .table_wait_index(any_wait_index),
      .table_line_valid(any_line_valid),
      .table_line_index(any_line_index),
      .table_wait_answer(wait_answer),
      .table_wait_answer_leaving(wait_answer_leaving),
      .table_line_answer(line_answer),
      .table_line_answer_leaving(line_answer_leaving),
      .unlink_valid(unlink_valid_reg),
      .unlink_index(unlink_index_reg),
      .leave_pred_valid_next(leave_pred_valid_next),
      .leave_pred_index_next(leave_pred_index_next),
      .leave_valid(link_leave_valid),
      .leave_index(link_leave_index),
      .leave_pred_valid(link_leave_pred_valid),
      .leave_pred_index(link_leave_pred_index),
      .read_link_valid(read_link_valid),
      .read_link_device(read_link_device),
      .read_link_load(read_link_load),
      .atomic_alloc(atomic_alloc),
      .read_link_leave(read_link_leave),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_rtype(rt_alloc_rtype),
      .rt_alloc_nosnoop(rt_alloc_nosnoop),
      .rt_alloc_relaxed(rt_alloc_relaxed),
      .rt_alloc_mask(rt_alloc_mask),
      .rt_alloc_rbidx(rt_alloc_rbidx),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_alloc_id(rt_alloc_id),
      .rt_alloc_tag(rt_alloc_tag),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_alloc_order_point(rt_alloc_order_point),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .rt_id_flat(rt_id_flat),
      .rt_tag_flat(rt_tag_flat)
  );

endmodule
