// Simple dual-port RAM with bit write mask and registered read data.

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
  // Read data is undefined after a cycle without a read, as it is on the
  // register-file macros, so that a user relying on it being held fails in
  // simulation rather than on silicon.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= memory_reg[rd_addr];
    end else begin
      rd_data_reg <= {WIDTH{1'bx}};
    end
  end

  assign rd_data = rd_data_reg;

endmodule
