module iocb_fabric_port_checker #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    m_fab_link_req,
    m_fab_link_ack,
    m_fab_rreq_valid,
    m_fab_rreq_opcode,
    m_fab_rreq_txn,
    m_fab_rreq_home,
    m_fab_rreq_addr,
    m_fab_rreq_mask,
    m_fab_rreq_allow_retry,
    m_fab_rreq_credit,
    m_fab_wreq_valid,
    m_fab_wreq_opcode,
    m_fab_wreq_txn,
    m_fab_wreq_home,
    m_fab_wreq_addr,
    m_fab_wreq_allow_retry,
    m_fab_wreq_credit,
    m_fab_dat_valid,
    m_fab_dat_opcode,
    m_fab_dat_txn,
    m_fab_dat_home,
    m_fab_dat_addr,
    m_fab_dat_mask,
    m_fab_dat_data,
    m_fab_dat_poison,
    m_fab_dat_comp,
    m_fab_dat_atomic,
    m_fab_dat_credit,
    m_fab_rsp_valid,
    m_fab_rsp_opcode,
    m_fab_rsp_txn,
    m_fab_rsp_snoop_id,
    m_fab_rsp_home,
    m_fab_rsp_credit,
    s_fab_snp_valid,
    s_fab_snp_opcode,
    s_fab_snp_id,
    s_fab_snp_home,
    s_fab_snp_addr,
    s_fab_snp_credit,
    s_fab_rsp_valid,
    s_fab_rsp_opcode,
    s_fab_rsp_txn,
    s_fab_rsp_home,
    s_fab_rsp_class,
    s_fab_rsp_error,
    s_fab_rsp_credit,
    s_fab_dat_valid,
    s_fab_dat_opcode,
    s_fab_dat_txn,
    s_fab_dat_error,
    s_fab_dat_poison,
    s_fab_dat_data,
    s_fab_dat_credit,
    s_wreq_valid,
    s_wreq_ready,
    s_wreq_opcode,
    s_wreq_index,
    s_wreq_home,
    s_wreq_line,
    s_wreq_allow_retry,
    s_wb_valid,
    s_wb_ready,
    s_wb_opcode,
    s_wb_index,
    s_wb_home,
    s_wb_line,
    s_wb_mask,
    s_wb_data,
    s_wb_poison,
    s_wb_comp,
    s_wb_reserved,
    s_wb_atomic,
    s_wb_rt_index,
    s_ack_valid,
    s_ack_ready,
    s_ack_index,
    s_ack_home,
    m_wrsp_valid,
    m_wrsp_opcode,
    m_wrsp_index,
    m_wrsp_error,
    m_wregrant_valid,
    m_wregrant_index,
    m_wdat_valid,
    m_wdat_index,
    m_wdat_data,
    m_wdat_poison,
    m_wdat_error,
    s_rreq_valid,
    s_rreq_ready,
    s_rreq_opcode,
    s_rreq_index,
    s_rreq_home,
    s_rreq_line,
    s_rreq_mask,
    s_rreq_allow_retry,
    m_rrsp_valid,
    m_rrsp_opcode,
    m_rrsp_index,
    m_rrsp_error,
    m_rregrant_valid,
    m_rregrant_index,
    m_rdat_valid,
    m_rdat_index,
    m_rdat_data,
    m_rdat_poison,
    m_rdat_error,
    m_snp_valid,
    m_snp_opcode,
    m_snp_id,
    m_snp_home,
    m_snp_line,
    s_snprsp_valid,
    s_snprsp_ready,
    s_snprsp_opcode,
    s_snprsp_id,
    s_snprsp_home,
    snp_retire_valid,
    snp_retire_held,
    link_up,
    err_valid,
    err_type
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam int CREDIT_MAX = (1 << IOCB_CREDIT_WIDTH) - 1;
  localparam int IDLE_SETTLE = IOCB_RSP_IN_CREDITS + IOCB_DAT_IN_CREDITS + 8;

  input logic clk;
  input logic rst_n;
  input logic m_fab_link_req;
  input logic m_fab_link_ack;
  input logic m_fab_rreq_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rreq_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] m_fab_rreq_txn;
  input logic [IOCB_HOME_WIDTH-1:0] m_fab_rreq_home;
  input logic [LINE_ADDR_WIDTH-1:0] m_fab_rreq_addr;
  input logic [IOCB_LINE_BYTES-1:0] m_fab_rreq_mask;
  input logic m_fab_rreq_allow_retry;
  input logic m_fab_rreq_credit;
  input logic m_fab_wreq_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_wreq_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] m_fab_wreq_txn;
  input logic [IOCB_HOME_WIDTH-1:0] m_fab_wreq_home;
  input logic [LINE_ADDR_WIDTH-1:0] m_fab_wreq_addr;
  input logic m_fab_wreq_allow_retry;
  input logic m_fab_wreq_credit;
  input logic m_fab_dat_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_dat_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] m_fab_dat_txn;
  input logic [IOCB_HOME_WIDTH-1:0] m_fab_dat_home;
  input logic [LINE_ADDR_WIDTH-1:0] m_fab_dat_addr;
  input logic [IOCB_LINE_BYTES-1:0] m_fab_dat_mask;
  input logic [IOCB_LINE_WIDTH-1:0] m_fab_dat_data;
  input logic m_fab_dat_poison;
  input logic m_fab_dat_comp;
  input logic [IOCB_OPCODE_WIDTH-1:0] m_fab_dat_atomic;
  input logic m_fab_dat_credit;
  input logic m_fab_rsp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rsp_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] m_fab_rsp_txn;
  input logic [IOCB_SNOOP_ID_WIDTH-1:0] m_fab_rsp_snoop_id;
  input logic [IOCB_HOME_WIDTH-1:0] m_fab_rsp_home;
  input logic m_fab_rsp_credit;
  input logic s_fab_snp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_snp_opcode;
  input logic [IOCB_SNOOP_ID_WIDTH-1:0] s_fab_snp_id;
  input logic [IOCB_HOME_WIDTH-1:0] s_fab_snp_home;
  input logic [LINE_ADDR_WIDTH-1:0] s_fab_snp_addr;
  input logic s_fab_snp_credit;
  input logic s_fab_rsp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_rsp_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] s_fab_rsp_txn;
  input logic [IOCB_HOME_WIDTH-1:0] s_fab_rsp_home;
  input logic s_fab_rsp_class;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_rsp_error;
  input logic s_fab_rsp_credit;
  input logic s_fab_dat_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_dat_opcode;
  input logic [IOCB_TXN_WIDTH-1:0] s_fab_dat_txn;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_dat_error;
  input logic s_fab_dat_poison;
  input logic [IOCB_LINE_WIDTH-1:0] s_fab_dat_data;
  input logic s_fab_dat_credit;
  input logic s_wreq_valid;
  input logic s_wreq_ready;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_wreq_opcode;
  input logic [WT_INDEX_WIDTH-1:0] s_wreq_index;
  input logic [IOCB_HOME_WIDTH-1:0] s_wreq_home;
  input logic [LINE_ADDR_WIDTH-1:0] s_wreq_line;
  input logic s_wreq_allow_retry;
  input logic s_wb_valid;
  input logic s_wb_ready;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_wb_opcode;
  input logic [WT_INDEX_WIDTH-1:0] s_wb_index;
  input logic [IOCB_HOME_WIDTH-1:0] s_wb_home;
  input logic [LINE_ADDR_WIDTH-1:0] s_wb_line;
  input logic [IOCB_LINE_BYTES-1:0] s_wb_mask;
  input logic [IOCB_LINE_WIDTH-1:0] s_wb_data;
  input logic s_wb_poison;
  input logic s_wb_comp;
  input logic s_wb_reserved;
  input logic [IOCB_OPCODE_WIDTH-1:0] s_wb_atomic;
  input logic [$clog2(READ_TRACKERS)-1:0] s_wb_rt_index;
  input logic s_ack_valid;
  input logic s_ack_ready;
  input logic [WT_INDEX_WIDTH-1:0] s_ack_index;
  input logic [IOCB_HOME_WIDTH-1:0] s_ack_home;
  input logic m_wrsp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_wrsp_opcode;
  input logic [WT_INDEX_WIDTH-1:0] m_wrsp_index;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] m_wrsp_error;
  input logic m_wregrant_valid;
  input logic [WT_INDEX_WIDTH-1:0] m_wregrant_index;
  input logic m_wdat_valid;
  input logic [WT_INDEX_WIDTH-1:0] m_wdat_index;
  input logic [IOCB_LINE_WIDTH-1:0] m_wdat_data;
  input logic m_wdat_poison;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] m_wdat_error;
  input logic s_rreq_valid;
  input logic s_rreq_ready;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_rreq_opcode;
  input logic [RT_INDEX_WIDTH-1:0] s_rreq_index;
  input logic [IOCB_HOME_WIDTH-1:0] s_rreq_home;
  input logic [LINE_ADDR_WIDTH-1:0] s_rreq_line;
  input logic [IOCB_LINE_BYTES-1:0] s_rreq_mask;
  input logic s_rreq_allow_retry;
  input logic m_rrsp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_rrsp_opcode;
  input logic [RT_INDEX_WIDTH-1:0] m_rrsp_index;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] m_rrsp_error;
  input logic m_rregrant_valid;
  input logic [RT_INDEX_WIDTH-1:0] m_rregrant_index;
  input logic m_rdat_valid;
  input logic [RT_INDEX_WIDTH-1:0] m_rdat_index;
  input logic [IOCB_LINE_WIDTH-1:0] m_rdat_data;
  input logic m_rdat_poison;
  input logic [IOCB_FAB_ERROR_WIDTH-1:0] m_rdat_error;
  input logic m_snp_valid;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] m_snp_opcode;
  input logic [IOCB_SNOOP_ID_WIDTH-1:0] m_snp_id;
  input logic [IOCB_HOME_WIDTH-1:0] m_snp_home;
  input logic [LINE_ADDR_WIDTH-1:0] m_snp_line;
  input logic s_snprsp_valid;
  input logic s_snprsp_ready;
  input logic [IOCB_FAB_OPCODE_WIDTH-1:0] s_snprsp_opcode;
  input logic [IOCB_SNOOP_ID_WIDTH-1:0] s_snprsp_id;
  input logic [IOCB_HOME_WIDTH-1:0] s_snprsp_home;
  input logic snp_retire_valid;
  input logic snp_retire_held;
  input logic link_up;
  input logic err_valid;
  input logic [IOCB_ERR_TYPE_WIDTH-1:0] err_type;

  logic   reset_seen;
  logic   link_now;
  logic   rreq_send;
  logic   wreq_send;
  logic   wb_take;
  logic   snprsp_send;
  logic   ack_send;
  longint cycle;

  initial begin
    reset_seen = 1'b0;
  end

  assign link_now = m_fab_link_req && m_fab_link_ack;
  assign rreq_send = s_rreq_valid && s_rreq_ready;
  assign wreq_send = s_wreq_valid && s_wreq_ready;
  assign wb_take = s_wb_valid && s_wb_ready;
  assign snprsp_send = s_snprsp_valid && s_snprsp_ready;
  assign ack_send = s_ack_valid && s_ack_ready;

  // EXPECTED INBOUND DECODE
  localparam int AWAIT_NONE = 0;
  localparam int AWAIT_GRANT = 1;
  localparam int AWAIT_GRANT_DATA = 2;
  localparam int AWAIT_COMPLETION = 3;
  localparam int AWAIT_READ_DATA = 4;
  localparam int AWAIT_ATOMIC_RESULT = 5;

  int write_await[WRITE_TRACKERS];
  logic write_may_retry[WRITE_TRACKERS];
  int read_await[READ_TRACKERS];
  logic read_may_retry[READ_TRACKERS];

  logic snp_arrive;
  logic snp_credit_seen;
  logic snp_expect_accept;
  logic snp_expect_error;
  logic rsp_arrive;
  logic rsp_read;
  logic [IOCB_TXN_READ_BIT-1:0] rsp_index;
  logic rsp_answer;
  logic rsp_expect_write;
  logic rsp_expect_read;
  logic rsp_expect_grant;
  logic dat_arrive;
  logic dat_read;
  logic [IOCB_TXN_READ_BIT-1:0] dat_index;
  logic dat_answer;
  logic dat_expect_write;
  logic dat_expect_read;
  logic link_expect_error;
  logic credit_expect_error;
  logic expect_error;
  int snoop_home;
  int rsp_await;
  logic rsp_may_retry;
  int dat_await;

  assign snp_arrive = link_now && s_fab_snp_valid;
  assign snp_credit_seen = (snoop_home > 0) || s_fab_snp_credit;
  assign snp_expect_accept = snp_arrive && snp_credit_seen;
  assign snp_expect_error = snp_arrive && !(snp_credit_seen
      && (s_fab_snp_opcode == IOCB_SNP_INVALIDATE || s_fab_snp_opcode == IOCB_SNP_SHARE));

  assign rsp_arrive = link_now && s_fab_rsp_valid;
  assign rsp_read = s_fab_rsp_txn[IOCB_TXN_READ_BIT];
  assign rsp_index = s_fab_rsp_txn[IOCB_TXN_READ_BIT-1:0];
  assign dat_arrive = link_now && s_fab_dat_valid;
  assign dat_read = s_fab_dat_txn[IOCB_TXN_READ_BIT];
  assign dat_index = s_fab_dat_txn[IOCB_TXN_READ_BIT-1:0];

  always_comb begin
    rsp_await = AWAIT_NONE;
    rsp_may_retry = 1'b0;
    if (!rsp_read && int'(rsp_index) < WRITE_TRACKERS) begin
      rsp_await = write_await[int'(rsp_index)];
      rsp_may_retry = write_may_retry[int'(rsp_index)];
    end else if (rsp_read && int'(rsp_index) < READ_TRACKERS) begin
      rsp_await = read_await[int'(rsp_index)];
      rsp_may_retry = read_may_retry[int'(rsp_index)];
    end

    dat_await = AWAIT_NONE;
    if (!dat_read && int'(dat_index) < WRITE_TRACKERS) begin
      dat_await = write_await[int'(dat_index)];
    end else if (dat_read && int'(dat_index) < READ_TRACKERS) begin
      dat_await = read_await[int'(dat_index)];
    end

    dat_answer = (s_fab_dat_opcode == IOCB_DAT_GRANT_DATA && dat_await == AWAIT_GRANT_DATA)
        || (s_fab_dat_opcode == IOCB_DAT_READ_DATA && dat_await == AWAIT_READ_DATA)
        || (s_fab_dat_opcode == IOCB_DAT_ATOMIC_RESULT && dat_await == AWAIT_ATOMIC_RESULT);
    rsp_answer = (s_fab_rsp_opcode == IOCB_RSP_GRANT && rsp_await == AWAIT_GRANT)
        || (s_fab_rsp_opcode == IOCB_RSP_COMPLETION && rsp_await == AWAIT_COMPLETION)
        || (s_fab_rsp_opcode == IOCB_RSP_RETRY && rsp_may_retry
        && rsp_await inside {AWAIT_GRANT, AWAIT_GRANT_DATA, AWAIT_READ_DATA}
        || s_fab_rsp_opcode == IOCB_RSP_RETRY && rsp_may_retry && rsp_read
        && rsp_await == AWAIT_COMPLETION);
    if (dat_arrive && dat_answer && s_fab_dat_txn == s_fab_rsp_txn) begin
      rsp_answer = 1'b0;
    end
  end

  assign rsp_expect_write = rsp_arrive && !rsp_read && rsp_answer;
  assign rsp_expect_read = rsp_arrive && rsp_read && rsp_answer;
  assign rsp_expect_grant = rsp_arrive && (s_fab_rsp_opcode == IOCB_RSP_CREDIT_GRANT);
  assign dat_expect_write = dat_arrive && !dat_read && dat_answer;
  assign dat_expect_read = dat_arrive && dat_read && dat_answer;

  assign link_expect_error = link_up && m_fab_link_req && !m_fab_link_ack;

  assign expect_error = snp_expect_error || link_expect_error || credit_expect_error
      || (rsp_arrive && !rsp_answer && !rsp_expect_grant) || (dat_arrive && !dat_answer);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < WRITE_TRACKERS; entry++) begin
        write_await[entry] <= AWAIT_NONE;
        write_may_retry[entry] <= 1'b0;
      end
      for (int entry = 0; entry < READ_TRACKERS; entry++) begin
        read_await[entry] <= AWAIT_NONE;
        read_may_retry[entry] <= 1'b0;
      end
    end else begin
      if (rsp_expect_write) write_await[int'(rsp_index)] <= AWAIT_NONE;
      if (rsp_expect_read) read_await[int'(rsp_index)] <= AWAIT_NONE;
      if (dat_expect_write) write_await[int'(dat_index)] <= AWAIT_NONE;
      if (dat_expect_read) read_await[int'(dat_index)] <= AWAIT_NONE;
      if (wb_take && s_wb_comp
          && (s_wb_opcode == IOCB_DAT_WB_FULL || s_wb_opcode == IOCB_DAT_WB_PARTIAL)) begin
        write_await[int'(s_wb_index)] <= AWAIT_COMPLETION;
        write_may_retry[int'(s_wb_index)] <= 1'b0;
      end
      if (wb_take && s_wb_atomic != '0) begin
        read_await[int'(s_wb_rt_index)] <= AWAIT_ATOMIC_RESULT;
        read_may_retry[int'(s_wb_rt_index)] <= 1'b0;
      end
      if (wreq_send) begin
        write_await[int'(s_wreq_index)] <= s_wreq_opcode == IOCB_REQ_OWN_NODATA ? AWAIT_GRANT
            : s_wreq_opcode == IOCB_REQ_OWN_DATA ? AWAIT_GRANT_DATA : AWAIT_NONE;
        write_may_retry[int'(s_wreq_index)] <= s_wreq_allow_retry;
      end
      if (rreq_send) begin
        read_await[int'(s_rreq_index)] <= s_rreq_opcode inside {IOCB_REQ_READ_WATCHED,
            IOCB_REQ_READ_ONCE, IOCB_REQ_READ_DEVICE} ? AWAIT_READ_DATA
            : s_rreq_opcode inside {IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE} ? AWAIT_COMPLETION
            : AWAIT_NONE;
        read_may_retry[int'(s_rreq_index)] <= s_rreq_allow_retry;
      end
    end
  end

  logic dat_reserved_send;
  logic dat_model_send;
  int   dat_credits;

  assign dat_model_send = wb_take;
  assign dat_reserved_send = wb_take && s_wb_reserved;

  // SHADOW CREDITS
  int   rreq_credits;
  int   wreq_credits;
  int   rsp_credits;
  int   rsp_in_home;
  int   dat_in_home;
  int   snoops_inside;
  int   snoops_unanswered;
  int   held_balance;
  int   idle_cycles;
  logic link_dropped;

  // A pulse that would take a counter past its maximum is not counted.
  logic rreq_counted;
  logic wreq_counted;
  logic dat_counted;
  logic rsp_counted;

  assign rreq_counted = m_fab_rreq_credit && (rreq_credits < CREDIT_MAX || rreq_send);
  assign wreq_counted = m_fab_wreq_credit && (wreq_credits < CREDIT_MAX || wreq_send);
  assign dat_counted = m_fab_dat_credit && (dat_credits < CREDIT_MAX || dat_model_send);
  assign rsp_counted = m_fab_rsp_credit && (rsp_credits < CREDIT_MAX || snprsp_send || ack_send);
  assign credit_expect_error = link_now && (m_fab_rreq_credit && !rreq_counted
      || m_fab_wreq_credit && !wreq_counted || m_fab_dat_credit && !dat_counted
      || m_fab_rsp_credit && !rsp_counted);


  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      cycle <= 0;
      rreq_credits <= 0;
      wreq_credits <= 0;
      dat_credits <= 0;
      rsp_credits <= 0;
      rsp_in_home <= 0;
      dat_in_home <= 0;
      snoop_home <= 0;
      snoops_inside <= 0;
      snoops_unanswered <= 0;
      held_balance <= 0;
      idle_cycles <= 0;
      link_dropped <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (!link_now) begin
        rreq_credits <= 0;
        wreq_credits <= 0;
        dat_credits  <= 0;
        rsp_credits  <= 0;
        rsp_in_home  <= 0;
        dat_in_home  <= 0;
        snoop_home   <= 0;
        idle_cycles  <= 0;
        if (m_fab_link_req) begin
          link_dropped <= link_dropped || link_up;
        end
      end else begin
        rreq_credits <= rreq_credits + int'(rreq_counted) - int'(rreq_send);
        wreq_credits <= wreq_credits + int'(wreq_counted) - int'(wreq_send);
        dat_credits  <= dat_credits + int'(dat_counted) - int'(dat_model_send);
        rsp_credits  <= rsp_credits + int'(rsp_counted) - int'(snprsp_send || ack_send);
        rsp_in_home  <= rsp_in_home + int'(s_fab_rsp_credit) - int'(s_fab_rsp_valid);
        dat_in_home  <= dat_in_home + int'(s_fab_dat_credit) - int'(s_fab_dat_valid);
        snoop_home   <= snoop_home + int'(s_fab_snp_credit) - int'(snp_arrive && snp_credit_seen);
        if (s_fab_rsp_valid || s_fab_dat_valid) begin
          idle_cycles <= 0;
        end else begin
          idle_cycles <= idle_cycles + 1;
        end
      end
      snoops_inside <= snoops_inside + int'(m_snp_valid) - int'(snp_retire_valid);
      snoops_unanswered <= snoops_unanswered + int'(m_snp_valid) - int'(snprsp_send);
      held_balance <= held_balance + int'(snp_retire_valid && snp_retire_held)
          - int'(dat_reserved_send);
    end
  end

  // LINK
  link_request_low_in_reset :
  assert property (@(posedge clk) reset_seen && $past(!rst_n) |-> !m_fab_link_req)
  else $error("%m: link request high in the cycle after reset");

  link_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_fab_link_req)
  else $error("%m: link request low outside reset");

  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(
      !rst_n
  ) |-> !s_rreq_ready && !s_wreq_ready && !s_wb_ready && !s_ack_ready && !s_snprsp_ready &&
      !s_fab_snp_credit && !s_fab_rsp_credit && !s_fab_dat_credit && !m_fab_rreq_valid &&
      !m_fab_wreq_valid && !m_fab_dat_valid && !m_fab_rsp_valid && !m_snp_valid && !m_wrsp_valid &&
      !m_rrsp_valid && !m_wdat_valid && !m_rdat_valid && !m_wregrant_valid && !m_rregrant_valid &&
      !err_valid && !link_up)
  else $error("%m: activity in the cycle after reset");

  link_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> link_up == $past(
      link_now
  ))
  else $error("%m: link_up does not follow the link one cycle later");

  // CREDIT RULES
  // Each ready is checked for equality with the credit rule, so that a lost
  // cycle of throughput fails as well as an overdrawn credit.
  read_lane_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rreq_ready == (link_now && rreq_credits > 0))
  else $error("%m: s_rreq_ready %0b with %0d credits", s_rreq_ready, rreq_credits);

  write_lane_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_wreq_ready == (link_now && wreq_credits > 0))
  else $error("%m: s_wreq_ready %0b with %0d credits", s_wreq_ready, wreq_credits);

  data_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_wb_valid |-> s_wb_ready == (link_now
      && (s_wb_reserved ? dat_credits > 0 : dat_credits > SNOOP_DEPTH)))
  else
    $error(
        "%m: s_wb_ready %0b (reserved %0b) with %0d credits", s_wb_ready, s_wb_reserved, dat_credits
    );

  snoop_response_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_snprsp_ready == (link_now && rsp_credits > 0))
  else $error("%m: s_snprsp_ready %0b with %0d credits", s_snprsp_ready, rsp_credits);

  grant_ack_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_ack_ready == (link_now && rsp_credits > SNOOP_DEPTH && !s_snprsp_valid))
  else $error("%m: s_ack_ready %0b with %0d credits", s_ack_ready, rsp_credits);

  credit_counters_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rreq_credits <= CREDIT_MAX && wreq_credits <= CREDIT_MAX
      && dat_credits <= CREDIT_MAX && rsp_credits <= CREDIT_MAX)
  else $error("%m: home gave more credits than a counter holds");

  inbound_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_in_home <= IOCB_RSP_IN_CREDITS && dat_in_home <= IOCB_DAT_IN_CREDITS
      && snoop_home + snoops_inside <= SNOOP_DEPTH)
  else $error("%m: bridge returned more credits than it has entries");

  inbound_credits_settle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      idle_cycles > IDLE_SETTLE |->
      rsp_in_home == IOCB_RSP_IN_CREDITS && dat_in_home == IOCB_DAT_IN_CREDITS)
  else
    $error("%m: inbound credits not all returned while idle (%0d, %0d)", rsp_in_home, dat_in_home);

  // Data-out credits must cover a reserved write-back for every snoop the
  // home can still send or the bridge still holds, and response-out credits a
  // response for each. Checked until the first link drop, after which stale
  // snoops may remain inside.
  snoop_reserve_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_dropped)
      link_now && $past(
      link_now
  ) |-> dat_credits >= snoop_home + snoops_inside + held_balance)
  else
    $error(
        "%m: %0d data credits for %0d snoop credits, %0d snoops and balance %0d",
        dat_credits,
        snoop_home,
        snoops_inside,
        held_balance
    );

  snoop_reserve_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || link_dropped)
      link_now && $past(
      link_now
  ) |-> rsp_credits >= snoop_home + snoops_unanswered)
  else
    $error(
        "%m: %0d response credits for %0d snoop credits and %0d unanswered snoops",
        rsp_credits,
        snoop_home,
        snoops_unanswered
    );

  // OUTBOUND PACKING
  read_request_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rreq_send |=> m_fab_rreq_valid
      && m_fab_rreq_txn == (IOCB_TXN_WIDTH'($past(
      s_rreq_index
  )) | (1 << IOCB_TXN_READ_BIT)) && m_fab_rreq_opcode == $past(
      s_rreq_opcode
  ) && m_fab_rreq_home == $past(
      s_rreq_home
  ) && m_fab_rreq_addr == $past(
      s_rreq_line
  ) && m_fab_rreq_mask == $past(
      s_rreq_mask
  ) && m_fab_rreq_allow_retry == $past(
      s_rreq_allow_retry
  ))
  else $error("%m: read request not sent in the next cycle");

  write_request_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wreq_send |=> m_fab_wreq_valid
      && m_fab_wreq_txn == IOCB_TXN_WIDTH'($past(
      s_wreq_index
  )) && m_fab_wreq_opcode == $past(
      s_wreq_opcode
  ) && m_fab_wreq_home == $past(
      s_wreq_home
  ) && m_fab_wreq_addr == $past(
      s_wreq_line
  ) && m_fab_wreq_allow_retry == $past(
      s_wreq_allow_retry
  ))
  else $error("%m: write request not sent in the next cycle");

  data_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wb_take |=> m_fab_dat_valid
      && m_fab_dat_txn == ($past(
      s_wb_atomic
  ) != '0 ? (IOCB_TXN_WIDTH'($past(
      s_wb_rt_index
  )) | (IOCB_TXN_WIDTH'(1) << IOCB_TXN_READ_BIT)) : IOCB_TXN_WIDTH'($past(
      s_wb_index
  ))) && m_fab_dat_atomic == $past(
      s_wb_atomic
  ) && m_fab_dat_opcode == $past(
      s_wb_opcode
  ) && m_fab_dat_home == $past(
      s_wb_home
  ) && m_fab_dat_addr == $past(
      s_wb_line
  ) && m_fab_dat_mask == $past(
      s_wb_mask
  ) && m_fab_dat_data == $past(
      s_wb_data
  ) && m_fab_dat_poison == $past(
      s_wb_poison
  ) && m_fab_dat_comp == $past(
      s_wb_comp
  ))
  else $error("%m: write-back not sent in the next cycle");

  snoop_response_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      snprsp_send |=> m_fab_rsp_valid && m_fab_rsp_opcode == $past(
      s_snprsp_opcode
  ) && m_fab_rsp_snoop_id == $past(
      s_snprsp_id
  ) && m_fab_rsp_home == $past(
      s_snprsp_home
  ))
  else $error("%m: snoop response not sent in the next cycle");

  grant_ack_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ack_send |=> m_fab_rsp_valid && m_fab_rsp_opcode == IOCB_RSP_GRANT_ACK
      && m_fab_rsp_txn == IOCB_TXN_WIDTH'($past(
      s_ack_index
  )) && m_fab_rsp_home == $past(
      s_ack_home
  ))
  else $error("%m: grant acknowledgement not sent in the next cycle");

  one_response_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(snprsp_send && ack_send))
  else $error("%m: snoop response and grant acknowledgement taken together");

  nothing_sent_unasked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_fab_rreq_valid == $past(
      rreq_send
  ) && m_fab_wreq_valid == $past(
      wreq_send
  ) && m_fab_dat_valid == $past(
      wb_take
  ) && m_fab_rsp_valid == $past(
      snprsp_send || ack_send
  ))
  else $error("%m: outbound valid without a send in the previous cycle");

  // INBOUND DISPATCH
  snoop_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_snp_valid == $past(
      snp_expect_accept
  ))
  else $error("%m: snoop dispatch does not match the decode");

  snoop_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      snp_expect_accept |=> m_snp_opcode == $past(
      s_fab_snp_opcode
  ) && m_snp_id == $past(
      s_fab_snp_id
  ) && m_snp_home == $past(
      s_fab_snp_home
  ) && m_snp_line == $past(
      s_fab_snp_addr
  ))
  else $error("%m: snoop payload changed on dispatch");

  response_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_wrsp_valid == $past(
      rsp_expect_write
  ) && m_rrsp_valid == $past(
      rsp_expect_read
  ))
  else $error("%m: response dispatch does not match the decode");

  write_response_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_expect_write |=> m_wrsp_opcode == $past(
      s_fab_rsp_opcode
  ) && int'(m_wrsp_index) == int'($past(
      rsp_index
  )) && m_wrsp_error == $past(
      s_fab_rsp_error
  ))
  else $error("%m: write response payload changed on dispatch");

  read_response_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rsp_expect_read |=> m_rrsp_opcode == $past(
      s_fab_rsp_opcode
  ) && int'(m_rrsp_index) == int'($past(
      rsp_index
  )) && m_rrsp_error == $past(
      s_fab_rsp_error
  ))
  else $error("%m: read response payload changed on dispatch");

  data_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> m_wdat_valid == $past(
      dat_expect_write
  ) && m_rdat_valid == $past(
      dat_expect_read
  ))
  else $error("%m: data dispatch does not match the decode");

  write_data_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dat_expect_write |=> int'(m_wdat_index) == int'($past(
      dat_index
  )) && m_wdat_data == $past(
      s_fab_dat_data
  ) && m_wdat_poison == $past(
      s_fab_dat_poison
  ) && m_wdat_error == $past(
      s_fab_dat_error
  ))
  else $error("%m: grant data payload changed on dispatch");

  read_data_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dat_expect_read |=> int'(m_rdat_index) == int'($past(
      dat_index
  )) && m_rdat_data == $past(
      s_fab_dat_data
  ) && m_rdat_poison == $past(
      s_fab_dat_poison
  ) && m_rdat_error == $past(
      s_fab_dat_error
  ))
  else $error("%m: read data payload changed on dispatch");

  protocol_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> err_valid == $past(
      expect_error
  ))
  else $error("%m: protocol error report does not match the decode");

  protocol_error_type :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      err_valid |-> err_type == IOCB_ERR_PROTOCOL)
  else $error("%m: error type %0d", err_type);

  // RETRY LIST MODEL
  int write_waiting[IOCB_HOMES_MAX][$];
  int read_waiting[IOCB_HOMES_MAX][$];
  int write_spare[IOCB_HOMES_MAX];
  int read_spare[IOCB_HOMES_MAX];
  int write_expected[$];
  longint write_due[$];
  int read_expected[$];
  longint read_due[$];
  int home;

  assign home = int'(s_fab_rsp_home);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < IOCB_HOMES_MAX; entry++) begin
        write_waiting[entry].delete();
        read_waiting[entry].delete();
        write_spare[entry] <= 0;
        read_spare[entry]  <= 0;
      end
      write_expected.delete();
      write_due.delete();
      read_expected.delete();
      read_due.delete();
    end else if (reset_seen) begin
      if (rsp_expect_write && s_fab_rsp_opcode == IOCB_RSP_RETRY) begin
        foreach (write_waiting[home][queued]) begin
          if (write_waiting[home][queued] == int'(rsp_index)) begin
            $error("%m: write %0d retried while already waiting", rsp_index);
          end
        end
        if (write_spare[home] > 0) begin
          write_spare[home] <= write_spare[home] - 1;
          write_expected.push_back(int'(rsp_index));
          write_due.push_back(cycle + 2);
        end else begin
          write_waiting[home].push_back(int'(rsp_index));
        end
      end

      if (rsp_expect_read && s_fab_rsp_opcode == IOCB_RSP_RETRY) begin
        foreach (read_waiting[home][queued]) begin
          if (read_waiting[home][queued] == int'(rsp_index)) begin
            $error("%m: read %0d retried while already waiting", rsp_index);
          end
        end
        if (read_spare[home] > 0) begin
          read_spare[home] <= read_spare[home] - 1;
          read_expected.push_back(int'(rsp_index));
          read_due.push_back(cycle + 2);
        end else begin
          read_waiting[home].push_back(int'(rsp_index));
        end
      end

      if (rsp_expect_grant && s_fab_rsp_class == IOCB_CLASS_WRITE) begin
        if (write_waiting[home].size() > 0) begin
          write_expected.push_back(write_waiting[home].pop_front());
          write_due.push_back(cycle + 2);
        end else begin
          write_spare[home] <= write_spare[home] + 1;
          if (write_spare[home] >= WRITE_TRACKERS) begin
            $error("%m: home %0d gave more write credit grants than write trackers", home);
          end
        end
      end

      if (rsp_expect_grant && s_fab_rsp_class == IOCB_CLASS_READ) begin
        if (read_waiting[home].size() > 0) begin
          read_expected.push_back(read_waiting[home].pop_front());
          read_due.push_back(cycle + 2);
        end else begin
          read_spare[home] <= read_spare[home] + 1;
          if (read_spare[home] >= READ_TRACKERS) begin
            $error("%m: home %0d gave more read credit grants than read trackers", home);
          end
        end
      end

      if (m_wregrant_valid) begin
        if (write_expected.size() == 0 || write_due[0] != cycle) begin
          $error("%m: unexpected write regrant of %0d", m_wregrant_index);
        end else begin
          if (int'(m_wregrant_index) != write_expected[0]) begin
            $error("%m: write regrant %0d, expected %0d", m_wregrant_index, write_expected[0]);
          end
          void'(write_expected.pop_front());
          void'(write_due.pop_front());
        end
      end else if (write_due.size() > 0 && write_due[0] <= cycle) begin
        $error("%m: write regrant of %0d missing", write_expected[0]);
      end

      if (m_rregrant_valid) begin
        if (read_expected.size() == 0 || read_due[0] != cycle) begin
          $error("%m: unexpected read regrant of %0d", m_rregrant_index);
        end else begin
          if (int'(m_rregrant_index) != read_expected[0]) begin
            $error("%m: read regrant %0d, expected %0d", m_rregrant_index, read_expected[0]);
          end
          void'(read_expected.pop_front());
          void'(read_due.pop_front());
        end
      end else if (read_due.size() > 0 && read_due[0] <= cycle) begin
        $error("%m: read regrant of %0d missing", read_expected[0]);
      end
    end
  end

  // NEIGHBOUR HANDSHAKES
  write_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_wreq_valid && !s_wreq_ready |=> s_wreq_valid && $stable(
      s_wreq_index
  ))
  else $error("%m: write request dropped while stalled");

  read_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_rreq_valid && !s_rreq_ready |=> s_rreq_valid && $stable(
      s_rreq_index
  ))
  else $error("%m: read request dropped while stalled");

  write_back_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_wb_valid && !s_wb_ready |=> s_wb_valid && $stable(
      s_wb_index
  ) && $stable(
      s_wb_reserved
  ))
  else $error("%m: write-back dropped while stalled");

  grant_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_ack_valid && !s_ack_ready |=> s_ack_valid && $stable(
      s_ack_index
  ))
  else $error("%m: grant acknowledgement dropped while stalled");

  snoop_response_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_snprsp_valid && !s_snprsp_ready |=> s_snprsp_valid && $stable(
      s_snprsp_id
  ))
  else $error("%m: snoop response dropped while stalled");

  snoop_response_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_snprsp_valid |->
      s_snprsp_opcode == IOCB_RSP_SNOOP_INVALID || s_snprsp_opcode == IOCB_RSP_SNOOP_RELEASED)
  else $error("%m: snoop response opcode %0d", s_snprsp_opcode);

  // Every held snoop retire pairs with exactly one reserved write-back.
  held_balance_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_balance >= -SNOOP_DEPTH && held_balance <= SNOOP_DEPTH)
  else $error("%m: held retires and reserved write-backs differ by %0d", held_balance);

  snoop_retire_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      snoops_inside >= 0 && snoops_unanswered >= 0 && snoops_inside >= snoops_unanswered)
  else $error("%m: snoop retired before it was answered");

endmodule

bind iocb_fabric_port iocb_fabric_port_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS),
    .SNOOP_DEPTH(SNOOP_DEPTH)
) u_fabric_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_fab_link_req(m_fab_link_req),
    .m_fab_link_ack(m_fab_link_ack),
    .m_fab_rreq_valid(m_fab_rreq_valid),
    .m_fab_rreq_opcode(m_fab_rreq_opcode),
    .m_fab_rreq_txn(m_fab_rreq_txn),
    .m_fab_rreq_home(m_fab_rreq_home),
    .m_fab_rreq_addr(m_fab_rreq_addr),
    .m_fab_rreq_mask(m_fab_rreq_mask),
    .m_fab_rreq_allow_retry(m_fab_rreq_allow_retry),
    .m_fab_rreq_credit(m_fab_rreq_credit),
    .m_fab_wreq_valid(m_fab_wreq_valid),
    .m_fab_wreq_opcode(m_fab_wreq_opcode),
    .m_fab_wreq_txn(m_fab_wreq_txn),
    .m_fab_wreq_home(m_fab_wreq_home),
    .m_fab_wreq_addr(m_fab_wreq_addr),
    .m_fab_wreq_allow_retry(m_fab_wreq_allow_retry),
    .m_fab_wreq_credit(m_fab_wreq_credit),
    .m_fab_dat_valid(m_fab_dat_valid),
    .m_fab_dat_opcode(m_fab_dat_opcode),
    .m_fab_dat_txn(m_fab_dat_txn),
    .m_fab_dat_home(m_fab_dat_home),
    .m_fab_dat_addr(m_fab_dat_addr),
    .m_fab_dat_mask(m_fab_dat_mask),
    .m_fab_dat_data(m_fab_dat_data),
    .m_fab_dat_poison(m_fab_dat_poison),
    .m_fab_dat_comp(m_fab_dat_comp),
    .m_fab_dat_atomic(m_fab_dat_atomic),
    .m_fab_dat_credit(m_fab_dat_credit),
    .m_fab_rsp_valid(m_fab_rsp_valid),
    .m_fab_rsp_opcode(m_fab_rsp_opcode),
    .m_fab_rsp_txn(m_fab_rsp_txn),
    .m_fab_rsp_snoop_id(m_fab_rsp_snoop_id),
    .m_fab_rsp_home(m_fab_rsp_home),
    .m_fab_rsp_credit(m_fab_rsp_credit),
    .s_fab_snp_valid(s_fab_snp_valid),
    .s_fab_snp_opcode(s_fab_snp_opcode),
    .s_fab_snp_id(s_fab_snp_id),
    .s_fab_snp_home(s_fab_snp_home),
    .s_fab_snp_addr(s_fab_snp_addr),
    .s_fab_snp_credit(s_fab_snp_credit),
    .s_fab_rsp_valid(s_fab_rsp_valid),
    .s_fab_rsp_opcode(s_fab_rsp_opcode),
    .s_fab_rsp_txn(s_fab_rsp_txn),
    .s_fab_rsp_home(s_fab_rsp_home),
    .s_fab_rsp_class(s_fab_rsp_class),
    .s_fab_rsp_error(s_fab_rsp_error),
    .s_fab_rsp_credit(s_fab_rsp_credit),
    .s_fab_dat_valid(s_fab_dat_valid),
    .s_fab_dat_opcode(s_fab_dat_opcode),
    .s_fab_dat_txn(s_fab_dat_txn),
    .s_fab_dat_error(s_fab_dat_error),
    .s_fab_dat_poison(s_fab_dat_poison),
    .s_fab_dat_data(s_fab_dat_data),
    .s_fab_dat_credit(s_fab_dat_credit),
    .s_wreq_valid(s_wreq_valid),
    .s_wreq_ready(s_wreq_ready),
    .s_wreq_opcode(s_wreq_opcode),
    .s_wreq_index(s_wreq_index),
    .s_wreq_home(s_wreq_home),
    .s_wreq_line(s_wreq_line),
    .s_wreq_allow_retry(s_wreq_allow_retry),
    .s_wb_valid(s_wb_valid),
    .s_wb_ready(s_wb_ready),
    .s_wb_opcode(s_wb_opcode),
    .s_wb_index(s_wb_index),
    .s_wb_home(s_wb_home),
    .s_wb_line(s_wb_line),
    .s_wb_mask(s_wb_mask),
    .s_wb_data(s_wb_data),
    .s_wb_poison(s_wb_poison),
    .s_wb_comp(s_wb_comp),
    .s_wb_reserved(s_wb_reserved),
    .s_wb_atomic(s_wb_atomic),
    .s_wb_rt_index(s_wb_rt_index),
    .s_ack_valid(s_ack_valid),
    .s_ack_ready(s_ack_ready),
    .s_ack_index(s_ack_index),
    .s_ack_home(s_ack_home),
    .m_wrsp_valid(m_wrsp_valid),
    .m_wrsp_opcode(m_wrsp_opcode),
    .m_wrsp_index(m_wrsp_index),
    .m_wrsp_error(m_wrsp_error),
    .m_wregrant_valid(m_wregrant_valid),
    .m_wregrant_index(m_wregrant_index),
    .m_wdat_valid(m_wdat_valid),
    .m_wdat_index(m_wdat_index),
    .m_wdat_data(m_wdat_data),
    .m_wdat_poison(m_wdat_poison),
    .m_wdat_error(m_wdat_error),
    .s_rreq_valid(s_rreq_valid),
    .s_rreq_ready(s_rreq_ready),
    .s_rreq_opcode(s_rreq_opcode),
    .s_rreq_index(s_rreq_index),
    .s_rreq_home(s_rreq_home),
    .s_rreq_line(s_rreq_line),
    .s_rreq_mask(s_rreq_mask),
    .s_rreq_allow_retry(s_rreq_allow_retry),
    .m_rrsp_valid(m_rrsp_valid),
    .m_rrsp_opcode(m_rrsp_opcode),
    .m_rrsp_index(m_rrsp_index),
    .m_rrsp_error(m_rrsp_error),
    .m_rregrant_valid(m_rregrant_valid),
    .m_rregrant_index(m_rregrant_index),
    .m_rdat_valid(m_rdat_valid),
    .m_rdat_index(m_rdat_index),
    .m_rdat_data(m_rdat_data),
    .m_rdat_poison(m_rdat_poison),
    .m_rdat_error(m_rdat_error),
    .m_snp_valid(m_snp_valid),
    .m_snp_opcode(m_snp_opcode),
    .m_snp_id(m_snp_id),
    .m_snp_home(m_snp_home),
    .m_snp_line(m_snp_line),
    .s_snprsp_valid(s_snprsp_valid),
    .s_snprsp_ready(s_snprsp_ready),
    .s_snprsp_opcode(s_snprsp_opcode),
    .s_snprsp_id(s_snprsp_id),
    .s_snprsp_home(s_snprsp_home),
    .snp_retire_valid(snp_retire_valid),
    .snp_retire_held(snp_retire_held),
    .link_up(link_up),
    .err_valid(err_valid),
    .err_type(err_type)
);
