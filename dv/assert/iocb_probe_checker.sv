module iocb_write_probe_entry_checker (
    input logic clk,
    input logic rst_n,
    input logic ask,
    input logic send_valid,
    input logic pass,
    input logic probing,
    input logic probe_start,
    input logic probe_done,
    input logic alloc_valid,
    input logic busy
);

  // PASS BEFORE OWNERSHIP
  request_with_pass :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid && ask |-> pass)
  else $error("%m: ownership request without a pass from the read probe");

  // ONE PROBE AT A TIME
  probe_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) probe_start |-> !probing && !pass && busy)
  else $error("%m: probe of a write that is probed already or has a pass");

  probe_done_probing :
  assert property (@(posedge clk) disable iff (!rst_n) probe_done |-> probing)
  else $error("%m: probe result for a write without a probe in flight");

  alloc_not_probing :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !probing)
  else $error("%m: allocation while a probe is in flight");

endmodule

bind iocb_write_tracker_entry iocb_write_probe_entry_checker u_probe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ask(state_reg == STATE_ASK),
    .send_valid(send_valid),
    .pass(pass_reg),
    .probing(probing_reg),
    .probe_start(probe_start),
    .probe_done(probe_done),
    .alloc_valid(alloc_valid),
    .busy(busy_reg)
);

module iocb_read_probe_checker #(
    parameter WRITE_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic wt_probe_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_probe_index,
    input logic rt_probe_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] rt_probe_index
);

  // FIXED LATENCY
  probe_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_probe_valid |-> ##3 rt_probe_valid && rt_probe_index == $past(wt_probe_index, 3))
  else $error("%m: probe of write tracker %0d not answered three cycles later",
              $past(wt_probe_index, 3));

  answer_probed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_probe_valid |-> $past(wt_probe_valid, 3))
  else $error("%m: probe result without a probe");

endmodule

bind iocb_read_tracker_probe iocb_read_probe_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_read_probe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_probe_valid(wt_probe_valid),
    .wt_probe_index(wt_probe_index),
    .rt_probe_valid(rt_probe_valid),
    .rt_probe_index(rt_probe_index)
);
