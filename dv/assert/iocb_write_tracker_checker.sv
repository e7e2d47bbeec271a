module iocb_write_tracker_checker #(
    parameter WRITE_TRACKERS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic wt_alloc_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_alloc_index,
    input logic wt_free_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_free_index,
    input logic [WRITE_TRACKERS-1:0] wt_busy,
    input logic [WRITE_TRACKERS-1:0] wt_finish,
    input logic [WRITE_TRACKERS-1:0] wt_holdable,
    input logic [WRITE_TRACKERS-1:0] wt_releasable,
    input logic snp_release_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] snp_release_index,
    input logic snp_hold_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] snp_hold_index,
    input logic wt_commit_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_commit_index,
    input logic wt_retire_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_retire_index,
    input logic m_wreq_valid,
    input logic m_wreq_ready,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_wreq_index,
    input logic m_wb_valid,
    input logic m_wb_ready,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_wb_index,
    input logic m_wb_reserved,
    input logic m_wb_comp,
    input logic m_wb_write_back,
    input logic m_ack_valid,
    input logic m_ack_ready,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_ack_index,
    input logic held_push,
    input logic held_ready,
    input logic normal_push,
    input logic normal_ready,
    input logic reserved_push,
    input logic reserved_ready,
    input logic [WRITE_TRACKERS-1:0] err_grant,
    input logic [WRITE_TRACKERS-1:0] err_poison_in,
    input logic [WRITE_TRACKERS-1:0] err_poison_out,
    input logic [WRITE_TRACKERS-1:0] err_completion,
    input logic [WRITE_TRACKERS-1:0] err_timeout,
    input logic [WRITE_TRACKERS-1:0] err_protocol,
    input logic [WRITE_TRACKERS-1:0] err_protocol_data,
    input logic [10*$clog2(2*WRITE_TRACKERS+1)-1:0] err_counts,
    input logic [WRITE_TRACKERS-1:0] err_pending
);

  // SNOOP VIEW
  hold_release_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (wt_holdable & wt_releasable) == '0)
  else $error("%m: a write is both holdable and releasable");

  release_only_releasable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_release_valid |-> wt_releasable[snp_release_index])
  else $error("%m: release of tracker %0d, which is not releasable", snp_release_index);

  hold_only_holdable :
  assert property (@(posedge clk) disable iff (!rst_n) snp_hold_valid |-> wt_holdable[snp_hold_index])
  else $error("%m: hold of tracker %0d, which is not holdable", snp_hold_index);

  release_never_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_release_valid && wt_commit_valid |-> snp_release_index != wt_commit_index)
  else $error("%m: tracker %0d released and committed in one cycle", wt_commit_index);

  // COMMIT AND RETIRE
  commit_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_commit_valid |-> wt_retire_valid && wt_retire_index == wt_commit_index)
  else $error("%m: commit of tracker %0d without its retire", wt_commit_index);

  retire_of_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wt_retire_valid |-> wt_busy[wt_retire_index])
  else $error("%m: retire of idle tracker %0d", wt_retire_index);

  alloc_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_alloc_valid |-> wt_free_valid && !wt_busy[wt_alloc_index])
  else $error("%m: allocation of tracker %0d, which is busy or not offered", wt_alloc_index);

  // WRITE-BACK BEFORE REUSE
  // The transaction ID of a committed write is not free again until the port
  // has taken its write-back.
  logic [WRITE_TRACKERS-1:0] write_back_unsent;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_back_unsent <= '0;
    end else begin
      if (m_wb_valid && m_wb_ready && m_wb_write_back) write_back_unsent[m_wb_index] <= 1'b0;
      if (wt_commit_valid) write_back_unsent[wt_commit_index] <= 1'b1;
    end
  end

  no_free_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) (write_back_unsent & wt_finish) == '0)
  else $error("%m: tracker freed with its write-back unsent (%h)", write_back_unsent & wt_finish);

  // An error report reads its tracker's line, ID and tag in the cycle after
  // the flag, so a tracker is not freed while a flag is set.
  no_free_with_report :
  assert property (@(posedge clk) disable iff (!rst_n) (err_pending & wt_finish) == '0)
  else $error("%m: tracker freed with an error report pending (%h)", err_pending & wt_finish);

  no_alloc_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_alloc_valid |-> !write_back_unsent[wt_alloc_index])
  else $error("%m: tracker %0d allocated with its write-back unsent", wt_alloc_index);

  no_offer_before_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_free_valid |-> !write_back_unsent[wt_free_index])
  else $error("%m: tracker %0d offered with its write-back unsent", wt_free_index);

  write_back_of_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wb_valid && m_wb_ready && m_wb_write_back |-> write_back_unsent[m_wb_index])
  else $error("%m: write-back of tracker %0d, which has none committed", m_wb_index);

  // HANDSHAKES
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wreq_valid && !m_wreq_ready |=> m_wreq_valid && $stable(m_wreq_index))
  else $error("%m: write request dropped while stalled");

  write_back_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wb_valid && !m_wb_ready |=> m_wb_valid && $stable(m_wb_index) && $stable(m_wb_reserved))
  else $error("%m: write-back dropped while stalled");

  grant_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ack_valid && !m_ack_ready |=> m_ack_valid && $stable(m_ack_index))
  else $error("%m: grant acknowledgement dropped while stalled");

  // QUEUES
  held_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) held_push |-> held_ready)
  else $error("%m: held snoop queue overflow");

  write_back_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (normal_push |-> normal_ready) and (reserved_push |-> reserved_ready))
  else $error("%m: write-back queue overflow");

  // ERROR COUNTS
  // Each error event sets its flag for one cycle, and each type's count is
  // the number of its flags two cycles before.
  localparam int COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);
  localparam int ERR_TYPES = 10;

  int events[ERR_TYPES];
  int events_1[ERR_TYPES];
  int events_2[ERR_TYPES];

  always_comb begin
    for (int error_type = 0; error_type < ERR_TYPES; error_type++) events[error_type] = 0;
    events[2] = $countones(err_grant);
    events[4] = $countones(err_completion);
    events[5] = $countones(err_poison_in);
    events[6] = $countones(err_poison_out);
    events[7] = $countones(err_timeout);
    events[9] = $countones(err_protocol) + $countones(err_protocol_data);
  end

  always @(posedge clk) begin
    for (int error_type = 0; error_type < ERR_TYPES; error_type++) begin
      if (!rst_n) begin
        events_1[error_type] <= 0;
        events_2[error_type] <= 0;
      end else begin
        count_of_events :
        assert (int'(err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH]) == events_2[error_type])
        else
          $error(
              "%m: error type %0d counted %0d, expected %0d",
              error_type,
              err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH],
              events_2[error_type]
          );
        events_1[error_type] <= events[error_type];
        events_2[error_type] <= events_1[error_type];
      end
    end
  end

endmodule

bind iocb_write_tracker iocb_write_tracker_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS)
) u_write_tracker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .wt_free_valid(wt_free_valid),
    .wt_free_index(wt_free_index),
    .wt_busy(wt_busy),
    .wt_finish(finish),
    .wt_holdable(wt_holdable),
    .wt_releasable(wt_releasable),
    .snp_release_valid(snp_release_valid),
    .snp_release_index(snp_release_index),
    .snp_hold_valid(snp_hold_valid),
    .snp_hold_index(snp_hold_index),
    .wt_commit_valid(wt_commit_valid),
    .wt_commit_index(wt_commit_index),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .m_wreq_valid(m_wreq_valid),
    .m_wreq_ready(m_wreq_ready),
    .m_wreq_index(m_wreq_index),
    .m_wb_valid(m_wb_valid),
    .m_wb_ready(m_wb_ready),
    .m_wb_index(m_wb_index),
    .m_wb_reserved(m_wb_reserved),
    .m_wb_comp(m_wb_comp),
    .m_wb_write_back(!m_wb_comp && m_wb_atomic == '0),
    .m_ack_valid(m_ack_valid),
    .m_ack_ready(m_ack_ready),
    .m_ack_index(m_ack_index),
    .held_push(u_commit.held_push),
    .held_ready(u_commit.held_ready_unused),
    .normal_push(u_writeback.normal_push),
    .normal_ready(u_writeback.normal_ready_unused),
    .reserved_push(u_writeback.reserved_push),
    .reserved_ready(u_writeback.reserved_ready_unused),
    .err_grant(err_grant),
    .err_poison_in(err_poison_in),
    .err_poison_out(err_poison_out),
    .err_completion(err_completion),
    .err_timeout(err_timeout),
    .err_protocol(err_protocol),
    .err_protocol_data(err_protocol_data),
    .err_counts(err_counts),
    .err_pending(err_grant | err_poison_in | err_poison_out | err_completion | err_timeout | err_protocol |
                 err_protocol_data)
);
