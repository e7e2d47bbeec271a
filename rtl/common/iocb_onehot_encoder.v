// One-hot to binary encoder built as one OR tree per index bit.

module iocb_onehot_encoder #(
    parameter N           = 8,
    parameter INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  wire [          N-1:0] onehot,
    output wire [INDEX_WIDTH-1:0] index
);

  function automatic [N-1:0] positions_with_bit;
    input integer select_bit;
    integer position;
    begin
      positions_with_bit = {N{1'b0}};
      for (position = 0; position < N; position = position + 1) begin
        positions_with_bit[position] = ((position >> select_bit) & 1) == 1;
      end
    end
  endfunction

  genvar index_bit;
  generate
    for (index_bit = 0; index_bit < INDEX_WIDTH; index_bit = index_bit + 1) begin : g_index_bit
      assign index[index_bit] = |(onehot & positions_with_bit(index_bit));
    end
  endgenerate

endmodule
