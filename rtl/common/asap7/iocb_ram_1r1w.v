// ASAP7 build of the simple dual-port RAM, tiled from register-file macros.

module iocb_ram_1r1w #(
    parameter WIDTH       = 64,
    parameter DEPTH       = 16,
    parameter INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,

    input wire                   wr_en,
    input wire [INDEX_WIDTH-1:0] wr_addr,
    input wire [      WIDTH-1:0] wr_data,
    input wire [      WIDTH-1:0] wr_mask,

    input  wire                   rd_en,
    input  wire [INDEX_WIDTH-1:0] rd_addr,
    output wire [      WIDTH-1:0] rd_data
);

  // The flow refuses flop arrays of this size and above.
  localparam FLOP_LIMIT_BITS = 4096;

  // With its write enables and read mux a flop array takes about 0.85 um2 a
  // bit, so from 256 bits a tile (229 um2 for 64x64, 275 um2 for 128x64) is
  // smaller. Only arrays below that stay in flops.
  localparam TILE_EQUIVALENT_BITS = 256;

  localparam MACRO_WIDTH = 64;
  localparam SHALLOW_DEPTH = 64;
  localparam DEEP_DEPTH = 128;
  localparam MACRO_DEPTH = (DEPTH <= SHALLOW_DEPTH) ? SHALLOW_DEPTH : DEEP_DEPTH;
  localparam ROW_WIDTH = $clog2(MACRO_DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_WIDTH = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam TILED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam TILED_INDEX_WIDTH = ROW_WIDTH + BANK_WIDTH;
  localparam ARRAY_BITS = WIDTH * DEPTH;
  localparam FLOP_ARRAY = (ARRAY_BITS < FLOP_LIMIT_BITS) &&
      (ARRAY_BITS < COLUMNS * BANKS * TILE_EQUIVALENT_BITS);

  generate
    if (FLOP_ARRAY) begin : g_flops

      reg     [WIDTH-1:0] memory_reg  [0:DEPTH-1];
      reg     [WIDTH-1:0] rd_data_reg;
      integer             bit_index;

      // WRITE PORT
      always @(posedge clk) begin
        if (wr_en) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            if (wr_mask[bit_index]) begin
              memory_reg[wr_addr][bit_index] <= wr_data[bit_index];
            end
          end
        end
      end

      // READ PORT
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= memory_reg[rd_addr];
        end else begin
          rd_data_reg <= {WIDTH{1'bx}};
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      // ADDRESS SPLIT
      reg [TILED_INDEX_WIDTH-1:0] write_index;
      reg [TILED_INDEX_WIDTH-1:0] read_index;
      reg [      TILED_WIDTH-1:0] tiled_wr_data;
      reg [      TILED_WIDTH-1:0] tiled_wr_mask;

      always @* begin
        write_index = {TILED_INDEX_WIDTH{1'b0}};
        write_index[INDEX_WIDTH-1:0] = wr_addr;
        read_index = {TILED_INDEX_WIDTH{1'b0}};
        read_index[INDEX_WIDTH-1:0] = rd_addr;
        tiled_wr_data = {TILED_WIDTH{1'b0}};
        tiled_wr_data[WIDTH-1:0] = wr_data;
        tiled_wr_mask = {TILED_WIDTH{1'b0}};
        tiled_wr_mask[WIDTH-1:0] = wr_mask;
      end

      wire [ ROW_WIDTH-1:0] write_row;
      wire [BANK_WIDTH-1:0] write_bank;
      wire [ ROW_WIDTH-1:0] read_row;
      wire [BANK_WIDTH-1:0] read_bank;

      assign write_row  = write_index[ROW_WIDTH-1:0];
      assign write_bank = write_index[ROW_WIDTH+:BANK_WIDTH];
      assign read_row   = read_index[ROW_WIDTH-1:0];
      assign read_bank  = read_index[ROW_WIDTH+:BANK_WIDTH];

      // TILES
      wire [TILED_WIDTH-1:0] bank_rd_data[0:BANKS-1];

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank

        wire bank_wr_en;
        wire bank_rd_en;

        assign bank_wr_en = wr_en & (write_bank == bank);
        assign bank_rd_en = rd_en & (read_bank == bank);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_DEPTH == DEEP_DEPTH) begin : g_deep
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (read_row),
                .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (write_row),
                .wdata_in (tiled_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (tiled_wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_shallow
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (bank_rd_en),
                .raddr_in (read_row),
                .rdata_out(bank_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (bank_wr_en),
                .waddr_in (write_row),
                .wdata_in (tiled_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (tiled_wr_mask[column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // READ BANK SELECT
      // The macros register their read data (218 ps after the clock in the
      // Liberty tables), so only this mux follows them in the read cycle.
      reg [BANK_WIDTH-1:0] read_bank_reg;

      always @(posedge clk) begin
        if (rd_en) begin
          read_bank_reg <= read_bank;
        end
      end

      wire [TILED_WIDTH-1:0] selected_rd_data;

      assign selected_rd_data = bank_rd_data[read_bank_reg];
      assign rd_data          = selected_rd_data[WIDTH-1:0];

      if (TILED_WIDTH > WIDTH) begin : g_padding
        wire [TILED_WIDTH-WIDTH-1:0] padding_unused;  // upper bits of the last column
        assign padding_unused = selected_rd_data[TILED_WIDTH-1:WIDTH];
      end

    end
  endgenerate

endmodule
