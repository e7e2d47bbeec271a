// R beat generation from the read data RAM, one burst at a time.
module iocb_resp_rob_rbeat #(
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter READ_TRACKERS = 256,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_start_valid,
    s_start_ready,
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
    line_tracker,
    line_next_valid,
    line_next_tracker,
    done_valid,
    done_burst,
    retire_valid,
    retire_burst,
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
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam BUS_SIZE = $clog2(DATA_WIDTH / 8);  // AxSIZE of a full-width beat
  localparam OUT_DEPTH = 3;  // two beats in flight plus one waiting for ready
  localparam OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam [OUT_COUNT_WIDTH-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam OUT_WIDTH = R_INDEX_WIDTH + ID_WIDTH + IOCB_AXI_RESP_WIDTH + 3 + DATA_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire s_start_valid;
  output wire s_start_ready;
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
  output wire [RT_INDEX_WIDTH-1:0] line_tracker;
  input wire line_next_valid;
  input wire [RT_INDEX_WIDTH-1:0] line_next_tracker;
  output wire done_valid;
  output wire [R_INDEX_WIDTH-1:0] done_burst;
  output wire retire_valid;
  output wire [R_INDEX_WIDTH-1:0] retire_burst;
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
  output wire m_r_valid;
  input wire m_r_ready;
  output wire [ID_WIDTH-1:0] m_r_id;
  output wire [DATA_WIDTH-1:0] m_r_data;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_r_resp;
  output wire m_r_last;
  output wire m_r_poison;  // line poisoned, whatever CTRL.POISON_SLVERR says
  output wire m_r_first;  // first beat of its line

  function [IOCB_AXI_RESP_WIDTH-1:0] worst_resp;
    input [IOCB_AXI_RESP_WIDTH-1:0] first;
    input [IOCB_AXI_RESP_WIDTH-1:0] second;
    begin
      if ((first == IOCB_RESP_DECERR) || (second == IOCB_RESP_DECERR)) begin
        worst_resp = IOCB_RESP_DECERR;
      end else if ((first == IOCB_RESP_SLVERR) || (second == IOCB_RESP_SLVERR)) begin
        worst_resp = IOCB_RESP_SLVERR;
      end else begin
        worst_resp = IOCB_RESP_OKAY;
      end
    end
  endfunction

  // ACTIVE BURST
  reg active_reg;
  reg [R_INDEX_WIDTH-1:0] burst_reg;
  reg [ID_WIDTH-1:0] id_reg;
  reg [IOCB_PAGE_OFFSET-1:0] addr_reg;
  reg [IOCB_AXI_LEN_WIDTH-1:0] left_reg;  // beats after the current one
  reg [IOCB_AXI_SIZE_WIDTH-1:0] size_reg;
  reg wrap_reg;
  reg [IOCB_PAGE_OFFSET-1:0] wrap_mask_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] resp_reg;
  reg local_reg;
  reg line_valid_reg;  // the current line has its tracker
  reg first_reg;  // the next beat starts a line
  reg [RT_INDEX_WIDTH-1:0] tracker_reg;

  // OUTPUT STAGE
  reg out_valid_reg;
  reg [R_INDEX_WIDTH-1:0] out_burst_reg;
  reg [ID_WIDTH-1:0] out_id_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] out_resp_reg;
  reg out_poison_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg out_zero_reg;
  wire [OUT_COUNT_WIDTH-1:0] out_count;
  wire out_ready;
  wire out_room;

  // NEXT ADDRESS
  wire [IOCB_PAGE_OFFSET-1:0] size_bytes;
  wire [IOCB_PAGE_OFFSET-1:0] aligned_addr;
  wire [IOCB_PAGE_OFFSET-1:0] stepped_addr;
  wire [IOCB_PAGE_OFFSET-1:0] next_addr;

  assign size_bytes = {{(IOCB_PAGE_OFFSET - 1) {1'b0}}, 1'b1} << size_reg;
  assign aligned_addr = addr_reg & ~(size_bytes - 1'b1);
  assign stepped_addr = aligned_addr + size_bytes;
  assign next_addr = wrap_reg ? ((addr_reg & ~wrap_mask_reg) | (stepped_addr & wrap_mask_reg)) :
      stepped_addr;

  // BEAT
  wire line_ready;
  wire beat;
  wire last_beat;
  wire crossing;
  wire line_end;
  wire burst_end;
  wire alloc_here;
  wire waiting;
  wire load;
  wire [IOCB_AXI_RESP_WIDTH-1:0] line_resp;
  wire line_poison;
  wire [IOCB_AXI_RESP_WIDTH-1:0] merged_resp;
  wire [IOCB_AXI_RESP_WIDTH-1:0] beat_resp;
  wire beat_poison;

  assign out_room = out_ready &
      ((out_count + {{(OUT_COUNT_WIDTH - 1) {1'b0}}, out_valid_reg}) < OUT_LIMIT);
  assign line_ready = line_valid_reg & rt_ready[tracker_reg];
  assign beat = active_reg & out_room & (local_reg | line_ready);
  assign last_beat = left_reg == {IOCB_AXI_LEN_WIDTH{1'b0}};
  assign crossing = beat & ~last_beat & ~local_reg &
      (next_addr[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET] != addr_reg[IOCB_PAGE_OFFSET-1:IOCB_LINE_OFFSET]);
  assign line_end = beat & ~local_reg & (last_beat | crossing);
  assign burst_end = beat & last_beat;
  assign alloc_here = rt_alloc_valid & (rt_alloc_rbidx == burst_reg);
  assign waiting = active_reg & ~local_reg & ~line_valid_reg;
  assign load = s_start_valid & (~active_reg | burst_end);

  assign line_resp = rt_resp_flat[tracker_reg*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH];
  assign line_poison = rt_poison[tracker_reg];
  assign merged_resp = worst_resp(resp_reg, line_resp);

  // Poison is carried raw to the AXI port, where CTRL.POISON_SLVERR is
  // applied once per line in the first cycle the line is valid on R.
  assign beat_resp = local_reg ? resp_reg : merged_resp;
  assign beat_poison = ~local_reg & line_poison;

  // ACTIVE BURST REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      line_valid_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
      line_valid_reg <= ~s_start_local;
    end else if (burst_end) begin
      active_reg <= 1'b0;
      line_valid_reg <= 1'b0;
    end else if (crossing) begin
      line_valid_reg <= line_next_valid | alloc_here;
    end else if (waiting & alloc_here) begin
      line_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_reg <= {R_INDEX_WIDTH{1'b0}};
      id_reg <= {ID_WIDTH{1'b0}};
      addr_reg <= {IOCB_PAGE_OFFSET{1'b0}};
      left_reg <= {IOCB_AXI_LEN_WIDTH{1'b0}};
      size_reg <= {IOCB_AXI_SIZE_WIDTH{1'b0}};
      wrap_reg <= 1'b0;
      wrap_mask_reg <= {IOCB_PAGE_OFFSET{1'b0}};
      resp_reg <= IOCB_RESP_OKAY;
      local_reg <= 1'b0;
      first_reg <= 1'b0;
      tracker_reg <= {RT_INDEX_WIDTH{1'b0}};
    end else if (load) begin
      burst_reg <= s_start_burst;
      id_reg <= s_start_id;
      addr_reg <= s_start_addr;
      left_reg <= s_start_len;
      size_reg <= s_start_size;
      wrap_reg <= s_start_wrap;
      wrap_mask_reg <= s_start_wrap_mask;
      resp_reg <= s_start_resp;
      local_reg <= s_start_local;
      first_reg <= 1'b1;
      tracker_reg <= s_start_tracker;
    end else begin
      if (beat) begin
        addr_reg <= next_addr;
        left_reg <= left_reg - 1'b1;
        first_reg <= crossing;
      end
      if (crossing & line_next_valid) begin
        tracker_reg <= line_next_tracker;
      end else if ((crossing | waiting) & alloc_here) begin
        tracker_reg <= rt_alloc_index;
      end
    end
  end

  // RELEASE
  // A tracker is released once its last beat has been read, because the
  // beat is then held in the output stage.
  reg release_valid_reg;
  reg [RT_INDEX_WIDTH-1:0] release_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_valid_reg <= 1'b0;
      release_index_reg <= {RT_INDEX_WIDTH{1'b0}};
    end else begin
      release_valid_reg <= line_end;
      release_index_reg <= tracker_reg;
    end
  end

  // OUTPUT STAGE REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_burst_reg <= {R_INDEX_WIDTH{1'b0}};
      out_id_reg <= {ID_WIDTH{1'b0}};
      out_resp_reg <= IOCB_RESP_OKAY;
      out_poison_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg <= 1'b0;
      out_zero_reg <= 1'b0;
    end else begin
      out_valid_reg <= beat;
      out_burst_reg <= burst_reg;
      out_id_reg <= id_reg;
      out_resp_reg <= beat_resp;
      out_poison_reg <= beat_poison;
      out_first_reg <= first_reg;
      out_last_reg <= last_beat;
      out_zero_reg <= local_reg;
    end
  end

  iocb_fifo #(
      .WIDTH(OUT_WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_valid_reg),
      .s_ready(out_ready),
      .s_data({
        out_burst_reg,
        out_id_reg,
        out_resp_reg,
        out_poison_reg,
        out_first_reg,
        out_last_reg,
        rdata_read_data & {DATA_WIDTH{~out_zero_reg}}
      }),
      .m_valid(m_r_valid),
      .m_ready(m_r_ready),
      .m_data({retire_burst, m_r_id, m_r_resp, m_r_poison, m_r_first, m_r_last, m_r_data}),
      .count(out_count)
  );

  // RAM BEAT
  generate
    if (BEATS_PER_LINE > 1) begin : g_beat_index
      assign rdata_read_beat = addr_reg[IOCB_LINE_OFFSET-1:BUS_SIZE];
    end else begin : g_single_beat
      assign rdata_read_beat = 1'b0;
    end
  endgenerate

  // OUTPUTS
  assign s_start_ready = load;
  assign line_tracker = tracker_reg;
  assign done_valid = burst_end;
  assign retire_valid = m_r_valid & m_r_ready & m_r_last;
  assign done_burst = burst_reg;
  assign rt_release_valid = release_valid_reg;
  assign rt_release_index = release_index_reg;
  assign rdata_read_valid = beat & ~local_reg;
  assign rdata_read_index = tracker_reg;

endmodule
