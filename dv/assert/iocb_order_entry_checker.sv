module iocb_order_entry_checker #(
    parameter HITS = 7
) (
    clk,
    rst_n,
    live,
    hits
);

  input logic clk;
  input logic rst_n;
  input logic live;
  input logic [HITS-1:0] hits;

  // COMPARE REGISTERS
  // Every compare is qualified by the row's live bit, so a hit register
  // names a row that was live in the cycle of its compare.
  hits_from_live_row :
  assert property (@(posedge clk) disable iff (!rst_n) hits != '0 |-> $past(live))
  else $error("%m: compare hit %b registered for a row that was not live", hits);

endmodule

bind iocb_order_table_write_entry iocb_order_entry_checker #(
    .HITS(7)
) u_order_entry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .live(live_reg),
    .hits({write_hit_reg, read_tail_wait_reg, read_bound_wait_reg, read_tail_line_reg,
           read_bound_line_reg})
);
