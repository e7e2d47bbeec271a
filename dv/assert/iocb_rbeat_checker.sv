module iocb_rbeat_checker #(
    parameter ID_WIDTH = 8,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_start_valid,
    s_start_ready,
    s_start_burst,
    s_start_id,
    s_start_len,
    m_r_valid,
    m_r_ready,
    m_r_id,
    m_r_last,
    r_burst
);

  `include "iocb_defs.vh"

  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH + 1;

  input logic clk;
  input logic rst_n;
  input logic s_start_valid;
  input logic s_start_ready;
  input logic [R_INDEX_WIDTH-1:0] s_start_burst;
  input logic [ID_WIDTH-1:0] s_start_id;
  input logic [IOCB_AXI_LEN_WIDTH-1:0] s_start_len;
  input logic m_r_valid;
  input logic m_r_ready;
  input logic [ID_WIDTH-1:0] m_r_id;
  input logic m_r_last;
  input logic [R_INDEX_WIDTH-1:0] r_burst;

  logic start;
  logic r_beat;
  logic [BEAT_COUNT_WIDTH-1:0] beat_owed;
  logic [ID_WIDTH-1:0] beat_id;
  logic [R_BURSTS*BEAT_COUNT_WIDTH-1:0] owed_flat;  // R beats still owed per burst
  logic [R_BURSTS*ID_WIDTH-1:0] id_flat;

  assign start = s_start_valid && s_start_ready;
  assign r_beat = m_r_valid && m_r_ready;

  // BURSTS
  genvar burst;
  generate
    for (burst = 0; burst < R_BURSTS; burst = burst + 1) begin : g_burst
      logic [BEAT_COUNT_WIDTH-1:0] owed;
      logic [ID_WIDTH-1:0] id;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          owed <= '0;
          id <= '0;
        end else if (start && s_start_burst == burst) begin
          owed <= BEAT_COUNT_WIDTH'(s_start_len) + 1'b1;
          id <= s_start_id;
        end else if (r_beat && r_burst == burst && owed != '0) begin
          owed <= owed - 1'b1;
        end
      end

      assign owed_flat[burst*BEAT_COUNT_WIDTH+:BEAT_COUNT_WIDTH] = owed;
      assign id_flat[burst*ID_WIDTH+:ID_WIDTH] = id;
    end
  endgenerate

  assign beat_owed = owed_flat[r_burst*BEAT_COUNT_WIDTH+:BEAT_COUNT_WIDTH];
  assign beat_id = id_flat[r_burst*ID_WIDTH+:ID_WIDTH];

  // R BEATS
  r_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_beat && beat_owed == '0));
  r_last_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_beat && m_r_last != (beat_owed == 1)));
  r_id_of_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_beat && m_r_id != beat_id));

endmodule

bind iocb_resp_rob_rbeat iocb_rbeat_checker #(
    .ID_WIDTH(ID_WIDTH),
    .R_BURSTS(R_BURSTS)
) u_rbeat_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_start_valid(s_start_valid),
    .s_start_ready(s_start_ready),
    .s_start_burst(s_start_burst),
    .s_start_id(s_start_id),
    .s_start_len(s_start_len),
    .m_r_valid(m_r_valid),
    .m_r_ready(m_r_ready),
    .m_r_id(m_r_id),
    .m_r_last(m_r_last),
    .r_burst(retire_burst)
);
