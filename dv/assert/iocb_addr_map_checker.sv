module iocb_addr_map_checker #(
    parameter int ADDR_WIDTH = 48,
    parameter int REGIONS = 8,
    parameter int REGION_CONFIG_WIDTH = 75,
    parameter int RTYPE_WIDTH = 2
) (
    input logic [REGIONS*REGION_CONFIG_WIDTH-1:0] cfg_regions,
    input logic [RTYPE_WIDTH-1:0] cfg_default_type,
    input logic [ADDR_WIDTH-1:0] aw_addr,
    input logic [RTYPE_WIDTH-1:0] aw_type,
    input logic [ADDR_WIDTH-1:0] ar_addr,
    input logic [RTYPE_WIDTH-1:0] ar_type
);

  `include "iocb_defs.vh"

  localparam int PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam int LIMIT_LSB = PAGE_WIDTH;
  localparam int TYPE_LSB = 2 * PAGE_WIDTH;
  localparam int ENABLE_BIT = TYPE_LSB + IOCB_RTYPE_WIDTH;

  // REFERENCE LOOKUP
  function automatic logic [IOCB_RTYPE_WIDTH-1:0] expected_type(
      input logic [ADDR_WIDTH-1:0] address);
    logic [PAGE_WIDTH-1:0] page;
    logic [REGION_CONFIG_WIDTH-1:0] region_config;
    page = address[ADDR_WIDTH-1:IOCB_PAGE_OFFSET];
    for (int region = 0; region < REGIONS; region++) begin
      region_config = cfg_regions[region*REGION_CONFIG_WIDTH+:REGION_CONFIG_WIDTH];
      if (region_config[ENABLE_BIT] &&
          page >= region_config[PAGE_WIDTH-1:0] &&
          page <= region_config[LIMIT_LSB+:PAGE_WIDTH]) begin
        return region_config[TYPE_LSB+:IOCB_RTYPE_WIDTH];
      end
    end
    return cfg_default_type;
  endfunction

  // LOOKUP RESULTS
  // verilog_format: off
  always_comb begin
    if (!$isunknown({cfg_regions, cfg_default_type, aw_addr})) begin
      aw_matches :
      assert final (aw_type == expected_type(aw_addr))
      else $error("%m: AW address %h gives type %0d, expected %0d",
                  aw_addr, aw_type, expected_type(aw_addr));
    end
  end

  always_comb begin
    if (!$isunknown({cfg_regions, cfg_default_type, ar_addr})) begin
      ar_matches :
      assert final (ar_type == expected_type(ar_addr))
      else $error("%m: AR address %h gives type %0d, expected %0d",
                  ar_addr, ar_type, expected_type(ar_addr));
    end
  end
  // verilog_format: on

endmodule

bind iocb_addr_map iocb_addr_map_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .REGIONS(REGIONS),
    .REGION_CONFIG_WIDTH(REGION_CONFIG_WIDTH),
    .RTYPE_WIDTH(IOCB_RTYPE_WIDTH)
) u_addr_map_checker (
    .cfg_regions(cfg_regions),
    .cfg_default_type(cfg_default_type),
    .aw_addr(aw_addr),
    .aw_type(aw_type),
    .ar_addr(ar_addr),
    .ar_type(ar_type)
);
