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
  localparam PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam LOW_PAGE_WIDTH = IOCB_APB_DATA_WIDTH - IOCB_PAGE_OFFSET;
  localparam HIGH_PAGE_WIDTH = PAGE_WIDTH - LOW_PAGE_WIDTH;
  localparam HIGH_ADDR_WIDTH = ADDR_WIDTH - IOCB_APB_DATA_WIDTH;
  localparam LIMIT_LSB = PAGE_WIDTH;
  localparam TYPE_LSB = 2 * PAGE_WIDTH;
  localparam ENABLE_BIT = 2 * PAGE_WIDTH + IOCB_RTYPE_WIDTH;
  localparam HOME_TABLE_WIDTH = IOCB_HOMES_MAX * IOCB_HOME_WIDTH;
  localparam [IOCB_TIMEOUT_WIDTH-1:0] TIMEOUT_RESET = 64;
  localparam INFO_ID_LSB = 8;
  localparam INFO_VALID_BIT = 31;
  localparam COUNT_STRIDE = 4;
  localparam MIN_DATA_WIDTH = 64;
  localparam WIDTH_CODE = $clog2(DATA_WIDTH / MIN_DATA_WIDTH);
  localparam BUILD_READ_LSB = 8;
  localparam BUILD_ID_LSB = 16;
  localparam BUILD_DATA_LSB = 20;
  localparam BUILD_REGIONS_LSB = 24;
  localparam [IOCB_APB_DATA_WIDTH-1:0] BUILD_VALUE = (WRITE_TRACKERS - 1) |
      ((READ_TRACKERS - 1) << BUILD_READ_LSB) |
      ((ID_WIDTH - 1) << BUILD_ID_LSB) |
      (WIDTH_CODE << BUILD_DATA_LSB) |
      (REGIONS << BUILD_REGIONS_LSB);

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

  // HOME TABLE RESET
  wire [HOME_TABLE_WIDTH-1:0] home_table_reset;

  genvar entry;
  generate
    for (entry = 0; entry < IOCB_HOMES_MAX; entry = entry + 1) begin : g_home_reset
      localparam [IOCB_HOME_WIDTH-1:0] HOME = entry % HOMES;

      assign home_table_reset[entry*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] = HOME;
    end
  endgenerate

  // STATE
  reg pready_reg;
  reg [IOCB_APB_DATA_WIDTH-1:0] prdata_reg;
  reg pslverr_reg;
  reg [IOCB_RTYPE_WIDTH-1:0] default_type_reg;
  reg poison_slverr_reg;
  reg [HOME_TABLE_WIDTH-1:0] home_table_reg;
  reg [IOCB_TIMEOUT_WIDTH-1:0] timeout_reg;
  reg [IOCB_ERR_TYPES-1:0] int_mask_reg;
  reg [REGIONS*REGION_CONFIG_WIDTH-1:0] regions_reg;
  reg [REGIONS*REGION_CONFIG_WIDTH-1:0] regions_next;

  // ADDRESS DECODE
  wire write_access;
  wire [REGIONS-1:0] base_low_select;
  wire [REGIONS-1:0] base_high_select;
  wire [REGIONS-1:0] limit_low_select;
  wire [REGIONS-1:0] limit_high_select;
  wire [IOCB_ERR_TYPES-1:0] count_select;

  assign write_access = s_apb_psel && s_apb_penable && s_apb_pwrite && pready_reg;

  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_region_decode
      localparam [IOCB_APB_ADDR_WIDTH-1:0] REGION_OFFSET =
          IOCB_REG_REGION + region * IOCB_REGION_STRIDE;

      assign base_low_select[region]   = s_apb_paddr == (REGION_OFFSET | IOCB_REGION_BASE_LO);
      assign base_high_select[region]  = s_apb_paddr == (REGION_OFFSET | IOCB_REGION_BASE_HI);
      assign limit_low_select[region]  = s_apb_paddr == (REGION_OFFSET | IOCB_REGION_LIMIT_LO);
      assign limit_high_select[region] = s_apb_paddr == (REGION_OFFSET | IOCB_REGION_LIMIT_HI);
    end
  endgenerate

  genvar count;
  generate
    for (count = 0; count < IOCB_ERR_TYPES; count = count + 1) begin : g_count_decode
      localparam [IOCB_APB_ADDR_WIDTH-1:0] COUNT_OFFSET = IOCB_REG_ERR_COUNT + count * COUNT_STRIDE;

      assign count_select[count] = s_apb_paddr == COUNT_OFFSET;
    end
  endgenerate

  // READ DATA
  reg [IOCB_APB_DATA_WIDTH-1:0] read_data;
  reg read_mapped;
  reg [REGION_CONFIG_WIDTH-1:0] region_config;
  integer read_region;
  integer error_type;

  always @* begin
    read_data   = {IOCB_APB_DATA_WIDTH{1'b0}};
    read_mapped = 1'b1;

    case (s_apb_paddr)
      IOCB_REG_ID: read_data = IOCB_BLOCK_ID;
      IOCB_REG_BUILD: read_data = BUILD_VALUE;
      IOCB_REG_CTRL: begin
        read_data[IOCB_CTRL_DEFAULT_TYPE_LSB+:IOCB_RTYPE_WIDTH] = default_type_reg;
        read_data[IOCB_CTRL_POISON_SLVERR_BIT] = poison_slverr_reg;
      end
      IOCB_REG_STATUS: read_data[0] = link_up;
      IOCB_REG_HOME_TABLE_LO: read_data = home_table_reg[IOCB_APB_DATA_WIDTH-1:0];
      IOCB_REG_HOME_TABLE_HI: read_data = home_table_reg[HOME_TABLE_WIDTH-1:IOCB_APB_DATA_WIDTH];
      IOCB_REG_TIMEOUT: read_data[IOCB_TIMEOUT_WIDTH-1:0] = timeout_reg;
      IOCB_REG_INT_STATUS: read_data[IOCB_ERR_TYPES-1:0] = int_status;
      IOCB_REG_INT_MASK: read_data[IOCB_ERR_TYPES-1:0] = int_mask_reg;
      IOCB_REG_ERR_ADDR_LO: read_data = log_addr[IOCB_APB_DATA_WIDTH-1:0];
      IOCB_REG_ERR_ADDR_HI:
      read_data[HIGH_ADDR_WIDTH-1:0] = log_addr[ADDR_WIDTH-1:IOCB_APB_DATA_WIDTH];
      IOCB_REG_ERR_INFO: begin
        read_data[IOCB_ERR_TYPE_WIDTH-1:0] = log_type;
        read_data[INFO_ID_LSB+:ID_WIDTH] = log_id;
        read_data[INFO_VALID_BIT] = log_valid;
      end
      IOCB_REG_ERR_TAG: read_data[IOCB_TAG_WIDTH-1:0] = log_tag;
      default: read_mapped = 1'b0;
    endcase

    for (error_type = 0; error_type < IOCB_ERR_TYPES; error_type = error_type + 1) begin
      if (count_select[error_type]) begin
        read_data[IOCB_ERR_COUNT_WIDTH-1:0] =
            err_counts[error_type*IOCB_ERR_COUNT_WIDTH+:IOCB_ERR_COUNT_WIDTH];
        read_mapped = 1'b1;
      end
    end

    for (read_region = 0; read_region < REGIONS; read_region = read_region + 1) begin
      region_config = regions_reg[read_region*REGION_CONFIG_WIDTH+:REGION_CONFIG_WIDTH];
      if (base_low_select[read_region]) begin
        read_data[IOCB_APB_DATA_WIDTH-1:IOCB_PAGE_OFFSET] = region_config[LOW_PAGE_WIDTH-1:0];
        read_data[IOCB_REGION_ENABLE_BIT] = region_config[ENABLE_BIT];
        read_data[IOCB_RTYPE_WIDTH-1:0] = region_config[TYPE_LSB+:IOCB_RTYPE_WIDTH];
        read_mapped = 1'b1;
      end
      if (base_high_select[read_region]) begin
        read_data[HIGH_PAGE_WIDTH-1:0] = region_config[LOW_PAGE_WIDTH+:HIGH_PAGE_WIDTH];
        read_mapped = 1'b1;
      end
      if (limit_low_select[read_region]) begin
        read_data[IOCB_APB_DATA_WIDTH-1:IOCB_PAGE_OFFSET] =
            region_config[LIMIT_LSB+:LOW_PAGE_WIDTH];
        read_mapped = 1'b1;
      end
      if (limit_high_select[read_region]) begin
        read_data[HIGH_PAGE_WIDTH-1:0] = region_config[LIMIT_LSB+LOW_PAGE_WIDTH+:HIGH_PAGE_WIDTH];
        read_mapped = 1'b1;
      end
    end
  end

  // REGION WRITES
  integer write_region;

  always @* begin
    regions_next = regions_reg;

    for (write_region = 0; write_region < REGIONS; write_region = write_region + 1) begin
      if (write_access && base_low_select[write_region]) begin
        regions_next[write_region*REGION_CONFIG_WIDTH+:LOW_PAGE_WIDTH] =
            s_apb_pwdata[IOCB_APB_DATA_WIDTH-1:IOCB_PAGE_OFFSET];
        regions_next[write_region*REGION_CONFIG_WIDTH+TYPE_LSB+:IOCB_RTYPE_WIDTH] =
            s_apb_pwdata[IOCB_RTYPE_WIDTH-1:0];
        regions_next[write_region*REGION_CONFIG_WIDTH+ENABLE_BIT] =
            s_apb_pwdata[IOCB_REGION_ENABLE_BIT];
      end
      if (write_access && base_high_select[write_region]) begin
        regions_next[write_region*REGION_CONFIG_WIDTH+LOW_PAGE_WIDTH+:HIGH_PAGE_WIDTH] =
            s_apb_pwdata[HIGH_PAGE_WIDTH-1:0];
      end
      if (write_access && limit_low_select[write_region]) begin
        regions_next[write_region*REGION_CONFIG_WIDTH+LIMIT_LSB+:LOW_PAGE_WIDTH] =
            s_apb_pwdata[IOCB_APB_DATA_WIDTH-1:IOCB_PAGE_OFFSET];
      end
      if (write_access && limit_high_select[write_region]) begin
        regions_next[write_region*REGION_CONFIG_WIDTH+LIMIT_LSB+LOW_PAGE_WIDTH+:HIGH_PAGE_WIDTH] =
            s_apb_pwdata[HIGH_PAGE_WIDTH-1:0];
      end
    end
  end

  // REGISTER WRITES
  always @(posedge clk) begin
    if (!rst_n) begin
      default_type_reg <= IOCB_RTYPE_COHERENT;
      poison_slverr_reg <= 1'b0;
      home_table_reg <= home_table_reset;
      timeout_reg <= TIMEOUT_RESET;
      int_mask_reg <= {IOCB_ERR_TYPES{1'b0}};
      regions_reg <= {(REGIONS * REGION_CONFIG_WIDTH) {1'b0}};
    end else begin
      regions_reg <= regions_next;
      if (write_access) begin
        case (s_apb_paddr)
          IOCB_REG_CTRL: begin
            default_type_reg  <= s_apb_pwdata[IOCB_CTRL_DEFAULT_TYPE_LSB+:IOCB_RTYPE_WIDTH];
            poison_slverr_reg <= s_apb_pwdata[IOCB_CTRL_POISON_SLVERR_BIT];
          end
          IOCB_REG_HOME_TABLE_LO: home_table_reg[IOCB_APB_DATA_WIDTH-1:0] <= s_apb_pwdata;
          IOCB_REG_HOME_TABLE_HI:
          home_table_reg[HOME_TABLE_WIDTH-1:IOCB_APB_DATA_WIDTH] <= s_apb_pwdata;
          IOCB_REG_TIMEOUT: timeout_reg <= s_apb_pwdata[IOCB_TIMEOUT_WIDTH-1:0];
          IOCB_REG_INT_MASK: int_mask_reg <= s_apb_pwdata[IOCB_ERR_TYPES-1:0];
          default: ;
        endcase
      end
    end
  end

  // APB RESPONSE
  // Read data is registered from the address of the setup phase, so the
  // access phase needs no wait state while the read mux stays off the
  // prdata output path.
  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      prdata_reg  <= {IOCB_APB_DATA_WIDTH{1'b0}};
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg <= 1'b1;
      if (s_apb_psel) begin
        prdata_reg  <= read_data;
        pslverr_reg <= !read_mapped;
      end
    end
  end

  assign s_apb_pready = pready_reg && rst_n;
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = pslverr_reg;

  // CLEAR PULSES
  // The pulses are combinational from the access phase so that INT_STATUS
  // and the log have changed by the setup phase of the next transfer.
  assign int_clear = (write_access && s_apb_paddr == IOCB_REG_INT_STATUS) ?
      s_apb_pwdata[IOCB_ERR_TYPES-1:0] : {IOCB_ERR_TYPES{1'b0}};
  assign log_clear = write_access && s_apb_paddr == IOCB_REG_ERR_INFO &&
      s_apb_pwdata[INFO_VALID_BIT];

  // CONFIGURATION
  assign cfg_regions = regions_reg;
  assign cfg_default_type = default_type_reg;
  assign cfg_home_table = home_table_reg;
  assign cfg_poison_slverr = poison_slverr_reg;
  assign cfg_timeout = timeout_reg;
  assign int_mask = int_mask_reg;

endmodule
