// Error log, counters, timeout tick and interrupt.
module iocb_error_unit #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    fe_err_valid,
    fe_err_type,
    fe_err_addr,
    fe_err_id,
    fe_err_tag,
    wt_err_valid,
    wt_err_type,
    wt_err_index,
    rt_err_valid,
    rt_err_type,
    rt_err_index,
    fp_err_valid,
    fp_err_type,
    fp_err_line,
    wt_line_flat,
    rt_line_flat,
    wt_id_flat,
    wt_tag_flat,
    rt_id_flat,
    rt_tag_flat,
    cfg_timeout,
    int_mask,
    int_clear,
    log_clear,
    timeout_tick,
    int_status,
    log_valid,
    log_type,
    log_addr,
    log_id,
    log_tag,
    err_counts,
    irq
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire fe_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] fe_err_type;
  input wire [ADDR_WIDTH-1:0] fe_err_addr;
  input wire [ID_WIDTH-1:0] fe_err_id;
  input wire [IOCB_TAG_WIDTH-1:0] fe_err_tag;
  input wire wt_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] wt_err_type;
  input wire [WT_INDEX_WIDTH-1:0] wt_err_index;
  input wire rt_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] rt_err_type;
  input wire [RT_INDEX_WIDTH-1:0] rt_err_index;
  input wire fp_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] fp_err_type;
  input wire [LINE_ADDR_WIDTH-1:0] fp_err_line;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  input wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  input wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  input wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  input wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;
  input wire [IOCB_TIMEOUT_WIDTH-1:0] cfg_timeout;
  input wire [IOCB_ERR_TYPES-1:0] int_mask;
  input wire [IOCB_ERR_TYPES-1:0] int_clear;
  input wire log_clear;
  output wire timeout_tick;
  output wire [IOCB_ERR_TYPES-1:0] int_status;
  output wire log_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] log_type;
  output wire [ADDR_WIDTH-1:0] log_addr;
  output wire [ID_WIDTH-1:0] log_id;
  output wire [IOCB_TAG_WIDTH-1:0] log_tag;
  output wire [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] err_counts;
  output wire irq;

endmodule
