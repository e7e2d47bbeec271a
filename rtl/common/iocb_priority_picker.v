// Fixed-priority picker that grants the lowest-index request.

module iocb_priority_picker #(
    parameter N     = 8,
    parameter GROUP = 16
) (
    input  wire [N-1:0] request,
    output wire [N-1:0] grant,
    output wire         valid
);

  localparam FLAT = (N <= 32);
  localparam GROUPS = FLAT ? 1 : (N + GROUP - 1) / GROUP;
  localparam LANES = FLAT ? N : GROUP;
  localparam PADDED = GROUPS * LANES;
  localparam PICK_WIDTH = (LANES > GROUPS) ? LANES : GROUPS;

  // Prefix OR in log depth, so the pick does not become a ripple chain.
  function automatic [PICK_WIDTH-1:0] lowest_set;
    input [PICK_WIDTH-1:0] bits;
    reg [PICK_WIDTH-1:0] below;
    integer position;
    integer shift;
    begin
      below = {PICK_WIDTH{1'b0}};
      for (position = 1; position < PICK_WIDTH; position = position + 1) begin
        below[position] = bits[position-1];
      end
      for (shift = 1; shift < PICK_WIDTH; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_set = bits & ~below;
    end
  endfunction

  // FIRST LEVEL
  reg     [    PADDED-1:0] padded_request;
  reg     [    GROUPS-1:0] group_request;
  reg     [PICK_WIDTH-1:0] lane_pick;
  reg     [         N-1:0] lane_grant;
  integer                  group;
  integer                  lane;

  always @* begin
    padded_request = {PADDED{1'b0}};
    padded_request[N-1:0] = request;
    lane_grant = {N{1'b0}};

    for (group = 0; group < GROUPS; group = group + 1) begin
      group_request[group] = |padded_request[group*LANES+:LANES];
      lane_pick = {PICK_WIDTH{1'b0}};
      lane_pick[LANES-1:0] = padded_request[group*LANES+:LANES];
      lane_pick = lowest_set(lane_pick);
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (group * LANES + lane < N) begin
          lane_grant[group*LANES+lane] = lane_pick[lane];
        end
      end
    end
  end

  // SECOND LEVEL
  reg     [PICK_WIDTH-1:0] group_pick;
  reg     [         N-1:0] grant_bits;
  integer                  grant_index;

  always @* begin
    group_pick = {PICK_WIDTH{1'b0}};
    group_pick[GROUPS-1:0] = group_request;
    group_pick = lowest_set(group_pick);

    for (grant_index = 0; grant_index < N; grant_index = grant_index + 1) begin
      grant_bits[grant_index] = lane_grant[grant_index] & group_pick[grant_index/LANES];
    end
  end

  assign grant = grant_bits;
  assign valid = |group_request;

endmodule
