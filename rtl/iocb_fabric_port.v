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
    err_line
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
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_dat_home;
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

endmodule
