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
    s_bburst_atomic,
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
    wt_bdone_rt_index,
    bar_bdone_valid,
    bar_bdone_bidx,
    wlast_valid,
    wlast_bidx,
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
    m_b_valid,
    m_b_ready,
    m_b_id,
    m_b_resp,
    m_b_atomic,
    m_b_local,
    m_b_rt,
    m_r_valid,
    m_r_ready,
    m_r_id,
    m_r_data,
    m_r_resp,
    m_r_last,
    m_r_poison,
    m_r_first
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
  input wire s_bburst_atomic;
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
  input wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;
  input wire bar_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input wire wlast_valid;
  input wire [B_INDEX_WIDTH-1:0] wlast_bidx;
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
  output wire m_b_valid;
  input wire m_b_ready;
  output wire [ID_WIDTH-1:0] m_b_id;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_b_resp;
  output wire m_b_atomic;
  output wire m_b_local;
  output wire [RT_INDEX_WIDTH-1:0] m_b_rt;
  output wire m_r_valid;
  input wire m_r_ready;
  output wire [ID_WIDTH-1:0] m_r_id;
  output wire [DATA_WIDTH-1:0] m_r_data;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_r_resp;
  output wire m_r_last;
  output wire m_r_poison;
  output wire m_r_first;

  // B BURSTS
  iocb_resp_rob_bresp #(
      .ID_WIDTH(ID_WIDTH),
      .B_BURSTS(B_BURSTS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_bresp (
      .clk(clk),
      .rst_n(rst_n),
      .s_bburst_valid(s_bburst_valid),
      .s_bburst_ready(s_bburst_ready),
      .s_bburst_id(s_bburst_id),
      .s_bburst_lines(s_bburst_lines),
      .s_bburst_resp(s_bburst_resp),
      .s_bburst_atomic(s_bburst_atomic),
      .s_bburst_index(s_bburst_index),
      .wt_bdone_valid(wt_bdone_valid),
      .wt_bdone_bidx(wt_bdone_bidx),
      .wt_bdone_resp(wt_bdone_resp),
      .wt_bdone_rt_index(wt_bdone_rt_index),
      .bar_bdone_valid(bar_bdone_valid),
      .bar_bdone_bidx(bar_bdone_bidx),
      .wlast_valid(wlast_valid),
      .wlast_bidx(wlast_bidx),
      .m_b_valid(m_b_valid),
      .m_b_ready(m_b_ready),
      .m_b_id(m_b_id),
      .m_b_resp(m_b_resp),
      .m_b_atomic(m_b_atomic),
      .m_b_local(m_b_local),
      .m_b_rt(m_b_rt)
  );

  // LINE ALLOCATION REGISTER
  // Line allocations reach the R list and the beat stage one cycle late,
  // because rt_alloc comes through the ordering table's take logic. A line is
  // ready three or more cycles after its allocation, so the late view costs
  // no R cycle.
  reg alloc_valid_reg;
  reg [RT_INDEX_WIDTH-1:0] alloc_index_reg;
  reg [R_INDEX_WIDTH-1:0] alloc_rbidx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_index_reg <= {RT_INDEX_WIDTH{1'b0}};
      alloc_rbidx_reg <= {R_INDEX_WIDTH{1'b0}};
    end else begin
      alloc_valid_reg <= rt_alloc_valid;
      alloc_index_reg <= rt_alloc_index;
      alloc_rbidx_reg <= rt_alloc_rbidx;
    end
  end

  // R BURSTS
  wire start_valid;
  wire start_ready;
  wire [R_INDEX_WIDTH-1:0] start_burst;
  wire [RT_INDEX_WIDTH-1:0] start_tracker;
  wire start_local;
  wire [ID_WIDTH-1:0] start_id;
  wire [IOCB_PAGE_OFFSET-1:0] start_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] start_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] start_size;
  wire start_wrap;
  wire [IOCB_PAGE_OFFSET-1:0] start_wrap_mask;
  wire [IOCB_AXI_RESP_WIDTH-1:0] start_resp;
  wire [RT_INDEX_WIDTH-1:0] line_tracker;
  wire line_next_valid;
  wire [RT_INDEX_WIDTH-1:0] line_next_tracker;
  wire done_valid;
  wire [R_INDEX_WIDTH-1:0] done_burst;
  wire retire_valid;
  wire [R_INDEX_WIDTH-1:0] retire_burst;

  iocb_resp_rob_rlist #(
      .ID_WIDTH(ID_WIDTH),
      .READ_TRACKERS(READ_TRACKERS),
      .R_BURSTS(R_BURSTS)
  ) u_rlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_rburst_valid(s_rburst_valid),
      .s_rburst_ready(s_rburst_ready),
      .s_rburst_id(s_rburst_id),
      .s_rburst_addr(s_rburst_addr),
      .s_rburst_len(s_rburst_len),
      .s_rburst_size(s_rburst_size),
      .s_rburst_burst(s_rburst_burst),
      .s_rburst_lines(s_rburst_lines),
      .s_rburst_resp(s_rburst_resp),
      .s_rburst_index(s_rburst_index),
      .rt_alloc_valid(alloc_valid_reg),
      .rt_alloc_index(alloc_index_reg),
      .rt_alloc_rbidx(alloc_rbidx_reg),
      .rt_ready(rt_ready),
      .m_start_valid(start_valid),
      .m_start_ready(start_ready),
      .m_start_burst(start_burst),
      .m_start_tracker(start_tracker),
      .m_start_local(start_local),
      .m_start_id(start_id),
      .m_start_addr(start_addr),
      .m_start_len(start_len),
      .m_start_size(start_size),
      .m_start_wrap(start_wrap),
      .m_start_wrap_mask(start_wrap_mask),
      .m_start_resp(start_resp),
      .line_tracker(line_tracker),
      .line_next_valid(line_next_valid),
      .line_next_tracker(line_next_tracker),
      .done_valid(done_valid),
      .done_burst(done_burst),
      .retire_valid(retire_valid),
      .retire_burst(retire_burst)
  );

  // R BEATS
  iocb_resp_rob_rbeat #(
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .READ_TRACKERS(READ_TRACKERS),
      .R_BURSTS(R_BURSTS)
  ) u_rbeat (
      .clk(clk),
      .rst_n(rst_n),
      .s_start_valid(start_valid),
      .s_start_ready(start_ready),
      .s_start_burst(start_burst),
      .s_start_tracker(start_tracker),
      .s_start_local(start_local),
      .s_start_id(start_id),
      .s_start_addr(start_addr),
      .s_start_len(start_len),
      .s_start_size(start_size),
      .s_start_wrap(start_wrap),
      .s_start_wrap_mask(start_wrap_mask),
      .s_start_resp(start_resp),
      .line_tracker(line_tracker),
      .line_next_valid(line_next_valid),
      .line_next_tracker(line_next_tracker),
      .done_valid(done_valid),
      .done_burst(done_burst),
      .retire_valid(retire_valid),
      .retire_burst(retire_burst),
      .rt_alloc_valid(alloc_valid_reg),
      .rt_alloc_index(alloc_index_reg),
      .rt_alloc_rbidx(alloc_rbidx_reg),
      .rt_ready(rt_ready),
      .rt_resp_flat(rt_resp_flat),
      .rt_poison(rt_poison),
      .rt_release_valid(rt_release_valid),
      .rt_release_index(rt_release_index),
      .rdata_read_valid(rdata_read_valid),
      .rdata_read_index(rdata_read_index),
      .rdata_read_beat(rdata_read_beat),
      .rdata_read_data(rdata_read_data),
      .m_r_valid(m_r_valid),
      .m_r_ready(m_r_ready),
      .m_r_id(m_r_id),
      .m_r_data(m_r_data),
      .m_r_resp(m_r_resp),
      .m_r_last(m_r_last),
      .m_r_poison(m_r_poison),
      .m_r_first(m_r_first)
  );

endmodule
