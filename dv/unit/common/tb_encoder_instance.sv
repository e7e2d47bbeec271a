module tb_encoder_instance #(
    parameter int N = 8
) (
    input  logic clk,
    output int   errors
);

  localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;

  logic [          N-1:0] onehot;
  logic [INDEX_WIDTH-1:0] index;
  int                     position;

  iocb_onehot_encoder #(
      .N(N)
  ) u_encoder (
      .onehot(onehot),
      .index (index)
  );

  initial begin
    errors   = 0;
    position = 0;
    onehot   = '0;
  end

  always @(posedge clk) begin
    int next_position;
    next_position = int'($urandom_range(N - 1));
    position <= next_position;
    onehot   <= N'(1) << next_position;
  end

  always @(negedge clk) begin
    if (onehot != '0 && int'(index) != position) begin
      errors++;
      $display("%m: one-hot %h encoded as %0d", onehot, index);
    end
  end

endmodule
