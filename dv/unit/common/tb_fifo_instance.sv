module tb_fifo_instance #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  int   source_percent,
    input  int   sink_percent,
    output logic s_ready,
    output int   count,
    output int   occupancy,
    output int   delivered,
    output int   errors
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   s_valid;
  logic [      WIDTH-1:0] s_data;
  logic                   m_valid;
  logic                   m_ready;
  logic [      WIDTH-1:0] m_data;
  logic [COUNT_WIDTH-1:0] fifo_count;

  iocb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (fifo_count)
  );

  tb_stream_harness #(
      .WIDTH(WIDTH)
  ) u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .source_percent(source_percent),
      .sink_percent  (sink_percent),
      .s_valid       (s_valid),
      .s_ready       (s_ready),
      .s_data        (s_data),
      .m_valid       (m_valid),
      .m_ready       (m_ready),
      .m_data        (m_data),
      .occupancy     (occupancy),
      .delivered     (delivered),
      .errors        (errors)
  );

  assign count = int'(fifo_count);

endmodule
