module iocb_ram_1r1w_checker #(
    parameter WIDTH       = 64,
    parameter DEPTH       = 16,
    parameter INDEX_WIDTH = 4
) (
    input logic                   clk,
    input logic                   wr_en,
    input logic [INDEX_WIDTH-1:0] wr_addr,
    input logic                   rd_en,
    input logic [INDEX_WIDTH-1:0] rd_addr
);

  // The RAM has no reset, so checks start once every user has seen a clock
  // edge and left its random start-up state.
  logic [1:0] edges_seen = 2'd0;

  always @(posedge clk) begin
    if (edges_seen != 2'd3) begin
      edges_seen <= edges_seen + 2'd1;
    end
  end

  enables_known :
  assert property (@(posedge clk) disable iff (edges_seen != 2'd3) !$isunknown(
      wr_en
  ) && !$isunknown(
      rd_en
  ))
  else $error("%m: unknown read or write enable");

  write_in_range :
  assert property (@(posedge clk) disable iff (edges_seen != 2'd3) wr_en |-> int'(wr_addr) < DEPTH)
  else $error("%m: write to row %0d of %0d", wr_addr, DEPTH);

  read_in_range :
  assert property (@(posedge clk) disable iff (edges_seen != 2'd3) rd_en |-> int'(rd_addr) < DEPTH)
  else $error("%m: read of row %0d of %0d", rd_addr, DEPTH);

endmodule
