// Tracker fields selected for the write-back start, the retire and the commit.
module iocb_write_tracker_select #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter WRITE_TRACKERS = 128,
    parameter B_INDEX_WIDTH = 7,
    parameter RT_INDEX_WIDTH = 8
) (
    line_flat,
    home_flat,
    full,
    wb_poison,
    atomic_flat,
    rt_index_flat,
    bidx_flat,
    resp_flat,
    start_onehot,
    commit_onehot,
    retire_onehot,
    start_line,
    start_home,
    start_full,
    start_poison,
    start_atomic,
    start_rt_index,
    retire_rt_index,
    retire_bidx,
    retire_resp,
    commit_line
);

  `include "iocb_defs.vh"

  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [WRITE_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  input wire [WRITE_TRACKERS-1:0] full;
  input wire [WRITE_TRACKERS-1:0] wb_poison;
  input wire [WRITE_TRACKERS*IOCB_OPCODE_WIDTH-1:0] atomic_flat;
  input wire [WRITE_TRACKERS*RT_INDEX_WIDTH-1:0] rt_index_flat;
  input wire [WRITE_TRACKERS*B_INDEX_WIDTH-1:0] bidx_flat;
  input wire [WRITE_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] resp_flat;
  input wire [WRITE_TRACKERS-1:0] start_onehot;
  input wire [WRITE_TRACKERS-1:0] commit_onehot;
  input wire [WRITE_TRACKERS-1:0] retire_onehot;
  output reg [LINE_ADDR_WIDTH-1:0] start_line;
  output reg [IOCB_HOME_WIDTH-1:0] start_home;
  output reg start_full;
  output reg start_poison;
  output reg [IOCB_OPCODE_WIDTH-1:0] start_atomic;
  output reg [RT_INDEX_WIDTH-1:0] start_rt_index;
  output reg [RT_INDEX_WIDTH-1:0] retire_rt_index;
  output reg [B_INDEX_WIDTH-1:0] retire_bidx;
  output reg [IOCB_AXI_RESP_WIDTH-1:0] retire_resp;
  output reg [LINE_ADDR_WIDTH-1:0] commit_line;

  // START FIELDS
  integer start_select;

  always @* begin
    start_line = {LINE_ADDR_WIDTH{1'b0}};
    start_home = {IOCB_HOME_WIDTH{1'b0}};
    start_full = 1'b0;
    start_poison = 1'b0;
    start_atomic = {IOCB_OPCODE_WIDTH{1'b0}};
    start_rt_index = {RT_INDEX_WIDTH{1'b0}};
    retire_rt_index = {RT_INDEX_WIDTH{1'b0}};
    retire_bidx = {B_INDEX_WIDTH{1'b0}};
    retire_resp = {IOCB_AXI_RESP_WIDTH{1'b0}};
    for (start_select = 0; start_select < WRITE_TRACKERS; start_select = start_select + 1) begin
      start_line = start_line |
          (line_flat[start_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{start_onehot[start_select]}});
      start_home = start_home |
          (home_flat[start_select*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] &
           {IOCB_HOME_WIDTH{start_onehot[start_select]}});
      start_full = start_full | (full[start_select] & start_onehot[start_select]);
      start_poison = start_poison | (wb_poison[start_select] & start_onehot[start_select]);
      start_atomic = start_atomic |
          (atomic_flat[start_select*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH] &
           {IOCB_OPCODE_WIDTH{start_onehot[start_select]}});
      start_rt_index = start_rt_index |
          (rt_index_flat[start_select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
           {RT_INDEX_WIDTH{start_onehot[start_select]}});
      retire_rt_index = retire_rt_index |
          (rt_index_flat[start_select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
           {RT_INDEX_WIDTH{retire_onehot[start_select]}});
      retire_bidx = retire_bidx |
          (bidx_flat[start_select*B_INDEX_WIDTH+:B_INDEX_WIDTH] &
           {B_INDEX_WIDTH{retire_onehot[start_select]}});
      retire_resp = retire_resp |
          (resp_flat[start_select*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH] &
           {IOCB_AXI_RESP_WIDTH{retire_onehot[start_select]}});
    end
  end

  // COMMIT LINE
  integer commit_select;

  always @* begin
    commit_line = {LINE_ADDR_WIDTH{1'b0}};
    for (commit_select = 0; commit_select < WRITE_TRACKERS; commit_select = commit_select + 1) begin
      commit_line = commit_line |
          (line_flat[commit_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{commit_onehot[commit_select]}});
    end
  end

endmodule
