// Answer to a write's probe: whether a read of its line still waits for its
// answer, or, for a write that cannot commit at once, is still watched.
module iocb_read_tracker_probe #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter WRITE_TRACKERS  = 128,
    parameter READ_TRACKERS   = 256
) (
    clk,
    rst_n,
    wt_probe_valid,
    wt_probe_index,
    wt_probe_line,
    wt_probe_aged,
    wt_probe_free,
    ar_pending_valid,
    ar_pending_page,
    line_flat,
    hold_writes,
    hold_waiting_writes,
    rt_alloc_valid,
    rt_alloc_opcode,
    rt_alloc_line,
    rt_alloc_may_issue,
    rt_link_valid,
    rt_link_line,
    rt_link_may_issue,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam GROUP_ROWS = 16;
  localparam PAGE_LINE_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET;
  // Proofs run with fewer address bits than a page holds.
  localparam PAGE_WIDTH = (LINE_ADDR_WIDTH > PAGE_LINE_WIDTH) ? LINE_ADDR_WIDTH - PAGE_LINE_WIDTH : 1;
  localparam PENDING = 4;  // active AR, two queued, input
  localparam PROBE_GROUPS = (READ_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;

  input wire clk;
  input wire rst_n;
  input wire wt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  input wire wt_probe_aged;  // no read accepted before the write is still to reach the table
  input wire wt_probe_free;  // the write may commit as soon as it is granted
  input wire [PENDING-1:0] ar_pending_valid;
  input wire [PENDING*PAGE_WIDTH-1:0] ar_pending_page;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [READ_TRACKERS-1:0] hold_writes;  // entry without its answer and free to issue
  input wire [READ_TRACKERS-1:0] hold_waiting_writes;  // entry free to issue and watched
  input wire rt_alloc_valid;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  input wire rt_alloc_may_issue;
  input wire rt_link_valid;  // read in the ordering table's link stage
  input wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  input wire rt_link_may_issue;
  output wire rt_probe_valid;
  output wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  output wire rt_probe_blocked;

  // PROBE COPIES
  reg probe_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] probe_index_reg;
  wire [PROBE_GROUPS-1:0] group_valid_reg;
  wire [PROBE_GROUPS-1:0] group_waits_reg;  // the write does not have wt_probe_free
  wire [PROBE_GROUPS*LINE_ADDR_WIDTH-1:0] group_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_reg <= 1'b0;
    end else begin
      probe_valid_reg <= wt_probe_valid;
    end
  end

  always @(posedge clk) begin
    probe_index_reg <= wt_probe_index;
  end

  genvar group;
  generate
    for (group = 0; group < PROBE_GROUPS; group = group + 1) begin : g_group
      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_valid_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(wt_probe_valid),
          .q(group_valid_reg[group])
      );

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(0)
      ) u_waits_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(wt_probe_valid),
          .d(~wt_probe_free),
          .q(group_waits_reg[group])
      );

      iocb_copy_reg #(
          .WIDTH(LINE_ADDR_WIDTH),
          .RESET(0)
      ) u_line_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(wt_probe_valid),
          .d(wt_probe_line),
          .q(group_line_reg[group*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH])
      );
    end
  endgenerate

  // READS NOT YET IN AN ENTRY
  // A read allocated in the previous cycle is written into its entry in this
  // one, and a read in the link stage has no entry yet, so both are sampled
  // with the probe. An atomic takes a read tracker but never holds a write.
  reg alloc_view_valid_reg;
  reg [LINE_ADDR_WIDTH-1:0] alloc_view_line_reg;
  reg link_view_valid_reg;
  reg [LINE_ADDR_WIDTH-1:0] link_view_line_reg;
  wire alloc_read;

  assign alloc_read = (rt_alloc_opcode == IOCB_AXOP_NORMAL) |
      (rt_alloc_opcode == IOCB_AXOP_CLEAN) | (rt_alloc_opcode == IOCB_AXOP_INVALIDATE);

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_view_valid_reg <= 1'b0;
      link_view_valid_reg  <= 1'b0;
    end else begin
      alloc_view_valid_reg <= rt_alloc_valid & rt_alloc_may_issue & alloc_read;
      link_view_valid_reg  <= rt_link_valid & rt_link_may_issue;
    end
  end

  always @(posedge clk) begin
    alloc_view_line_reg <= rt_alloc_line;
    link_view_line_reg  <= rt_link_line;
  end

  // A write whose older reads may still be at the front end is held by
  // every AR there on its page. A burst never leaves its 4 KB page, and its
  // last line is at the link stage when it stops pending.
  reg [PENDING-1:0] pending_view_valid_reg;
  reg [PENDING*PAGE_WIDTH-1:0] pending_view_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_view_valid_reg <= {PENDING{1'b0}};
    end else begin
      pending_view_valid_reg <= ar_pending_valid & {PENDING{~wt_probe_aged}};
    end
  end

  always @(posedge clk) begin
    pending_view_page_reg <= ar_pending_page;
  end

  reg pending_hit;
  integer pending;

  always @* begin
    pending_hit = 1'b0;
    for (pending = 0; pending < PENDING; pending = pending + 1) begin
      pending_hit = pending_hit | (pending_view_valid_reg[pending] &
          (pending_view_page_reg[pending*PAGE_WIDTH+:PAGE_WIDTH] ==
           group_line_reg[LINE_ADDR_WIDTH-1-:PAGE_WIDTH]));
    end
  end

  // COMPARE
  reg [READ_TRACKERS-1:0] hit_reg;
  reg view_hit_reg;
  reg compare_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] compare_index_reg;

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam GROUP = tracker / GROUP_ROWS;

      always @(posedge clk) begin
        if (!rst_n) begin
          hit_reg[tracker] <= 1'b0;
        end else begin
          hit_reg[tracker] <= group_valid_reg[GROUP] &
              (hold_writes[tracker] | (hold_waiting_writes[tracker] & group_waits_reg[GROUP])) &
              (line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] ==
               group_line_reg[GROUP*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      view_hit_reg <= 1'b0;
      compare_valid_reg <= 1'b0;
    end else begin
      view_hit_reg <= group_valid_reg[0] &
          ((alloc_view_valid_reg & (alloc_view_line_reg == group_line_reg[0+:LINE_ADDR_WIDTH])) |
           (link_view_valid_reg & (link_view_line_reg == group_line_reg[0+:LINE_ADDR_WIDTH])) |
           pending_hit);
      compare_valid_reg <= probe_valid_reg;
    end
  end

  always @(posedge clk) begin
    compare_index_reg <= probe_index_reg;
  end

  // RESULT
  reg result_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] result_index_reg;
  reg result_blocked_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg   <= 1'b0;
      result_blocked_reg <= 1'b0;
    end else begin
      result_valid_reg   <= compare_valid_reg;
      result_blocked_reg <= (|hit_reg) | view_hit_reg;
    end
  end

  always @(posedge clk) begin
    result_index_reg <= compare_index_reg;
  end

  assign rt_probe_valid = result_valid_reg;
  assign rt_probe_index = result_index_reg;
  assign rt_probe_blocked = result_blocked_reg;

endmodule
