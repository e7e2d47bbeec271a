// Hold flags of writes waiting for older reads of their line, and the query that lets them go.
module iocb_write_tracker_hold #(
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_index,
    rt_hold_valid,
    rt_hold_index,
    rt_hold_clear_valid,
    rt_hold_clear_index,
    held,
    wt_hold_query_valid,
    wt_hold_query_index
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] alloc_index;
  input wire rt_hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] rt_hold_index;
  input wire rt_hold_clear_valid;
  input wire [WT_INDEX_WIDTH-1:0] rt_hold_clear_index;
  output wire [WRITE_TRACKERS-1:0] held;  // keeps the ownership request back
  output wire wt_hold_query_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_hold_query_index;

  // HOLD FLAGS
  // rt_hold comes in the first cycle the write can ask, so it blocks the
  // request itself before the flag is set. A set wins over a clear, which
  // can only be late for the tracker's previous write.
  reg [WRITE_TRACKERS-1:0] hold_reg;
  wire [WRITE_TRACKERS-1:0] hold_set;
  wire [WRITE_TRACKERS-1:0] hold_clear;
  wire [WRITE_TRACKERS-1:0] alloc_onehot;

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_flag
      localparam [WT_INDEX_WIDTH-1:0] TRACKER_INDEX = tracker;

      assign hold_set[tracker] = rt_hold_valid & (rt_hold_index == TRACKER_INDEX);
      assign hold_clear[tracker] = rt_hold_clear_valid & (rt_hold_clear_index == TRACKER_INDEX);
      assign alloc_onehot[tracker] = alloc_valid & (alloc_index == TRACKER_INDEX);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      hold_reg <= hold_set | (hold_reg & ~hold_clear & ~alloc_onehot);
    end
  end

  assign held = hold_reg | hold_set;

  // QUERY PICK
  reg query_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] query_index_reg;
  wire [WRITE_TRACKERS-1:0] query_grant_unused;
  wire query_any;
  wire [WT_INDEX_WIDTH-1:0] query_index;

  iocb_rr_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP),
      .INDEX_WIDTH(WT_INDEX_WIDTH)
  ) u_query_picker (
      .clk(clk),
      .rst_n(rst_n),
      .request(hold_reg),
      .advance(query_any),
      .grant(query_grant_unused),
      .valid(query_any),
      .index(query_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      query_valid_reg <= 1'b0;
    end else begin
      query_valid_reg <= query_any;
    end
  end

  always @(posedge clk) begin
    query_index_reg <= query_index;
  end

  // OUTPUTS
  assign wt_hold_query_valid = query_valid_reg;
  assign wt_hold_query_index = query_index_reg;

endmodule
