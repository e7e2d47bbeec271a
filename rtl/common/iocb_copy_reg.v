// Register copy of a broadcast, one instance per group of rows it drives.

// Synthesis merges flops with equal inputs inside one module, so each copy
// keeps its own module to stay a separate register with its own fanout.
(* keep_hierarchy *)
module iocb_copy_reg #(
    parameter WIDTH = 1,
    parameter RESET = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] d,
    output reg  [WIDTH-1:0] q
);

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk) begin
        if (!rst_n) q <= {WIDTH{1'b0}};
        else if (load) q <= d;
      end
    end else begin : g_plain
      wire unused_rst_n = rst_n;

      always @(posedge clk) begin
        if (load) q <= d;
      end
    end
  endgenerate

endmodule
