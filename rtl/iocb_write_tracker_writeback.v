// Ownership buffer, byte mask and grant data RAMs with the write-back path.
module iocb_write_tracker_writeback #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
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
    start_issue,
    start_reserved,
    read_index,
    read_line,
    read_home,
    read_full,
    read_poison,
    read_atomic,
    read_rt_index,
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
    m_wb_atomic,
    m_wb_rt_index,
    m_wb_credits
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam BYTE_WIDTH = 8;

  // Three entries let a queue take one line per cycle while its space is
  // judged from registered counts only.
  localparam QUEUE_DEPTH = 3;
  localparam QUEUE_COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_LAST = QUEUE_DEPTH - 1;
  localparam ORDER_DEPTH = 2 * QUEUE_DEPTH;
  localparam ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1);

  localparam ENTRY_WIDTH = IOCB_FAB_OPCODE_WIDTH + WT_INDEX_WIDTH + IOCB_HOME_WIDTH +
      LINE_ADDR_WIDTH + IOCB_LINE_BYTES + IOCB_LINE_WIDTH + 2 + IOCB_OPCODE_WIDTH + RT_INDEX_WIDTH;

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
  input wire start_issue;  // device write or atomic
  input wire start_reserved;
  input wire [WT_INDEX_WIDTH-1:0] read_index;  // tracker started a cycle earlier, and its fields
  input wire [LINE_ADDR_WIDTH-1:0] read_line;
  input wire [IOCB_HOME_WIDTH-1:0] read_home;
  input wire read_full;
  input wire read_poison;
  input wire [IOCB_OPCODE_WIDTH-1:0] read_atomic;
  input wire [RT_INDEX_WIDTH-1:0] read_rt_index;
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
  output wire [IOCB_OPCODE_WIDTH-1:0] m_wb_atomic;
  output wire [RT_INDEX_WIDTH-1:0] m_wb_rt_index;
  input wire [IOCB_CREDIT_WIDTH-1:0] m_wb_credits;

  // RAMS
  // The RAMs are read in every cycle, and the read stage uses the data only
  // after a start. This keeps the commit decision off the read enables.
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
      .rd_en(1'b1),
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
      .rd_en(1'b1),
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
      .rd_en(1'b1),
      .rd_addr(start_index),
      .rd_data(grant_data)
  );

  // READ STAGE
  reg read_valid_reg;
  reg read_issue_reg;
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
    read_issue_reg <= start_issue;
  end

  // MERGE
  // Bytes outside the mask come from the grant data. A device write or an
  // atomic has no grant, so its unused bytes are sent as zero instead of
  // stale data.
  reg [IOCB_LINE_WIDTH-1:0] bit_mask;
  wire [IOCB_LINE_WIDTH-1:0] merged_data;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] read_opcode;
  wire read_is_atomic;
  wire read_device;
  integer byte_index;

  always @* begin
    for (byte_index = 0; byte_index < IOCB_LINE_BYTES; byte_index = byte_index + 1) begin
      bit_mask[byte_index*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{byte_mask[byte_index]}};
    end
  end

  assign read_is_atomic = |read_atomic;
  assign read_device = read_issue_reg & ~read_is_atomic;
  assign merged_data = (obuf_data & bit_mask) |
      (grant_data & ~bit_mask & {IOCB_LINE_WIDTH{~read_device & ~read_is_atomic}});
  assign read_opcode = read_is_atomic ? IOCB_DAT_ATOMIC :
      read_full ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL;

  // OUTPUT QUEUES
  // Held write-backs have their own queue, so a held commit is never refused
  // for want of normal queue space.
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
    read_index,
    read_home,
    read_line,
    byte_mask,
    merged_data,
    read_poison,
    read_device,
    read_atomic,
    read_rt_index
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

  // START ORDER
  // Write-backs leave in start order. A held write-back that passed an
  // earlier normal one would spend the unreserved credit that the normal
  // one was started on, and could also pass an older write of its stream.
  wire order_valid;
  wire order_reserved;
  wire order_pop;
  wire order_ready_unused;
  wire [ORDER_COUNT_WIDTH-1:0] order_count_unused;

  iocb_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(read_valid_reg),
      .s_ready(order_ready_unused),
      .s_data(read_reserved_reg),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data(order_reserved),
      .count(order_count_unused)
  );

  // SPACE
  // A start is allowed only if its queue can take it with the line already
  // in the read stage, whatever the fabric port does this cycle. A normal
  // start also needs an unreserved data credit that no earlier start still
  // on its way to the port has claimed. Earlier held write-backs count as
  // well, because each one lowers the count in hand before this one leaves.
  // A commit is then never left waiting for credits with its B already sent.
  wire [IOCB_CREDIT_WIDTH-1:0] normal_claimed;

  assign normal_claimed = {{(IOCB_CREDIT_WIDTH - QUEUE_COUNT_WIDTH) {1'b0}}, normal_count} +
      {{(IOCB_CREDIT_WIDTH - QUEUE_COUNT_WIDTH) {1'b0}}, reserved_count} +
      {{(IOCB_CREDIT_WIDTH - 1) {1'b0}}, read_valid_reg};
  assign normal_space = ((normal_count < QUEUE_LAST) | ((normal_count == QUEUE_LAST) & ~normal_push)) &
      (normal_claimed < m_wb_credits);
  assign reserved_space = (reserved_count < QUEUE_LAST) |
      ((reserved_count == QUEUE_LAST) & ~reserved_push);

  // OUTPUT
  // The head stays until the port takes it, because both queues drain in
  // start order, so valid comes from flops and never waits for ready.
  wire [ENTRY_WIDTH-1:0] out_entry;
  wire head_reserved;
  wire head_normal;

  assign head_reserved = order_valid & order_reserved & reserved_valid;
  assign head_normal = order_valid & ~order_reserved & normal_valid;

  assign out_entry = order_reserved ? reserved_entry : normal_entry;
  assign reserved_pop = head_reserved & m_wb_ready;
  assign normal_pop = head_normal & m_wb_ready;
  assign order_pop = reserved_pop | normal_pop;

  assign m_wb_valid = head_reserved | head_normal;
  assign m_wb_reserved = order_reserved;
  assign {
    m_wb_opcode,
    m_wb_index,
    m_wb_home,
    m_wb_line,
    m_wb_mask,
    m_wb_data,
    m_wb_poison,
    m_wb_comp,
    m_wb_atomic,
    m_wb_rt_index
  } = out_entry;

endmodule
