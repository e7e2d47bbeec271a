// Fabric port capture and dispatch of inbound snoops, responses and data.
module iocb_fabric_port_dispatch #(
    parameter ADDR_WIDTH = 48,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    link_active,
    s_fab_snp_valid,
    s_fab_snp_opcode,
    s_fab_snp_id,
    s_fab_snp_home,
    s_fab_snp_addr,
    s_fab_rsp_valid,
    s_fab_rsp_opcode,
    s_fab_rsp_txn,
    s_fab_rsp_home,
    s_fab_rsp_class,
    s_fab_rsp_error,
    s_fab_dat_valid,
    s_fab_dat_txn,
    s_fab_dat_error,
    s_fab_dat_poison,
    s_fab_dat_data,
    snoop_credit_held,
    rsp_expected,
    dat_expected,
    link_error,
    credit_errors,
    snoop_arrive,
    rsp_in_free,
    dat_in_free,
    m_snp_valid,
    m_snp_opcode,
    m_snp_id,
    m_snp_home,
    m_snp_line,
    m_wrsp_valid,
    m_wrsp_opcode,
    m_wrsp_index,
    m_wrsp_error,
    m_rrsp_valid,
    m_rrsp_opcode,
    m_rrsp_index,
    m_rrsp_error,
    m_wdat_valid,
    m_wdat_index,
    m_wdat_data,
    m_wdat_poison,
    m_wdat_error,
    m_rdat_valid,
    m_rdat_index,
    m_rdat_data,
    m_rdat_poison,
    m_rdat_error,
    write_retry_valid,
    write_grant_valid,
    read_retry_valid,
    read_grant_valid,
    retry_home,
    retry_index,
    err_valid,
    err_type,
    err_line,
    err_count
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire link_active;
  input wire s_fab_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_fab_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_fab_snp_addr;
  input wire s_fab_rsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_rsp_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_rsp_txn;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_rsp_home;
  input wire s_fab_rsp_class;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_rsp_error;
  input wire s_fab_dat_valid;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_dat_txn;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_dat_error;
  input wire s_fab_dat_poison;
  input wire [IOCB_LINE_WIDTH-1:0] s_fab_dat_data;
  input wire snoop_credit_held;
  input wire rsp_expected;
  input wire dat_expected;
  input wire link_error;
  input wire [IOCB_CREDIT_ERRORS-1:0] credit_errors;
  output wire snoop_arrive;
  output wire rsp_in_free;
  output wire dat_in_free;
  output wire m_snp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_snp_opcode;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_snp_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_snp_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_snp_line;
  output wire m_wrsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wrsp_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wrsp_index;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_wrsp_error;
  output wire m_rrsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_rrsp_opcode;
  output wire [RT_INDEX_WIDTH-1:0] m_rrsp_index;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_rrsp_error;
  output wire m_wdat_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_wdat_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_wdat_data;
  output wire m_wdat_poison;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_wdat_error;
  output wire m_rdat_valid;
  output wire [RT_INDEX_WIDTH-1:0] m_rdat_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_rdat_data;
  output wire m_rdat_poison;
  output wire [IOCB_FAB_ERROR_WIDTH-1:0] m_rdat_error;
  output wire write_retry_valid;
  output wire write_grant_valid;
  output wire read_retry_valid;
  output wire read_grant_valid;
  output wire [IOCB_HOME_WIDTH-1:0] retry_home;
  output wire [RT_INDEX_WIDTH-1:0] retry_index;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [IOCB_FP_ERROR_COUNT_WIDTH-1:0] err_count;

  // SNOOP DECODE
  // A snoop with an undefined opcode is still passed on, because it must be
  // answered SNOOP_INVALID. Only a snoop without a credit is dropped.
  wire snoop_opcode_known;
  wire snoop_accept;
  wire snoop_error;

  assign snoop_arrive = link_active & s_fab_snp_valid;
  assign snoop_opcode_known = (s_fab_snp_opcode == IOCB_SNP_INVALIDATE)
                            | (s_fab_snp_opcode == IOCB_SNP_SHARE);
  assign snoop_accept = snoop_arrive & snoop_credit_held;
  assign snoop_error = snoop_arrive & ~(snoop_credit_held & snoop_opcode_known);

  // RESPONSE DECODE
  wire rsp_arrive;
  wire rsp_read;
  wire [RT_INDEX_WIDTH-1:0] rsp_index;
  wire rsp_retry;
  wire rsp_credit_grant;
  wire rsp_to_write;
  wire rsp_to_read;
  wire rsp_error;

  assign rsp_arrive = link_active & s_fab_rsp_valid;
  assign rsp_read = s_fab_rsp_txn[IOCB_TXN_READ_BIT];
  assign rsp_index = s_fab_rsp_txn[RT_INDEX_WIDTH-1:0];
  assign rsp_retry = s_fab_rsp_opcode == IOCB_RSP_RETRY;
  assign rsp_credit_grant = s_fab_rsp_opcode == IOCB_RSP_CREDIT_GRANT;
  assign rsp_to_write = rsp_arrive & ~rsp_read & rsp_expected;
  assign rsp_to_read = rsp_arrive & rsp_read & rsp_expected;
  assign rsp_error = rsp_arrive & ~rsp_expected & ~rsp_credit_grant;

  // DATA DECODE
  wire dat_arrive;
  wire dat_read;
  wire [RT_INDEX_WIDTH-1:0] dat_index;
  wire dat_to_write;
  wire dat_to_read;
  wire dat_error;

  assign dat_arrive = link_active & s_fab_dat_valid;
  assign dat_read = s_fab_dat_txn[IOCB_TXN_READ_BIT];
  assign dat_index = s_fab_dat_txn[RT_INDEX_WIDTH-1:0];
  assign dat_to_write = dat_arrive & ~dat_read & dat_expected;
  assign dat_to_read = dat_arrive & dat_read & dat_expected;
  assign dat_error = dat_arrive & ~dat_expected;

  // PROTOCOL ERRORS
  // Every error of a cycle is counted, while the log takes one line.
  localparam ERROR_SOURCES = 4 + IOCB_CREDIT_ERRORS;

  wire [ERROR_SOURCES-1:0] error_sources;
  reg [IOCB_FP_ERROR_COUNT_WIDTH-1:0] error_count;
  integer source;

  assign error_sources = {snoop_error, rsp_error, dat_error, link_error, credit_errors};

  always @* begin
    error_count = {IOCB_FP_ERROR_COUNT_WIDTH{1'b0}};
    for (source = 0; source < ERROR_SOURCES; source = source + 1) begin
      error_count = error_count + {{(IOCB_FP_ERROR_COUNT_WIDTH - 1) {1'b0}}, error_sources[source]};
    end
  end

  // DISPATCH REGISTERS
  reg snp_valid_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] snp_opcode_reg;
  reg [IOCB_SNOOP_ID_WIDTH-1:0] snp_id_reg;
  reg [IOCB_HOME_WIDTH-1:0] snp_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] snp_line_reg;

  reg rsp_entry_reg;
  reg wrsp_valid_reg;
  reg rrsp_valid_reg;
  reg write_retry_reg;
  reg write_grant_reg;
  reg read_retry_reg;
  reg read_grant_reg;
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] rsp_opcode_reg;
  reg [RT_INDEX_WIDTH-1:0] rsp_index_reg;
  reg [IOCB_HOME_WIDTH-1:0] rsp_home_reg;
  reg [IOCB_FAB_ERROR_WIDTH-1:0] rsp_error_reg;

  reg dat_entry_reg;
  reg wdat_valid_reg;
  reg rdat_valid_reg;
  reg [RT_INDEX_WIDTH-1:0] dat_index_reg;
  reg [IOCB_LINE_WIDTH-1:0] dat_data_reg;
  reg dat_poison_reg;
  reg [IOCB_FAB_ERROR_WIDTH-1:0] dat_error_reg;

  reg err_valid_reg;
  reg [LINE_ADDR_WIDTH-1:0] err_line_reg;
  reg [IOCB_FP_ERROR_COUNT_WIDTH-1:0] err_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_reg   <= 1'b0;
      rsp_entry_reg   <= 1'b0;
      wrsp_valid_reg  <= 1'b0;
      rrsp_valid_reg  <= 1'b0;
      write_retry_reg <= 1'b0;
      write_grant_reg <= 1'b0;
      read_retry_reg  <= 1'b0;
      read_grant_reg  <= 1'b0;
      dat_entry_reg   <= 1'b0;
      wdat_valid_reg  <= 1'b0;
      rdat_valid_reg  <= 1'b0;
      err_valid_reg   <= 1'b0;
      err_count_reg   <= {IOCB_FP_ERROR_COUNT_WIDTH{1'b0}};
    end else begin
      snp_valid_reg   <= snoop_accept;
      rsp_entry_reg   <= rsp_arrive;
      wrsp_valid_reg  <= rsp_to_write;
      rrsp_valid_reg  <= rsp_to_read;
      write_retry_reg <= rsp_to_write & rsp_retry;
      write_grant_reg <= rsp_arrive & rsp_credit_grant & (s_fab_rsp_class == IOCB_CLASS_WRITE);
      read_retry_reg  <= rsp_to_read & rsp_retry;
      read_grant_reg  <= rsp_arrive & rsp_credit_grant & (s_fab_rsp_class == IOCB_CLASS_READ);
      dat_entry_reg   <= dat_arrive;
      wdat_valid_reg  <= dat_to_write;
      rdat_valid_reg  <= dat_to_read;
      err_valid_reg   <= |error_sources;
      err_count_reg   <= error_count;
    end
  end

  // PAYLOAD REGISTERS
  always @(posedge clk) begin
    if (snoop_accept) begin
      snp_opcode_reg <= s_fab_snp_opcode;
      snp_id_reg <= s_fab_snp_id;
      snp_home_reg <= s_fab_snp_home;
      snp_line_reg <= s_fab_snp_addr;
    end

    if (rsp_arrive) begin
      rsp_opcode_reg <= s_fab_rsp_opcode;
      rsp_index_reg  <= rsp_index;
      rsp_home_reg   <= s_fab_rsp_home;
      rsp_error_reg  <= s_fab_rsp_error;
    end

    if (dat_arrive) begin
      dat_index_reg  <= dat_index;
      dat_data_reg   <= s_fab_dat_data;
      dat_poison_reg <= s_fab_dat_poison;
      dat_error_reg  <= s_fab_dat_error;
    end

    err_line_reg <= snoop_error ? s_fab_snp_addr : {LINE_ADDR_WIDTH{1'b0}};
  end

  // OUTPUTS
  assign m_snp_valid = snp_valid_reg;
  assign m_snp_opcode = snp_opcode_reg;
  assign m_snp_id = snp_id_reg;
  assign m_snp_home = snp_home_reg;
  assign m_snp_line = snp_line_reg;

  assign m_wrsp_valid = wrsp_valid_reg;
  assign m_wrsp_opcode = rsp_opcode_reg;
  assign m_wrsp_index = rsp_index_reg[WT_INDEX_WIDTH-1:0];
  assign m_wrsp_error = rsp_error_reg;
  assign m_rrsp_valid = rrsp_valid_reg;
  assign m_rrsp_opcode = rsp_opcode_reg;
  assign m_rrsp_index = rsp_index_reg;
  assign m_rrsp_error = rsp_error_reg;

  assign m_wdat_valid = wdat_valid_reg;
  assign m_wdat_index = dat_index_reg[WT_INDEX_WIDTH-1:0];
  assign m_wdat_data = dat_data_reg;
  assign m_wdat_poison = dat_poison_reg;
  assign m_wdat_error = dat_error_reg;
  assign m_rdat_valid = rdat_valid_reg;
  assign m_rdat_index = dat_index_reg;
  assign m_rdat_data = dat_data_reg;
  assign m_rdat_poison = dat_poison_reg;
  assign m_rdat_error = dat_error_reg;

  assign write_retry_valid = write_retry_reg;
  assign write_grant_valid = write_grant_reg;
  assign read_retry_valid = read_retry_reg;
  assign read_grant_valid = read_grant_reg;
  assign retry_home = rsp_home_reg;
  assign retry_index = rsp_index_reg;

  assign rsp_in_free = rsp_entry_reg;
  assign dat_in_free = dat_entry_reg;

  assign err_valid = err_valid_reg;
  assign err_type = IOCB_ERR_PROTOCOL;
  assign err_line = err_line_reg;
  assign err_count = err_count_reg;

endmodule
