// Read trackers with the read data RAM, snapshot reads and replay.
module iocb_read_tracker #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_mask,
    rt_may_issue,
    rt_order_point,
    snp_mark,
    wt_commit_valid,
    wt_commit_line,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    cfg_home_table,
    timeout_tick,
    rt_line_flat,
    rt_watched,
    rt_ready,
    rt_resp_flat,
    rt_poison,
    rt_release_valid,
    rt_release_index,
    rdata_read_valid,
    rdata_read_index,
    rdata_read_beat,
    rdata_read_data,
    rt_device_done_valid,
    m_rreq_valid,
    m_rreq_ready,
    m_rreq_opcode,
    m_rreq_index,
    m_rreq_home,
    m_rreq_line,
    m_rreq_attr,
    m_rreq_mask,
    m_rreq_allow_retry,
    s_rrsp_valid,
    s_rrsp_opcode,
    s_rrsp_index,
    s_rrsp_error,
    s_rregrant_valid,
    s_rregrant_index,
    s_rdat_valid,
    s_rdat_index,
    s_rdat_data,
    s_rdat_poison,
    s_rdat_error,
    err_valid,
    err_type,
    err_index
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  output wire rt_free_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  input wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire rt_alloc_nosnoop;
  input wire rt_alloc_relaxed;
  input wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  input wire [READ_TRACKERS-1:0] rt_may_issue;
  input wire [READ_TRACKERS-1:0] rt_order_point;
  input wire [READ_TRACKERS-1:0] snp_mark;
  input wire wt_commit_valid;
  input wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  input wire dev_go_valid;
  input wire dev_go_write;
  input wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  input wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  input wire timeout_tick;
  output wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  output wire [READ_TRACKERS-1:0] rt_watched;
  output wire [READ_TRACKERS-1:0] rt_ready;
  output wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  output wire [READ_TRACKERS-1:0] rt_poison;
  input wire rt_release_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  input wire rdata_read_valid;
  input wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  input wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  output wire [DATA_WIDTH-1:0] rdata_read_data;
  output wire rt_device_done_valid;
  output wire m_rreq_valid;
  input wire m_rreq_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rreq_opcode;
  output wire [RT_INDEX_WIDTH-1:0] m_rreq_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_rreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_rreq_line;
  output wire [IOCB_ATTR_WIDTH-1:0] m_rreq_attr;
  output wire [IOCB_LINE_BYTES-1:0] m_rreq_mask;
  output wire m_rreq_allow_retry;
  input wire s_rrsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_rrsp_opcode;
  input wire [RT_INDEX_WIDTH-1:0] s_rrsp_index;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rrsp_error;
  input wire s_rregrant_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rregrant_index;
  input wire s_rdat_valid;
  input wire [RT_INDEX_WIDTH-1:0] s_rdat_index;
  input wire [IOCB_LINE_WIDTH-1:0] s_rdat_data;
  input wire s_rdat_poison;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_rdat_error;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [RT_INDEX_WIDTH-1:0] err_index;

endmodule
