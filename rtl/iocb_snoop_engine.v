// Snoop queue, two-stage address CAM and snoop decision.
module iocb_snoop_engine #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    s_snp_valid,
    s_snp_opcode,
    s_snp_id,
    s_snp_home,
    s_snp_line,
    wt_line_flat,
    wt_busy,
    wt_holdable,
    wt_releasable,
    wt_commit_valid,
    wt_commit_index,
    rt_line_flat,
    rt_watched,
    snp_release_valid,
    snp_release_index,
    snp_hold_valid,
    snp_hold_index,
    snp_mark,
    m_snprsp_valid,
    m_snprsp_ready,
    m_snprsp_opcode,
    m_snprsp_id,
    m_snprsp_home,
    snp_retire_valid,
    snp_retire_held
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire s_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_snp_line;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire [WRITE_TRACKERS-1:0] wt_holdable;
  input wire [WRITE_TRACKERS-1:0] wt_releasable;
  input wire wt_commit_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  input wire [READ_TRACKERS-1:0] rt_watched;
  output wire snp_release_valid;
  output wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  output wire snp_hold_valid;
  output wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  output wire [READ_TRACKERS-1:0] snp_mark;
  output wire m_snprsp_valid;
  input wire m_snprsp_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_snprsp_opcode;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_snprsp_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_snprsp_home;
  output wire snp_retire_valid;
  output wire snp_retire_held;

endmodule
