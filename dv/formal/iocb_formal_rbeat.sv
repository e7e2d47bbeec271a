module iocb_formal_rbeat #(
    parameter DATA_WIDTH = 64,
    parameter ID_WIDTH = 2,
    parameter READ_TRACKERS = 4,
    parameter R_BURSTS = 4
) (
    clk,
    s_start_valid,
    s_start_burst,
    s_start_tracker,
    s_start_local,
    s_start_id,
    s_start_addr,
    s_start_len,
    s_start_size,
    s_start_wrap,
    s_start_wrap_mask,
    s_start_resp,
    line_next_valid,
    line_next_tracker,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_rbidx,
    rt_ready,
    rt_resp_flat,
    rt_poison,
    m_r_ready
);

  `include "iocb_defs.vh"

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  // Fields of an output FIFO word above the beat data, for the helper checks
  localparam FIFO_ID_BIT = DATA_WIDTH + 3 + IOCB_AXI_RESP_WIDTH;
  localparam FIFO_BURST_BIT = FIFO_ID_BIT + ID_WIDTH;

  input wire clk;
  input wire s_start_valid;
  input wire [R_INDEX_WIDTH-1:0] s_start_burst;
  input wire [RT_INDEX_WIDTH-1:0] s_start_tracker;
  input wire s_start_local;
  input wire [ID_WIDTH-1:0] s_start_id;
  input wire [IOCB_PAGE_OFFSET-1:0] s_start_addr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_start_len;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_start_size;
  input wire s_start_wrap;
  input wire [IOCB_PAGE_OFFSET-1:0] s_start_wrap_mask;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_start_resp;
  input wire line_next_valid;
  input wire [RT_INDEX_WIDTH-1:0] line_next_tracker;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  input wire [READ_TRACKERS-1:0] rt_ready;
  input wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  input wire [READ_TRACKERS-1:0] rt_poison;
  input wire m_r_ready;

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // LINE DATA
  // No proved property reads beat data, so it is held at zero.
  wire [DATA_WIDTH-1:0] rdata_read_data;

  assign rdata_read_data = {DATA_WIDTH{1'b0}};

  // OUTPUTS
  wire s_start_ready;
  wire [RT_INDEX_WIDTH-1:0] line_tracker;
  wire done_valid;
  wire [R_INDEX_WIDTH-1:0] done_burst;
  wire retire_valid;
  wire [R_INDEX_WIDTH-1:0] retire_burst;
  wire rt_release_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  wire rdata_read_valid;
  wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  wire m_r_valid;
  wire [ID_WIDTH-1:0] m_r_id;
  wire [DATA_WIDTH-1:0] m_r_data;
  wire [IOCB_AXI_RESP_WIDTH-1:0] m_r_resp;
  wire m_r_last;
  wire m_r_poison;
  wire m_r_first;

  // UNIT
  iocb_resp_rob_rbeat #(
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .READ_TRACKERS(READ_TRACKERS),
      .R_BURSTS(R_BURSTS)
  ) u_resp_rob_rbeat (
      .clk(clk),
      .rst_n(rst_n),
      .s_start_valid(s_start_valid),
      .s_start_ready(s_start_ready),
      .s_start_burst(s_start_burst),
      .s_start_tracker(s_start_tracker),
      .s_start_local(s_start_local),
      .s_start_id(s_start_id),
      .s_start_addr(s_start_addr),
      .s_start_len(s_start_len),
      .s_start_size(s_start_size),
      .s_start_wrap(s_start_wrap),
      .s_start_wrap_mask(s_start_wrap_mask),
      .s_start_resp(s_start_resp),
      .line_tracker(line_tracker),
      .line_next_valid(line_next_valid),
      .line_next_tracker(line_next_tracker),
      .done_valid(done_valid),
      .done_burst(done_burst),
      .retire_valid(retire_valid),
      .retire_burst(retire_burst),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_rbidx(rt_alloc_rbidx),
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
