// State of one write tracker from allocation until it is free again.
module iocb_write_tracker_entry #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter ID_WIDTH = 8,
    parameter B_INDEX_WIDTH = 7,
    parameter RT_INDEX_WIDTH = 8
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_line,
    alloc_home,
    alloc_rtype,
    alloc_nosnoop,
    alloc_poison,
    alloc_bidx,
    alloc_opcode,
    alloc_rt_index,
    alloc_id,
    alloc_tag,
    line_done_valid,
    line_done_full,
    may_request,
    may_commit,
    probe_start,
    probe_done,
    probe_pass,
    send_valid,
    launch_valid,
    rsp_valid,
    rsp_opcode,
    rsp_error,
    dat_valid,
    dat_poison,
    dat_error,
    regrant_valid,
    release_valid,
    commit_valid,
    device_issue_valid,
    retire_valid,
    atomic_done_valid,
    atomic_done_resp,
    ack_taken,
    ack_sending,
    write_back_pending,
    report_grant,
    report_poison_in,
    report_poison_out,
    report_completion,
    report_timeout,
    report_protocol,
    report_protocol_data,
    timeout_tick,
    busy,
    line,
    id,
    tag,
    home,
    bidx,
    resp,
    full,
    attr,
    wb_poison,
    probe_want,
    request,
    request_allow_retry,
    granted,
    device_ready,
    atomic_ready,
    atomic,
    rt_index,
    data_expected,
    answer_device,
    ack_pending,
    err_grant,
    err_poison_in,
    err_poison_out,
    err_completion,
    err_timeout,
    err_protocol,
    err_protocol_data,
    finish
);

  `include "iocb_defs.vh"

  localparam STATE_WIDTH = 4;
  localparam [STATE_WIDTH-1:0] STATE_FREE = 4'd0;
  localparam [STATE_WIDTH-1:0] STATE_FILL = 4'd1;  // W beats still arriving
  localparam [STATE_WIDTH-1:0] STATE_ASK = 4'd2;  // first request, allow_retry 1
  localparam [STATE_WIDTH-1:0] STATE_SENT = 4'd3;
  localparam [STATE_WIDTH-1:0] STATE_RETRIED = 4'd4;
  localparam [STATE_WIDTH-1:0] STATE_RESEND = 4'd5;  // after the credit grant, allow_retry 0
  localparam [STATE_WIDTH-1:0] STATE_GRANTED = 4'd6;
  localparam [STATE_WIDTH-1:0] STATE_DEVICE_WAIT = 4'd7;
  localparam [STATE_WIDTH-1:0] STATE_DEVICE_SENT = 4'd8;
  localparam [STATE_WIDTH-1:0] STATE_RETIRE = 4'd9;  // device write waiting for the retire port
  localparam [STATE_WIDTH-1:0] STATE_DRAIN = 4'd10;  // retired, reports or ack still pending
  localparam [STATE_WIDTH-1:0] STATE_ATOMIC_WAIT = 4'd11;
  localparam [STATE_WIDTH-1:0] STATE_ATOMIC_SENT = 4'd12;  // result comes to the read tracker

  localparam TICK_COUNT_WIDTH = 2;
  localparam [TICK_COUNT_WIDTH-1:0] TICKS_TO_TIMEOUT = 2'd2;  // third tick times out
  localparam [TICK_COUNT_WIDTH-1:0] TICKS_REPORTED = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [LINE_ADDR_WIDTH-1:0] alloc_line;
  input wire [IOCB_HOME_WIDTH-1:0] alloc_home;
  input wire [IOCB_RTYPE_WIDTH-1:0] alloc_rtype;
  input wire alloc_nosnoop;
  input wire alloc_poison;
  input wire [B_INDEX_WIDTH-1:0] alloc_bidx;
  input wire [IOCB_OPCODE_WIDTH-1:0] alloc_opcode;
  input wire [RT_INDEX_WIDTH-1:0] alloc_rt_index;  // atomics only
  input wire [ID_WIDTH-1:0] alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] alloc_tag;
  input wire line_done_valid;
  input wire line_done_full;
  input wire may_request;
  input wire may_commit;
  input wire probe_start;
  input wire probe_done;
  input wire probe_pass;  // no older read of the line is waiting for its answer
  input wire send_valid;
  input wire launch_valid;
  input wire rsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] rsp_opcode;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] rsp_error;
  input wire dat_valid;
  input wire dat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] dat_error;
  input wire regrant_valid;
  input wire release_valid;
  input wire commit_valid;
  input wire device_issue_valid;
  input wire retire_valid;
  input wire atomic_done_valid;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] atomic_done_resp;
  input wire ack_taken;
  input wire ack_sending;  // acknowledgement waits in the output register
  input wire write_back_pending;
  input wire report_grant;
  input wire report_poison_in;
  input wire report_poison_out;
  input wire report_completion;
  input wire report_timeout;
  input wire report_protocol;
  input wire report_protocol_data;
  input wire timeout_tick;
  output wire busy;
  output wire [LINE_ADDR_WIDTH-1:0] line;
  output wire [ID_WIDTH-1:0] id;
  output wire [IOCB_TAG_WIDTH-1:0] tag;
  output wire [IOCB_HOME_WIDTH-1:0] home;
  output wire [B_INDEX_WIDTH-1:0] bidx;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] resp;
  output wire full;
  output wire [IOCB_ATTR_WIDTH-1:0] attr;
  output wire wb_poison;
  output wire probe_want;
  output wire request;
  output wire request_allow_retry;
  output wire granted;
  output wire device_ready;
  output wire atomic_ready;
  output wire [IOCB_OPCODE_WIDTH-1:0] atomic;  // zero for a write
  output wire [RT_INDEX_WIDTH-1:0] rt_index;
  output wire data_expected;  // GRANT_DATA at the port now is taken next cycle
  output wire answer_device;
  output wire ack_pending;
  output wire err_grant;
  output wire err_poison_in;
  output wire err_poison_out;
  output wire err_completion;
  output wire err_timeout;
  output wire err_protocol;
  output wire err_protocol_data;
  output wire finish;

  function automatic [IOCB_AXI_RESP_WIDTH-1:0] mapped_resp;
    input [IOCB_FAB_ERROR_WIDTH-1:0] code;
    begin
      case (code)
        IOCB_FAB_OK: mapped_resp = IOCB_RESP_OKAY;
        IOCB_FAB_NONEXISTENT: mapped_resp = IOCB_RESP_DECERR;
        default: mapped_resp = IOCB_RESP_SLVERR;
      endcase
    end
  endfunction

  // DECERR over SLVERR over OKAY, which is the numeric order of the codes.
  function automatic [IOCB_AXI_RESP_WIDTH-1:0] worse_resp;
    input [IOCB_AXI_RESP_WIDTH-1:0] first;
    input [IOCB_AXI_RESP_WIDTH-1:0] second;
    begin
      worse_resp = (first > second) ? first : second;
    end
  endfunction

  // STATE
  reg [STATE_WIDTH-1:0] state_reg;
  reg [STATE_WIDTH-1:0] state_next;
  reg busy_reg;
  reg device_reg;
  reg full_reg;
  reg nosnoop_reg;
  reg noncoherent_reg;
  reg aw_poison_reg;
  reg sent_own_data_reg;
  reg sent_allow_retry_reg;
  reg grant_bad_reg;  // grant data poisoned or grant error
  reg grant_bad_next;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_next;
  reg [TICK_COUNT_WIDTH-1:0] ticks_reg;
  reg [TICK_COUNT_WIDTH-1:0] ticks_next;
  reg launched_reg;
  reg ack_pending_reg;
  reg err_grant_reg;
  reg err_poison_in_reg;
  reg err_poison_out_reg;
  reg err_completion_reg;
  reg err_timeout_reg;
  reg err_protocol_reg;
  reg err_protocol_data_reg;  // an unexpected data message can meet an unexpected response
  reg [LINE_ADDR_WIDTH-1:0] line_reg;
  reg [ID_WIDTH-1:0] id_reg;
  reg [IOCB_TAG_WIDTH-1:0] tag_reg;
  reg [IOCB_HOME_WIDTH-1:0] home_reg;
  reg [B_INDEX_WIDTH-1:0] bidx_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] atomic_reg;
  reg [RT_INDEX_WIDTH-1:0] rt_index_reg;
  wire alloc_atomic;
  wire [STATE_WIDTH-1:0] filled_state;

  // ANSWERS
  wire waits_grant;
  wire waits_grant_data;
  wire waits_retry;
  wire waits_completion;
  wire take_grant;
  wire take_grant_data;
  wire take_retry;
  wire take_completion;
  wire rsp_unexpected;
  wire dat_unexpected;
  wire answered;
  wire waiting;
  wire reports_pending;
  wire drain_pending;

  assign waits_grant = (state_reg == STATE_SENT) & ~sent_own_data_reg;
  assign waits_grant_data = (state_reg == STATE_SENT) & sent_own_data_reg;
  assign waits_retry = (state_reg == STATE_SENT) & sent_allow_retry_reg;
  assign waits_completion = state_reg == STATE_DEVICE_SENT;

  assign take_grant = rsp_valid & (rsp_opcode == IOCB_RSP_GRANT) & waits_grant;
  assign take_retry = rsp_valid & (rsp_opcode == IOCB_RSP_RETRY) & waits_retry;
  assign take_completion = rsp_valid & (rsp_opcode == IOCB_RSP_COMPLETION) & waits_completion;
  assign take_grant_data = dat_valid & waits_grant_data;
  assign rsp_unexpected = rsp_valid & ~take_grant & ~take_retry & ~take_completion;
  assign dat_unexpected = dat_valid & ~take_grant_data;

  assign answered = take_grant | take_grant_data | take_completion;
  assign waiting = launched_reg & ((state_reg == STATE_SENT) | (state_reg == STATE_RETRIED) |
      (state_reg == STATE_RESEND) | (state_reg == STATE_DEVICE_SENT));

  assign reports_pending = ack_pending_reg | ack_sending | err_grant_reg | err_poison_in_reg |
      err_poison_out_reg | err_completion_reg | err_timeout_reg | err_protocol_reg |
      err_protocol_data_reg;

  // The transaction ID stays in use until the write-back has left, because
  // the home matches a write-back by its ID.
  assign drain_pending = reports_pending | write_back_pending;

  assign alloc_atomic = iocb_is_atomic(alloc_opcode);
  assign filled_state = device_reg ? STATE_DEVICE_WAIT :
      (atomic_reg != {IOCB_OPCODE_WIDTH{1'b0}}) ? STATE_ATOMIC_WAIT : STATE_ASK;

  // NEXT STATE
  always @* begin
    state_next = state_reg;
    grant_bad_next = grant_bad_reg;
    resp_next = resp_reg;

    case (state_reg)
      STATE_FILL: begin
        if (line_done_valid) begin
          state_next = filled_state;
        end
      end
      STATE_ASK: begin
        if (send_valid) begin
          state_next = STATE_SENT;
        end
      end
      STATE_SENT: begin
        if (take_grant) begin
          state_next = STATE_GRANTED;
          grant_bad_next = rsp_error != IOCB_FAB_OK;
          resp_next = mapped_resp(rsp_error);
        end else if (take_grant_data) begin
          state_next = STATE_GRANTED;
          grant_bad_next = dat_poison | (dat_error != IOCB_FAB_OK);
          resp_next = worse_resp(
              mapped_resp(dat_error), dat_poison ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY
          );
        end else if (take_retry) begin
          state_next = STATE_RETRIED;
        end
      end
      STATE_RETRIED: begin
        if (regrant_valid) begin
          state_next = STATE_RESEND;
        end
      end
      STATE_RESEND: begin
        if (send_valid) begin
          state_next = STATE_SENT;
        end
      end
      STATE_GRANTED: begin
        if (commit_valid) begin
          state_next = STATE_DRAIN;  // a commit retires in its own cycle
        end else if (release_valid) begin
          // The grant is given back unused, so its data, poison and error go
          // with it and the next grant decides the line result.
          state_next = STATE_ASK;
          grant_bad_next = 1'b0;
          resp_next = IOCB_RESP_OKAY;
        end
      end
      STATE_DEVICE_WAIT: begin
        if (device_issue_valid) begin
          state_next = STATE_DEVICE_SENT;
        end
      end
      STATE_DEVICE_SENT: begin
        if (take_completion) begin
          state_next = STATE_RETIRE;
          resp_next = mapped_resp(rsp_error);
        end
      end
      STATE_ATOMIC_WAIT: begin
        if (device_issue_valid) begin
          state_next = STATE_ATOMIC_SENT;
        end
      end
      STATE_ATOMIC_SENT: begin
        if (atomic_done_valid) begin
          state_next = STATE_RETIRE;
          resp_next = atomic_done_resp;
        end
      end
      STATE_RETIRE: begin
        if (retire_valid) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (!drain_pending) begin
          state_next = STATE_FREE;
        end
      end
      default: begin
        state_next = state_reg;
      end
    endcase

    if (alloc_valid) begin
      state_next = !line_done_valid ? STATE_FILL :
          (alloc_rtype == IOCB_RTYPE_DEVICE) ? STATE_DEVICE_WAIT :
          alloc_atomic ? STATE_ATOMIC_WAIT : STATE_ASK;
      grant_bad_next = 1'b0;
      resp_next = IOCB_RESP_OKAY;
    end
  end

  // TIMEOUT
  // A wait starts when the request or device write leaves for the fabric
  // port and lasts through a RETRY until the resend leaves. The count
  // saturates once the timeout is reported, so a wait is logged once.
  wire timeout_event;

  always @* begin
    ticks_next = ticks_reg;
    if (launch_valid) begin
      ticks_next = {TICK_COUNT_WIDTH{1'b0}};
    end else if (waiting && timeout_tick && !answered && ticks_reg != TICKS_REPORTED) begin
      ticks_next = ticks_reg + 1'b1;
    end
  end

  assign timeout_event = waiting & timeout_tick & ~answered & ~launch_valid &
      (ticks_reg == TICKS_TO_TIMEOUT);

  // ERROR EVENTS
  wire event_grant;
  wire event_poison_in;
  wire event_poison_out;
  wire event_completion;
  wire event_timeout;
  wire event_protocol;
  wire event_protocol_data;

  assign event_grant = (take_grant & (rsp_error != IOCB_FAB_OK)) |
      (take_grant_data & (dat_error != IOCB_FAB_OK));
  assign event_poison_in = take_grant_data & dat_poison;
  assign event_poison_out = (commit_valid | device_issue_valid) & aw_poison_reg;
  assign event_completion = take_completion & (rsp_error != IOCB_FAB_OK);
  assign event_timeout = timeout_event;
  assign event_protocol = rsp_unexpected;
  assign event_protocol_data = dat_unexpected;

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_FREE;
      busy_reg <= 1'b0;
      device_reg <= 1'b0;
      full_reg <= 1'b0;
      nosnoop_reg <= 1'b0;
      noncoherent_reg <= 1'b0;
      aw_poison_reg <= 1'b0;
      atomic_reg <= {IOCB_OPCODE_WIDTH{1'b0}};
      sent_own_data_reg <= 1'b0;
      sent_allow_retry_reg <= 1'b0;
      grant_bad_reg <= 1'b0;
      resp_reg <= IOCB_RESP_OKAY;
      ticks_reg <= {TICK_COUNT_WIDTH{1'b0}};
      launched_reg <= 1'b0;
      ack_pending_reg <= 1'b0;
      err_grant_reg <= 1'b0;
      err_poison_in_reg <= 1'b0;
      err_poison_out_reg <= 1'b0;
      err_completion_reg <= 1'b0;
      err_timeout_reg <= 1'b0;
      err_protocol_reg <= 1'b0;
      err_protocol_data_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      grant_bad_reg <= grant_bad_next;
      resp_reg <= resp_next;
      ticks_reg <= ticks_next;

      if (alloc_valid || (granted && release_valid)) begin
        launched_reg <= 1'b0;
      end else if (launch_valid) begin
        launched_reg <= 1'b1;
      end

      if (alloc_valid) begin
        busy_reg <= 1'b1;
      end else if (retire_valid) begin
        busy_reg <= 1'b0;
      end

      if (alloc_valid) begin
        device_reg <= alloc_rtype == IOCB_RTYPE_DEVICE;
        nosnoop_reg <= alloc_nosnoop;
        noncoherent_reg <= alloc_rtype == IOCB_RTYPE_NONCOHERENT;
        aw_poison_reg <= alloc_poison;
        atomic_reg <= alloc_atomic ? alloc_opcode : {IOCB_OPCODE_WIDTH{1'b0}};
      end

      if (line_done_valid) begin
        full_reg <= line_done_full;
      end

      if (send_valid) begin
        sent_own_data_reg <= ~full_reg;
        sent_allow_retry_reg <= state_reg == STATE_ASK;
      end

      ack_pending_reg <= (ack_pending_reg & ~ack_taken) | take_grant | take_grant_data;
      err_grant_reg <= (err_grant_reg & ~report_grant) | event_grant;
      err_poison_in_reg <= (err_poison_in_reg & ~report_poison_in) | event_poison_in;
      err_poison_out_reg <= (err_poison_out_reg & ~report_poison_out) | event_poison_out;
      err_completion_reg <= (err_completion_reg & ~report_completion) | event_completion;
      err_timeout_reg <= (err_timeout_reg & ~report_timeout) | event_timeout;
      err_protocol_reg <= (err_protocol_reg & ~report_protocol) | event_protocol;
      err_protocol_data_reg <= (err_protocol_data_reg & ~report_protocol_data) | event_protocol_data;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg <= alloc_line;
      id_reg <= alloc_id;
      tag_reg <= alloc_tag;
      home_reg <= alloc_home;
      bidx_reg <= alloc_bidx;
      rt_index_reg <= alloc_rt_index;
    end
  end

  // READ PROBE
  // An ownership request waits for a pass from the read probe, which the
  // entry keeps through a RETRY and loses when a snoop releases the grant.
  reg probing_reg;
  reg pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      probing_reg <= 1'b0;
      pass_reg <= 1'b0;
    end else if (alloc_valid) begin
      probing_reg <= 1'b0;
      pass_reg <= 1'b0;
    end else begin
      if (probe_start) begin
        probing_reg <= 1'b1;
      end else if (probe_done) begin
        probing_reg <= 1'b0;
      end

      if (granted && release_valid) begin
        pass_reg <= 1'b0;
      end else if (probing_reg && probe_pass) begin
        pass_reg <= 1'b1;
      end
    end
  end

  assign probe_want = ((state_reg == STATE_FILL) | (state_reg == STATE_ASK)) & ~device_reg &
      (atomic_reg == {IOCB_OPCODE_WIDTH{1'b0}}) & may_request & ~pass_reg & ~probing_reg;

  // OUTPUTS
  assign busy = busy_reg;
  assign line = line_reg;
  assign id = id_reg;
  assign tag = tag_reg;
  assign home = home_reg;
  assign bidx = bidx_reg;
  assign resp = resp_reg;
  assign full = full_reg;
  assign attr[IOCB_ATTR_NOSNOOP_BIT] = nosnoop_reg;
  assign attr[IOCB_ATTR_NONCOHERENT_BIT] = noncoherent_reg;
  assign attr[IOCB_ATTR_DEVICE_BIT] = device_reg;
  assign wb_poison = aw_poison_reg | grant_bad_reg;
  assign request = ((state_reg == STATE_ASK) & may_request & pass_reg) |
      (state_reg == STATE_RESEND);
  assign request_allow_retry = state_reg == STATE_ASK;
  assign granted = state_reg == STATE_GRANTED;
  assign device_ready = (state_reg == STATE_DEVICE_WAIT) & may_commit;
  assign atomic_ready = (state_reg == STATE_ATOMIC_WAIT) & may_commit & may_request;
  assign atomic = atomic_reg;
  assign rt_index = rt_index_reg;
  assign data_expected = waits_grant_data & ~take_grant_data & ~take_retry;
  assign answer_device = take_completion;
  assign ack_pending = ack_pending_reg;
  assign err_grant = err_grant_reg;
  assign err_poison_in = err_poison_in_reg;
  assign err_poison_out = err_poison_out_reg;
  assign err_completion = err_completion_reg;
  assign err_timeout = err_timeout_reg;
  assign err_protocol = err_protocol_reg;
  assign err_protocol_data = err_protocol_data_reg;
  assign finish = (state_reg == STATE_DRAIN) & ~drain_pending;

endmodule
