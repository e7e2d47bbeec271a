module iocb_read_tracker_entry_checker (
    input logic clk,
    input logic rst_n,
    input logic free,
    input logic waiting_to_send,
    input logic pending,
    input logic retry_wait,
    input logic done,
    input logic alloc_valid,
    input logic send_valid,
    input logic sent_valid,
    input logic alloc_sent,
    input logic rsp_valid,
    input logic dat_valid,
    input logic regrant_valid,
    input logic release_valid,
    input logic ready,
    input logic timed_out,
    input logic passed,
    input logic watched,
    input logic replay
);

  // ONE TRANSACTION AT A TIME
  alloc_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free)
  else $error("%m: allocation of a busy tracker");

  send_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> waiting_to_send)
  else $error("%m: request sent while another is outstanding");

  // The opcode and the watch are decided at the pick, so the request must
  // leave in the next cycle.
  sent_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> $past(send_valid) || alloc_valid && alloc_sent)
  else $error("%m: request sent later than the cycle after its pick");

  answer_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid || dat_valid |-> pending)
  else $error("%m: answer without an outstanding request");

  regrant_when_retried :
  assert property (@(posedge clk) disable iff (!rst_n) regrant_valid |-> retry_wait)
  else $error("%m: credit grant without a retried request");

  // READY LINE
  ready_line_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready && !timed_out |-> done && passed && !replay)
  else $error("%m: ready before the final data, the ordering point or a replay");

  ready_until_free :
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> ready || free)
  else $error("%m: ready dropped before the tracker was freed");

  release_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> ready)
  else $error("%m: release of a line that is not ready");

  // WATCH
  watched_before_point :
  assert property (@(posedge clk) disable iff (!rst_n) watched |-> !passed && !free)
  else $error("%m: watched after the ordering point");

endmodule

bind iocb_read_tracker_entry iocb_read_tracker_entry_checker u_entry_checker (
    .clk(clk),
    .rst_n(rst_n),
    .free(state_reg == STATE_FREE),
    .waiting_to_send(state_reg == STATE_WAIT),
    .pending(state_reg == STATE_PENDING),
    .retry_wait(state_reg == STATE_RETRY),
    .done(state_reg == STATE_DONE),
    .alloc_valid(alloc_valid),
    .send_valid(send_valid),
    .sent_valid(sent_valid),
    .alloc_sent(alloc_sent),
    .rsp_valid(rsp_valid),
    .dat_valid(dat_valid),
    .regrant_valid(regrant_valid),
    .release_valid(release_valid),
    .ready(ready_reg),
    .timed_out(timed_out_reg),
    .passed(passed_reg),
    .watched(watched_reg),
    .replay(replay_reg)
);
