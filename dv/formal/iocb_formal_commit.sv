module iocb_formal_commit #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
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
    stall
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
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

  // RESET
  // The proof starts in reset for one cycle and is never reset again.
  reg reset_done = 1'b0;
  wire rst_n;

  always @(posedge clk) begin
    reset_done <= 1'b1;
  end

  assign rst_n = reset_done;

  // OUTPUTS
  wire [WRITE_TRACKERS-1:0] holdable;
  wire [WRITE_TRACKERS-1:0] releasable;
  wire commit_valid;
  wire [WT_INDEX_WIDTH-1:0] commit_index;
  wire [WRITE_TRACKERS-1:0] commit_onehot;
  wire commit_reserved;
  wire device_issue_valid;
  wire [WRITE_TRACKERS-1:0] device_issue_onehot;
  wire [WRITE_TRACKERS-1:0] start_onehot;
  wire [WRITE_TRACKERS-1:0] held_onehot;
  wire [WRITE_TRACKERS-1:0] next_onehot;
  wire [WT_INDEX_WIDTH-1:0] start_index;

  // UNIT
  iocb_write_tracker_commit #(
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_write_tracker_commit (
      .clk(clk),
      .rst_n(rst_n),
      .granted(granted),
      .may_commit(may_commit),
      .chain_valid(chain_valid),
      .chain_index_flat(chain_index_flat),
      .hold_valid(hold_valid),
      .hold_index(hold_index),
      .release_valid(release_valid),
      .release_index(release_index),
      .device_valid(device_valid),
      .device_index(device_index),
      .normal_space(normal_space),
      .reserved_space(reserved_space),
      .stall(stall),
      .holdable(holdable),
      .releasable(releasable),
      .commit_valid(commit_valid),
      .commit_index(commit_index),
      .commit_onehot(commit_onehot),
      .commit_reserved(commit_reserved),
      .device_issue_valid(device_issue_valid),
      .device_issue_onehot(device_issue_onehot),
      .start_onehot(start_onehot),
      .held_onehot(held_onehot),
      .next_onehot(next_onehot),
      .start_index(start_index)
  );

endmodule
