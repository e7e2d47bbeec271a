// TIMELY ENVIRONMENT OF THE READ TRACKER
// Bounds on the answers and turns that the read tracker waits for. A bound
// of N means that the event comes at the latest in the Nth cycle of the wait,
// counting the first cycle in which the wait is visible. A device read waits
// in the device order for the device reads allocated before it, so its turn
// bound starts once every older device read has its answer.
module iocb_read_timely_env #(
    parameter READ_TRACKERS = 4,
    parameter ANSWER_BOUND = 2,  // home answer after the request or ATOMIC leaves
    parameter GRANT_BOUND = 1,  // credit grant after RETRY
    parameter READY_BOUND = 1,  // m_rreq_ready, m_rreq_spare and m_atomic_done_ready
    parameter ORDER_BOUND = 3,  // ordering point, may_issue, device turn, ATOMIC message
    parameter RELEASE_BOUND = 2,  // release after the line is ready
    parameter B_BOUND = 2  // B of an atomic after its result is taken
) (
    clk,
    rst_n,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_may_issue,
    rt_order_point,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    answer_device,
    atomic_sent_valid,
    atomic_sent_index,
    atomic_bsent_valid,
    atomic_bsent_index,
    atomic_done_taken,
    m_atomic_done_valid,
    m_atomic_done_ready,
    m_rreq_valid,
    m_rreq_ready,
    m_rreq_spare,
    s_rrsp_valid,
    s_rrsp_index,
    s_rrsp_error,
    s_rdat_valid,
    s_rdat_index,
    s_rdat_poison,
    s_rdat_error,
    s_rregrant_valid,
    s_rregrant_index,
    rt_ready,
    rt_release_valid,
    rt_release_index,
    in_use,
    asked,
    retried,
    atomic_owed,
    released,
    device_open,
    timeout_tick,
    device_older_clear,
    device_older_stray,
    b_owed
);

  `include "iocb_defs.vh"

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam WAIT_WIDTH = 4;
  localparam [WAIT_WIDTH-1:0] WAIT_TOP = {WAIT_WIDTH{1'b1}};

  input logic clk;
  input logic rst_n;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input logic [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input logic [READ_TRACKERS-1:0] rt_may_issue;
  input logic [READ_TRACKERS-1:0] rt_order_point;
  input logic dev_go_valid;
  input logic dev_go_write;
  input logic [RT_INDEX_WIDTH-1:0] dev_go_index;
  input logic [READ_TRACKERS-1:0] answer_device;
  input logic atomic_sent_valid;
  input logic [RT_INDEX_WIDTH-1:0] atomic_sent_index;
  input logic atomic_bsent_valid;
  input logic [RT_INDEX_WIDTH-1:0] atomic_bsent_index;
  input logic [READ_TRACKERS-1:0] atomic_done_taken;
  input logic m_atomic_done_valid;
  input logic m_atomic_done_ready;
  input logic m_rreq_valid;
  input logic m_rreq_ready;
  input logic m_rreq_spare;
  input logic s_rrsp_valid;
  input logic [RT_INDEX_WIDTH-1:0] s_rrsp_index;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] s_rrsp_error;
  input logic s_rdat_valid;
  input logic [RT_INDEX_WIDTH-1:0] s_rdat_index;
  input logic s_rdat_poison;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] s_rdat_error;
  input logic s_rregrant_valid;
  input logic [RT_INDEX_WIDTH-1:0] s_rregrant_index;
  input logic [READ_TRACKERS-1:0] rt_ready;
  input logic rt_release_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_release_index;
  input logic [READ_TRACKERS-1:0] in_use;
  input logic [READ_TRACKERS-1:0] asked;
  input logic [READ_TRACKERS-1:0] retried;
  input logic [READ_TRACKERS-1:0] atomic_owed;
  input logic [READ_TRACKERS-1:0] released;
  input logic timeout_tick;
  output logic [READ_TRACKERS-1:0] device_open;
  output logic [READ_TRACKERS-1:0] device_older_clear;
  output logic [READ_TRACKERS-1:0] device_older_stray;  // older device reads recorded for no open one
  output logic [READ_TRACKERS-1:0] b_owed;

  function automatic logic [WAIT_WIDTH-1:0] step(input logic run, input logic [WAIT_WIDTH-1:0] count);
    step = !run ? '0 : (count == WAIT_TOP) ? count : count + 1'b1;
  endfunction

  // ALLOCATION
  logic kind_defined;

  assign kind_defined = rt_alloc_opcode == IOCB_AXOP_NORMAL || rt_alloc_opcode == IOCB_AXOP_CLEAN ||
      rt_alloc_opcode == IOCB_AXOP_INVALIDATE || iocb_is_atomic(rt_alloc_opcode);

  read_opcode_defined :
  assume property (@(posedge clk) !(rt_alloc_valid && !kind_defined));
  read_atomic_not_device :
  assume property (@(posedge clk)
      !(rt_alloc_valid && iocb_is_atomic(rt_alloc_opcode) && rt_alloc_rtype == IOCB_RTYPE_DEVICE));
  read_mapped :
  assume property (@(posedge clk) !(rt_alloc_valid && rt_alloc_rtype == IOCB_RTYPE_UNMAPPED));

  // TIMEOUT TICKS
  // A tick comes every TIMEOUT x 256 cycles, so ticks are at least 256
  // cycles apart and no wait bounded here can time out.
  logic [7:0] since_tick;

  always_ff @(posedge clk) begin
    if (!rst_n || timeout_tick) begin
      since_tick <= '0;
    end else if (since_tick != 8'hff) begin
      since_tick <= since_tick + 1'b1;
    end
  end

  ticks_apart :
  assume property (@(posedge clk) !(timeout_tick && since_tick != 8'hff));

  // ERROR-FREE ANSWERS
  // Error reports are picked lowest tracker first, so a tracker's report can
  // wait as long as lower trackers keep receiving errors. Answers carry no
  // error code and no poison here.
  answers_clean :
  assume property (@(posedge clk)
      !(s_rrsp_valid && s_rrsp_error != IOCB_FAB_OK) &&
      !(s_rdat_valid && (s_rdat_error != IOCB_FAB_OK || s_rdat_poison)));

  // SHARED PORTS
  logic [WAIT_WIDTH-1:0] rreq_wait;
  logic [WAIT_WIDTH-1:0] spare_wait;
  logic [WAIT_WIDTH-1:0] done_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rreq_wait <= '0;
      spare_wait <= '0;
      done_wait <= '0;
    end else begin
      rreq_wait <= step(m_rreq_valid && !m_rreq_ready, rreq_wait);
      spare_wait <= step(!m_rreq_spare, spare_wait);
      done_wait <= step(m_atomic_done_valid && !m_atomic_done_ready, done_wait);
    end
  end

  rreq_ready_in_time :
  assume property (@(posedge clk) !(m_rreq_valid && rreq_wait >= READY_BOUND - 1 && !m_rreq_ready));
  rreq_spare_in_time :
  assume property (@(posedge clk) !(spare_wait >= READY_BOUND - 1 && !m_rreq_spare));
  done_ready_in_time :
  assume property (@(posedge clk)
      !(m_atomic_done_valid && done_wait >= READY_BOUND - 1 && !m_atomic_done_ready));

  // DEVICE ORDER
  logic [READ_TRACKERS-1:0] device_waiting;  // device read in use without its answer

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic alloc_here;
      logic device;  // device read without its answer
      logic [READ_TRACKERS-1:0] device_older;
      logic owed;
      logic [WAIT_WIDTH-1:0] order_wait;
      logic [WAIT_WIDTH-1:0] turn_wait;
      logic [WAIT_WIDTH-1:0] answer_wait;
      logic [WAIT_WIDTH-1:0] grant_wait;
      logic [WAIT_WIDTH-1:0] release_wait;
      logic [WAIT_WIDTH-1:0] b_wait;
      logic answer_here;
      logic bsent_here;

      assign alloc_here = rt_alloc_valid && rt_alloc_index == INDEX;
      assign answer_here = (s_rrsp_valid && s_rrsp_index == INDEX) ||
          (s_rdat_valid && s_rdat_index == INDEX);
      assign bsent_here = atomic_bsent_valid && atomic_bsent_index == INDEX;
      assign device_waiting[tracker] = in_use[tracker] && device;
      assign device_older_clear[tracker] = device_older == '0;
      assign device_open[tracker] = device;
      assign b_owed[tracker] = owed;
      assign device_older_stray[tracker] = device_older != '0 && !device;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          device <= 1'b0;
          device_older <= '0;
          owed <= 1'b0;
          order_wait <= '0;
          turn_wait <= '0;
          answer_wait <= '0;
          grant_wait <= '0;
          release_wait <= '0;
          b_wait <= '0;
        end else begin
          if (alloc_here) begin
            device <= rt_alloc_rtype == IOCB_RTYPE_DEVICE;
            device_older <= (rt_alloc_rtype == IOCB_RTYPE_DEVICE) ? device_waiting & ~answer_device : '0;
          end else begin
            device <= device && !answer_device[tracker];
            device_older <= (device && !answer_device[tracker]) ? device_older & device_waiting & ~answer_device : '0;
          end
          owed <= !alloc_here && !bsent_here && (owed || atomic_done_taken[tracker]);
          order_wait <= step(in_use[tracker] && !alloc_here, order_wait);
          turn_wait <= step(device && device_older == '0 && !alloc_here, turn_wait);
          answer_wait <= step(asked[tracker] && !answer_here, answer_wait);
          grant_wait <= step(retried[tracker] && !(s_rregrant_valid && s_rregrant_index == INDEX),
                             grant_wait);
          release_wait <= step(rt_ready[tracker] && !released[tracker] &&
                               !(rt_release_valid && rt_release_index == INDEX), release_wait);
          b_wait <= step(owed && !bsent_here, b_wait);
        end
      end

      // ORDERING POINT, DEVICE TURN AND ATOMIC MESSAGE
      // The ordering table keeps may_issue and the ordering point once set,
      // so both are required in every cycle from the bound on.
      order_in_time :
      assume property (@(posedge clk)
          !(in_use[tracker] && order_wait >= ORDER_BOUND - 1 &&
            !(rt_may_issue[tracker] && rt_order_point[tracker])));
      turn_in_time :
      assume property (@(posedge clk)
          !(device && device_older == '0 && turn_wait >= ORDER_BOUND - 1 &&
            !(dev_go_valid && !dev_go_write && dev_go_index == INDEX)));
      atomic_sent_in_time :
      assume property (@(posedge clk)
          !(atomic_owed[tracker] && order_wait >= ORDER_BOUND - 1 &&
            !(atomic_sent_valid && atomic_sent_index == INDEX)));

      // FABRIC ANSWERS
      answer_in_time :
      assume property (@(posedge clk) !(asked[tracker] && answer_wait >= ANSWER_BOUND - 1 && !answer_here));
      grant_in_time :
      assume property (@(posedge clk)
          !(retried[tracker] && grant_wait >= GRANT_BOUND - 1 &&
            !(s_rregrant_valid && s_rregrant_index == INDEX)));

      // REORDER UNIT AND B
      release_in_time :
      assume property (@(posedge clk)
          !(rt_ready[tracker] && !released[tracker] && release_wait >= RELEASE_BOUND - 1 &&
            !(rt_release_valid && rt_release_index == INDEX)));
      b_in_time :
      assume property (@(posedge clk) !(owed && b_wait >= B_BOUND - 1 && !bsent_here));
    end
  endgenerate

endmodule

// READ TRACKER PROGRESS
// A tracker counts its age from rt_alloc, and a device read from the answer
// of the last older device read if that comes later.
module iocb_read_progress_checker #(
    parameter READ_TRACKERS = 4,
    parameter FREE_BOUND = 26
) (
    clk,
    rst_n,
    rt_alloc_valid,
    rt_alloc_index,
    in_use,
    device_older_clear
);

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam AGE_WIDTH = $clog2(FREE_BOUND + 2);

  input logic clk;
  input logic rst_n;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic [READ_TRACKERS-1:0] in_use;
  input logic [READ_TRACKERS-1:0] device_older_clear;

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic [AGE_WIDTH-1:0] age;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          age <= '0;
        end else if ((rt_alloc_valid && rt_alloc_index == INDEX) || !device_older_clear[tracker]) begin
          age <= 1'b1;
        end else if (in_use[tracker] && age <= FREE_BOUND) begin
          age <= age + 1'b1;
        end
      end

      read_freed_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) !(in_use[tracker] && age > FREE_BOUND));
    end
  endgenerate

endmodule

// READ PROGRESS HELPERS
// Induction helpers of the progress proof. Each states the converse of a
// helper of iocb_read_state_checker, so that no tracker waits for an answer,
// credit grant or ATOMIC message that the home model will never send.
module iocb_read_progress_helpers #(
    parameter READ_TRACKERS = 4
) (
    clk,
    rst_n,
    state_flat,
    atomic,
    device_flat,
    alloc_device,
    done_flat,
    entry_alloc,
    in_use,
    asked,
    retried,
    atomic_owed,
    device_open,
    device_older_stray,
    bsent_flat,
    timed_out_flat,
    b_owed,
    rreq_valid,
    rreq_index
);

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_FREE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_WAIT = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_PENDING = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_RETRY = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_DONE = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic [READ_TRACKERS*STATE_WIDTH-1:0] state_flat;
  input logic [READ_TRACKERS-1:0] atomic;
  input logic [READ_TRACKERS-1:0] device_flat;
  input logic [READ_TRACKERS-1:0] alloc_device;  // allocation seen by the entry is a device read
  input logic [READ_TRACKERS-1:0] done_flat;
  input logic [READ_TRACKERS-1:0] entry_alloc;
  input logic [READ_TRACKERS-1:0] in_use;
  input logic [READ_TRACKERS-1:0] asked;
  input logic [READ_TRACKERS-1:0] retried;
  input logic [READ_TRACKERS-1:0] atomic_owed;
  input logic [READ_TRACKERS-1:0] device_open;
  input logic [READ_TRACKERS-1:0] device_older_stray;
  input logic [READ_TRACKERS-1:0] bsent_flat;
  input logic [READ_TRACKERS-1:0] timed_out_flat;
  input logic [READ_TRACKERS-1:0] b_owed;
  input logic rreq_valid;
  input logic [RT_INDEX_WIDTH-1:0] rreq_index;

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic [STATE_WIDTH-1:0] state;

      assign state = state_flat[tracker*STATE_WIDTH+:STATE_WIDTH];

      read_pending_asked :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(state == STATE_PENDING && !asked[tracker] && !(rreq_valid && rreq_index == INDEX)));
      read_retry_retried :
      assert property (@(posedge clk) disable iff (!rst_n) !(state == STATE_RETRY && !retried[tracker]));
      read_atomic_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(state == STATE_WAIT && atomic[tracker] && !atomic_owed[tracker]));
      read_done_atomic :
      assert property (@(posedge clk) disable iff (!rst_n) !(done_flat[tracker] && !atomic[tracker]));
      read_device_open :
      assert property (@(posedge clk) disable iff (!rst_n)
          device_open[tracker] == (in_use[tracker] && (entry_alloc[tracker] ? alloc_device[tracker] :
            device_flat[tracker] && state != STATE_FREE && state <= STATE_RETRY)));
      read_device_older_open :
      assert property (@(posedge clk) disable iff (!rst_n) !device_older_stray[tracker]);
      read_atomic_b_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(atomic[tracker] && !entry_alloc[tracker] && state != STATE_FREE &&
            (state == STATE_DONE || timed_out_flat[tracker]) && !done_flat[tracker] &&
            !bsent_flat[tracker] && !b_owed[tracker]));
    end
  endgenerate

endmodule
