// Simulation model of the ASAP7 64x64 register-file macro with its Liberty pins.

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,

    input wire        wclk,
    input wire        wen_in,
    input wire [ 5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in
);

  localparam WORDS = 64;

  reg [63:0] memory_reg[0:WORDS-1];

  // A set mask bit enables the write of its data bit.
  always @(posedge wclk) begin
    if (wen_in) begin
      memory_reg[waddr_in] <= (memory_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output is undefined after a cycle without a read, as in the
  // platform's own models.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_reg[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
