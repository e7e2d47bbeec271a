// APB register file.
module iocb_apb_regs #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter HOMES = 1,
    parameter REGIONS = 8
) (
    clk,
    rst_n,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    link_up,
    int_status,
    log_valid,
    log_type,
    log_addr,
    log_id,
    log_tag,
    err_counts,
    cfg_regions,
    cfg_default_type,
    cfg_home_table,
    cfg_poison_slverr,
    cfg_timeout,
    int_mask,
    int_clear,
    log_clear
);

  `include "iocb_defs.vh"

  localparam REGION_CONFIG_WIDTH = 2 * (ADDR_WIDTH - IOCB_PAGE_OFFSET) + IOCB_RTYPE_WIDTH + 1;

  input wire clk;
  input wire rst_n;
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [IOCB_APB_ADDR_WIDTH-1:0] s_apb_paddr;
  input wire [IOCB_APB_DATA_WIDTH-1:0] s_apb_pwdata;
  output wire [IOCB_APB_DATA_WIDTH-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;
  input wire link_up;
  input wire [IOCB_ERR_TYPES-1:0] int_status;
  input wire log_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] log_type;
  input wire [ADDR_WIDTH-1:0] log_addr;
  input wire [ID_WIDTH-1:0] log_id;
  input wire [IOCB_TAG_WIDTH-1:0] log_tag;
  input wire [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] err_counts;
  output wire [REGIONS*REGION_CONFIG_WIDTH-1:0] cfg_regions;
  output wire [IOCB_RTYPE_WIDTH-1:0] cfg_default_type;
  output wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  output wire cfg_poison_slverr;
  output wire [IOCB_TIMEOUT_WIDTH-1:0] cfg_timeout;
  output wire [IOCB_ERR_TYPES-1:0] int_mask;
  output wire [IOCB_ERR_TYPES-1:0] int_clear;
  output wire log_clear;

endmodule
