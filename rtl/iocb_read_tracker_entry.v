// State of one read tracker.
module iocb_read_tracker_entry #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter ID_WIDTH = 8
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_line,
    alloc_home,
    alloc_opcode,
    alloc_rtype,
    alloc_nosnoop,
    alloc_sent,
    alloc_passed,
    alloc_mark,
    may_issue,
    order_point,
    device_go,
    send_valid,
    sent_valid,
    mark,
    commit_valid,
    commit_line,
    rsp_valid,
    rsp_opcode,
    rsp_error,
    dat_valid,
    dat_poison,
    dat_error,
    regrant_valid,
    release_valid,
    timeout_tick,
    atomic_sent,
    atomic_bsent,
    atomic_done_taken,
    report_read,
    report_poison,
    report_timeout,
    request,
    request_opcode,
    request_attr,
    request_allow_retry,
    line,
    home,
    watched,
    ready,
    resp,
    poison,
    zero_data,
    data_accept,
    answer_device,
    finish,
    err_read,
    err_poison,
    err_timeout,
    atomic_done,
    alloc_id,
    alloc_tag,
    id,
    tag,
    hold_writes,
    hold_waiting_writes
);

  `include "iocb_defs.vh"

  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_FREE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_WAIT = 3'd1;  // request to send
  localparam [STATE_WIDTH-1:0] STATE_PENDING = 3'd2;  // answer outstanding
  localparam [STATE_WIDTH-1:0] STATE_RETRY = 3'd3;  // waiting for a credit grant
  localparam [STATE_WIDTH-1:0] STATE_DONE = 3'd4;  // answer in

  localparam KIND_WIDTH = 2;
  localparam [KIND_WIDTH-1:0] KIND_READ = 2'd0;
  localparam [KIND_WIDTH-1:0] KIND_CLEAN = 2'd1;
  localparam [KIND_WIDTH-1:0] KIND_INVALIDATE = 2'd2;
  localparam [KIND_WIDTH-1:0] KIND_ATOMIC = 2'd3;

  localparam TICK_WIDTH = 2;
  localparam [TICK_WIDTH-1:0] TICK_LAST = 2'd2;  // the next tick is the third

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [LINE_ADDR_WIDTH-1:0] alloc_line;
  input wire [IOCB_HOME_WIDTH-1:0] alloc_home;
  input wire [IOCB_OPCODE_WIDTH-1:0] alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] alloc_rtype;
  input wire alloc_nosnoop;
  input wire alloc_sent;  // taken straight into the request register
  input wire alloc_passed;  // ordering point passed at allocation
  input wire alloc_mark;  // own commit or ATOMIC of the line in this cycle
  input wire may_issue;
  input wire order_point;
  input wire device_go;
  input wire send_valid;
  input wire sent_valid;
  input wire mark;
  input wire commit_valid;
  input wire [LINE_ADDR_WIDTH-1:0] commit_line;
  input wire rsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] rsp_opcode;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] rsp_error;
  input wire dat_valid;
  input wire dat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] dat_error;
  input wire regrant_valid;
  input wire release_valid;
  input wire timeout_tick;
  input wire atomic_sent;  // the ATOMIC message has left
  input wire atomic_bsent;  // B handshake of the atomic
  input wire atomic_done_taken;
  input wire report_read;
  input wire report_poison;
  input wire report_timeout;
  output wire request;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] request_opcode;
  output wire [IOCB_ATTR_WIDTH-1:0] request_attr;
  output wire request_allow_retry;
  output wire [LINE_ADDR_WIDTH-1:0] line;
  output wire [IOCB_HOME_WIDTH-1:0] home;
  output wire watched;
  output wire ready;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] resp;
  output wire poison;
  output wire zero_data;
  output wire data_accept;
  output wire answer_device;
  output wire finish;
  output wire err_read;
  output wire err_poison;
  output wire err_timeout;
  output wire atomic_done;  // result or timeout for the write tracker
  input wire [ID_WIDTH-1:0] alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] alloc_tag;
  output wire [ID_WIDTH-1:0] id;
  output wire [IOCB_TAG_WIDTH-1:0] tag;
  output wire hold_writes;  // writes of the line wait for this read's answer
  output wire hold_waiting_writes;  // and those that cannot commit at once wait while it is watched

  function [IOCB_AXI_RESP_WIDTH-1:0] fabric_resp;
    input [IOCB_FAB_ERROR_WIDTH-1:0] error;
    begin
      case (error)
        IOCB_FAB_OK: fabric_resp = IOCB_RESP_OKAY;
        IOCB_FAB_NONEXISTENT: fabric_resp = IOCB_RESP_DECERR;
        default: fabric_resp = IOCB_RESP_SLVERR;
      endcase
    end
  endfunction

  // STATE
  reg [STATE_WIDTH-1:0] state_reg;
  reg [STATE_WIDTH-1:0] state_next;
  reg [KIND_WIDTH-1:0] kind_reg;
  reg device_reg;
  reg noncoherent_reg;
  reg nosnoop_reg;
  reg [LINE_ADDR_WIDTH-1:0] line_reg;
  reg [IOCB_HOME_WIDTH-1:0] home_reg;
  reg allow_retry_reg;
  reg allow_retry_next;
  reg passed_reg;  // ordering point seen
  reg passed_next;
  reg watched_reg;
  reg watched_next;
  reg marked_reg;
  reg marked_next;
  reg replay_reg;
  reg replay_next;
  reg timed_out_reg;
  reg timed_out_next;
  reg released_reg;
  reg released_next;
  reg [TICK_WIDTH-1:0] tick_reg;
  reg [TICK_WIDTH-1:0] tick_next;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_next;
  reg poison_reg;
  reg poison_next;
  reg zero_reg;
  reg zero_next;
  reg ready_reg;
  reg ready_next;
  reg err_read_reg;
  reg err_read_next;
  reg err_poison_reg;
  reg err_poison_next;
  reg err_timeout_reg;
  reg err_timeout_next;
  reg bsent_reg;
  reg bsent_next;
  reg done_reg;
  reg done_next;

  // DECODE
  wire [KIND_WIDTH-1:0] alloc_kind;
  wire alloc_sent_watched;
  wire passed_now;
  wire order_event;
  wire commit_hit;
  wire mark_now;
  wire waiting;
  wire answer;
  wire keep_answer;
  wire retry;
  wire regrant;
  wire timeout_now;
  wire send_watched;
  wire send_once;
  wire gate;
  wire error_pending;
  wire busy;
  wire [IOCB_FAB_ERROR_WIDTH-1:0] answer_error;
  wire [IOCB_AXI_RESP_WIDTH-1:0] answer_resp;
  wire is_atomic;
  wire [KIND_WIDTH-1:0] kind_next;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] opcode;

  assign alloc_kind = (alloc_opcode == IOCB_AXOP_CLEAN) ? KIND_CLEAN :
      (alloc_opcode == IOCB_AXOP_INVALIDATE) ? KIND_INVALIDATE :
      (alloc_opcode == IOCB_AXOP_NORMAL) ? KIND_READ : KIND_ATOMIC;
  assign is_atomic = kind_reg == KIND_ATOMIC;

  // Allocation
  // The entry is written one cycle after rt_alloc, from the group copy, with
  // the bypass decision made then. A mark of that cycle is taken here.
  assign alloc_sent_watched = (alloc_kind == KIND_READ) & ~alloc_passed;

  assign busy = state_reg != STATE_FREE;
  assign passed_now = passed_reg | order_point;
  assign order_event = busy & ~passed_reg & order_point;
  assign commit_hit = commit_valid & (line_reg == commit_line);
  assign mark_now = watched_reg & (mark | commit_hit);

  assign waiting = (state_reg == STATE_PENDING) | (state_reg == STATE_RETRY);
  assign answer = (state_reg == STATE_PENDING) &
      (dat_valid | (rsp_valid & (rsp_opcode == IOCB_RSP_COMPLETION)));
  assign keep_answer = answer & ~timed_out_reg;
  assign retry = (state_reg == STATE_PENDING) & allow_retry_reg & rsp_valid &
      (rsp_opcode == IOCB_RSP_RETRY);
  assign regrant = (state_reg == STATE_RETRY) & regrant_valid;
  assign timeout_now = waiting & ~timed_out_reg & ~answer & timeout_tick & (tick_reg == TICK_LAST);
  assign answer_error = dat_valid ? dat_error : rsp_error;
  assign answer_resp = fabric_resp(answer_error);
  assign error_pending = err_read_reg | err_poison_reg | err_timeout_reg | done_reg;
  assign kind_next = alloc_valid ? alloc_kind : kind_reg;

  // REQUEST
  always @* begin
    case (kind_reg)
      KIND_CLEAN: opcode = IOCB_REQ_CLEAN;
      KIND_INVALIDATE: opcode = IOCB_REQ_INVALIDATE;
      default: begin
        if (device_reg) begin
          opcode = IOCB_REQ_READ_DEVICE;
        end else if (passed_now) begin
          opcode = IOCB_REQ_READ_ONCE;
        end else begin
          opcode = IOCB_REQ_READ_WATCHED;
        end
      end
    endcase
  end

  // Send conditions
  // An atomic has no request of its own. Its ATOMIC message leaves from the
  // write tracker.
  // A replay waits until the errors of the answer it replaces are reported,
  // so that a report never stands for two answers.
  assign gate = may_issue & ~is_atomic & ~err_read_reg & ~err_poison_reg &
      (device_reg ? (device_go & passed_now) : ((kind_reg == KIND_READ) | passed_now));

  assign send_watched = send_valid & (opcode == IOCB_REQ_READ_WATCHED);
  assign send_once = send_valid & ~send_watched;

  // NEXT STATE
  always @* begin
    state_next = state_reg;
    allow_retry_next = allow_retry_reg;
    passed_next = passed_now;
    watched_next = watched_reg;
    marked_next = marked_reg | mark_now;
    replay_next = replay_reg;
    timed_out_next = timed_out_reg;
    released_next = released_reg | release_valid;
    tick_next = tick_reg;
    resp_next = resp_reg;
    poison_next = poison_reg;
    zero_next = zero_reg;
    err_read_next = err_read_reg & ~report_read;
    err_poison_next = err_poison_reg & ~report_poison;
    err_timeout_next = err_timeout_reg & ~report_timeout;
    bsent_next = bsent_reg | atomic_bsent;
    done_next = (done_reg & ~atomic_done_taken) | (is_atomic & (keep_answer | timeout_now));

    // Watch and replay
    if (order_event) begin
      watched_next = 1'b0;
      marked_next  = 1'b0;
      if (watched_reg & (marked_reg | mark_now)) begin
        replay_next = 1'b1;
      end
    end

    // A pick is made only when its request can leave in the next cycle, so
    // the watch starts with the handshake on m_rreq. A snapshot sent after
    // the ordering point is fresh and settles any mark.
    if (send_valid) begin
      watched_next = send_watched;
    end
    if (send_once) begin
      marked_next = 1'b0;
      replay_next = 1'b0;
    end

    // Timeout
    // The wait starts when the request leaves on m_rreq, so a tick seen
    // while it was still queued is dropped.
    if (waiting & timeout_tick & ~timed_out_reg & (tick_reg != TICK_LAST)) begin
      tick_next = tick_reg + 1'b1;
    end
    if (sent_valid | atomic_sent) begin
      tick_next = {TICK_WIDTH{1'b0}};
    end
    if (timeout_now) begin
      timed_out_next = 1'b1;
      watched_next = 1'b0;
      marked_next = 1'b0;
      replay_next = 1'b0;
      resp_next = IOCB_RESP_SLVERR;
      poison_next = 1'b0;
      zero_next = 1'b1;
      err_timeout_next = 1'b1;
    end

    // Answer
    if (keep_answer) begin
      resp_next   = answer_resp;
      poison_next = dat_valid & dat_poison;
      zero_next   = ~dat_valid | (kind_reg == KIND_CLEAN) | (kind_reg == KIND_INVALIDATE);
    end

    // Transitions
    case (state_reg)
      STATE_WAIT: begin
        if (send_valid | atomic_sent) begin
          state_next = STATE_PENDING;
        end
      end
      STATE_PENDING: begin
        if (retry) begin
          state_next = STATE_RETRY;
        end else if (answer) begin
          allow_retry_next = 1'b1;
          state_next = (replay_next & ~timed_out_reg) ? STATE_WAIT : STATE_DONE;
        end
      end
      STATE_RETRY: begin
        if (regrant) begin
          allow_retry_next = 1'b0;
          state_next = STATE_WAIT;
        end
      end
      STATE_DONE: begin
        if (finish) begin
          state_next = STATE_FREE;
        end else if (replay_next) begin
          state_next = STATE_WAIT;
        end
      end
      default: begin
        state_next = STATE_FREE;
      end
    endcase

    // Allocation
    if (alloc_valid) begin
      state_next = alloc_sent ? STATE_PENDING : STATE_WAIT;
      allow_retry_next = alloc_kind != KIND_ATOMIC;
      passed_next = alloc_passed;
      watched_next = alloc_sent & alloc_sent_watched;
      marked_next = alloc_sent & alloc_sent_watched & alloc_mark;
      replay_next = 1'b0;
      timed_out_next = 1'b0;
      released_next = 1'b0;
      tick_next = {TICK_WIDTH{1'b0}};
      resp_next = IOCB_RESP_OKAY;
      poison_next = 1'b0;
      zero_next = 1'b0;
      err_read_next = 1'b0;
      err_poison_next = 1'b0;
      err_timeout_next = 1'b0;
      bsent_next = 1'b0;
      done_next = 1'b0;
    end

    // The R beat of an atomic follows its B handshake. A line that timed
    // out still waits for its ordering point.
    ready_next = (state_next != STATE_FREE) & passed_next &
        (timed_out_next | ((state_next == STATE_DONE) & ~replay_next)) &
        ((kind_next != KIND_ATOMIC) | bsent_next);

    // Every answer is logged when it arrives, one that a replay replaces
    // too. The line's R beats take only the last answer.
    if (keep_answer) begin
      err_read_next   = err_read_next | (answer_resp != IOCB_RESP_OKAY);
      err_poison_next = err_poison_next | (dat_valid & dat_poison);
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_FREE;
      allow_retry_reg <= 1'b1;
      passed_reg <= 1'b0;
      watched_reg <= 1'b0;
      marked_reg <= 1'b0;
      replay_reg <= 1'b0;
      timed_out_reg <= 1'b0;
      released_reg <= 1'b0;
      tick_reg <= {TICK_WIDTH{1'b0}};
      resp_reg <= IOCB_RESP_OKAY;
      poison_reg <= 1'b0;
      zero_reg <= 1'b0;
      ready_reg <= 1'b0;
      err_read_reg <= 1'b0;
      err_poison_reg <= 1'b0;
      err_timeout_reg <= 1'b0;
      bsent_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      allow_retry_reg <= allow_retry_next;
      passed_reg <= passed_next;
      watched_reg <= watched_next;
      marked_reg <= marked_next;
      replay_reg <= replay_next;
      timed_out_reg <= timed_out_next;
      released_reg <= released_next;
      tick_reg <= tick_next;
      resp_reg <= resp_next;
      poison_reg <= poison_next;
      zero_reg <= zero_next;
      ready_reg <= ready_next;
      err_read_reg <= err_read_next;
      err_poison_reg <= err_poison_next;
      err_timeout_reg <= err_timeout_next;
      bsent_reg <= bsent_next;
      done_reg <= done_next;
    end
  end

  // FIELDS
  always @(posedge clk) begin
    if (!rst_n) begin
      kind_reg <= KIND_READ;
      device_reg <= 1'b0;
      noncoherent_reg <= 1'b0;
      nosnoop_reg <= 1'b0;
      line_reg <= {LINE_ADDR_WIDTH{1'b0}};
      home_reg <= {IOCB_HOME_WIDTH{1'b0}};
    end else if (alloc_valid) begin
      kind_reg <= alloc_kind;
      device_reg <= alloc_rtype == IOCB_RTYPE_DEVICE;
      noncoherent_reg <= alloc_rtype == IOCB_RTYPE_NONCOHERENT;
      nosnoop_reg <= alloc_nosnoop;
      line_reg <= alloc_line;
      home_reg <= alloc_home;
    end
  end

  // OUTPUTS
  assign request = (state_reg == STATE_WAIT) & gate;
  assign request_opcode = opcode;
  assign request_attr[IOCB_ATTR_NOSNOOP_BIT] = nosnoop_reg;
  assign request_attr[IOCB_ATTR_NONCOHERENT_BIT] = noncoherent_reg;
  assign request_attr[IOCB_ATTR_DEVICE_BIT] = device_reg;
  assign request_allow_retry = allow_retry_reg;
  assign line = line_reg;
  assign home = home_reg;
  assign watched = watched_reg;
  assign ready = ready_reg;
  assign resp = resp_reg;
  assign poison = poison_reg;
  assign zero_data = zero_reg;
  assign data_accept = keep_answer & dat_valid;
  assign answer_device = answer & device_reg;
  assign finish = (released_reg | release_valid) & (state_reg == STATE_DONE) & ~error_pending;
  assign err_read = err_read_reg;
  assign err_poison = err_poison_reg;
  assign err_timeout = err_timeout_reg;
  assign atomic_done = done_reg;

  // REPORT FIELDS
  reg [ID_WIDTH-1:0] id_reg;
  reg [IOCB_TAG_WIDTH-1:0] tag_reg;

  always @(posedge clk) begin
    if (alloc_valid) begin
      id_reg  <= alloc_id;
      tag_reg <= alloc_tag;
    end
  end

  assign id  = id_reg;
  assign tag = tag_reg;

  // WRITE HOLD
  // A read that still waits on an older write of its line is left out,
  // because the writes it would hold wait for that write too. A timed-out
  // read holds them until its late answer, as a device read keeps its turn
  // until then and the home must not hold that answer behind a grant.
  assign hold_writes = may_issue & ~is_atomic &
      ((state_reg == STATE_WAIT) | (state_reg == STATE_PENDING) | (state_reg == STATE_RETRY));

  // A watched read may still be marked and replay at its ordering point,
  // and the home holds the replay while the bridge owns the line. A write
  // that may commit as soon as it is granted leaves that hold within its own
  // commit, but a write that waits for older writes of its list could keep
  // the replay behind them, so such a write also waits while the read is
  // watched.
  assign hold_waiting_writes = may_issue & ~is_atomic & watched_reg;

endmodule
