// W beat placement into ownership buffer rows of allocated write lines.
module iocb_axi_front_wdata #(
    parameter DATA_WIDTH = 512,
    parameter WRITE_TRACKERS = 128,
    parameter B_BURSTS = 128,
    parameter ROUTE_DEPTH = 8
) (
    clk,
    rst_n,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_route_valid,
    s_route_ready,
    s_route_drop,
    s_route_index,
    s_route_offset,
    s_route_size,
    s_route_wrap,
    s_route_beats,
    s_route_atomic,
    s_route_span,
    s_route_last,
    s_route_bidx,
    m_obuf_write_valid,
    m_obuf_write_index,
    m_obuf_write_data,
    m_obuf_write_mask,
    m_line_done_valid,
    m_line_done_index,
    m_line_done_mask,
    m_wlast_valid,
    m_wlast_bidx
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam STRB_WIDTH = DATA_WIDTH / 8;
  localparam BUS_SIZE = $clog2(STRB_WIDTH);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam LANE_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH;
  localparam ROUTE_WIDTH = 1 + WT_INDEX_WIDTH + IOCB_LINE_OFFSET + IOCB_AXI_SIZE_WIDTH +
      IOCB_LINE_OFFSET + BEAT_COUNT_WIDTH + 1 + IOCB_AXI_SIZE_WIDTH + 1 + B_INDEX_WIDTH;

  localparam [IOCB_LINE_OFFSET-1:0] LINE_LAST_BYTE = {IOCB_LINE_OFFSET{1'b1}};

  input wire clk;
  input wire rst_n;

  // AXI WRITE DATA
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_WIDTH-1:0] s_axi_wdata;
  input wire [STRB_WIDTH-1:0] s_axi_wstrb;
  input wire s_axi_wlast;

  // ROUTE OF EACH LINE
  input wire s_route_valid;
  output wire s_route_ready;
  input wire s_route_drop;
  input wire [WT_INDEX_WIDTH-1:0] s_route_index;
  input wire [IOCB_LINE_OFFSET-1:0] s_route_offset;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_route_size;
  input wire [IOCB_LINE_OFFSET-1:0] s_route_wrap;
  input wire [BEAT_COUNT_WIDTH-1:0] s_route_beats;
  input wire s_route_atomic;  // operand bytes replace the strobes
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_route_span;
  input wire s_route_last;  // last line of its burst
  input wire [B_INDEX_WIDTH-1:0] s_route_bidx;

  // OWNERSHIP BUFFER FILL
  output wire m_obuf_write_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_obuf_write_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_obuf_write_data;
  output wire [IOCB_LINE_WIDTH-1:0] m_obuf_write_mask;
  output wire m_line_done_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_line_done_index;
  output wire [IOCB_LINE_BYTES-1:0] m_line_done_mask;

  // LAST BEAT OF A BURST
  output wire m_wlast_valid;
  output wire [B_INDEX_WIDTH-1:0] m_wlast_bidx;

  // W SKID BUFFER
  wire beat_valid;
  wire beat_ready;
  wire [DATA_WIDTH-1:0] beat_data;
  wire [STRB_WIDTH-1:0] beat_strb;
  wire beat_last_unused;  // beats are counted from AxLEN

  iocb_skid_buffer #(
      .WIDTH(DATA_WIDTH + STRB_WIDTH + 1)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_axi_wvalid),
      .s_ready(s_axi_wready),
      .s_data({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .m_valid(beat_valid),
      .m_ready(beat_ready),
      .m_data({beat_data, beat_strb, beat_last_unused})
  );

  // ROUTE FIFO
  wire route_valid;
  wire route_pop;
  wire route_drop;
  wire [WT_INDEX_WIDTH-1:0] route_index;
  wire [IOCB_LINE_OFFSET-1:0] route_offset;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] route_size;
  wire [IOCB_LINE_OFFSET-1:0] route_wrap;
  wire [BEAT_COUNT_WIDTH-1:0] route_beats;
  wire route_atomic;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] route_span;
  wire route_last;
  wire [B_INDEX_WIDTH-1:0] route_bidx;
  wire [$clog2(ROUTE_DEPTH + 1)-1:0] route_count_unused;

  iocb_fifo #(
      .WIDTH(ROUTE_WIDTH),
      .DEPTH(ROUTE_DEPTH)
  ) u_route_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_route_valid),
      .s_ready(s_route_ready),
      .s_data({
        s_route_drop,
        s_route_index,
        s_route_offset,
        s_route_size,
        s_route_wrap,
        s_route_beats,
        s_route_atomic,
        s_route_span,
        s_route_last,
        s_route_bidx
      }),
      .m_valid(route_valid),
      .m_ready(route_pop),
      .m_data({
        route_drop,
        route_index,
        route_offset,
        route_size,
        route_wrap,
        route_beats,
        route_atomic,
        route_span,
        route_last,
        route_bidx
      }),
      .count(route_count_unused)
  );

  // BEAT POSITION
  reg in_line_reg;  // head route entry has taken a beat
  reg [IOCB_LINE_OFFSET-1:0] offset_reg;
  reg [BEAT_COUNT_WIDTH-1:0] beats_left_reg;
  reg [IOCB_LINE_BYTES-1:0] byte_mask_reg;

  wire beat_fire;
  wire [IOCB_LINE_OFFSET-1:0] offset;
  wire [IOCB_LINE_OFFSET-1:0] size_mask;
  wire [IOCB_LINE_OFFSET-1:0] aligned_offset;
  wire [IOCB_LINE_OFFSET-1:0] step;
  wire [IOCB_LINE_OFFSET-1:0] next_offset;
  wire [BEAT_COUNT_WIDTH-1:0] beats_left;
  wire [IOCB_LINE_BYTES-1:0] byte_mask;
  wire [LANE_WIDTH-1:0] lane;
  wire [IOCB_LINE_BYTES-1:0] beat_bytes;
  wire last_beat;

  assign beat_ready = route_valid;
  assign beat_fire = beat_valid && route_valid;
  assign offset = in_line_reg ? offset_reg : route_offset;
  assign beats_left = in_line_reg ? beats_left_reg : route_beats;
  assign byte_mask = in_line_reg ? byte_mask_reg : {IOCB_LINE_BYTES{1'b0}};
  assign size_mask = ~(LINE_LAST_BYTE << route_size);
  assign aligned_offset = offset & ~size_mask;
  assign step = size_mask + 1'b1;
  assign next_offset = (aligned_offset & ~route_wrap) | ((aligned_offset + step) & route_wrap);
  assign last_beat = beats_left == {BEAT_COUNT_WIDTH{1'b0}};
  assign route_pop = beat_fire && last_beat;

  generate
    if (BEATS_PER_LINE > 1) begin : g_narrow_bus
      assign lane = offset[IOCB_LINE_OFFSET-1:BUS_SIZE];
    end else begin : g_line_bus
      wire [IOCB_LINE_OFFSET-1:0] offset_unused;
      assign offset_unused = offset;
      assign lane = 1'b0;
    end
  endgenerate

  // OPERAND BYTES
  // WSTRB is ignored for an atomic. Its single beat is written over the
  // operand bytes, which the home finds from the mask.
  wire [IOCB_LINE_BYTES-1:0] span_bytes;
  wire [IOCB_LINE_BYTES-1:0] operand_bytes;
  wire [STRB_WIDTH-1:0] strb;

  assign span_bytes = ~({IOCB_LINE_BYTES{1'b1}} << ({{(IOCB_LINE_OFFSET - 1) {1'b0}}, 1'b1} << route_span));
  assign operand_bytes = span_bytes << route_offset;
  assign strb = route_atomic ? operand_bytes[lane*STRB_WIDTH+:STRB_WIDTH] : beat_strb;
  assign beat_bytes = {{(IOCB_LINE_BYTES - STRB_WIDTH) {1'b0}}, strb} << (lane * STRB_WIDTH);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_line_reg <= 1'b0;
    end else if (beat_fire) begin
      in_line_reg <= !last_beat;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      offset_reg <= next_offset;
      beats_left_reg <= beats_left - 1'b1;
      byte_mask_reg <= byte_mask | beat_bytes;
    end
  end

  // ROW WRITE
  reg write_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] write_index_reg;
  reg [DATA_WIDTH-1:0] write_data_reg;
  reg [STRB_WIDTH-1:0] write_strb_reg;
  reg [LANE_WIDTH-1:0] write_lane_reg;
  reg done_valid_reg;
  reg [IOCB_LINE_BYTES-1:0] done_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
      done_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= beat_fire && !route_drop;
      done_valid_reg <= beat_fire && !route_drop && last_beat;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      write_index_reg <= route_index;
      write_data_reg <= beat_data;
      write_strb_reg <= strb;
      write_lane_reg <= lane;
      done_mask_reg <= byte_mask | beat_bytes;
    end
  end

  // Data is copied to every lane and the bit mask picks the beat's own lane.
  localparam [BEATS_PER_LINE-1:0] FIRST_LANE = 1;

  wire [BEATS_PER_LINE-1:0] write_lane_select;

  assign write_lane_select = FIRST_LANE << write_lane_reg;

  genvar position;
  generate
    for (position = 0; position < BEATS_PER_LINE; position = position + 1) begin : g_lane
      genvar byte_index;
      for (byte_index = 0; byte_index < STRB_WIDTH; byte_index = byte_index + 1) begin : g_byte
        assign m_obuf_write_mask[(position*STRB_WIDTH+byte_index)*8+:8] =
            {8{write_strb_reg[byte_index] && write_lane_select[position]}};
      end
      assign m_obuf_write_data[position*DATA_WIDTH+:DATA_WIDTH] = write_data_reg;
    end
  endgenerate

  assign m_obuf_write_valid = write_valid_reg;
  assign m_obuf_write_index = write_index_reg;
  assign m_line_done_valid = done_valid_reg;
  assign m_line_done_index = write_index_reg;
  assign m_line_done_mask = done_mask_reg;

  // BURST END
  reg wlast_valid_reg;
  reg [B_INDEX_WIDTH-1:0] wlast_bidx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wlast_valid_reg <= 1'b0;
    end else begin
      wlast_valid_reg <= beat_fire && last_beat && route_last;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      wlast_bidx_reg <= route_bidx;
    end
  end

  assign m_wlast_valid = wlast_valid_reg;
  assign m_wlast_bidx = wlast_bidx_reg;

endmodule
