// Tracker fields selected for the write-back start, the retire and the commit.
module iocb_write_tracker_select #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter WRITE_TRACKERS = 128,
    parameter B_INDEX_WIDTH = 7,
    parameter RT_INDEX_WIDTH = 8
) (
    clk,
    rst_n,
    line_flat,
    home_flat,
    full,
    wb_poison,
    atomic_flat,
    rt_index_flat,
    bidx_flat,
    resp_flat,
    start_onehot,
    retire_onehot,
    held_go,
    held_onehot,
    next_onehot,
    read_index,
    read_line,
    read_home,
    read_full,
    read_poison,
    read_atomic,
    read_rt_index,
    bdone_rt_index,
    bdone_bidx,
    bdone_resp,
    commit_line
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [WRITE_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  input wire [WRITE_TRACKERS-1:0] full;
  input wire [WRITE_TRACKERS-1:0] wb_poison;
  input wire [WRITE_TRACKERS*IOCB_OPCODE_WIDTH-1:0] atomic_flat;
  input wire [WRITE_TRACKERS*RT_INDEX_WIDTH-1:0] rt_index_flat;
  input wire [WRITE_TRACKERS*B_INDEX_WIDTH-1:0] bidx_flat;
  input wire [WRITE_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] resp_flat;
  input wire [WRITE_TRACKERS-1:0] start_onehot;
  input wire [WRITE_TRACKERS-1:0] retire_onehot;
  input wire held_go;
  input wire [WRITE_TRACKERS-1:0] held_onehot;
  input wire [WRITE_TRACKERS-1:0] next_onehot;  // chain successor or pick
  output wire [WT_INDEX_WIDTH-1:0] read_index;
  output reg [LINE_ADDR_WIDTH-1:0] read_line;
  output reg [IOCB_HOME_WIDTH-1:0] read_home;
  output reg read_full;
  output reg read_poison;
  output reg [IOCB_OPCODE_WIDTH-1:0] read_atomic;
  output reg [RT_INDEX_WIDTH-1:0] read_rt_index;
  output reg [RT_INDEX_WIDTH-1:0] bdone_rt_index;
  output reg [B_INDEX_WIDTH-1:0] bdone_bidx;
  output reg [IOCB_AXI_RESP_WIDTH-1:0] bdone_resp;
  output wire [LINE_ADDR_WIDTH-1:0] commit_line;

  // SELECT REGISTERS
  // The started and retired trackers are registered as one-hot vectors and
  // their fields are selected in the next cycle, off the commit decision
  // path. The fields are written only at allocation or before the commit,
  // and a tracker is not allocated again within a cycle of its start or
  // retire, so they still hold.
  reg [WRITE_TRACKERS-1:0] start_onehot_reg;
  reg [WRITE_TRACKERS-1:0] retire_onehot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_onehot_reg <= {WRITE_TRACKERS{1'b0}};
      retire_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      start_onehot_reg <= start_onehot;
      retire_onehot_reg <= retire_onehot;
    end
  end

  // START FIELDS
  // The index is encoded again here, because the start index net already
  // carries the read addresses of every RAM macro.
  integer start_select;

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS)
  ) u_read_encoder (
      .onehot(start_onehot_reg),
      .index(read_index)
  );

  always @* begin
    read_line = {LINE_ADDR_WIDTH{1'b0}};
    read_home = {IOCB_HOME_WIDTH{1'b0}};
    read_full = 1'b0;
    read_poison = 1'b0;
    read_atomic = {IOCB_OPCODE_WIDTH{1'b0}};
    read_rt_index = {RT_INDEX_WIDTH{1'b0}};
    for (start_select = 0; start_select < WRITE_TRACKERS; start_select = start_select + 1) begin
      read_line = read_line |
          (line_flat[start_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{start_onehot_reg[start_select]}});
      read_home = read_home |
          (home_flat[start_select*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] &
           {IOCB_HOME_WIDTH{start_onehot_reg[start_select]}});
      read_full = read_full | (full[start_select] & start_onehot_reg[start_select]);
      read_poison = read_poison | (wb_poison[start_select] & start_onehot_reg[start_select]);
      read_atomic = read_atomic |
          (atomic_flat[start_select*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH] &
           {IOCB_OPCODE_WIDTH{start_onehot_reg[start_select]}});
      read_rt_index = read_rt_index |
          (rt_index_flat[start_select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
           {RT_INDEX_WIDTH{start_onehot_reg[start_select]}});
    end
  end

  // RETIRE FIELDS
  integer retire_select;

  always @* begin
    bdone_rt_index = {RT_INDEX_WIDTH{1'b0}};
    bdone_bidx = {B_INDEX_WIDTH{1'b0}};
    bdone_resp = {IOCB_AXI_RESP_WIDTH{1'b0}};
    for (retire_select = 0; retire_select < WRITE_TRACKERS; retire_select = retire_select + 1) begin
      bdone_rt_index = bdone_rt_index |
          (rt_index_flat[retire_select*RT_INDEX_WIDTH+:RT_INDEX_WIDTH] &
           {RT_INDEX_WIDTH{retire_onehot_reg[retire_select]}});
      bdone_bidx = bdone_bidx |
          (bidx_flat[retire_select*B_INDEX_WIDTH+:B_INDEX_WIDTH] &
           {B_INDEX_WIDTH{retire_onehot_reg[retire_select]}});
      bdone_resp = bdone_resp |
          (resp_flat[retire_select*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH] &
           {IOCB_AXI_RESP_WIDTH{retire_onehot_reg[retire_select]}});
    end
  end

  // COMMIT LINE
  // Both candidates are selected while the commit is decided, and the
  // decision only picks one of the two lines.
  reg [LINE_ADDR_WIDTH-1:0] held_line;
  reg [LINE_ADDR_WIDTH-1:0] next_line;
  integer commit_select;

  always @* begin
    held_line = {LINE_ADDR_WIDTH{1'b0}};
    next_line = {LINE_ADDR_WIDTH{1'b0}};
    for (commit_select = 0; commit_select < WRITE_TRACKERS; commit_select = commit_select + 1) begin
      held_line = held_line |
          (line_flat[commit_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{held_onehot[commit_select]}});
      next_line = next_line |
          (line_flat[commit_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{next_onehot[commit_select]}});
    end
  end

  assign commit_line = held_go ? held_line : next_line;

endmodule
