// Free list of tracker or table entries with a registered head.
module iocb_free_list #(
    parameter ENTRIES = 8,
    parameter PICK_GROUP = 16
) (
    clk,
    rst_n,
    take,
    freed,
    head_valid,
    head_index
);

  localparam INDEX_WIDTH = $clog2(ENTRIES);

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire [ENTRIES-1:0] freed;  // one bit per entry freed this cycle
  output wire head_valid;
  output wire [INDEX_WIDTH-1:0] head_index;

  // PICK
  reg [ENTRIES-1:0] available_reg;
  reg [ENTRIES-1:0] available_next;
  reg head_valid_reg;
  reg [INDEX_WIDTH-1:0] head_index_reg;
  wire [ENTRIES-1:0] pick_grant;
  wire pick_valid;
  wire [INDEX_WIDTH-1:0] pick_index;
  wire head_load;

  iocb_priority_picker #(
      .N(ENTRIES),
      .GROUP(PICK_GROUP)
  ) u_picker (
      .request(available_reg),
      .grant  (pick_grant),
      .valid  (pick_valid)
  );

  iocb_onehot_encoder #(
      .N(ENTRIES)
  ) u_encoder (
      .onehot(pick_grant),
      .index (pick_index)
  );

  assign head_load = ~head_valid_reg | take;

  always @* begin
    available_next = available_reg | freed;
    if (head_load) begin
      available_next = available_next & ~pick_grant;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      available_reg  <= {ENTRIES{1'b1}};
      head_valid_reg <= 1'b0;
      head_index_reg <= {INDEX_WIDTH{1'b0}};
    end else begin
      available_reg <= available_next;
      if (head_load) begin
        head_valid_reg <= pick_valid;
        head_index_reg <= pick_index;
      end
    end
  end

  assign head_valid = head_valid_reg;
  assign head_index = head_index_reg;

endmodule
