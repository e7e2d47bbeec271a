// Ownership buffer, byte mask and grant data RAMs with the write-back path.
module iocb_write_tracker_writeback #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    obuf_write_valid,
    obuf_write_index,
    obuf_write_data,
    obuf_write_mask,
    line_done_valid,
    line_done_index,
    line_done_mask,
    grant_write_valid,
    grant_write_index,
    grant_write_data,
    start_valid,
    start_index,
    start_line,
    start_home,
    start_full,
    start_poison,
    start_device,
    start_reserved,
    normal_space,
    reserved_space,
    m_wb_valid,
    m_wb_ready,
    m_wb_opcode,
    m_wb_index,
    m_wb_home,
    m_wb_line,
    m_wb_mask,
    m_wb_data,
    m_wb_poison,
    m_wb_comp,
    m_wb_reserved,
    m_wb_credits
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam BYTE_WIDTH = 8;

  // Three entries let a queue take one line per cycle while its space is
  // judged from registered counts only.
  localparam QUEUE_DEPTH = 3;
  localparam QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_LAST = QUEUE_DEPTH - 1;

  localparam ENTRY_WIDTH = IOCB_FAB_OPCODE_WIDTH + WT_INDEX_WIDTH + IOCB_HOME_WIDTH +
      LINE_ADDR_WIDTH + IOCB_LINE_BYTES + IOCB_LINE_WIDTH + 2;

  input wire clk;
  input wire rst_n;
  input wire obuf_write_valid;
  input wire [WT_INDEX_WIDTH-1:0] obuf_write_index;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  input wire [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  input wire line_done_valid;
  input wire [WT_INDEX_WIDTH-1:0] line_done_index;
  input wire [IOCB_LINE_BYTES-1:0] line_done_mask;
  input wire grant_write_valid;
  input wire [WT_INDEX_WIDTH-1:0] grant_write_index;
  input wire [IOCB_LINE_WIDTH-1:0] grant_write_data;
  input wire start_valid;
  input wire [WT_INDEX_WIDTH-1:0] start_index;
  input wire [LINE_ADDR_WIDTH-1:0] start_line;
  input wire [IOCB_HOME_WIDTH-1:0] start_home;
  input wire start_full;
  input wire start_poison;
  input wire start_device;
  input wire start_reserved;
  output wire normal_space;
  output wire reserved_space;
  output wire m_wb_valid;
  input wire m_wb_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wb_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wb_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wb_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wb_line;
  output wire [IOCB_LINE_BYTES-1:0] m_wb_mask;
  output wire [IOCB_LINE_WIDTH-1:0] m_wb_data;
  output wire m_wb_poison;
  output wire m_wb_comp;
  output wire m_wb_reserved;
  input wire [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;

  // RAMS
  wire [IOCB_LINE_WIDTH-1:0] obuf_data;
  wire [IOCB_LINE_BYTES-1:0] byte_mask;
  wire [IOCB_LINE_WIDTH-1:0] grant_data;

  iocb_ram_1r1w #(
      .WIDTH(IOCB_LINE_WIDTH),
      .DEPTH(WRITE_TRACKERS)
  ) u_obuf_ram (
      .clk(clk),
      .wr_en(obuf_write_valid),
      .wr_addr(obuf_write_index),
      .wr_data(obuf_write_data),
      .wr_mask(obuf_write_mask),
      .rd_en(start_valid),
      .rd_addr(start_index),
      .rd_data(obuf_data)
  );

  iocb_ram_1r1w #(
      .WIDTH(IOCB_LINE_BYTES),
      .DEPTH(WRITE_TRACKERS)
  ) u_mask_ram (
      .clk(clk),
      .wr_en(line_done_valid),
      .wr_addr(line_done_index),
      .wr_data(line_done_mask),
      .wr_mask({IOCB_LINE_BYTES{1'b1}}),
      .rd_en(start_valid),
      .rd_addr(start_index),
      .rd_data(byte_mask)
  );

  iocb_ram_1r1w #(
      .WIDTH(IOCB_LINE_WIDTH),
      .DEPTH(WRITE_TRACKERS)
  ) u_grant_ram (
      .clk(clk),
      .wr_en(grant_write_valid),
      .wr_addr(grant_write_index),
      .wr_data(grant_write_data),
      .wr_mask({IOCB_LINE_WIDTH{1'b1}}),
      .rd_en(start_valid),
      .rd_addr(start_index),
      .rd_data(grant_data)
  );

  // READ STAGE
  reg read_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] read_index_reg;
  reg [LINE_ADDR_WIDTH-1:0] read_line_reg;
  reg [IOCB_HOME_WIDTH-1:0] read_home_reg;
  reg read_full_reg;
  reg read_poison_reg;
  reg read_device_reg;
  reg read_reserved_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      read_reserved_reg <= 1'b0;
    end else begin
      read_valid_reg <= start_valid;
      read_reserved_reg <= start_reserved;
    end
  end

  always @(posedge clk) begin
    read_index_reg <= start_index;
    read_line_reg <= start_line;
    read_home_reg <= start_home;
    read_full_reg <= start_full;
    read_poison_reg <= start_poison;
    read_device_reg <= start_device;
  end

  // MERGE
  // Bytes outside the mask come from the grant data. A device write has no
  // grant, so its unused bytes are sent as zero instead of stale data.
  reg [IOCB_LINE_WIDTH-1:0] bit_mask;
  wire [IOCB_LINE_WIDTH-1:0] merged_data;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] read_opcode;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < IOCB_LINE_BYTES; byte_index = byte_index + 1) begin
      bit_mask[byte_index*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{byte_mask[byte_index]}};
    end
  end

  assign merged_data = (obuf_data & bit_mask) |
      (grant_data & ~bit_mask & {IOCB_LINE_WIDTH{~read_device_reg}});
  assign read_opcode = read_full_reg ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL;

  // OUTPUT QUEUES
  // Held write-backs have their own queue, so they never wait behind a
  // write-back that lacks an unreserved credit.
  wire [ENTRY_WIDTH-1:0] read_entry;
  wire normal_push;
  wire reserved_push;
  wire normal_valid;
  wire reserved_valid;
  wire normal_pop;
  wire reserved_pop;
  wire normal_ready_unused;
  wire reserved_ready_unused;
  wire [ENTRY_WIDTH-1:0] normal_entry;
  wire [ENTRY_WIDTH-1:0] reserved_entry;
  wire [QUEUE_COUNT_WIDTH-1:0] normal_count;
  wire [QUEUE_COUNT_WIDTH-1:0] reserved_count;

  assign read_entry = {
    read_opcode,
    read_index_reg,
    read_home_reg,
    read_line_reg,
    byte_mask,
    merged_data,
    read_poison_reg,
    read_device_reg
  };
  assign normal_push = read_valid_reg & ~read_reserved_reg;
  assign reserved_push = read_valid_reg & read_reserved_reg;

  iocb_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_normal_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(normal_push),
      .s_ready(normal_ready_unused),
      .s_data(read_entry),
      .m_valid(normal_valid),
      .m_ready(normal_pop),
      .m_data(normal_entry),
      .count(normal_count)
  );

  iocb_fifo #(
      .WIDTH(ENTRY_WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_reserved_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(reserved_push),
      .s_ready(reserved_ready_unused),
      .s_data(read_entry),
      .m_valid(reserved_valid),
      .m_ready(reserved_pop),
      .m_data(reserved_entry),
      .count(reserved_count)
  );

  // SPACE
  // A start is allowed only if its queue can take it with the line already
  // in the read stage, whatever the fabric port does this cycle. A normal
  // start also needs an unreserved data credit that no earlier normal start
  // has claimed, so a commit is never left waiting in the queue for credits
  // with its B already sent.
  wire [IOCB_CREDIT_WIDTH-1:0] normal_claimed;

  assign normal_claimed = {{(IOCB_CREDIT_WIDTH - QUEUE_COUNT_WIDTH) {1'b0}}, normal_count} +
      {{(IOCB_CREDIT_WIDTH - 1) {1'b0}}, normal_push};
  assign normal_space = ((normal_count < QUEUE_LAST) | ((normal_count == QUEUE_LAST) & ~normal_push)) &
      (normal_claimed < m_wb_credits);
  assign reserved_space = (reserved_count < QUEUE_LAST) |
      ((reserved_count == QUEUE_LAST) & ~reserved_push);

  // OUTPUT
  // A normal write-back is offered only in a cycle where the port can take
  // it, so it never holds the channel while a held write-back arrives behind
  // it. The port's ready depends on m_wb_reserved only, never on valid.
  wire [ENTRY_WIDTH-1:0] out_entry;

  assign out_entry = reserved_valid ? reserved_entry : normal_entry;
  assign reserved_pop = reserved_valid & m_wb_ready;
  assign normal_pop = ~reserved_valid & normal_valid & m_wb_ready;

  assign m_wb_valid = reserved_valid | (normal_valid & m_wb_ready);
  assign m_wb_reserved = reserved_valid;
  assign {
    m_wb_opcode,
    m_wb_index,
    m_wb_home,
    m_wb_line,
    m_wb_mask,
    m_wb_data,
    m_wb_poison,
    m_wb_comp
  } = out_entry;

endmodule
