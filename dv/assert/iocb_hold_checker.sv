module iocb_hold_checker #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS  = 256
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic [                       WRITE_TRACKERS-1:0] wt_busy,
    input logic [                       WRITE_TRACKERS-1:0] request_held,
    input logic [                       WRITE_TRACKERS-1:0] request_send,
    input logic                                             m_wreq_valid,
    input logic [                $clog2(WRITE_TRACKERS)-1:0] m_wreq_index,
    input logic [                        READ_TRACKERS-1:0] record_valid,
    input logic [READ_TRACKERS*$clog2(WRITE_TRACKERS)-1:0] record_index,
    input logic                                             rt_hold_clear_valid,
    input logic [                $clog2(WRITE_TRACKERS)-1:0] rt_hold_clear_index
);

  localparam int WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  // RECORDED WRITES
  logic [WRITE_TRACKERS-1:0] recorded;

  always_comb begin
    recorded = '0;
    for (int entry = 0; entry < READ_TRACKERS; entry++)
      if (record_valid[entry]) recorded[record_index[entry*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]] = 1'b1;
  end

  // HELD WRITES
  held_never_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (request_send & request_held) == '0)
  else $error("%m: a held write was taken into the ownership request register");

  recorded_never_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wreq_valid |-> !recorded[m_wreq_index])
  else $error("%m: write tracker %0d asks for ownership while a read records it", m_wreq_index);

  recorded_is_held :
  assert property (@(posedge clk) disable iff (!rst_n) (recorded & ~request_held) == '0)
  else $error("%m: a write that a read records is not held");

  recorded_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (recorded & ~wt_busy) == '0)
  else $error("%m: a read records a write tracker that is not busy");

  clear_not_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_hold_clear_valid |-> !recorded[rt_hold_clear_index])
  else $error("%m: write tracker %0d cleared while a read records it", rt_hold_clear_index);

endmodule

bind iocb_top iocb_hold_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS (READ_TRACKERS)
) u_hold_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .wt_busy            (wt_busy),
    .request_held       (u_write_tracker.request_held),
    .request_send       (u_write_tracker.request_send),
    .m_wreq_valid       (u_write_tracker.m_wreq_valid),
    .m_wreq_index       (u_write_tracker.m_wreq_index),
    .record_valid       (u_read_tracker.u_hold.record_valid_reg),
    .record_index       (u_read_tracker.u_hold.record_index_reg),
    .rt_hold_clear_valid(rt_hold_clear_valid),
    .rt_hold_clear_index(rt_hold_clear_index)
);
