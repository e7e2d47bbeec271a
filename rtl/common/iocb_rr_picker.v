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
  input wire advance;  // the grant is taken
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
  always @(posedge clk) begin
    if (!rst_n) begin
      above_last_reg <= {N{1'b1}};
    end else if (advance) begin
      above_last_reg <= {N{1'b1}} << index << 1;
    end
  end

endmodule
