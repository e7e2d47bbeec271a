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
  localparam PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam LIMIT_LSB = PAGE_WIDTH;
  localparam TYPE_LSB = 2 * PAGE_WIDTH;
  localparam ENABLE_BIT = 2 * PAGE_WIDTH + IOCB_RTYPE_WIDTH;

  input wire [REGIONS*REGION_CONFIG_WIDTH-1:0] cfg_regions;
  input wire [IOCB_RTYPE_WIDTH-1:0] cfg_default_type;
  // Only the page number is compared, so the page offset bits stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ADDR_WIDTH-1:0] aw_addr;
  input wire [ADDR_WIDTH-1:0] ar_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [IOCB_RTYPE_WIDTH-1:0] aw_type;
  output wire [IOCB_RTYPE_WIDTH-1:0] ar_type;

  wire [PAGE_WIDTH-1:0] aw_page;
  wire [PAGE_WIDTH-1:0] ar_page;
  wire [REGIONS-1:0] aw_hit;
  wire [REGIONS-1:0] ar_hit;
  wire [REGIONS-1:0] aw_grant;
  wire [REGIONS-1:0] ar_grant;
  wire aw_matched;
  wire ar_matched;
  wire [REGIONS*IOCB_RTYPE_WIDTH-1:0] region_type_flat;

  assign aw_page = aw_addr[ADDR_WIDTH-1:IOCB_PAGE_OFFSET];
  assign ar_page = ar_addr[ADDR_WIDTH-1:IOCB_PAGE_OFFSET];

  // REGION COMPARE
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region
      wire [REGION_CONFIG_WIDTH-1:0] region_config;
      wire [PAGE_WIDTH-1:0] base_page;
      wire [PAGE_WIDTH-1:0] limit_page;
      wire enable;

      assign region_config = cfg_regions[region*REGION_CONFIG_WIDTH+:REGION_CONFIG_WIDTH];
      assign base_page = region_config[PAGE_WIDTH-1:0];
      assign limit_page = region_config[LIMIT_LSB+:PAGE_WIDTH];
      assign enable = region_config[ENABLE_BIT];
      assign region_type_flat[region*IOCB_RTYPE_WIDTH+:IOCB_RTYPE_WIDTH] =
          region_config[TYPE_LSB+:IOCB_RTYPE_WIDTH];

      assign aw_hit[region] = enable && aw_page >= base_page && aw_page <= limit_page;
      assign ar_hit[region] = enable && ar_page >= base_page && ar_page <= limit_page;
    end
  endgenerate

  // LOWEST MATCHING REGION
  iocb_priority_picker #(
      .N(REGIONS)
  ) u_aw_picker (
      .request(aw_hit),
      .grant  (aw_grant),
      .valid  (aw_matched)
  );

  iocb_priority_picker #(
      .N(REGIONS)
  ) u_ar_picker (
      .request(ar_hit),
      .grant  (ar_grant),
      .valid  (ar_matched)
  );

  // TYPE SELECT
  function automatic [IOCB_RTYPE_WIDTH-1:0] granted_type;
    input [REGIONS-1:0] grant;
    input [REGIONS*IOCB_RTYPE_WIDTH-1:0] types;
    integer index;
    begin
      granted_type = {IOCB_RTYPE_WIDTH{1'b0}};
      for (index = 0; index < REGIONS; index = index + 1) begin
        granted_type = granted_type |
            (types[index*IOCB_RTYPE_WIDTH+:IOCB_RTYPE_WIDTH] & {IOCB_RTYPE_WIDTH{grant[index]}});
      end
    end
  endfunction

  assign aw_type = aw_matched ? granted_type(aw_grant, region_type_flat) : cfg_default_type;
  assign ar_type = ar_matched ? granted_type(ar_grant, region_type_flat) : cfg_default_type;

endmodule
