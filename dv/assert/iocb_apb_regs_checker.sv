module iocb_apb_regs_checker #(
    parameter int REGIONS = 8,
    parameter int CONFIG_WIDTH = 600,
    parameter int ERR_TYPES = 10
) (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic [ERR_TYPES-1:0] int_clear,
    input logic log_clear,
    input logic [CONFIG_WIDTH-1:0] config_state
);

  `include "iocb_defs.vh"

  localparam int INFO_VALID_BIT = 31;
  localparam int COUNT_STRIDE = 4;

  logic reset_seen;
  logic setup_phase;
  logic access_done;
  logic write_done;

  assign setup_phase = s_apb_psel && !s_apb_penable;
  assign access_done = s_apb_psel && s_apb_penable && s_apb_pready;
  assign write_done  = access_done && s_apb_pwrite;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // REGISTER MAP
  function automatic logic mapped(input logic [11:0] address);
    if (address inside {IOCB_REG_ID, IOCB_REG_BUILD, IOCB_REG_CTRL, IOCB_REG_STATUS,
                        IOCB_REG_HOME_TABLE_LO, IOCB_REG_HOME_TABLE_HI, IOCB_REG_TIMEOUT,
                        IOCB_REG_INT_STATUS, IOCB_REG_INT_MASK, IOCB_REG_ERR_ADDR_LO,
                        IOCB_REG_ERR_ADDR_HI, IOCB_REG_ERR_INFO, IOCB_REG_ERR_TAG}) begin
      return 1'b1;
    end
    if (int'(address) >= int'(IOCB_REG_ERR_COUNT) &&
        int'(address) < int'(IOCB_REG_ERR_COUNT) + COUNT_STRIDE * ERR_TYPES &&
        address[1:0] == 2'b00) begin
      return 1'b1;
    end
    if (int'(address) >= int'(IOCB_REG_REGION) &&
        int'(address) < int'(IOCB_REG_REGION) + IOCB_REGION_STRIDE * REGIONS &&
        address[1:0] == 2'b00) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // verilog_format: off
  // MASTER PROTOCOL
  enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable |-> $past(s_apb_psel))
  else $error("%m: access phase without a setup phase");

  setup_moves_to_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_phase |=> s_apb_psel && s_apb_penable)
  else $error("%m: setup phase not followed by an access phase");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !(s_apb_penable && s_apb_pready) |=>
      $stable(s_apb_paddr) && $stable(s_apb_pwrite) && $stable(s_apb_pwdata))
  else $error("%m: address, direction or write data changed inside a transfer");

  // READY
  ready_follows_reset :
  assert property (@(posedge clk) reset_seen |-> s_apb_pready == (rst_n && $past(rst_n)))
  else $error("%m: pready %0b with rst_n %0b now and %0b in the cycle before", s_apb_pready,
              rst_n, $past(rst_n));

  // RESPONSE
  error_for_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done |-> s_apb_pslverr == !mapped(s_apb_paddr))
  else $error("%m: pslverr %0b for offset %h", s_apb_pslverr, s_apb_paddr);

  read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_done && !s_apb_pwrite |-> !$isunknown(s_apb_prdata))
  else $error("%m: unknown read data at offset %h", s_apb_paddr);

  // SIDE EFFECTS
  interrupt_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      int_clear == ((write_done && s_apb_paddr == IOCB_REG_INT_STATUS) ?
                    s_apb_pwdata[ERR_TYPES-1:0] : '0))
  else $error("%m: int_clear %h outside a write of INT_STATUS", int_clear);

  log_clear_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_clear == (write_done && s_apb_paddr == IOCB_REG_ERR_INFO &&
                    s_apb_pwdata[INFO_VALID_BIT]))
  else $error("%m: log_clear %0b outside a write of ERR_INFO bit 31", log_clear);

  configuration_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !$past(write_done) && $past(rst_n) |-> $stable(config_state))
  else $error("%m: configuration changed without a register write");
  // verilog_format: on

endmodule

bind iocb_apb_regs iocb_apb_regs_checker #(
    .REGIONS(REGIONS),
    .CONFIG_WIDTH(REGIONS * REGION_CONFIG_WIDTH + IOCB_RTYPE_WIDTH + 1 +
                  IOCB_HOMES_MAX * IOCB_HOME_WIDTH + IOCB_TIMEOUT_WIDTH + IOCB_ERR_TYPES),
    .ERR_TYPES(IOCB_ERR_TYPES)
) u_apb_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .int_clear(int_clear),
    .log_clear(log_clear),
    .config_state({
      cfg_regions, cfg_default_type, cfg_poison_slverr, cfg_home_table, cfg_timeout, int_mask
    })
);
