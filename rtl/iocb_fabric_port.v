// Fabric port: link, credits, request lanes, retry lists and message dispatch.
module iocb_fabric_port #(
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
    m_fab_rreq_attr,
    m_fab_rreq_mask,
    m_fab_rreq_allow_retry,
    m_fab_rreq_credit,
    m_fab_wreq_valid,
    m_fab_wreq_opcode,
    m_fab_wreq_txn,
    m_fab_wreq_home,
    m_fab_wreq_addr,
    m_fab_wreq_attr,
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
    s_fab_dat_home,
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
    s_wreq_attr,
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
    s_wb_credits,
    atomic_sent_valid,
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
    s_rreq_spare,
    s_rreq_opcode,
    s_rreq_index,
    s_rreq_home,
    s_rreq_line,
    s_rreq_attr,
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
    err_type,
    err_line,
    err_count
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input wire clk;
  input wire rst_n;
  output wire m_fab_link_req;
  input wire m_fab_link_ack;
  output wire m_fab_rreq_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rreq_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_rreq_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_rreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_rreq_addr;
  output wire [IOCB_ATTR_WIDTH-1:0] m_fab_rreq_attr;
  output wire [IOCB_LINE_BYTES-1:0] m_fab_rreq_mask;
  output wire m_fab_rreq_allow_retry;
  input wire m_fab_rreq_credit;
  output wire m_fab_wreq_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_wreq_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_wreq_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_wreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_wreq_addr;
  output wire [IOCB_ATTR_WIDTH-1:0] m_fab_wreq_attr;
  output wire m_fab_wreq_allow_retry;
  input wire m_fab_wreq_credit;
  output wire m_fab_dat_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_dat_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_dat_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_dat_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_dat_addr;
  output wire [IOCB_LINE_BYTES-1:0] m_fab_dat_mask;
  output wire [IOCB_LINE_WIDTH-1:0] m_fab_dat_data;
  output wire m_fab_dat_poison;
  output wire m_fab_dat_comp;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_fab_dat_atomic;
  input wire m_fab_dat_credit;
  output wire m_fab_rsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rsp_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_rsp_txn;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_fab_rsp_snoop_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_rsp_home;
  input wire m_fab_rsp_credit;
  input wire s_fab_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_fab_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_fab_snp_addr;
  output wire s_fab_snp_credit;
  input wire s_fab_rsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_rsp_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_rsp_txn;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_rsp_home;
  input wire s_fab_rsp_class;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_rsp_error;
  output wire s_fab_rsp_credit;
  input wire s_fab_dat_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_dat_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_dat_txn;
  // The sender of inbound data is implied by its transaction ID.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_dat_home;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_dat_error;
  input wire s_fab_dat_poison;
  input wire [IOCB_LINE_WIDTH-1:0] s_fab_dat_data;
  output wire s_fab_dat_credit;
  input wire s_wreq_valid;
  output wire s_wreq_ready;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wreq_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wreq_index;
  input wire [IOCB_HOME_WIDTH-1:0] s_wreq_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_wreq_line;
  input wire [IOCB_ATTR_WIDTH-1:0] s_wreq_attr;
  input wire s_wreq_allow_retry;
  input wire s_wb_valid;
  output wire s_wb_ready;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wb_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wb_index;
  input wire [IOCB_HOME_WIDTH-1:0] s_wb_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_wb_line;
  input wire [IOCB_LINE_BYTES-1:0] s_wb_mask;
  input wire [IOCB_LINE_WIDTH-1:0] s_wb_data;
  input wire s_wb_poison;
  input wire s_wb_comp;
  input wire s_wb_reserved;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_wb_atomic;
  input wire [RT_INDEX_WIDTH-1:0] s_wb_rt_index;  // transaction of an atomic
  output wire [IOCB_CREDIT_WIDTH-1:0] s_wb_credits;  // unreserved data credits in hand
  output wire atomic_sent_valid;  // ATOMIC message taken
  input wire s_ack_valid;
  output wire s_ack_ready;
  input wire [WT_INDEX_WIDTH-1:0] s_ack_index;
  input wire [IOCB_HOME_WIDTH-1:0] s_ack_home;
  output wire m_wrsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wrsp_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wrsp_index;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_wrsp_error;
  output wire m_wregrant_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_wregrant_index;
  output wire m_wdat_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_wdat_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_wdat_data;
  output wire m_wdat_poison;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_wdat_error;
  input wire s_rreq_valid;
  output wire s_rreq_ready;
  output wire s_rreq_spare;  // a credit is left after a send in this cycle
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_rreq_opcode;
  input wire [RT_INDEX_WIDTH-1:0] s_rreq_index;
  input wire [IOCB_HOME_WIDTH-1:0] s_rreq_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_rreq_line;
  input wire [IOCB_ATTR_WIDTH-1:0] s_rreq_attr;
  input wire [IOCB_LINE_BYTES-1:0] s_rreq_mask;
  input wire s_rreq_allow_retry;
  output wire m_rrsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rrsp_opcode;
  output wire [RT_INDEX_WIDTH-1:0] m_rrsp_index;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_rrsp_error;
  output wire m_rregrant_valid;
  output wire [RT_INDEX_WIDTH-1:0] m_rregrant_index;
  output wire m_rdat_valid;
  output wire [RT_INDEX_WIDTH-1:0] m_rdat_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_rdat_data;
  output wire m_rdat_poison;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_rdat_error;
  output wire m_snp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_snp_opcode;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_snp_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_snp_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_snp_line;
  input wire s_snprsp_valid;
  output wire s_snprsp_ready;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_snprsp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_snprsp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_snprsp_home;
  input wire snp_retire_valid;
  input wire snp_retire_held;
  output wire link_up;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [IOCB_FP_ERROR_COUNT_WIDTH-1:0] err_count;

  localparam TXN_PAD_WIDTH = IOCB_TXN_WIDTH - RT_INDEX_WIDTH;
  localparam WRITE_PAD_WIDTH = IOCB_TXN_WIDTH - WT_INDEX_WIDTH;
  localparam [IOCB_TXN_WIDTH-1:0] READ_TXN_FLAG = 1 << IOCB_TXN_READ_BIT;

  // LINK
  reg  link_req_reg;
  reg  link_up_reg;
  wire link_active;
  wire link_error;

  assign link_active = link_req_reg & m_fab_link_ack;
  assign link_error  = link_up_reg & link_req_reg & ~m_fab_link_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_req_reg <= 1'b0;
      link_up_reg  <= 1'b0;
    end else begin
      link_req_reg <= 1'b1;
      link_up_reg  <= link_active;
    end
  end

  assign m_fab_link_req = link_req_reg && rst_n;
  assign link_up = link_up_reg;

  // CREDITS
  wire rreq_available;
  wire rreq_spare;
  wire wreq_available;
  wire dat_available;
  wire dat_unreserved_available;
  wire rsp_available;
  wire rsp_unreserved_available;
  wire rreq_send;
  wire wreq_send;
  wire dat_send;
  wire reserved_send;
  wire snoop_response_send;
  wire ack_send;
  wire rsp_send;
  wire [IOCB_CREDIT_ERRORS-1:0] credit_errors;
  wire snoop_arrive;
  wire snoop_credit_held;
  wire rsp_in_free;
  wire dat_in_free;

  iocb_fabric_port_credits #(
      .SNOOP_DEPTH(SNOOP_DEPTH)
  ) u_credits (
      .clk(clk),
      .rst_n(rst_n),
      .link_active(link_active),
      .m_fab_rreq_credit(m_fab_rreq_credit),
      .m_fab_wreq_credit(m_fab_wreq_credit),
      .m_fab_dat_credit(m_fab_dat_credit),
      .m_fab_rsp_credit(m_fab_rsp_credit),
      .rreq_send(rreq_send),
      .wreq_send(wreq_send),
      .dat_send(dat_send),
      .dat_send_reserved(reserved_send),
      .rsp_send(rsp_send),
      .rreq_available(rreq_available),
      .rreq_spare(rreq_spare),
      .wreq_available(wreq_available),
      .dat_available(dat_available),
      .dat_unreserved_available(dat_unreserved_available),
      .dat_unreserved_count(s_wb_credits),
      .rsp_available(rsp_available),
      .rsp_unreserved_available(rsp_unreserved_available),
      .credit_errors(credit_errors),
      .snoop_arrive(snoop_arrive),
      .snoop_credit_held(snoop_credit_held),
      .snp_retire_valid(snp_retire_valid),
      .snp_retire_held(snp_retire_held),
      .rsp_in_free(rsp_in_free),
      .dat_in_free(dat_in_free),
      .s_fab_snp_credit(s_fab_snp_credit),
      .s_fab_rsp_credit(s_fab_rsp_credit),
      .s_fab_dat_credit(s_fab_dat_credit)
  );

  // READ REQUEST LANE
  reg rreq_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] rreq_opcode_reg;
  reg [IOCB_TXN_WIDTH-1:0] rreq_txn_reg;
  reg [IOCB_HOME_WIDTH-1:0] rreq_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] rreq_addr_reg;
  reg [IOCB_ATTR_WIDTH-1:0] rreq_attr_reg;
  reg [IOCB_LINE_BYTES-1:0] rreq_mask_reg;
  reg rreq_allow_retry_reg;

  assign s_rreq_ready = link_active & rreq_available;
  assign s_rreq_spare = link_active & rreq_spare;
  assign rreq_send = s_rreq_valid & s_rreq_ready;

  always @(posedge clk) begin
    if (rreq_send) begin
      rreq_opcode_reg <= s_rreq_opcode;
      rreq_txn_reg <= {{TXN_PAD_WIDTH{1'b0}}, s_rreq_index} | READ_TXN_FLAG;
      rreq_home_reg <= s_rreq_home;
      rreq_addr_reg <= s_rreq_line;
      rreq_attr_reg <= s_rreq_attr;
      rreq_mask_reg <= s_rreq_mask;
      rreq_allow_retry_reg <= s_rreq_allow_retry;
    end
  end

  // WRITE REQUEST LANE
  reg wreq_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] wreq_opcode_reg;
  reg [IOCB_TXN_WIDTH-1:0] wreq_txn_reg;
  reg [IOCB_HOME_WIDTH-1:0] wreq_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] wreq_addr_reg;
  reg [IOCB_ATTR_WIDTH-1:0] wreq_attr_reg;
  reg wreq_allow_retry_reg;

  assign s_wreq_ready = link_active & wreq_available;
  assign wreq_send = s_wreq_valid & s_wreq_ready;

  always @(posedge clk) begin
    if (wreq_send) begin
      wreq_opcode_reg <= s_wreq_opcode;
      wreq_txn_reg <= {{WRITE_PAD_WIDTH{1'b0}}, s_wreq_index};
      wreq_home_reg <= s_wreq_home;
      wreq_addr_reg <= s_wreq_line;
      wreq_attr_reg <= s_wreq_attr;
      wreq_allow_retry_reg <= s_wreq_allow_retry;
    end
  end

  // DATA OUT
  reg dat_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] dat_opcode_reg;
  reg [IOCB_TXN_WIDTH-1:0] dat_txn_reg;
  reg [IOCB_HOME_WIDTH-1:0] dat_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] dat_addr_reg;
  reg [IOCB_LINE_BYTES-1:0] dat_mask_reg;
  reg [IOCB_LINE_WIDTH-1:0] dat_data_reg;
  reg dat_poison_reg;
  reg dat_comp_reg;
  reg [IOCB_OPCODE_WIDTH-1:0] dat_atomic_reg;
  wire wb_atomic;

  assign wb_atomic = |s_wb_atomic;

  // Only write-backs that hold a parked snoop may use the reserve.
  assign s_wb_ready = link_active & (s_wb_reserved ? dat_available : dat_unreserved_available);
  assign dat_send = s_wb_valid & s_wb_ready;
  assign reserved_send = dat_send & s_wb_reserved;
  assign atomic_sent_valid = dat_send & wb_atomic;

  always @(posedge clk) begin
    if (dat_send) begin
      dat_opcode_reg <= s_wb_opcode;
      dat_txn_reg <= wb_atomic ? ({{TXN_PAD_WIDTH{1'b0}}, s_wb_rt_index} | READ_TXN_FLAG) :
          {{WRITE_PAD_WIDTH{1'b0}}, s_wb_index};
      dat_home_reg <= s_wb_home;
      dat_addr_reg <= s_wb_line;
      dat_mask_reg <= s_wb_mask;
      dat_data_reg <= s_wb_data;
      dat_poison_reg <= s_wb_poison;
      dat_comp_reg <= s_wb_comp;
      dat_atomic_reg <= s_wb_atomic;
    end
  end

  // RESPONSE OUT
  reg rsp_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] rsp_opcode_reg;
  reg [IOCB_TXN_WIDTH-1:0] rsp_txn_reg;
  reg [IOCB_SNOOP_ID_WIDTH-1:0] rsp_snoop_id_reg;
  reg [IOCB_HOME_WIDTH-1:0] rsp_home_reg;

  // Snoop responses go first and may use the reserve. A grant
  // acknowledgement waits for a cycle without one.
  assign s_snprsp_ready = link_active & rsp_available;
  assign s_ack_ready = link_active & rsp_unreserved_available & ~s_snprsp_valid;
  assign snoop_response_send = s_snprsp_valid & s_snprsp_ready;
  assign ack_send = s_ack_valid & s_ack_ready;
  assign rsp_send = snoop_response_send | ack_send;

  always @(posedge clk) begin
    if (snoop_response_send) begin
      rsp_opcode_reg <= s_snprsp_opcode;
      rsp_txn_reg <= {IOCB_TXN_WIDTH{1'b0}};
      rsp_snoop_id_reg <= s_snprsp_id;
      rsp_home_reg <= s_snprsp_home;
    end else if (ack_send) begin
      rsp_opcode_reg <= IOCB_RSP_GRANT_ACK;
      rsp_txn_reg <= {{WRITE_PAD_WIDTH{1'b0}}, s_ack_index};
      rsp_snoop_id_reg <= {IOCB_SNOOP_ID_WIDTH{1'b0}};
      rsp_home_reg <= s_ack_home;
    end
  end

  // OUTBOUND VALIDS
  always @(posedge clk) begin
    if (!rst_n) begin
      rreq_valid_reg <= 1'b0;
      wreq_valid_reg <= 1'b0;
      dat_valid_reg  <= 1'b0;
      rsp_valid_reg  <= 1'b0;
    end else begin
      rreq_valid_reg <= rreq_send;
      wreq_valid_reg <= wreq_send;
      dat_valid_reg  <= dat_send;
      rsp_valid_reg  <= rsp_send;
    end
  end

  assign m_fab_rreq_valid = rreq_valid_reg && rst_n;
  assign m_fab_rreq_opcode = rreq_opcode_reg;
  assign m_fab_rreq_txn = rreq_txn_reg;
  assign m_fab_rreq_home = rreq_home_reg;
  assign m_fab_rreq_addr = rreq_addr_reg;
  assign m_fab_rreq_attr = rreq_attr_reg;
  assign m_fab_rreq_mask = rreq_mask_reg;
  assign m_fab_rreq_allow_retry = rreq_allow_retry_reg;

  assign m_fab_wreq_valid = wreq_valid_reg && rst_n;
  assign m_fab_wreq_opcode = wreq_opcode_reg;
  assign m_fab_wreq_txn = wreq_txn_reg;
  assign m_fab_wreq_home = wreq_home_reg;
  assign m_fab_wreq_addr = wreq_addr_reg;
  assign m_fab_wreq_attr = wreq_attr_reg;
  assign m_fab_wreq_allow_retry = wreq_allow_retry_reg;

  assign m_fab_dat_valid = dat_valid_reg && rst_n;
  assign m_fab_dat_opcode = dat_opcode_reg;
  assign m_fab_dat_txn = dat_txn_reg;
  assign m_fab_dat_home = dat_home_reg;
  assign m_fab_dat_addr = dat_addr_reg;
  assign m_fab_dat_mask = dat_mask_reg;
  assign m_fab_dat_data = dat_data_reg;
  assign m_fab_dat_poison = dat_poison_reg;
  assign m_fab_dat_comp = dat_comp_reg;
  assign m_fab_dat_atomic = dat_atomic_reg;

  assign m_fab_rsp_valid = rsp_valid_reg && rst_n;
  assign m_fab_rsp_opcode = rsp_opcode_reg;
  assign m_fab_rsp_txn = rsp_txn_reg;
  assign m_fab_rsp_snoop_id = rsp_snoop_id_reg;
  assign m_fab_rsp_home = rsp_home_reg;

  // PENDING ANSWERS
  wire rsp_expected;
  wire dat_expected;

  iocb_fabric_port_pending #(
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS (READ_TRACKERS)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .wreq_send(wreq_send),
      .wreq_opcode(s_wreq_opcode),
      .wreq_index(s_wreq_index),
      .wreq_allow_retry(s_wreq_allow_retry),
      .wb_send(dat_send),
      .wb_opcode(s_wb_opcode),
      .wb_index(s_wb_index),
      .wb_comp(s_wb_comp),
      .wb_atomic(wb_atomic),
      .wb_rt_index(s_wb_rt_index),
      .rreq_send(rreq_send),
      .rreq_opcode(s_rreq_opcode),
      .rreq_index(s_rreq_index),
      .rreq_allow_retry(s_rreq_allow_retry),
      .rsp_arrive(link_active & s_fab_rsp_valid),
      .rsp_opcode(s_fab_rsp_opcode),
      .rsp_txn(s_fab_rsp_txn),
      .rsp_expected(rsp_expected),
      .dat_arrive(link_active & s_fab_dat_valid),
      .dat_opcode(s_fab_dat_opcode),
      .dat_txn(s_fab_dat_txn),
      .dat_expected(dat_expected)
  );

  // INBOUND DISPATCH
  wire write_retry_valid;
  wire write_grant_valid;
  wire read_retry_valid;
  wire read_grant_valid;
  wire [IOCB_HOME_WIDTH-1:0] retry_home;
  wire [RT_INDEX_WIDTH-1:0] retry_index;

  iocb_fabric_port_dispatch #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .link_active(link_active),
      .s_fab_snp_valid(s_fab_snp_valid),
      .s_fab_snp_opcode(s_fab_snp_opcode),
      .s_fab_snp_id(s_fab_snp_id),
      .s_fab_snp_home(s_fab_snp_home),
      .s_fab_snp_addr(s_fab_snp_addr),
      .s_fab_rsp_valid(s_fab_rsp_valid),
      .s_fab_rsp_opcode(s_fab_rsp_opcode),
      .s_fab_rsp_txn(s_fab_rsp_txn),
      .s_fab_rsp_home(s_fab_rsp_home),
      .s_fab_rsp_class(s_fab_rsp_class),
      .s_fab_rsp_error(s_fab_rsp_error),
      .s_fab_dat_valid(s_fab_dat_valid),
      .s_fab_dat_txn(s_fab_dat_txn),
      .s_fab_dat_error(s_fab_dat_error),
      .s_fab_dat_poison(s_fab_dat_poison),
      .s_fab_dat_data(s_fab_dat_data),
      .snoop_credit_held(snoop_credit_held),
      .rsp_expected(rsp_expected),
      .dat_expected(dat_expected),
      .link_error(link_error),
      .credit_errors(credit_errors),
      .snoop_arrive(snoop_arrive),
      .rsp_in_free(rsp_in_free),
      .dat_in_free(dat_in_free),
      .m_snp_valid(m_snp_valid),
      .m_snp_opcode(m_snp_opcode),
      .m_snp_id(m_snp_id),
      .m_snp_home(m_snp_home),
      .m_snp_line(m_snp_line),
      .m_wrsp_valid(m_wrsp_valid),
      .m_wrsp_opcode(m_wrsp_opcode),
      .m_wrsp_index(m_wrsp_index),
      .m_wrsp_error(m_wrsp_error),
      .m_rrsp_valid(m_rrsp_valid),
      .m_rrsp_opcode(m_rrsp_opcode),
      .m_rrsp_index(m_rrsp_index),
      .m_rrsp_error(m_rrsp_error),
      .m_wdat_valid(m_wdat_valid),
      .m_wdat_index(m_wdat_index),
      .m_wdat_data(m_wdat_data),
      .m_wdat_poison(m_wdat_poison),
      .m_wdat_error(m_wdat_error),
      .m_rdat_valid(m_rdat_valid),
      .m_rdat_index(m_rdat_index),
      .m_rdat_data(m_rdat_data),
      .m_rdat_poison(m_rdat_poison),
      .m_rdat_error(m_rdat_error),
      .write_retry_valid(write_retry_valid),
      .write_grant_valid(write_grant_valid),
      .read_retry_valid(read_retry_valid),
      .read_grant_valid(read_grant_valid),
      .retry_home(retry_home),
      .retry_index(retry_index),
      .err_valid(err_valid),
      .err_type(err_type),
      .err_line(err_line),
      .err_count(err_count)
  );

  // RETRY LISTS
  iocb_fabric_port_retry #(
      .TRACKERS(WRITE_TRACKERS)
  ) u_write_retry (
      .clk(clk),
      .rst_n(rst_n),
      .retry_valid(write_retry_valid),
      .grant_valid(write_grant_valid),
      .home(retry_home),
      .index(retry_index[WT_INDEX_WIDTH-1:0]),
      .regrant_valid(m_wregrant_valid),
      .regrant_index(m_wregrant_index)
  );

  iocb_fabric_port_retry #(
      .TRACKERS(READ_TRACKERS)
  ) u_read_retry (
      .clk(clk),
      .rst_n(rst_n),
      .retry_valid(read_retry_valid),
      .grant_valid(read_grant_valid),
      .home(retry_home),
      .index(retry_index),
      .regrant_valid(m_rregrant_valid),
      .regrant_index(m_rregrant_index)
  );

endmodule
