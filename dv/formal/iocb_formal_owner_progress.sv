// TIMELY ENVIRONMENT OF THE WRITE TRACKER
// Bounds on the answers and ready signals that a write tracker waits for. A
// bound of N means that the event comes at the latest in the Nth cycle of the
// wait, counting the first cycle in which the wait is visible. Device writes
// and atomics are not allocated, because their turn and result come from
// units outside this proof.
module iocb_owner_timely_env #(
    parameter WRITE_TRACKERS = 4,
    parameter LINE_ADDR_WIDTH = 4,
    parameter ANSWER_BOUND = 3,  // grant or RETRY after the request leaves, line free
    parameter GRANT_BOUND = 2,  // credit grant after RETRY
    parameter READY_BOUND = 2,  // m_wreq_ready, m_wb_ready and data credits
    parameter PROBE_BOUND = 3,  // read probe result after the probe leaves
    parameter WB_CREDITS = 8  // data credits that cover every claim of the write-back queues
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_busy,
    wt_line_flat,
    wt_may_request,
    wt_reads_in,
    wt_may_commit,
    wt_retire_valid,
    wt_retire_index,
    m_wreq_valid,
    m_wreq_ready,
    m_wb_valid,
    m_wb_ready,
    m_wb_credits,
    s_wrsp_valid,
    s_wrsp_index,
    s_wdat_valid,
    s_wdat_index,
    s_wregrant_valid,
    s_wregrant_index,
    wt_probe_valid,
    wt_probe_index,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked,
    probe_outstanding,
    filling,
    asked,
    retried,
    holding,
    going
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam WAIT_WIDTH = 4;
  localparam [WAIT_WIDTH-1:0] WAIT_TOP = {WAIT_WIDTH{1'b1}};

  input logic clk;
  input logic rst_n;
  input logic wt_alloc_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input logic [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input logic [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input logic [WRITE_TRACKERS-1:0] wt_busy;
  input logic [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input logic [WRITE_TRACKERS-1:0] wt_may_request;
  input logic [WRITE_TRACKERS-1:0] wt_reads_in;
  input logic [WRITE_TRACKERS-1:0] wt_may_commit;
  input logic wt_retire_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input logic m_wreq_valid;
  input logic m_wreq_ready;
  input logic m_wb_valid;
  input logic m_wb_ready;
  input logic [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;
  input logic s_wrsp_valid;
  input logic [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  input logic s_wdat_valid;
  input logic [WT_INDEX_WIDTH-1:0] s_wdat_index;
  input logic s_wregrant_valid;
  input logic [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  input logic wt_probe_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_probe_index;
  input logic rt_probe_valid;
  input logic [WT_INDEX_WIDTH-1:0] rt_probe_index;
  input logic rt_probe_blocked;
  output logic [WRITE_TRACKERS-1:0] probe_outstanding;  // left on wt_probe, no result yet
  input logic [WRITE_TRACKERS-1:0] filling;
  input logic [WRITE_TRACKERS-1:0] asked;
  input logic [WRITE_TRACKERS-1:0] retried;
  input logic [WRITE_TRACKERS-1:0] holding;
  output logic [WRITE_TRACKERS-1:0] going;  // data in and predecessors retired

  function automatic logic [WAIT_WIDTH-1:0] step(input logic run, input logic [WAIT_WIDTH-1:0] count);
    step = !run ? '0 : (count == WAIT_TOP) ? count : count + 1'b1;
  endfunction

  // ALLOCATION
  write_not_device :
  assume property (@(posedge clk) !(wt_alloc_valid && wt_alloc_rtype == IOCB_RTYPE_DEVICE));
  write_not_atomic :
  assume property (@(posedge clk) !(wt_alloc_valid && iocb_is_atomic(wt_alloc_opcode)));

  // SHARED PORTS
  logic [WAIT_WIDTH-1:0] wreq_wait;
  logic [WAIT_WIDTH-1:0] wb_wait;
  logic [WAIT_WIDTH-1:0] credit_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wreq_wait <= '0;
      wb_wait <= '0;
      credit_wait <= '0;
    end else begin
      wreq_wait <= step(m_wreq_valid && !m_wreq_ready, wreq_wait);
      wb_wait <= step(!m_wb_ready, wb_wait);
      credit_wait <= step(m_wb_credits < WB_CREDITS, credit_wait);
    end
  end

  wreq_ready_in_time :
  assume property (@(posedge clk) !(m_wreq_valid && wreq_wait >= READY_BOUND - 1 && !m_wreq_ready));
  wb_ready_in_time :
  assume property (@(posedge clk) !(wb_wait >= READY_BOUND - 1 && !m_wb_ready));
  credits_in_time :
  assume property (@(posedge clk) !(credit_wait >= READY_BOUND - 1 && m_wb_credits < WB_CREDITS));

  genvar tracker;
  genvar other;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic retire_here;
      logic answer_here;
      logic [WRITE_TRACKERS-1:0] line_taken;  // another tracker of the line holds or asks for it
      logic [WAIT_WIDTH-1:0] answer_wait;
      logic [WAIT_WIDTH-1:0] grant_wait;
      logic probe_here;
      logic probe_answer_here;
      logic probe_outstanding_reg;
      logic [WAIT_WIDTH-1:0] probe_wait;
      logic going_reg;
      logic request_kept;
      logic commit_kept;

      assign retire_here = wt_retire_valid && wt_retire_index == INDEX;
      assign answer_here = (s_wrsp_valid && s_wrsp_index == INDEX) ||
          (s_wdat_valid && s_wdat_index == INDEX);
      assign going[tracker] = going_reg;
      assign probe_here = wt_probe_valid && wt_probe_index == INDEX;
      assign probe_answer_here = rt_probe_valid && rt_probe_index == INDEX;
      assign probe_outstanding[tracker] = probe_outstanding_reg;

      for (other = 0; other < WRITE_TRACKERS; other = other + 1) begin : g_other
        if (other == tracker) begin : g_self
          assign line_taken[other] = 1'b0;
        end else begin : g_pair
          assign line_taken[other] = holding[other] &&
              wt_line_flat[other*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] ==
              wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH];

          // The line list of the ordering table gives may_request only to
          // the oldest live write of a line, so no other live tracker of
          // the line asks for it or holds it meanwhile.
          line_request_alone :
          assume property (@(posedge clk)
              !(wt_may_request[tracker] && wt_busy[tracker] && wt_busy[other] &&
                (wt_may_request[other] || holding[other] || asked[other] || retried[other]) &&
                wt_line_flat[other*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] ==
                wt_line_flat[tracker*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH]));
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          going_reg <= 1'b0;
          request_kept <= 1'b0;
          commit_kept <= 1'b0;
          answer_wait <= '0;
          grant_wait <= '0;
          probe_outstanding_reg <= 1'b0;
          probe_wait <= '0;
        end else begin
          probe_outstanding_reg <= probe_here || (probe_outstanding_reg && !probe_answer_here);
          probe_wait <= step(probe_outstanding_reg && !probe_answer_here, probe_wait);
          going_reg <= !retire_here && !(wt_alloc_valid && wt_alloc_index == INDEX) &&
              (going_reg || (wt_busy[tracker] && !filling[tracker] &&
                             wt_may_request[tracker] && wt_may_commit[tracker]));
          request_kept <= !retire_here && !(wt_alloc_valid && wt_alloc_index == INDEX) &&
              (request_kept || (wt_busy[tracker] && wt_may_request[tracker]));
          commit_kept <= !retire_here && !(wt_alloc_valid && wt_alloc_index == INDEX) &&
              (commit_kept || (wt_busy[tracker] && wt_may_commit[tracker]));
          answer_wait <= step(asked[tracker] && !answer_here && line_taken == '0, answer_wait);
          grant_wait <= step(retried[tracker] && !(s_wregrant_valid && s_wregrant_index == INDEX),
                             grant_wait);
        end
      end

      // ORDERING TABLE
      // The waits of a live write only shrink, so both bits stay set until
      // its retire once they are set.
      request_bit_kept :
      assume property (@(posedge clk) !(request_kept && !wt_may_request[tracker]));
      commit_bit_kept :
      assume property (@(posedge clk) !(commit_kept && !wt_may_commit[tracker]));
      going_bits_kept :
      assume property (@(posedge clk) !(going_reg && !(wt_may_request[tracker] && wt_may_commit[tracker])));

      // READ PROBE
      reads_in_timely :
      assume property (@(posedge clk) wt_reads_in[tracker]);

      // Every probe is answered once, within PROBE_BOUND cycles, and a
      // write that is going has no older read of its line left to wait for.
      probe_answer_probed :
      assume property (@(posedge clk) !(probe_answer_here && !probe_outstanding_reg));
      probe_in_time :
      assume property (@(posedge clk)
          !(probe_outstanding_reg && probe_wait >= PROBE_BOUND - 1 && !probe_answer_here));
      probe_pass_when_going :
      assume property (@(posedge clk) !(probe_answer_here && going_reg && rt_probe_blocked));

      // FABRIC ANSWERS
      // The home holds a request while another tracker owns the line (H4),
      // so the answer bound starts once the line is free.
      answer_in_time :
      assume property (@(posedge clk)
          !(asked[tracker] && line_taken == '0 && answer_wait >= ANSWER_BOUND - 1 && !answer_here));
      grant_in_time :
      assume property (@(posedge clk)
          !(retried[tracker] && grant_wait >= GRANT_BOUND - 1 &&
            !(s_wregrant_valid && s_wregrant_index == INDEX)));
    end
  endgenerate

endmodule

// WRITE TRACKER PROGRESS
// A tracker counts from the first cycle in which its line's data is in and
// both may_request and may_commit are set. No release reaches it from then
// on, so it passes ASK, SENT, RETRIED, RESEND, SENT and GRANTED at most once
// each, and each stage has its own bound. The bound of the whole wait is
// their sum, and the induction rests on the wait staying within the stages
// passed plus the time in the current one.
module iocb_owner_progress_checker #(
    parameter WRITE_TRACKERS = 4,
    parameter PROBE_BOUND = 11,  // ASK without a pass until the pass
    parameter REQUEST_BOUND = 7,  // ASK with a pass, or RESEND, until the request is in the register
    parameter SENT_BOUND = 11,  // SENT until the answer is taken
    parameter RETRIED_BOUND = 3,  // RETRIED until the credit grant is taken
    parameter COMMIT_BOUND = 10,  // GRANTED until the commit
    parameter WRITE_BACK_BOUND = 7,  // retire until the write-back of a held line leaves
    parameter RETIRE_BOUND = PROBE_BOUND + 2 * REQUEST_BOUND + 2 * SENT_BOUND + RETRIED_BOUND +
        COMMIT_BOUND
) (
    clk,
    rst_n,
    state_flat,
    pass,
    device,
    atomic,
    wt_busy,
    holding,
    going
);

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] STATE_ASK = 4'd2;
  localparam [STATE_WIDTH-1:0] STATE_SENT = 4'd3;
  localparam [STATE_WIDTH-1:0] STATE_RETRIED = 4'd4;
  localparam [STATE_WIDTH-1:0] STATE_RESEND = 4'd5;
  localparam [STATE_WIDTH-1:0] STATE_GRANTED = 4'd6;
  localparam [STATE_WIDTH-1:0] STATE_DRAIN = 4'd10;
  localparam WAIT_WIDTH = $clog2(RETIRE_BOUND + 2);

  input logic clk;
  input logic rst_n;
  input logic [WRITE_TRACKERS*STATE_WIDTH-1:0] state_flat;
  input logic [WRITE_TRACKERS-1:0] pass;  // from the read probe
  input logic [WRITE_TRACKERS-1:0] device;
  input logic [WRITE_TRACKERS-1:0] atomic;  // nonzero atomic opcode
  input logic [WRITE_TRACKERS-1:0] wt_busy;
  input logic [WRITE_TRACKERS-1:0] holding;
  input logic [WRITE_TRACKERS-1:0] going;

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      logic [STATE_WIDTH-1:0] state;
      logic [STATE_WIDTH-1:0] state_prev;
      logic going_prev;
      logic pass_prev;
      logic retried_seen;
      logic [WAIT_WIDTH-1:0] waited;
      logic [WAIT_WIDTH-1:0] stage_reg;
      logic [WAIT_WIDTH-1:0] stage;
      logic [WAIT_WIDTH-1:0] passed;  // bound of the stages before the current one
      logic [WAIT_WIDTH-1:0] held_after_retire;

      assign state = state_flat[tracker*STATE_WIDTH+:STATE_WIDTH];
      assign stage = (going_prev && state == state_prev && pass[tracker] == pass_prev) ?
          stage_reg + 1'b1 : 1'b1;

      always_comb begin
        case (state)
          STATE_ASK: passed = pass[tracker] ? PROBE_BOUND : '0;
          STATE_SENT:
          passed = retried_seen ? PROBE_BOUND + 2 * REQUEST_BOUND + SENT_BOUND + RETRIED_BOUND :
              PROBE_BOUND + REQUEST_BOUND;
          STATE_RETRIED: passed = PROBE_BOUND + REQUEST_BOUND + SENT_BOUND;
          STATE_RESEND: passed = PROBE_BOUND + REQUEST_BOUND + SENT_BOUND + RETRIED_BOUND;
          STATE_GRANTED: passed = PROBE_BOUND + 2 * REQUEST_BOUND + 2 * SENT_BOUND + RETRIED_BOUND;
          default: passed = '0;
        endcase
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !going[tracker]) begin
          waited <= 1'b1;
        end else if (waited <= RETIRE_BOUND) begin
          waited <= waited + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          state_prev <= '0;
          going_prev <= 1'b0;
          pass_prev <= 1'b0;
          retried_seen <= 1'b0;
          stage_reg <= '0;
          held_after_retire <= '0;
        end else begin
          held_after_retire <= !(holding[tracker] && !wt_busy[tracker]) ? '0 :
              (held_after_retire > WRITE_BACK_BOUND) ? held_after_retire : held_after_retire + 1'b1;
          state_prev <= state;
          going_prev <= going[tracker];
          pass_prev <= pass[tracker];
          retried_seen <= going[tracker] && (retried_seen || state == STATE_RETRIED);
          stage_reg <= (stage > RETIRE_BOUND) ? RETIRE_BOUND + 1 : stage;
        end
      end

      write_retired_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) !(going[tracker] && waited > RETIRE_BOUND));

      // STAGES
      write_probe_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && state == STATE_ASK && !pass[tracker] && stage > PROBE_BOUND));
      write_request_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && ((state == STATE_ASK && pass[tracker]) || state == STATE_RESEND) &&
            stage > REQUEST_BOUND));
      write_answer_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && state == STATE_SENT && stage > SENT_BOUND));
      write_regrant_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && state == STATE_RETRIED && stage > RETRIED_BOUND));
      write_commit_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && state == STATE_GRANTED && stage > COMMIT_BOUND));
      // The home answers a request for a line only after the write-back of
      // the line's last owner has left, so that wait is bounded here too.
      write_back_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) held_after_retire < WRITE_BACK_BOUND);
      write_waited_in_stages :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && waited > passed + stage));
      // No device write or atomic is allocated in this proof.
      write_no_device_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          (state <= STATE_GRANTED || state == STATE_DRAIN) && !device[tracker] && !atomic[tracker]);
      write_going_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(going[tracker] && !(state >= STATE_ASK && state <= STATE_GRANTED)) &&
          !(going[tracker] && retried_seen && state < STATE_RETRIED && state != STATE_SENT));
    end
  endgenerate

endmodule

// WRITE-BACK ORDER
// Induction helper of the progress proof. The start order queue holds one
// entry for each write-back in the normal and reserved queues, in the order
// they were started, with its reserved bit.
module iocb_owner_progress_helpers #(
    parameter ORDER_DEPTH = 6,
    parameter ORDER_COUNT_WIDTH = 3,
    parameter QUEUE_COUNT_WIDTH = 2
) (
    clk,
    rst_n,
    order_storage,
    order_read_pointer,
    order_write_pointer,
    order_count,
    order_flags,
    normal_count,
    reserved_count,
    reserved_read_pointer,
    reserved_write_pointer,
    reserved_flags
);

  localparam POINTER_WIDTH = $clog2(ORDER_DEPTH);

  input logic clk;
  input logic rst_n;
  input logic [ORDER_DEPTH-1:0] order_storage;
  input logic [POINTER_WIDTH-1:0] order_read_pointer;
  input logic [POINTER_WIDTH-1:0] order_write_pointer;
  input logic [ORDER_COUNT_WIDTH-1:0] order_count;
  input logic [1:0] order_flags;  // m_valid_reg, s_ready_reg
  input logic [QUEUE_COUNT_WIDTH-1:0] normal_count;
  input logic [QUEUE_COUNT_WIDTH-1:0] reserved_count;
  input logic [1:0] reserved_read_pointer;
  input logic [1:0] reserved_write_pointer;
  input logic [1:0] reserved_flags;

  logic [ORDER_COUNT_WIDTH-1:0] reserved_in_order;

  always_comb begin
    reserved_in_order = '0;
    for (int slot = 0; slot < ORDER_DEPTH; slot++) begin
      if (slot < order_count) begin
        reserved_in_order = reserved_in_order +
            order_storage[(order_read_pointer + slot) % ORDER_DEPTH];
      end
    end
  end

  write_back_order_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_count == normal_count + reserved_count && reserved_in_order == reserved_count &&
      order_read_pointer < ORDER_DEPTH);
  write_back_queues_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_write_pointer < ORDER_DEPTH &&
      order_write_pointer == (order_read_pointer + order_count) % ORDER_DEPTH &&
      order_flags[1] == (order_count != 0) &&
      reserved_count <= 3 && reserved_read_pointer < 3 && reserved_write_pointer < 3 &&
      reserved_write_pointer == (reserved_read_pointer + reserved_count) % 3 &&
      reserved_flags[1] == (reserved_count != 0));

endmodule

// READ PROBE
// Induction helper of the progress proof. A write has a probe in flight
// exactly while its probe is in one stage of the loop through the timely
// environment: the probe register, the environment, or the result copy.
module iocb_owner_probe_helpers #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
    rst_n,
    probing,
    pass,
    wt_probe_valid,
    wt_probe_index,
    probe_outstanding,
    result_valid,
    result_lane
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input logic clk;
  input logic rst_n;
  input logic [WRITE_TRACKERS-1:0] probing;
  input logic [WRITE_TRACKERS-1:0] pass;
  input logic wt_probe_valid;
  input logic [WT_INDEX_WIDTH-1:0] wt_probe_index;
  input logic [WRITE_TRACKERS-1:0] probe_outstanding;
  input logic result_valid;
  input logic [WT_INDEX_WIDTH-1:0] result_lane;

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic in_register;
      logic in_result;

      assign in_register = wt_probe_valid && wt_probe_index == INDEX;
      assign in_result = result_valid && result_lane == INDEX;

      probe_in_one_stage :
      assert property (@(posedge clk) disable iff (!rst_n)
          probing[tracker] == (in_register || probe_outstanding[tracker] || in_result) &&
          !(in_register && probe_outstanding[tracker]) && !(in_register && in_result) &&
          !(probe_outstanding[tracker] && in_result) && !(pass[tracker] && probing[tracker]));
    end
  endgenerate

endmodule
