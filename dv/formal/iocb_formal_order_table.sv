module iocb_formal_order_table #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 2,
    parameter WRITE_TRACKERS = 4,
    parameter READ_TRACKERS = 4,
    parameter B_BURSTS = 4,
    parameter R_BURSTS = 4
) (
    clk,
    next_wline_valid,
    next_wline_id,
    next_wline_tag_low,
    next_wline_relaxed,
    next_wline_ido,
    next_wline_poison,
    next_wline_nosnoop,
    next_wline_opcode,
    next_wline_rtype,
    next_wline_line,
    next_wline_stamp,
    next_wline_bidx,
    next_wline_rbidx,
    s_wline_hold,
    next_rline_valid,
    next_rline_id,
    next_rline_tag_low,
    next_rline_relaxed,
    next_rline_ido,
    next_rline_nosnoop,
    next_rline_opcode,
    next_rline_rtype,
    next_rline_line,
    next_rline_mask,
    next_rline_stamp,
    frontier_start,
    frontier_step,
    next_rline_rbidx,
    s_rline_hold,
    wt_free_valid,
    wt_free_index,
    bar_bdone_valid,
    rt_free_valid,
    rt_free_index,
    wt_line_flat,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    wt_barrier_blocked
);

  `include "iocb_defs.vh"

  localparam TAG_LOW_WIDTH = 2;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);

  input wire clk;
  input wire next_wline_valid;
  input wire [ID_WIDTH-1:0] next_wline_id;
  input wire [TAG_LOW_WIDTH-1:0] next_wline_tag_low;
  input wire next_wline_relaxed;
  input wire next_wline_ido;
  input wire next_wline_poison;
  input wire next_wline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] next_wline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] next_wline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] next_wline_line;
  input wire [IOCB_STAMP_WIDTH-1:0] next_wline_stamp;
  input wire [B_INDEX_WIDTH-1:0] next_wline_bidx;
  input wire [R_INDEX_WIDTH-1:0] next_wline_rbidx;
  input wire s_wline_hold;
  input wire next_rline_valid;
  input wire [ID_WIDTH-1:0] next_rline_id;
  input wire [TAG_LOW_WIDTH-1:0] next_rline_tag_low;
  input wire next_rline_relaxed;
  input wire next_rline_ido;
  input wire next_rline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] next_rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] next_rline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] next_rline_line;
  input wire [IOCB_LINE_BYTES-1:0] next_rline_mask;
  input wire [IOCB_STAMP_WIDTH-1:0] next_rline_stamp;
  input wire [IOCB_STAMP_WIDTH-1:0] frontier_start;
  input wire frontier_step;
  input wire [R_INDEX_WIDTH-1:0] next_rline_rbidx;
  input wire s_rline_hold;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  input wire bar_bdone_valid;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // TAGS
  // Tags are only compared for equality, so two low bits give equal and
  // different tags.
  wire [IOCB_TAG_WIDTH-1:0] next_wline_tag;
  wire [IOCB_TAG_WIDTH-1:0] next_rline_tag;

  assign next_wline_tag = {{(IOCB_TAG_WIDTH - TAG_LOW_WIDTH) {1'b0}}, next_wline_tag_low};
  assign next_rline_tag = {{(IOCB_TAG_WIDTH - TAG_LOW_WIDTH) {1'b0}}, next_rline_tag_low};

  // OUTPUTS
  wire s_wline_ready;
  wire [WT_INDEX_WIDTH-1:0] s_wline_index;
  wire s_rline_ready;

  // LINE REGISTERS
  // The splitters offer each line from a register, and the key ports carry
  // what that register takes at the next edge.
  reg s_wline_valid;
  reg [ID_WIDTH-1:0] s_wline_id;
  reg [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  reg s_wline_relaxed;
  reg s_wline_ido;
  reg s_wline_poison;
  reg s_wline_nosnoop;
  reg [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  reg [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  reg [LINE_ADDR_WIDTH-1:0] s_wline_line;
  reg [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  reg [B_INDEX_WIDTH-1:0] s_wline_bidx;
  reg [R_INDEX_WIDTH-1:0] s_wline_rbidx;
  reg s_rline_valid;
  reg [ID_WIDTH-1:0] s_rline_id;
  reg [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  reg s_rline_relaxed;
  reg s_rline_ido;
  reg s_rline_nosnoop;
  reg [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  reg [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  reg [LINE_ADDR_WIDTH-1:0] s_rline_line;
  reg [IOCB_LINE_BYTES-1:0] s_rline_mask;
  reg [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  reg [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  wire wline_load;
  wire rline_load;
  wire [IOCB_STAMP_WIDTH-1:0] wkey_stamp;

  assign wline_load = !rst_n || !s_wline_valid || s_wline_ready;
  assign rline_load = !rst_n || !s_rline_valid || s_rline_ready;
  assign wkey_stamp = wline_load ? next_wline_stamp : s_wline_stamp;

  // The line registers load in the reset cycle as well, so a line can be
  // offered from the first cycle after reset.
  always @(posedge clk) begin
    if (wline_load) begin
      s_wline_valid <= next_wline_valid;
      s_wline_id <= next_wline_id;
      s_wline_tag <= next_wline_tag;
      s_wline_relaxed <= next_wline_relaxed;
      s_wline_ido <= next_wline_ido;
      s_wline_poison <= next_wline_poison;
      s_wline_nosnoop <= next_wline_nosnoop;
      s_wline_opcode <= next_wline_opcode;
      s_wline_rtype <= next_wline_rtype;
      s_wline_line <= next_wline_line;
      s_wline_stamp <= next_wline_stamp;
      s_wline_bidx <= next_wline_bidx;
      s_wline_rbidx <= next_wline_rbidx;
    end
    if (rline_load) begin
      s_rline_valid <= next_rline_valid;
      s_rline_id <= next_rline_id;
      s_rline_tag <= next_rline_tag;
      s_rline_relaxed <= next_rline_relaxed;
      s_rline_ido <= next_rline_ido;
      s_rline_nosnoop <= next_rline_nosnoop;
      s_rline_opcode <= next_rline_opcode;
      s_rline_rtype <= next_rline_rtype;
      s_rline_line <= next_rline_line;
      s_rline_mask <= next_rline_mask;
      s_rline_stamp <= next_rline_stamp;
      s_rline_rbidx <= next_rline_rbidx;
    end
  end
  wire wt_alloc_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  wire wt_alloc_nosnoop;
  wire wt_alloc_poison;
  wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  wire bar_alloc_valid;
  wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  wire rt_alloc_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  wire rt_alloc_nosnoop;
  wire rt_alloc_relaxed;
  wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  wire [ID_WIDTH-1:0] wt_alloc_id;
  wire [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  wire [ID_WIDTH-1:0] rt_alloc_id;
  wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;
  wire rt_alloc_may_issue;
  wire rt_alloc_order_point;
  wire rt_link_valid;
  wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  wire rt_link_may_issue;
  wire [WRITE_TRACKERS-1:0] wt_may_request;
  wire [WRITE_TRACKERS-1:0] wt_may_commit;
  wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  wire [READ_TRACKERS-1:0] rt_may_issue;
  wire [READ_TRACKERS-1:0] rt_order_point;
  wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;

  // STAMPS
  // The frontier starts anywhere and moves by at most one per cycle. Reads
  // arrive at or up to three above it and writes from two below it, as many
  // ARs as the front end can hold ahead of the table, and each channel hands
  // over its stamps in order.
  localparam [IOCB_STAMP_WIDTH-1:0] STAMPS_AHEAD = 3;
  localparam [IOCB_STAMP_WIDTH-1:0] WRITES_BELOW = 2;
  reg [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  reg [IOCB_STAMP_WIDTH-1:0] last_write_stamp;
  reg [IOCB_STAMP_WIDTH-1:0] last_read_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] write_ahead;
  wire [IOCB_STAMP_WIDTH-1:0] read_ahead;
  wire [IOCB_STAMP_WIDTH-1:0] write_behind_last;
  wire [IOCB_STAMP_WIDTH-1:0] read_behind_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_read_frontier <= frontier_start;
      last_write_stamp <= frontier_start - 1'b1;
      last_read_stamp <= frontier_start;
    end else begin
      s_read_frontier <= s_read_frontier + frontier_step;
      if (wt_alloc_valid) begin
        last_write_stamp <= s_wline_stamp;
      end
      if (s_rline_valid && s_rline_ready) begin
        last_read_stamp <= s_rline_stamp;
      end
    end
  end

  assign write_ahead = s_wline_stamp - (s_read_frontier - WRITES_BELOW);
  assign read_ahead = s_rline_stamp - s_read_frontier;
  assign write_behind_last = s_wline_stamp - last_write_stamp;
  assign read_behind_last = s_rline_stamp - last_read_stamp;

  always @* begin
    if (rst_n && s_wline_valid) begin
      write_in_window : assume (write_ahead <= STAMPS_AHEAD + WRITES_BELOW);
      write_in_order : assume (!write_behind_last[IOCB_STAMP_WIDTH-1]);
    end
    if (rst_n && s_rline_valid) begin
      read_in_window : assume (read_ahead <= STAMPS_AHEAD);
      read_in_order : assume (!read_behind_last[IOCB_STAMP_WIDTH-1]);
    end
  end

  // UNIT
  iocb_order_table #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .R_BURSTS(R_BURSTS)
  ) u_order_table (
      .clk(clk),
      .rst_n(rst_n),
      .s_wkey_load(wline_load),
      .s_wkey_id(next_wline_id),
      .s_wkey_tag(next_wline_tag),
      .s_wkey_line(next_wline_line),
      .s_wkey_opcode(next_wline_opcode),
      .s_wkey_rtype(next_wline_rtype),
      .s_wkey_stamp(wkey_stamp),
      .s_rkey_load(rline_load),
      .s_rkey_id(next_rline_id),
      .s_rkey_tag(next_rline_tag),
      .s_rkey_ido(next_rline_ido),
      .s_rkey_line(next_rline_line),
      .s_rkey_stamp(next_rline_stamp),
      .s_wline_valid(s_wline_valid),
      .s_wline_ready(s_wline_ready),
      .s_wline_id(s_wline_id),
      .s_wline_tag(s_wline_tag),
      .s_wline_relaxed(s_wline_relaxed),
      .s_wline_ido(s_wline_ido),
      .s_wline_poison(s_wline_poison),
      .s_wline_nosnoop(s_wline_nosnoop),
      .s_wline_opcode(s_wline_opcode),
      .s_wline_rtype(s_wline_rtype),
      .s_wline_line(s_wline_line),
      .s_wline_stamp(s_wline_stamp),
      .s_wline_bidx(s_wline_bidx),
      .s_wline_rbidx(s_wline_rbidx),
      .s_wline_hold(s_wline_hold),
      .s_wline_index(s_wline_index),
      .s_rline_valid(s_rline_valid),
      .s_rline_ready(s_rline_ready),
      .s_rline_id(s_rline_id),
      .s_rline_tag(s_rline_tag),
      .s_rline_relaxed(s_rline_relaxed),
      .s_rline_ido(s_rline_ido),
      .s_rline_nosnoop(s_rline_nosnoop),
      .s_rline_opcode(s_rline_opcode),
      .s_rline_rtype(s_rline_rtype),
      .s_rline_line(s_rline_line),
      .s_rline_mask(s_rline_mask),
      .s_rline_stamp(s_rline_stamp),
      .s_read_frontier(s_read_frontier),
      .s_rline_rbidx(s_rline_rbidx),
      .s_rline_hold(s_rline_hold),
      .wt_free_valid(wt_free_valid),
      .wt_free_index(wt_free_index),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_line(wt_alloc_line),
      .wt_alloc_opcode(wt_alloc_opcode),
      .wt_alloc_rtype(wt_alloc_rtype),
      .wt_alloc_nosnoop(wt_alloc_nosnoop),
      .wt_alloc_poison(wt_alloc_poison),
      .wt_alloc_bidx(wt_alloc_bidx),
      .wt_alloc_rt_index(wt_alloc_rt_index),
      .wt_alloc_id(wt_alloc_id),
      .wt_alloc_tag(wt_alloc_tag),
      .bar_alloc_valid(bar_alloc_valid),
      .bar_alloc_bidx(bar_alloc_bidx),
      .bar_bdone_valid(bar_bdone_valid),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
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
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .wt_barrier_blocked(wt_barrier_blocked),
      .wt_may_request(wt_may_request),
      .wt_reads_in(),
      .wt_may_commit(wt_may_commit),
      .wt_chain_valid(wt_chain_valid),
      .wt_chain_index_flat(wt_chain_index_flat),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .wt_id_flat(wt_id_flat),
      .wt_tag_flat(wt_tag_flat),
      .rt_id_flat(rt_id_flat),
      .rt_tag_flat(rt_tag_flat)
  );

endmodule
