// Commit selection: held writes first, then the chain successor, then the picker.
module iocb_write_tracker_commit #(
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    granted,
    may_commit,
    chain_valid,
    chain_index_flat,
    hold_valid,
    hold_index,
    release_valid,
    release_index,
    device_valid,
    device_index,
    normal_space,
    reserved_space,
    stall,
    holdable,
    releasable,
    commit_valid,
    commit_index,
    commit_onehot,
    commit_reserved,
    device_issue_valid,
    device_issue_onehot,
    start_onehot,
    held_onehot,
    next_onehot,
    start_index
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam HELD_DEPTH = 8;  // largest SNOOP_DEPTH
  localparam HELD_COUNT_WIDTH = $clog2(HELD_DEPTH + 1);
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] granted;
  input wire [WRITE_TRACKERS-1:0] may_commit;
  input wire [WRITE_TRACKERS-1:0] chain_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] chain_index_flat;
  input wire hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] hold_index;
  input wire release_valid;
  input wire [WT_INDEX_WIDTH-1:0] release_index;
  input wire device_valid;
  input wire [WT_INDEX_WIDTH-1:0] device_index;
  input wire normal_space;
  input wire reserved_space;
  input wire stall;
  output wire [WRITE_TRACKERS-1:0] holdable;
  output wire [WRITE_TRACKERS-1:0] releasable;
  output wire commit_valid;
  output wire [WT_INDEX_WIDTH-1:0] commit_index;
  output wire [WRITE_TRACKERS-1:0] commit_onehot;
  output wire commit_reserved;
  output wire device_issue_valid;
  output wire [WRITE_TRACKERS-1:0] device_issue_onehot;
  output wire [WRITE_TRACKERS-1:0] start_onehot;
  output wire [WRITE_TRACKERS-1:0] held_onehot;
  output wire [WRITE_TRACKERS-1:0] next_onehot;  // chain successor or pick, before the decision
  output wire [WT_INDEX_WIDTH-1:0] start_index;

  function automatic [WRITE_TRACKERS-1:0] decode;
    input [WT_INDEX_WIDTH-1:0] index;
    begin
      decode = {{(WRITE_TRACKERS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // HELD WRITES
  // Parked snoops are served in the order they were held. Snoop credits
  // bound them to SNOOP_DEPTH, so the queue never fills.
  reg [WRITE_TRACKERS-1:0] parked_reg;
  wire held_valid;
  wire [WT_INDEX_WIDTH-1:0] held_index;
  wire held_push;
  wire held_pop;
  wire held_ready_unused;
  wire [HELD_COUNT_WIDTH-1:0] held_count_unused;

  // CONTINUATION AND PICK
  reg continuation_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] continuation_index_reg;
  reg [WRITE_TRACKERS-1:0] continuation_onehot_reg;
  reg pick_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] pick_index_reg;
  reg [WRITE_TRACKERS-1:0] pick_onehot_reg;

  // SNOOP VIEW
  // The registered chain successor counts as committing now, and a parked
  // write stays holdable until its commit, so a release can never reach a
  // write that the selection below may pick.
  wire [WRITE_TRACKERS-1:0] continuation_mask;

  assign continuation_mask = continuation_onehot_reg & {WRITE_TRACKERS{continuation_valid_reg}};
  assign holdable = granted & (may_commit | continuation_mask | parked_reg);
  assign releasable = granted & ~holdable;

  // SELECTION
  wire held_go;
  wire device_go;
  wire continuation_live;
  wire continuation_go;
  wire pick_live;
  wire pick_go;
  wire [WRITE_TRACKERS-1:0] device_onehot;
  wire [WT_INDEX_WIDTH-1:0] next_index;

  assign held_onehot = decode(held_index);
  assign device_onehot = decode(device_index);
  assign continuation_live = continuation_valid_reg &
      (|(continuation_onehot_reg & granted & ~parked_reg));
  assign pick_live = pick_valid_reg & (|(pick_onehot_reg & granted & may_commit & ~parked_reg));

  assign held_go = ~stall & held_valid & reserved_space;
  assign device_go = ~stall & ~held_go & device_valid & normal_space;
  assign continuation_go = ~stall & ~held_go & ~device_go & continuation_live & normal_space;
  assign pick_go = ~stall & ~held_go & ~device_go & ~continuation_live & pick_live & normal_space;

  assign commit_valid = held_go | continuation_go | pick_go;
  assign commit_reserved = held_go;
  // The indices are chosen by the candidates alone and are valid only with
  // their commit or start, which keeps the decision off the RAM addresses.
  assign next_index = continuation_live ? continuation_index_reg : pick_index_reg;
  assign commit_index = held_go ? held_index : next_index;
  assign start_index = held_go ? held_index : device_valid ? device_index : next_index;
  assign commit_onehot = held_go ? held_onehot :
      continuation_go ? continuation_onehot_reg :
      pick_go ? pick_onehot_reg : {WRITE_TRACKERS{1'b0}};
  assign device_issue_valid = device_go;
  assign device_issue_onehot = device_onehot & {WRITE_TRACKERS{device_go}};
  assign start_onehot = commit_onehot | device_issue_onehot;
  assign next_onehot = continuation_live ? continuation_onehot_reg : pick_onehot_reg;

  // HELD QUEUE
  // A hold on a write that commits in the same cycle is answered at once by
  // the snoop engine, so it is not queued.
  assign held_push = hold_valid & ~(commit_valid & (commit_index == hold_index));
  assign held_pop = held_go;

  iocb_fifo #(
      .WIDTH(WT_INDEX_WIDTH),
      .DEPTH(HELD_DEPTH)
  ) u_held_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(held_push),
      .s_ready(held_ready_unused),
      .s_data(hold_index),
      .m_valid(held_valid),
      .m_ready(held_pop),
      .m_data(held_index),
      .count(held_count_unused)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      parked_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      parked_reg <= (parked_reg & ~commit_onehot) |
          (decode(hold_index) & {WRITE_TRACKERS{held_push}});
    end
  end

  // CHAIN SUCCESSOR
  // The successor of each candidate is looked up before the decision, so
  // pick_go, which carries wt_may_commit, only selects among them.
  wire [WT_INDEX_WIDTH-1:0] held_target;
  wire [WT_INDEX_WIDTH-1:0] continuation_target;
  wire [WT_INDEX_WIDTH-1:0] pick_target;
  wire early_hit;
  wire [WT_INDEX_WIDTH-1:0] early_target;
  wire chain_hit;
  wire [WT_INDEX_WIDTH-1:0] chain_target;
  wire [WRITE_TRACKERS-1:0] chain_target_onehot;

  assign held_target = chain_index_flat[held_index*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign continuation_target = chain_index_flat[continuation_index_reg*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign pick_target = chain_index_flat[pick_index_reg*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

  assign early_hit = held_go ? chain_valid[held_index] : chain_valid[continuation_index_reg];
  assign early_target = held_go ? held_target : continuation_target;
  assign chain_hit = pick_go ? chain_valid[pick_index_reg] : early_hit;
  assign chain_target = pick_go ? pick_target : early_target;
  assign chain_target_onehot = pick_go ? decode(pick_target) : decode(early_target);

  // The successor is kept while a held commit or a full write-back queue
  // delays it, and dropped once it is no longer granted. It then reaches
  // the picker through wt_may_commit.
  wire continuation_keep;

  assign continuation_keep = continuation_live & ~continuation_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      continuation_valid_reg <= 1'b0;
      continuation_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      continuation_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else if (commit_valid && chain_hit) begin
      continuation_valid_reg <= 1'b1;
      continuation_index_reg <= chain_target;
      continuation_onehot_reg <= chain_target_onehot;
    end else if (!continuation_keep) begin
      continuation_valid_reg <= 1'b0;
    end
  end

  // FULL PICKER
  // Starts new chains among granted writes that may commit. The pick is
  // registered and checked again when it is used. A write that commits now
  // is left out. A held or chain commit is known early, but the registered
  // pick commits on pick_go, which is late, so the picker runs once with
  // the registered pick and once without it, and pick_go selects.
  wire [WRITE_TRACKERS-1:0] release_onehot;
  wire [WRITE_TRACKERS-1:0] early_onehot;
  wire [WRITE_TRACKERS-1:0] pick_request;
  wire [WRITE_TRACKERS-1:0] pick_request_after;
  wire [WRITE_TRACKERS-1:0] stay_grant;
  wire [WRITE_TRACKERS-1:0] after_grant;
  wire stay_any;
  wire after_any;
  wire [WT_INDEX_WIDTH-1:0] stay_index;
  wire [WT_INDEX_WIDTH-1:0] after_index;
  wire [WRITE_TRACKERS-1:0] pick_grant;
  wire pick_any;
  wire [WT_INDEX_WIDTH-1:0] pick_index;

  assign release_onehot = decode(release_index) & {WRITE_TRACKERS{release_valid}};
  assign early_onehot = held_go ? held_onehot :
      continuation_go ? continuation_onehot_reg : {WRITE_TRACKERS{1'b0}};
  assign pick_request = granted & may_commit & ~parked_reg & ~early_onehot & ~release_onehot &
      ~continuation_mask;
  assign pick_request_after = pick_request & ~pick_onehot_reg;

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_picker (
      .request(pick_request),
      .grant(stay_grant),
      .valid(stay_any)
  );

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS)
  ) u_pick_encoder (
      .onehot(stay_grant),
      .index(stay_index)
  );

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_after_picker (
      .request(pick_request_after),
      .grant(after_grant),
      .valid(after_any)
  );

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS)
  ) u_after_encoder (
      .onehot(after_grant),
      .index(after_index)
  );

  assign pick_grant = pick_go ? after_grant : stay_grant;
  assign pick_any = pick_go ? after_any : stay_any;
  assign pick_index = pick_go ? after_index : stay_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      pick_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      pick_valid_reg <= pick_any;
      pick_index_reg <= pick_index;
      pick_onehot_reg <= pick_grant;
    end
  end

endmodule
