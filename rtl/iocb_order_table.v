// Ordering table: allocation CAM, stream lists and commit eligibility.
module iocb_order_table #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_wline_valid,
    s_wline_ready,
    s_wline_id,
    s_wline_tag,
    s_wline_relaxed,
    s_wline_ido,
    s_wline_poison,
    s_wline_nosnoop,
    s_wline_opcode,
    s_wline_rtype,
    s_wline_line,
    s_wline_stamp,
    s_wline_bidx,
    s_wline_index,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_relaxed,
    s_rline_ido,
    s_rline_nosnoop,
    s_rline_opcode,
    s_rline_rtype,
    s_rline_line,
    s_rline_mask,
    s_rline_stamp,
    s_rline_rbidx,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    wt_alloc_line,
    wt_alloc_opcode,
    wt_alloc_rtype,
    wt_alloc_nosnoop,
    wt_alloc_poison,
    wt_alloc_bidx,
    bar_alloc_valid,
    bar_alloc_bidx,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_line,
    rt_alloc_opcode,
    rt_alloc_rtype,
    rt_alloc_nosnoop,
    rt_alloc_relaxed,
    rt_alloc_mask,
    rt_alloc_rbidx,
    wt_line_flat,
    wt_busy,
    wt_retire_valid,
    wt_retire_index,
    wt_barrier_blocked,
    wt_may_request,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    rt_may_issue,
    rt_order_point,
    wt_id_flat,
    wt_tag_flat,
    rt_id_flat,
    rt_tag_flat
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);

  input wire clk;
  input wire rst_n;
  input wire s_wline_valid;
  output wire s_wline_ready;
  input wire [ID_WIDTH-1:0] s_wline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input wire s_wline_relaxed;
  input wire s_wline_ido;
  input wire s_wline_poison;
  input wire s_wline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_wline_line;
  input wire [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input wire [B_INDEX_WIDTH-1:0] s_wline_bidx;
  output wire [WT_INDEX_WIDTH-1:0] s_wline_index;
  input wire s_rline_valid;
  output wire s_rline_ready;
  input wire [ID_WIDTH-1:0] s_rline_id;
  input wire [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input wire s_rline_relaxed;
  input wire s_rline_ido;
  input wire s_rline_nosnoop;
  input wire [IOCB_OPCODE_WIDTH-1:0] s_rline_opcode;
  input wire [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  input wire [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input wire [IOCB_LINE_BYTES-1:0] s_rline_mask;
  input wire [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input wire [R_INDEX_WIDTH-1:0] s_rline_rbidx;
  input wire wt_free_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  output wire wt_alloc_valid;
  output wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  output wire wt_alloc_nosnoop;
  output wire wt_alloc_poison;
  output wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  output wire bar_alloc_valid;
  output wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;
  input wire rt_free_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  output wire rt_alloc_valid;
  output wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  output wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  output wire rt_alloc_nosnoop;
  output wire rt_alloc_relaxed;
  output wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  output wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [WRITE_TRACKERS-1:0] wt_busy;
  input wire wt_retire_valid;
  input wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  input wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  output wire [WRITE_TRACKERS-1:0] wt_may_request;
  output wire [WRITE_TRACKERS-1:0] wt_may_commit;
  output wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  output wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  output wire [READ_TRACKERS-1:0] rt_may_issue;
  output wire [READ_TRACKERS-1:0] rt_order_point;
  output wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  output wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  output wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  output wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;

endmodule
