// Probe of the read trackers for older reads of a write line before its ownership request.
module iocb_write_tracker_probe #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter WRITE_TRACKERS  = 128
) (
    clk,
    rst_n,
    want,
    line_flat,
    aged,
    free,
    start_onehot,
    done_onehot,
    pass_onehot,
    wt_probe_valid,
    wt_probe_index,
    wt_probe_line,
    wt_probe_aged,
    wt_probe_free,
    rt_probe_valid,
    rt_probe_index,
    rt_probe_blocked
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam PICK_GROUP = 16;
  localparam RESULT_LANES = (WRITE_TRACKERS < 16) ? WRITE_TRACKERS : 16;
  localparam RESULT_GROUPS = (WRITE_TRACKERS + RESULT_LANES - 1) / RESULT_LANES;
  localparam LANE_WIDTH = $clog2(RESULT_LANES);

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] want;  // may request, no pass and no probe in flight
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [WRITE_TRACKERS-1:0] aged;  // every read accepted before the write has reached the table
  input wire [WRITE_TRACKERS-1:0] free;  // the write may commit, which stays so until it retires
  output wire [WRITE_TRACKERS-1:0] start_onehot;
  output wire [WRITE_TRACKERS-1:0] done_onehot;
  output wire [WRITE_TRACKERS-1:0] pass_onehot;
  output wire wt_probe_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  output wire wt_probe_aged;
  output wire wt_probe_free;
  input wire rt_probe_valid;
  input wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  input wire rt_probe_blocked;

  // PICK
  wire [WRITE_TRACKERS-1:0] pick_grant;
  wire pick_valid;
  wire [WT_INDEX_WIDTH-1:0] pick_index;

  iocb_rr_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP),
      .INDEX_WIDTH(WT_INDEX_WIDTH)
  ) u_probe_picker (
      .clk(clk),
      .rst_n(rst_n),
      .request(want),
      .advance(pick_valid),
      .grant(pick_grant),
      .valid(pick_valid),
      .index(pick_index)
  );

  reg [LINE_ADDR_WIDTH-1:0] pick_line;
  integer select;

  always @* begin
    pick_line = {LINE_ADDR_WIDTH{1'b0}};
    for (select = 0; select < WRITE_TRACKERS; select = select + 1) begin
      pick_line = pick_line | (line_flat[select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
          {LINE_ADDR_WIDTH{pick_grant[select]}});
    end
  end

  wire pick_aged;
  wire pick_free;

  assign pick_aged = |(aged & pick_grant);
  assign pick_free = |(free & pick_grant);

  // PROBE REGISTER
  reg probe_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] probe_index_reg;
  reg [LINE_ADDR_WIDTH-1:0] probe_line_reg;
  reg probe_aged_reg;
  reg probe_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_valid_reg <= 1'b0;
    end else begin
      probe_valid_reg <= pick_valid;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      probe_index_reg <= pick_index;
      probe_line_reg  <= pick_line;
      probe_aged_reg  <= pick_aged;
      probe_free_reg  <= pick_free;
    end
  end

  // RESULT COPIES
  // The read tracker's result register would reach every entry, so it is
  // registered again per group of RESULT_LANES entries, as the fabric answers are.
  wire [RESULT_GROUPS-1:0] group_valid_reg;
  wire [RESULT_GROUPS-1:0] group_blocked_reg;
  wire [RESULT_GROUPS*LANE_WIDTH-1:0] group_lane_reg;

  genvar group;
  generate
    for (group = 0; group < RESULT_GROUPS; group = group + 1) begin : g_result
      wire result_here;

      if (RESULT_GROUPS == 1) begin : g_single
        assign result_here = rt_probe_valid;
      end else begin : g_select
        localparam [WT_INDEX_WIDTH-LANE_WIDTH-1:0] GROUP_NUMBER = group;

        assign result_here = rt_probe_valid &
            (rt_probe_index[WT_INDEX_WIDTH-1:LANE_WIDTH] == GROUP_NUMBER);
      end

      iocb_copy_reg #(
          .WIDTH(1),
          .RESET(1)
      ) u_valid_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(1'b1),
          .d(result_here),
          .q(group_valid_reg[group])
      );

      iocb_copy_reg #(
          .WIDTH(LANE_WIDTH + 1),
          .RESET(0)
      ) u_result_copy (
          .clk(clk),
          .rst_n(rst_n),
          .load(result_here),
          .d({rt_probe_index[LANE_WIDTH-1:0], rt_probe_blocked}),
          .q({group_lane_reg[group*LANE_WIDTH+:LANE_WIDTH], group_blocked_reg[group]})
      );
    end
  endgenerate

  // ENTRY SELECTS
  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_entry
      localparam integer GROUP = tracker / RESULT_LANES;
      localparam integer LANE_NUMBER = tracker % RESULT_LANES;
      localparam [LANE_WIDTH-1:0] LANE = LANE_NUMBER[LANE_WIDTH-1:0];

      assign done_onehot[tracker] = group_valid_reg[GROUP] &
          (group_lane_reg[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE);
      assign pass_onehot[tracker] = done_onehot[tracker] & ~group_blocked_reg[GROUP];
    end
  endgenerate

  // OUTPUTS
  assign start_onehot = pick_grant & {WRITE_TRACKERS{pick_valid}};
  assign wt_probe_valid = probe_valid_reg;
  assign wt_probe_index = probe_index_reg;
  assign wt_probe_line = probe_line_reg;
  assign wt_probe_aged = probe_aged_reg;
  assign wt_probe_free = probe_free_reg;

endmodule
