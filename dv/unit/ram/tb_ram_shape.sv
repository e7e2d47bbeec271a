module tb_ram_shape #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 16
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RANDOM_OPERATIONS = 3000;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  logic   wr_en;
  index_t wr_addr;
  word_t  wr_data;
  word_t  wr_mask;
  logic   rd_en;
  index_t rd_addr;
  word_t  rd_data;

  iocb_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // REFERENCE MODEL
  word_t model[DEPTH];
  word_t written[DEPTH];
  word_t expected;
  word_t expected_written;
  logic  check_pending;
  int    reads_checked;

  initial begin
    for (int row = 0; row < DEPTH; row++) begin
      written[row] = '0;
    end
    check_pending = 1'b0;
    errors = 0;
    reads_checked = 0;
  end

  // Expected data is taken before this edge's write, so a read of the row
  // being written returns the old contents.
  always @(posedge clk) begin
    if (check_pending) begin
      reads_checked++;
      if ((rd_data & expected_written) !== (expected & expected_written)) begin
        errors++;
        if (errors <= 5) begin
          $display("%m: read data %h, expected %h under %h", rd_data, expected, expected_written);
        end
      end
    end

    check_pending <= rd_en;
    if (rd_en) begin
      expected <= model[rd_addr];
      expected_written <= written[rd_addr];
    end

    if (wr_en) begin
      model[wr_addr]   = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      written[wr_addr] = written[wr_addr] | wr_mask;
    end
  end

  // STIMULUS
  function automatic word_t random_word();
    word_t value;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      value = (value << 32) | word_t'($urandom());
    end
    return value;
  endfunction

  function automatic index_t random_row();
    return index_t'($urandom_range(DEPTH - 1));
  endfunction

  task automatic idle();
    wr_en   <= 1'b0;
    rd_en   <= 1'b0;
    wr_addr <= random_row();
    rd_addr <= random_row();
    wr_data <= random_word();
    wr_mask <= random_word();
    @(posedge clk);
  endtask

  task automatic write_row(input int row, input word_t data, input word_t mask, input logic read,
                           input int read_row);
    wr_en   <= 1'b1;
    wr_addr <= index_t'(row);
    wr_data <= data;
    wr_mask <= mask;
    rd_en   <= read;
    rd_addr <= index_t'(read_row);
    @(posedge clk);
  endtask

  task automatic read_row(input int row);
    wr_en   <= 1'b0;
    rd_en   <= 1'b1;
    rd_addr <= index_t'(row);
    @(posedge clk);
  endtask

  initial begin
    done  = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wait (start);
    @(posedge clk);

    // Fill every row, then read all back to back
    for (int row = 0; row < DEPTH; row++) begin
      write_row(row, random_word(), '1, 1'b0, 0);
    end
    for (int row = 0; row < DEPTH; row++) begin
      read_row(row);
    end
    idle();

    // Alternate bits under the mask
    for (int row = 0; row < DEPTH; row++) begin
      write_row(row, random_word(), {(WIDTH + 1) / 2{2'b01}}, 1'b0, 0);
    end
    for (int row = DEPTH - 1; row >= 0; row--) begin
      read_row(row);
    end

    // Same row read and written in one cycle
    for (int row = 0; row < DEPTH; row++) begin
      write_row(row, random_word(), random_word(), 1'b1, row);
    end
    idle();
    for (int row = 0; row < DEPTH; row++) begin
      read_row(row);
    end

    // Read of the first and last rows alternately, across banks
    for (int pass = 0; pass < 8; pass++) begin
      read_row(0);
      read_row(DEPTH - 1);
    end

    // Random operations
    for (int operation = 0; operation < RANDOM_OPERATIONS; operation++) begin
      wr_en   <= ($urandom_range(3) != 0);
      rd_en   <= ($urandom_range(3) != 0);
      wr_addr <= random_row();
      rd_addr <= random_row();
      wr_data <= random_word();
      wr_mask <= ($urandom_range(1) == 0) ? '1 : random_word();
      @(posedge clk);
    end
    idle();
    idle();

    if (reads_checked < DEPTH * 4) begin
      errors++;
      $display("%m: only %0d reads checked", reads_checked);
    end
    done = 1'b1;
  end

endmodule
