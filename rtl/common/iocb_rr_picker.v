// Round-robin picker over many requests that starts above the last grant.
module iocb_rr_picker #(
    parameter N = 8,
    parameter GROUP = 16,
    parameter INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    clk,
    rst_n,
    request,
    advance,
    grant,
    valid,
    index
);

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] request;
  input wire advance;  // the grant is taken, only with valid
  output wire [N-1:0] grant;
  output wire valid;
  output wire [INDEX_WIDTH-1:0] index;

  // PICK
  reg [N-1:0] above_last_reg;
  wire [N-1:0] upper_grant;
  wire [N-1:0] lower_grant;
  wire upper_valid;

  iocb_priority_picker #(
      .N(N),
      .GROUP(GROUP)
  ) u_upper_picker (
      .request(request & above_last_reg),
      .grant  (upper_grant),
      .valid  (upper_valid)
  );

  iocb_priority_picker #(
      .N(N),
      .GROUP(GROUP)
  ) u_lower_picker (
      .request(request),
      .grant  (lower_grant),
      .valid  (valid)
  );

  assign grant = upper_valid ? upper_grant : lower_grant;

  iocb_onehot_encoder #(
      .N(N),
      .INDEX_WIDTH(INDEX_WIDTH)
  ) u_encoder (
      .onehot(grant),
      .index (index)
  );

  // LAST GRANT
  // The requests above the grant are exactly those with a request of the
  // same pick below them. The mask is therefore a prefix OR of the picked
  // requests, which runs beside the pickers instead of after the encoder.
  function automatic [N-1:0] any_below;
    input [N-1:0] bits;
    reg [N-1:0] below;
    integer shift;
    begin
      below = bits << 1;
      for (shift = 1; shift < N; shift = shift * 2) begin
        below = below | (below << shift);
      end
      any_below = below;
    end
  endfunction

  wire [N-1:0] above_next;

  assign above_next = upper_valid ? any_below(request & above_last_reg) : any_below(request);

  always @(posedge clk) begin
    if (!rst_n) begin
      above_last_reg <= {N{1'b1}};
    end else if (advance) begin
      above_last_reg <= above_next;
    end
  end

endmodule
