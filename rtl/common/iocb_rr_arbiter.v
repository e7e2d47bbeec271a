// Round-robin arbiter whose pointer moves only when the grant is taken.

module iocb_rr_arbiter #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [N-1:0] request,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // Bit i is set when any bit below i is set, computed in log depth.
  function automatic [N-1:0] any_below;
    input [N-1:0] bits;
    reg [N-1:0] below;
    integer position;
    integer shift;
    begin
      below = {N{1'b0}};
      for (position = 1; position < N; position = position + 1) begin
        below[position] = bits[position-1];
      end
      for (shift = 1; shift < N; shift = shift * 2) begin
        below = below | (below << shift);
      end
      any_below = below;
    end
  endfunction

  // POINTER
  reg  [N-1:0] eligible_reg;  // requesters served before wrapping
  reg  [N-1:0] eligible_next;

  // PICK
  // The requesters above the winner are the ones with a request below them,
  // so the next pointer comes from the same prefix as the grant.
  wire [N-1:0] masked_request;
  wire [N-1:0] masked_below;
  wire [N-1:0] wrapped_below;
  wire         use_masked;

  assign masked_request = request & eligible_reg;
  assign masked_below = any_below(masked_request);
  assign wrapped_below = any_below(request);
  assign use_masked = |masked_request;
  assign grant = use_masked ? (masked_request & ~masked_below) : (request & ~wrapped_below);

  always @* begin
    eligible_next = eligible_reg;
    if (advance && (|request)) begin
      eligible_next = use_masked ? masked_below : wrapped_below;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      eligible_reg <= {N{1'b1}};
    end else begin
      eligible_reg <= eligible_next;
    end
  end

endmodule
