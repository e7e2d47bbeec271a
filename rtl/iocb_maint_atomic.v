// Device access order and barriers.
module iocb_maint_atomic #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128
) (
    clk,
    rst_n,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_rtype,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_rtype,
    bar_alloc_valid,
    bar_alloc_bidx,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    rt_device_done_valid,
    wt_barrier_blocked,
    dev_go_valid,
    dev_go_write,
    dev_go_index,
    bar_bdone_valid,
    bar_bdone_bidx
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire wt_alloc_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  input wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  input wire bar_alloc_valid;
  input wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire rt_device_done_valid;
  output wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  output wire dev_go_valid;
  output wire dev_go_write;
  output wire [DEV_INDEX_WIDTH-1:0] dev_go_index;
  output wire bar_bdone_valid;
  output wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;

endmodule
