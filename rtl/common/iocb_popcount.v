// Count of set bits, summed per group in one stage and over groups in the next.

module iocb_popcount #(
    parameter N     = 128,
    parameter GROUP = 16
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [            N-1:0] bits,
    output wire [$clog2(N + 1)-1:0] count
);

  localparam COUNT_WIDTH = $clog2(N + 1);
  localparam LANES = (N < GROUP) ? (1 << $clog2(N)) : GROUP;
  localparam GROUPS = (N + LANES - 1) / LANES;
  localparam GROUP_SLOTS = 1 << $clog2(GROUPS);  // leaves of the second tree

  // GROUP SUMS
  // Both trees are balanced and kept in heap order, node n in slot n - 1.
  // Every node is as wide as the total, and synthesis trims the bits that
  // stay zero.
  reg [GROUPS*COUNT_WIDTH-1:0] group_count_reg;

  genvar group;
  genvar node;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [(2*LANES-1)*COUNT_WIDTH-1:0] tree;

      for (node = LANES; node < 2 * LANES; node = node + 1) begin : g_leaf
        if (group * LANES + node - LANES < N) begin : g_bit
          assign tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] = {
            {(COUNT_WIDTH - 1) {1'b0}}, bits[group*LANES+node-LANES]
          };
        end else begin : g_pad
          assign tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] = {COUNT_WIDTH{1'b0}};
        end
      end

      for (node = 1; node < LANES; node = node + 1) begin : g_node
        assign tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] =
            tree[(2*node-1)*COUNT_WIDTH+:COUNT_WIDTH] + tree[(2*node)*COUNT_WIDTH+:COUNT_WIDTH];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          group_count_reg[group*COUNT_WIDTH+:COUNT_WIDTH] <= {COUNT_WIDTH{1'b0}};
        end else begin
          group_count_reg[group*COUNT_WIDTH+:COUNT_WIDTH] <= tree[0+:COUNT_WIDTH];
        end
      end
    end
  endgenerate

  // TOTAL
  wire [(2*GROUP_SLOTS-1)*COUNT_WIDTH-1:0] total_tree;
  reg  [                  COUNT_WIDTH-1:0] count_reg;

  generate
    for (node = GROUP_SLOTS; node < 2 * GROUP_SLOTS; node = node + 1) begin : g_total_leaf
      if (node - GROUP_SLOTS < GROUPS) begin : g_used
        assign total_tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] =
            group_count_reg[(node-GROUP_SLOTS)*COUNT_WIDTH+:COUNT_WIDTH];
      end else begin : g_empty
        assign total_tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] = {COUNT_WIDTH{1'b0}};
      end
    end

    for (node = 1; node < GROUP_SLOTS; node = node + 1) begin : g_total_node
      assign total_tree[(node-1)*COUNT_WIDTH+:COUNT_WIDTH] =
          total_tree[(2*node-1)*COUNT_WIDTH+:COUNT_WIDTH] +
          total_tree[(2*node)*COUNT_WIDTH+:COUNT_WIDTH];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      count_reg <= total_tree[0+:COUNT_WIDTH];
    end
  end

  assign count = count_reg;

endmodule
