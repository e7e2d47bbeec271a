module iocb_resp_rob_checker #(
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic wt_bdone_valid,
    input logic [$clog2(B_BURSTS)-1:0] wt_bdone_bidx,
    input logic bar_bdone_valid,
    input logic [$clog2(B_BURSTS)-1:0] bar_bdone_bidx,
    input logic [B_BURSTS-1:0] b_valid,
    input logic [B_BURSTS-1:0] b_done,
    input logic rt_alloc_valid,
    input logic [$clog2(R_BURSTS)-1:0] rt_alloc_rbidx,
    input logic [R_BURSTS-1:0] r_valid,
    input logic line_alloc_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] line_alloc_index,
    input logic line_head_by_start,
    input logic beat_wait_alloc,
    input logic [READ_TRACKERS-1:0] rt_ready,
    input logic rt_release_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rt_release_index,
    input logic rdata_read_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rdata_read_index,
    input logic start_push,
    input logic start_ready,
    input logic beat_push,
    input logic beat_ready,
    input logic m_b_valid,
    input logic m_b_ready,
    input logic [ID_WIDTH-1:0] m_b_id,
    input logic [1:0] m_b_resp,
    input logic m_r_valid,
    input logic m_r_ready,
    input logic [ID_WIDTH-1:0] m_r_id,
    input logic [DATA_WIDTH-1:0] m_r_data,
    input logic [1:0] m_r_resp,
    input logic m_r_last,
    input logic m_r_poison
);

  logic reset_seen = 1'b0;
  logic open_reg;
  logic [ID_WIDTH-1:0] open_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      open_reg   <= 1'b0;
    end else if (m_r_valid && m_r_ready) begin
      open_reg <= !m_r_last;
      open_id_reg <= m_r_id;
    end
  end

  // B
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_b_valid && !m_b_ready |=> m_b_valid && $stable(
      {m_b_id, m_b_resp}
  ))
  else $error("%m: B dropped or changed while stalled");

  write_line_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_bdone_valid |-> b_valid[wt_bdone_bidx] && !b_done[wt_bdone_bidx])
  else $error("%m: line done for B burst %0d that waits for no line", wt_bdone_bidx);

  barrier_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      bar_bdone_valid |-> b_valid[bar_bdone_bidx] && !b_done[bar_bdone_bidx])
  else $error("%m: barrier done for B burst %0d that waits for no line", bar_bdone_bidx);

  // R
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_r_valid && !m_r_ready |=> m_r_valid && $stable(
      {m_r_id, m_r_data, m_r_resp, m_r_last, m_r_poison}
  ))
  else $error("%m: R dropped or changed while stalled");

  bursts_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_r_valid && open_reg |-> m_r_id == open_id_reg)
  else $error("%m: R beat of ID %0d inside a burst of ID %0d", m_r_id, open_id_reg);

  read_line_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rt_alloc_valid |-> r_valid[rt_alloc_rbidx])
  else $error("%m: line allocated to R burst %0d that is not in the table", rt_alloc_rbidx);

  // The R list and the beat stage learn of a line one cycle after rt_alloc.
  line_known_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_alloc_valid |-> !rt_ready[line_alloc_index])
  else $error("%m: tracker %0d ready before the R list knows its line", line_alloc_index);

  line_head_at_older_start : cover property (@(posedge clk) disable iff (!rst_n) line_head_by_start);
  line_alloc_to_waiting_beat : cover property (@(posedge clk) disable iff (!rst_n) beat_wait_alloc);

  read_of_ready_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_read_valid |-> rt_ready[rdata_read_index])
  else $error("%m: beat read from tracker %0d that is not ready", rdata_read_index);

  release_of_ready_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_release_valid |-> rt_ready[rt_release_index])
  else $error("%m: release of tracker %0d that is not ready", rt_release_index);

  // INTERNAL QUEUES
  start_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) start_push |-> start_ready)
  else $error("%m: start queue overflow");

  beat_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_ready)
  else $error("%m: R beat queue overflow");

  // RESET
  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(
      !rst_n
  ) |-> !m_b_valid && !m_r_valid && !rt_release_valid)
  else $error("%m: output active in the cycle after reset");

endmodule

bind iocb_resp_rob iocb_resp_rob_checker #(
    .DATA_WIDTH(DATA_WIDTH),
    .ID_WIDTH(ID_WIDTH),
    .READ_TRACKERS(READ_TRACKERS),
    .B_BURSTS(B_BURSTS),
    .R_BURSTS(R_BURSTS)
) u_resp_rob_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_bdone_valid(wt_bdone_valid),
    .wt_bdone_bidx(wt_bdone_bidx),
    .bar_bdone_valid(bar_bdone_valid),
    .bar_bdone_bidx(bar_bdone_bidx),
    .b_valid(u_bresp.valid),
    .b_done(u_bresp.done),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_rbidx(rt_alloc_rbidx),
    .r_valid(u_rlist.burst_valid),
    .line_alloc_valid(alloc_valid_reg),
    .line_alloc_index(alloc_index_reg),
    .line_head_by_start(u_rlist.rt_alloc_valid && u_rlist.alloc_first_line &&
                        !u_rlist.alloc_burst_head && u_rlist.alloc_line_head),
    .beat_wait_alloc(u_rbeat.waiting && u_rbeat.alloc_here),
    .rt_ready(rt_ready),
    .rt_release_valid(rt_release_valid),
    .rt_release_index(rt_release_index),
    .rdata_read_valid(rdata_read_valid),
    .rdata_read_index(rdata_read_index),
    .start_push(u_rlist.fetched_valid_reg),
    .start_ready(u_rlist.stage_ready),
    .beat_push(u_rbeat.out_valid_reg),
    .beat_ready(u_rbeat.out_ready),
    .m_b_valid(m_b_valid),
    .m_b_ready(m_b_ready),
    .m_b_id(m_b_id),
    .m_b_resp(m_b_resp),
    .m_r_valid(m_r_valid),
    .m_r_ready(m_r_ready),
    .m_r_id(m_r_id),
    .m_r_data(m_r_data),
    .m_r_resp(m_r_resp),
    .m_r_last(m_r_last),
    .m_r_poison(m_r_poison)
);
