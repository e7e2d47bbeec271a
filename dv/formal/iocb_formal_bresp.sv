module iocb_formal_bresp #(
    parameter ID_WIDTH = 2,
    parameter B_BURSTS = 4,
    parameter READ_TRACKERS = 4
) (
    clk,
    s_bburst_valid,
    s_bburst_id,
    s_bburst_lines,
    s_bburst_resp,
    s_bburst_atomic,
    wt_bdone_valid,
    wt_bdone_bidx,
    wt_bdone_resp,
    wt_bdone_rt_index,
    bar_bdone_valid,
    bar_bdone_bidx,
    wlast_valid,
    wlast_bidx,
    m_b_ready
);

  `include "iocb_defs.vh"

  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;

  input wire clk;
  input wire s_bburst_valid;
  input wire [ID_WIDTH-1:0] s_bburst_id;
  input wire [LINE_COUNT_WIDTH-1:0] s_bburst_lines;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_bburst_resp;
  input wire s_bburst_atomic;
  input wire wt_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  input wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;
  input wire bar_bdone_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  input wire wlast_valid;
  input wire [B_INDEX_WIDTH-1:0] wlast_bidx;
  input wire m_b_ready;

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // OUTPUTS
  wire s_bburst_ready;
  wire [B_INDEX_WIDTH-1:0] s_bburst_index;
  wire m_b_valid;
  wire [ID_WIDTH-1:0] m_b_id;
  wire [IOCB_AXI_RESP_WIDTH-1:0] m_b_resp;
  wire m_b_atomic;
  wire m_b_local;
  wire [RT_INDEX_WIDTH-1:0] m_b_rt;

  // UNIT
  iocb_resp_rob_bresp #(
      .ID_WIDTH(ID_WIDTH),
      .B_BURSTS(B_BURSTS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_resp_rob_bresp (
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

endmodule
