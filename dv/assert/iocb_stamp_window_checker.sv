module iocb_stamp_window_checker (
    clk,
    rst_n,
    s_wline_valid,
    s_wline_stamp,
    s_rline_valid,
    s_rline_ready,
    s_rline_stamp,
    s_read_frontier,
    wt_alloc_valid
);

  `include "iocb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_wline_valid;
  input logic [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input logic s_rline_valid;
  input logic s_rline_ready;
  input logic [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input logic [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  input logic wt_alloc_valid;

  logic read_take;

  assign read_take = s_rline_valid && s_rline_ready;

  // The ordering table proof assumes these of the front end. At most four
  // AR bursts are pending ahead of the table, a waiting AW stamp is raised
  // to one below the frontier, and each channel hands over lines in order.
  localparam [IOCB_STAMP_WIDTH-1:0] STAMPS_AHEAD = 3;
  localparam [IOCB_STAMP_WIDTH-1:0] WRITES_BELOW = 2;
  logic [IOCB_STAMP_WIDTH-1:0] last_write_stamp;
  logic [IOCB_STAMP_WIDTH-1:0] last_read_stamp;
  logic [IOCB_STAMP_WIDTH-1:0] last_frontier;
  logic [IOCB_STAMP_WIDTH-1:0] write_ahead;
  logic [IOCB_STAMP_WIDTH-1:0] read_ahead;
  logic [IOCB_STAMP_WIDTH-1:0] frontier_step;
  logic [IOCB_STAMP_WIDTH-1:0] write_step;
  logic [IOCB_STAMP_WIDTH-1:0] read_step;
  logic stamps_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamps_seen <= 1'b0;
    end else begin
      stamps_seen <= 1'b1;
    end
    last_frontier <= s_read_frontier;
    if (wt_alloc_valid) begin
      last_write_stamp <= s_wline_stamp;
    end else if (!stamps_seen) begin
      last_write_stamp <= s_read_frontier - 1'b1;
    end
    if (read_take) begin
      last_read_stamp <= s_rline_stamp;
    end else if (!stamps_seen) begin
      last_read_stamp <= s_read_frontier;
    end
  end

  // A waiting AW takes the raised stamp one cycle after the frontier moves.
  assign write_ahead = s_wline_stamp - (s_read_frontier - WRITES_BELOW);
  assign read_ahead = s_rline_stamp - s_read_frontier;
  assign frontier_step = s_read_frontier - last_frontier;
  assign write_step = s_wline_stamp - last_write_stamp;
  assign read_step = s_rline_stamp - last_read_stamp;

  frontier_one_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(stamps_seen && frontier_step > 1))
  else $error("%m: read frontier moved from %0d to %0d", last_frontier, s_read_frontier);
  write_near_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_wline_valid && write_ahead > STAMPS_AHEAD + WRITES_BELOW))
  else $error("%m: write stamp %0d with frontier %0d", s_wline_stamp, s_read_frontier);
  read_near_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_rline_valid && read_ahead > STAMPS_AHEAD))
  else $error("%m: read stamp %0d with frontier %0d", s_rline_stamp, s_read_frontier);
  writes_in_stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stamps_seen && s_wline_valid && write_step[IOCB_STAMP_WIDTH-1]))
  else $error("%m: write stamp %0d after %0d", s_wline_stamp, last_write_stamp);
  reads_in_stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stamps_seen && s_rline_valid && read_step[IOCB_STAMP_WIDTH-1]))
  else $error("%m: read stamp %0d after %0d", s_rline_stamp, last_read_stamp);

endmodule

bind iocb_top iocb_stamp_window_checker u_stamp_window_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wline_valid(wline_valid),
    .s_wline_stamp(wline_stamp),
    .s_rline_valid(rline_valid),
    .s_rline_ready(rline_ready),
    .s_rline_stamp(rline_stamp),
    .s_read_frontier(read_frontier),
    .wt_alloc_valid(wt_alloc_valid)
);
