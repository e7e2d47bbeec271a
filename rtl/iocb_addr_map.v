// Address map lookup for the AW and AR channels.
module iocb_addr_map #(
    parameter ADDR_WIDTH = 48,
    parameter REGIONS = 8
) (
    cfg_regions,
    cfg_default_type,
    aw_addr,
    aw_type,
    ar_addr,
    ar_type
);

  `include "iocb_defs.vh"

  localparam REGION_CONFIG_WIDTH = 2 * (ADDR_WIDTH - IOCB_PAGE_OFFSET) + IOCB_RTYPE_WIDTH + 1;

  input wire [REGIONS*REGION_CONFIG_WIDTH-1:0] cfg_regions;
  input wire [IOCB_RTYPE_WIDTH-1:0] cfg_default_type;
  input wire [ADDR_WIDTH-1:0] aw_addr;
  output wire [IOCB_RTYPE_WIDTH-1:0] aw_type;
  input wire [ADDR_WIDTH-1:0] ar_addr;
  output wire [IOCB_RTYPE_WIDTH-1:0] ar_type;

endmodule
