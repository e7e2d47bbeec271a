// Response reorder unit for B and R.
module iocb_resp_rob #(
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_bburst_valid,
    s_bburst_ready,
    s_bburst_id,
    s_bburst_lines,
    s_bburst_resp,
    s_bburst_index,
    s_rburst_valid,
    s_rburst_ready,
    s_rburst_id,
    s_rburst_addr,
    s_rburst_len,
    s_rburst_size,
    s_rburst_burst,
    s_rburst_lines,
    s_rburst_resp,
    s_rburst_index,
    wt_bdone_valid,
    wt_bdone_bidx,
    wt_bdone_resp,
    bar_bdone_valid,
    bar_bdone_bidx,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_rbidx,
    rt_ready,
    rt_resp_flat,
    rt_poison,
    rt_release_valid,
    rt_release_index,
    rdata_read_valid,
    rdata_read_index,
    rdata_read_beat,
    rdata_read_data,
    cfg_poison_slverr,
    m_b_valid,
    m_b_ready,
    m_b_id,
    m_b_resp,
    m_r_valid,
    m_r_ready,
    m_r_id,
    m_r_data,
    m_r_resp,
    m_r_last,
    m_r_poison
);

  `include "iocb_defs.vh"

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;

  input wire clk;
  input wire rst_n;
  input wire s_bburst_valid;
  output wire s_bburst_ready;
  input wire [ID_WIDTH-1:0] s_bburst_id;
  input wire [LINE_COUNT_WIDTH-1:0] s_bburst_lines;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_bburst_resp;
  output wire [B_INDEX_WIDTH-1:0] s_bburst_index;
  input wire s_rburst_valid;
  output wire s_rburst_ready;
  input wire [ID_WIDTH-1:0] s_rburst_id;
  input wire [IOCB_PAGE_OFFSET-1:0] s_rburst_addr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_rburst_len;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_rburst_size;
  input wire [IOCB_AXI_BURST_WIDTH-1:0] s_rburst_burst;
  input wire [LINE_COUNT_WIDTH-1:0] s_rburst_lines;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_rburst_resp;
  output wire [R_INDEX_WIDTH-1:0] s_rburst_index;
  input wire wt_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  input wire bar_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  input wire [READ_TRACKERS-1:0] rt_ready;
  input wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  input wire [READ_TRACKERS-1:0] rt_poison;
  output wire rt_release_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  output wire rdata_read_valid;
  output wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  output wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  input wire [DATA_WIDTH-1:0] rdata_read_data;
  input wire cfg_poison_slverr;
  output wire m_b_valid;
  input wire m_b_ready;
  output wire [ID_WIDTH-1:0] m_b_id;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_b_resp;
  output wire m_r_valid;
  input wire m_r_ready;
  output wire [ID_WIDTH-1:0] m_r_id;
  output wire [DATA_WIDTH-1:0] m_r_data;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_r_resp;
  output wire m_r_last;
  output wire m_r_poison;

endmodule
