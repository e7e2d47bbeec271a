interface iocb_fabric_if (
    input logic clk,
    input logic rst_n
);

  localparam int LINE_ADDR_WIDTH = 42;

  // LINK
  logic                       m_fab_link_req;
  logic                       m_fab_link_ack;

  // READ LANE
  logic                       m_fab_rreq_valid;
  logic [                3:0] m_fab_rreq_opcode;
  logic [                8:0] m_fab_rreq_txn;
  logic [                3:0] m_fab_rreq_home;
  logic [LINE_ADDR_WIDTH-1:0] m_fab_rreq_addr;
  logic [                2:0] m_fab_rreq_attr;
  logic [               63:0] m_fab_rreq_mask;
  logic                       m_fab_rreq_allow_retry;
  logic                       m_fab_rreq_credit;

  // WRITE LANE
  logic                       m_fab_wreq_valid;
  logic [                3:0] m_fab_wreq_opcode;
  logic [                8:0] m_fab_wreq_txn;
  logic [                3:0] m_fab_wreq_home;
  logic [LINE_ADDR_WIDTH-1:0] m_fab_wreq_addr;
  logic [                2:0] m_fab_wreq_attr;
  logic                       m_fab_wreq_allow_retry;
  logic                       m_fab_wreq_credit;

  // DATA OUT
  logic                       m_fab_dat_valid;
  logic [                3:0] m_fab_dat_opcode;
  logic [                8:0] m_fab_dat_txn;
  logic [                3:0] m_fab_dat_home;
  logic [LINE_ADDR_WIDTH-1:0] m_fab_dat_addr;
  logic [               63:0] m_fab_dat_mask;
  logic [              511:0] m_fab_dat_data;
  logic                       m_fab_dat_poison;
  logic                       m_fab_dat_comp;
  logic [                3:0] m_fab_dat_atomic;
  logic                       m_fab_dat_credit;

  // RESPONSE OUT
  logic                       m_fab_rsp_valid;
  logic [                3:0] m_fab_rsp_opcode;
  logic [                8:0] m_fab_rsp_txn;
  logic [                7:0] m_fab_rsp_snoop_id;
  logic [                3:0] m_fab_rsp_home;
  logic                       m_fab_rsp_credit;

  // SNOOP IN
  logic                       s_fab_snp_valid;
  logic [                3:0] s_fab_snp_opcode;
  logic [                7:0] s_fab_snp_id;
  logic [                3:0] s_fab_snp_home;
  logic [LINE_ADDR_WIDTH-1:0] s_fab_snp_addr;
  logic                       s_fab_snp_credit;

  // RESPONSE IN
  logic                       s_fab_rsp_valid;
  logic [                3:0] s_fab_rsp_opcode;
  logic [                8:0] s_fab_rsp_txn;
  logic [                3:0] s_fab_rsp_home;
  logic                       s_fab_rsp_class;
  logic [                1:0] s_fab_rsp_error;
  logic                       s_fab_rsp_credit;

  // DATA IN
  logic                       s_fab_dat_valid;
  logic [                3:0] s_fab_dat_opcode;
  logic [                8:0] s_fab_dat_txn;
  logic [                3:0] s_fab_dat_home;
  logic [                1:0] s_fab_dat_error;
  logic                       s_fab_dat_poison;
  logic [              511:0] s_fab_dat_data;
  logic                       s_fab_dat_credit;

endinterface
