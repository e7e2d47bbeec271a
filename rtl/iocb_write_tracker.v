// Write trackers with the ownership buffer, ownership requests and in-order commit.
module iocb_write_tracker #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter B_BURSTS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_line,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_alloc_nosnoop,
    wt_alloc_poison,
    wt_alloc_bidx,
    obuf_write_valid,
    obuf_write_index,
    obuf_write_data,
    obuf_write_mask,
    line_done_valid,
    line_done_index,
    line_done_mask,
    wt_may_request,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    snp_release_valid,
    snp_release_index,
    snp_hold_valid,
    snp_hold_index,
    cfg_home_table,
    timeout_tick,
    wt_line_flat,
    wt_busy,
    wt_holdable,
    wt_releasable,
    wt_commit_valid,
    wt_commit_index,
    wt_commit_line,
    wt_retire_valid,
    wt_retire_index,
    wt_bdone_valid,
    wt_bdone_bidx,
    wt_bdone_resp,
    m_wreq_valid,
    m_wreq_ready,
    m_wreq_opcode,
    m_wreq_index,
    m_wreq_home,
    m_wreq_line,
    m_wreq_attr,
    m_wreq_allow_retry,
    m_wb_valid,
    m_wb_ready,
    m_wb_opcode,
    m_wb_index,
    m_wb_home,
    m_wb_line,
    m_wb_mask,
    m_wb_data,
    m_wb_poison,
    m_wb_comp,
    m_wb_reserved,
    m_ack_valid,
    m_ack_ready,
    m_ack_index,
    m_ack_home,
    s_wrsp_valid,
    s_wrsp_opcode,
    s_wrsp_index,
    s_wrsp_error,
    s_wregrant_valid,
    s_wregrant_index,
    s_wdat_valid,
    s_wdat_index,
    s_wdat_data,
    s_wdat_poison,
    s_wdat_error,
    err_valid,
    err_type,
    err_index
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  output wire wt_free_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire wt_alloc_nosnoop;
  input wire wt_alloc_poison;
  input wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  input wire obuf_write_valid;
  input wire [WT_INDEX_WIDTH-1:0] obuf_write_index;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  input wire line_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] line_done_index;
  input wire [IOCB_LINE_BYTES-1:0] line_done_mask;
  input wire [WRITE_TRACKERS-1:0] wt_may_request;
  input wire [WRITE_TRACKERS-1:0] wt_may_commit;
  input wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire snp_release_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  input wire snp_hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  input wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  input wire timeout_tick;
  output wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  output wire [WRITE_TRACKERS-1:0] wt_busy;
  output wire [WRITE_TRACKERS-1:0] wt_holdable;
  output wire [WRITE_TRACKERS-1:0] wt_releasable;
  output wire wt_commit_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  output wire wt_retire_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  output wire wt_bdone_valid;
  output wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  output wire m_wreq_valid;
  input wire m_wreq_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wreq_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wreq_line;
  output wire [IOCB_ATTR_WIDTH-1:0] m_wreq_attr;
  output wire m_wreq_allow_retry;
  output wire m_wb_valid;
  input wire m_wb_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wb_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wb_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wb_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wb_line;
  output wire [IOCB_LINE_BYTES-1:0] m_wb_mask;
  output wire [IOCB_LINE_WIDTH-1:0] m_wb_data;
  output wire m_wb_poison;
  output wire m_wb_comp;
  output wire m_wb_reserved;
  output wire m_ack_valid;
  input wire m_ack_ready;
  output wire [WT_INDEX_WIDTH-1:0] m_ack_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_ack_home;
  input wire s_wrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_wrsp_opcode;
  input wire [WT_INDEX_WIDTH-1:0] s_wrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wrsp_error;
  input wire s_wregrant_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wregrant_index;
  input wire s_wdat_valid;
  input wire [WT_INDEX_WIDTH-1:0] s_wdat_index;
  input wire [IOCB_LINE_WIDTH-1:0] s_wdat_data;
  input wire s_wdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_wdat_error;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [WT_INDEX_WIDTH-1:0] err_index;

endmodule
