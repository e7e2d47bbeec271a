module iocb_snoop_engine_checker #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    s_snp_valid,
    wt_busy,
    wt_holdable,
    wt_releasable,
    wt_commit_valid,
    wt_commit_index,
    rt_watched,
    snp_release_valid,
    snp_release_index,
    snp_hold_valid,
    snp_hold_index,
    snp_mark,
    m_snprsp_valid,
    m_snprsp_ready,
    m_snprsp_opcode,
    m_snprsp_id,
    m_snprsp_home,
    snp_retire_valid,
    snp_retire_held,
    stage_valid_reg,
    write_hit_reg,
    queue_count_reg
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam SLOT_INDEX_WIDTH = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1;
  localparam QUEUE_COUNT_WIDTH = SLOT_INDEX_WIDTH + 1;

  input logic clk;
  input logic rst_n;
  input logic s_snp_valid;
  input logic [WRITE_TRACKERS-1:0] wt_busy;
  input logic [WRITE_TRACKERS-1:0] wt_holdable;
  input logic [WRITE_TRACKERS-1:0] wt_releasable;
  input logic wt_commit_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_commit_index;
  input logic [READ_TRACKERS-1:0] rt_watched;
  input logic snp_release_valid;
  input logic [WT_INDEX_WIDTH-1:0] snp_release_index;
  input logic snp_hold_valid;
  input logic [WT_INDEX_WIDTH-1:0] snp_hold_index;
  input logic [READ_TRACKERS-1:0] snp_mark;
  input logic m_snprsp_valid;
  input logic m_snprsp_ready;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_snprsp_opcode;
  input logic [IOCB_SNOOP_ID_WIDTH-1:0] m_snprsp_id;
  input logic [IOCB_HOME_WIDTH-1:0] m_snprsp_home;
  input logic snp_retire_valid;
  input logic snp_retire_held;
  input logic stage_valid_reg;
  input logic [WRITE_TRACKERS-1:0] write_hit_reg;
  input logic [QUEUE_COUNT_WIDTH-1:0] queue_count_reg;

  // SHADOW STATE
  logic reset_seen;
  logic [WRITE_TRACKERS-1:0] parked;
  int snoops_inside;
  int held_inside;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      parked <= '0;
      snoops_inside <= 0;
      held_inside <= 0;
    end else begin
      if (wt_commit_valid) begin
        parked[wt_commit_index] <= 1'b0;
      end
      if (snp_hold_valid) begin
        parked[snp_hold_index] <= 1'b1;
      end
      snoops_inside <= snoops_inside + int'(s_snp_valid) - int'(snp_retire_valid);
      held_inside <= held_inside + int'(snp_hold_valid) - int'(snp_retire_valid && snp_retire_held);
    end
  end

  // NEIGHBOUR RULES
  snoop_depth_kept :
  assert property (@(posedge clk) disable iff (!rst_n) snoops_inside <= SNOOP_DEPTH)
  else $error("%m: %0d snoops inside the engine", snoops_inside);

  holdable_releasable_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (wt_holdable & wt_releasable) == '0)
  else $error("%m: a write is both holdable and releasable");

  one_granted_write_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_reg |-> $onehot0(write_hit_reg & wt_busy & (wt_holdable | wt_releasable)))
  else $error("%m: snoop hits more than one granted write");

  parked_write_stays_live :
  assert property (@(posedge clk) disable iff (!rst_n) (parked & ~wt_busy) == '0)
  else $error("%m: a write with a parked snoop was freed without a commit");

  parked_write_not_releasable :
  assert property (@(posedge clk) disable iff (!rst_n) (parked & wt_releasable) == '0)
  else $error("%m: a write with a parked snoop became releasable");

  // DECISIONS
  hold_and_release_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_hold_valid && snp_release_valid))
  else $error("%m: hold and release in one cycle");

  hold_names_holdable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_hold_valid |-> wt_holdable[snp_hold_index] && !parked[snp_hold_index])
  else $error("%m: hold of write %0d, which is not holdable or already parked", snp_hold_index);

  hold_not_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_hold_valid && wt_commit_valid |-> snp_hold_index != wt_commit_index)
  else $error("%m: hold of write %0d in its commit cycle", snp_hold_index);

  release_names_releasable :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_release_valid |-> wt_releasable[snp_release_index] && !parked[snp_release_index])
  else $error("%m: release of write %0d, which is not releasable", snp_release_index);

  release_not_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_release_valid && wt_commit_valid |-> snp_release_index != wt_commit_index)
  else $error("%m: write %0d released and committed in one cycle", snp_release_index);

  mark_only_watched :
  assert property (@(posedge clk) disable iff (!rst_n) (snp_mark & ~rt_watched) == '0)
  else $error("%m: mark of a read that is not watched");

  // RESPONSES
  response_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count_reg) <= SNOOP_DEPTH)
  else $error("%m: response queue holds %0d answers", queue_count_reg);

  response_opcode_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snprsp_valid |-> m_snprsp_opcode inside {IOCB_RSP_SNOOP_INVALID, IOCB_RSP_SNOOP_RELEASED})
  else $error("%m: snoop response opcode %0d", m_snprsp_opcode);

  response_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snprsp_valid && !m_snprsp_ready |=> m_snprsp_valid && $stable(m_snprsp_opcode)
      && $stable(m_snprsp_id) && $stable(m_snprsp_home) && $stable(snp_retire_held))
  else $error("%m: snoop response changed before its handshake");

  retire_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_retire_valid == (m_snprsp_valid && m_snprsp_ready))
  else $error("%m: retire pulse without a sent response");

  held_answer_is_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_retire_valid && snp_retire_held |-> m_snprsp_opcode == IOCB_RSP_SNOOP_INVALID)
  else $error("%m: a held snoop answered other than SNOOP_INVALID");

  held_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) held_inside >= 0 && held_inside <= SNOOP_DEPTH)
  else $error("%m: %0d held snoops outstanding", held_inside);

  response_low_after_reset :
  assert property (@(posedge clk) reset_seen && $past(!rst_n) |-> !m_snprsp_valid)
  else $error("%m: snoop response in the cycle after reset");

  // COVERAGE
  cover_hold : cover property (@(posedge clk) disable iff (!rst_n) snp_hold_valid);
  cover_release : cover property (@(posedge clk) disable iff (!rst_n) snp_release_valid);
  cover_mark : cover property (@(posedge clk) disable iff (!rst_n) |snp_mark);
  cover_full : cover property (@(posedge clk) disable iff (!rst_n) snoops_inside == SNOOP_DEPTH);
  cover_stall : cover property (@(posedge clk) disable iff (!rst_n) m_snprsp_valid && !m_snprsp_ready);

endmodule

bind iocb_snoop_engine iocb_snoop_engine_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS),
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_snoop_engine_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_snp_valid(s_snp_valid),
    .wt_busy(wt_busy),
    .wt_holdable(wt_holdable),
    .wt_releasable(wt_releasable),
    .wt_commit_valid(wt_commit_valid),
    .wt_commit_index(wt_commit_index),
    .rt_watched(rt_watched),
    .snp_release_valid(snp_release_valid),
    .snp_release_index(snp_release_index),
    .snp_hold_valid(snp_hold_valid),
    .snp_hold_index(snp_hold_index),
    .snp_mark(snp_mark),
    .m_snprsp_valid(m_snprsp_valid),
    .m_snprsp_ready(m_snprsp_ready),
    .m_snprsp_opcode(m_snprsp_opcode),
    .m_snprsp_id(m_snprsp_id),
    .m_snprsp_home(m_snprsp_home),
    .snp_retire_valid(snp_retire_valid),
    .snp_retire_held(snp_retire_held),
    .stage_valid_reg(stage_valid_reg),
    .write_hit_reg(write_hit_reg),
    .queue_count_reg(queue_count_reg)
);
