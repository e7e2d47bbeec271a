// Head bits of the write retired in the previous cycle, one copy per row group.
(* keep_hierarchy *)
module iocb_order_table_heads #(
    parameter WRITE_TRACKERS = 128
) (
    input  wire [WRITE_TRACKERS*3-1:0] entry_head_retiring,
    output reg  [2:0] retired_head
);

  localparam LISTS = 3;

  integer row;

  always @* begin
    retired_head = {LISTS{1'b0}};
    for (row = 0; row < WRITE_TRACKERS; row = row + 1) begin
      retired_head = retired_head | entry_head_retiring[row*LISTS+:LISTS];
    end
  end

endmodule
