// Fabric port credit counters, reserves and credit returns.
module iocb_fabric_port_credits #(
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    link_active,
    m_fab_rreq_credit,
    m_fab_wreq_credit,
    m_fab_dat_credit,
    m_fab_rsp_credit,
    rreq_send,
    wreq_send,
    dat_send,
    dat_send_reserved,
    rsp_send,
    rreq_available,
    rreq_spare,
    wreq_available,
    dat_available,
    dat_unreserved_available,
    dat_unreserved_count,
    rsp_available,
    rsp_unreserved_available,
    credit_errors,
    snoop_arrive,
    snoop_credit_held,
    snp_retire_valid,
    snp_retire_held,
    rsp_in_free,
    dat_in_free,
    s_fab_snp_credit,
    s_fab_rsp_credit,
    s_fab_dat_credit
);

  `include "iocb_defs.vh"

  localparam CREDIT_WIDTH = IOCB_CREDIT_WIDTH;
  localparam SNOOP_COUNT_WIDTH = $clog2(SNOOP_DEPTH + 1);
  localparam BALANCE_WIDTH = $clog2(2 * SNOOP_DEPTH + 1);
  localparam SUM_WIDTH = CREDIT_WIDTH + 1;
  localparam RSP_IN_WIDTH = $clog2(IOCB_RSP_IN_CREDITS + 1);
  localparam DAT_IN_WIDTH = $clog2(IOCB_DAT_IN_CREDITS + 1);

  localparam [CREDIT_WIDTH-1:0] RESERVE = SNOOP_DEPTH;
  localparam [CREDIT_WIDTH-1:0] CREDIT_MAX = {CREDIT_WIDTH{1'b1}};
  localparam [SUM_WIDTH-1:0] RESERVE_SUM = SNOOP_DEPTH;
  localparam [SNOOP_COUNT_WIDTH-1:0] SNOOP_CREDITS = SNOOP_DEPTH;
  localparam [BALANCE_WIDTH-1:0] BALANCE_ZERO = SNOOP_DEPTH;
  localparam [RSP_IN_WIDTH-1:0] RSP_IN_CREDITS = IOCB_RSP_IN_CREDITS;
  localparam [DAT_IN_WIDTH-1:0] DAT_IN_CREDITS = IOCB_DAT_IN_CREDITS;

  input wire clk;
  input wire rst_n;
  input wire link_active;
  input wire m_fab_rreq_credit;
  input wire m_fab_wreq_credit;
  input wire m_fab_dat_credit;
  input wire m_fab_rsp_credit;
  input wire rreq_send;
  input wire wreq_send;
  input wire dat_send;
  input wire dat_send_reserved;
  input wire rsp_send;
  output wire rreq_available;
  output wire rreq_spare;  // a second read-lane credit in hand
  output wire wreq_available;
  output wire dat_available;
  output wire dat_unreserved_available;
  output wire [IOCB_CREDIT_WIDTH-1:0] dat_unreserved_count;
  output wire rsp_available;
  output wire rsp_unreserved_available;
  output wire [IOCB_CREDIT_ERRORS-1:0] credit_errors;
  input wire snoop_arrive;
  output wire snoop_credit_held;
  input wire snp_retire_valid;
  input wire snp_retire_held;
  input wire rsp_in_free;
  input wire dat_in_free;
  output wire s_fab_snp_credit;
  output wire s_fab_rsp_credit;
  output wire s_fab_dat_credit;

  // OUTBOUND CREDITS
  reg [CREDIT_WIDTH-1:0] rreq_count_reg;
  reg [CREDIT_WIDTH-1:0] rreq_count_next;
  reg [CREDIT_WIDTH-1:0] wreq_count_reg;
  reg [CREDIT_WIDTH-1:0] wreq_count_next;
  reg [CREDIT_WIDTH-1:0] dat_count_reg;
  reg [CREDIT_WIDTH-1:0] dat_count_next;
  reg [CREDIT_WIDTH-1:0] rsp_count_reg;
  reg [CREDIT_WIDTH-1:0] rsp_count_next;

  // SNOOP CREDITS
  reg [SNOOP_COUNT_WIDTH-1:0] snoop_owed_reg;  // retired, not yet returned
  reg [SNOOP_COUNT_WIDTH-1:0] snoop_owed_next;
  reg [SNOOP_COUNT_WIDTH-1:0] snoop_home_reg;  // returned, not yet used
  reg [SNOOP_COUNT_WIDTH-1:0] snoop_home_next;
  reg [BALANCE_WIDTH-1:0] held_balance_reg;
  reg [BALANCE_WIDTH-1:0] held_balance_next;
  reg snoop_credit_reg;

  // INBOUND CREDIT RETURNS
  reg [RSP_IN_WIDTH-1:0] rsp_in_owed_reg;
  reg [RSP_IN_WIDTH-1:0] rsp_in_owed_next;
  reg [RSP_IN_WIDTH:0] rsp_in_total;
  reg rsp_in_credit_reg;
  reg rsp_in_credit_next;
  reg [DAT_IN_WIDTH-1:0] dat_in_owed_reg;
  reg [DAT_IN_WIDTH-1:0] dat_in_owed_next;
  reg [DAT_IN_WIDTH:0] dat_in_total;
  reg dat_in_credit_reg;
  reg dat_in_credit_next;

  wire snoop_taken;
  wire snoop_owed_any;
  wire [SUM_WIDTH-1:0] owed_wide;
  wire [SUM_WIDTH-1:0] balance_wide;
  wire [SUM_WIDTH-1:0] dat_cover;
  wire [SUM_WIDTH-1:0] rsp_cover;
  wire snoop_release;

  // COUNTER STEP
  function automatic [CREDIT_WIDTH-1:0] step;
    input [CREDIT_WIDTH-1:0] count;
    input returned;
    input consumed;
    begin
      case ({
        returned, consumed
      })
        2'b10:   step = count + 1'b1;
        2'b01:   step = count - 1'b1;
        default: step = count;
      endcase
    end
  endfunction

  // A pulse that would carry a full counter over is dropped and reported.
  wire rreq_overflow;
  wire wreq_overflow;
  wire dat_overflow;
  wire rsp_overflow;

  assign rreq_overflow = m_fab_rreq_credit & ~rreq_send & (rreq_count_reg == CREDIT_MAX);
  assign wreq_overflow = m_fab_wreq_credit & ~wreq_send & (wreq_count_reg == CREDIT_MAX);
  assign dat_overflow = m_fab_dat_credit & ~dat_send & (dat_count_reg == CREDIT_MAX);
  assign rsp_overflow = m_fab_rsp_credit & ~rsp_send & (rsp_count_reg == CREDIT_MAX);
  assign credit_errors = {IOCB_CREDIT_ERRORS{link_active}} &
      {rreq_overflow, wreq_overflow, dat_overflow, rsp_overflow};

  always @* begin
    rreq_count_next = step(rreq_count_reg, m_fab_rreq_credit & ~rreq_overflow, rreq_send);
    wreq_count_next = step(wreq_count_reg, m_fab_wreq_credit & ~wreq_overflow, wreq_send);
    dat_count_next  = step(dat_count_reg, m_fab_dat_credit & ~dat_overflow, dat_send);
    rsp_count_next  = step(rsp_count_reg, m_fab_rsp_credit & ~rsp_overflow, rsp_send);

    if (!link_active) begin
      rreq_count_next = {CREDIT_WIDTH{1'b0}};
      wreq_count_next = {CREDIT_WIDTH{1'b0}};
      dat_count_next  = {CREDIT_WIDTH{1'b0}};
      rsp_count_next  = {CREDIT_WIDTH{1'b0}};
    end
  end

  assign rreq_available = rreq_count_reg != {CREDIT_WIDTH{1'b0}};
  assign rreq_spare = rreq_count_reg > {{(CREDIT_WIDTH - 1) {1'b0}}, 1'b1};
  assign wreq_available = wreq_count_reg != {CREDIT_WIDTH{1'b0}};
  assign dat_available = dat_count_reg != {CREDIT_WIDTH{1'b0}};
  assign dat_unreserved_available = dat_count_reg > RESERVE;
  assign dat_unreserved_count = dat_unreserved_available ? dat_count_reg - RESERVE :
      {CREDIT_WIDTH{1'b0}};
  assign rsp_available = rsp_count_reg != {CREDIT_WIDTH{1'b0}};
  assign rsp_unreserved_available = rsp_count_reg > RESERVE;

  // SNOOP CREDIT RELEASE
  // held_balance_reg is held retires minus reserved write-backs, offset by
  // SNOOP_DEPTH so that it stays unsigned. A credit goes back to the home
  // only if the reserved data-out and response-out credits in hand still
  // cover every snoop that could then arrive or is still owed a write-back.
  assign snoop_taken = snoop_arrive & snoop_credit_held;
  assign snoop_owed_any = snoop_owed_reg != {SNOOP_COUNT_WIDTH{1'b0}};
  assign owed_wide = {{(SUM_WIDTH - SNOOP_COUNT_WIDTH) {1'b0}}, snoop_owed_reg};
  assign balance_wide = {{(SUM_WIDTH - BALANCE_WIDTH) {1'b0}}, held_balance_reg};
  assign dat_cover = {1'b0, dat_count_reg} + owed_wide;
  assign rsp_cover = {1'b0, rsp_count_reg} + owed_wide;
  assign snoop_release = link_active
                       & snoop_owed_any
                       & (owed_wide + RESERVE_SUM > balance_wide)
                       & (dat_cover > balance_wide)
                       & (rsp_cover > RESERVE_SUM);

  always @* begin
    snoop_owed_next   = snoop_owed_reg;
    snoop_home_next   = snoop_home_reg;
    held_balance_next = held_balance_reg;

    if (snp_retire_valid) begin
      snoop_owed_next = snoop_owed_next + 1'b1;
    end
    if (snoop_release) begin
      snoop_owed_next = snoop_owed_next - 1'b1;
      snoop_home_next = snoop_home_next + 1'b1;
    end
    if (snoop_taken) begin
      snoop_home_next = snoop_home_next - 1'b1;
    end

    // The home forgets its snoop credits when the link drops.
    if (!link_active) begin
      snoop_owed_next = snoop_owed_next + snoop_home_reg;
      snoop_home_next = {SNOOP_COUNT_WIDTH{1'b0}};
    end

    case ({
      snp_retire_valid & snp_retire_held, dat_send & dat_send_reserved
    })
      2'b10:   held_balance_next = held_balance_reg + 1'b1;
      2'b01:   held_balance_next = held_balance_reg - 1'b1;
      default: held_balance_next = held_balance_reg;
    endcase
  end

  assign snoop_credit_held = snoop_home_reg != {SNOOP_COUNT_WIDTH{1'b0}};

  // INBOUND RETURNS
  always @* begin
    rsp_in_total = {1'b0, rsp_in_owed_reg} + rsp_in_free;
    rsp_in_credit_next = rsp_in_total != {(RSP_IN_WIDTH + 1) {1'b0}};
    rsp_in_owed_next = rsp_in_total[RSP_IN_WIDTH-1:0] - rsp_in_credit_next;

    dat_in_total = {1'b0, dat_in_owed_reg} + dat_in_free;
    dat_in_credit_next = dat_in_total != {(DAT_IN_WIDTH + 1) {1'b0}};
    dat_in_owed_next = dat_in_total[DAT_IN_WIDTH-1:0] - dat_in_credit_next;

    if (!link_active) begin
      rsp_in_credit_next = 1'b0;
      rsp_in_owed_next   = RSP_IN_CREDITS;
      dat_in_credit_next = 1'b0;
      dat_in_owed_next   = DAT_IN_CREDITS;
    end
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      rreq_count_reg <= {CREDIT_WIDTH{1'b0}};
      wreq_count_reg <= {CREDIT_WIDTH{1'b0}};
      dat_count_reg <= {CREDIT_WIDTH{1'b0}};
      rsp_count_reg <= {CREDIT_WIDTH{1'b0}};
      snoop_owed_reg <= SNOOP_CREDITS;
      snoop_home_reg <= {SNOOP_COUNT_WIDTH{1'b0}};
      held_balance_reg <= BALANCE_ZERO;
      snoop_credit_reg <= 1'b0;
      rsp_in_owed_reg <= RSP_IN_CREDITS;
      rsp_in_credit_reg <= 1'b0;
      dat_in_owed_reg <= DAT_IN_CREDITS;
      dat_in_credit_reg <= 1'b0;
    end else begin
      rreq_count_reg <= rreq_count_next;
      wreq_count_reg <= wreq_count_next;
      dat_count_reg <= dat_count_next;
      rsp_count_reg <= rsp_count_next;
      snoop_owed_reg <= snoop_owed_next;
      snoop_home_reg <= snoop_home_next;
      held_balance_reg <= held_balance_next;
      snoop_credit_reg <= snoop_release;
      rsp_in_owed_reg <= rsp_in_owed_next;
      rsp_in_credit_reg <= rsp_in_credit_next;
      dat_in_owed_reg <= dat_in_owed_next;
      dat_in_credit_reg <= dat_in_credit_next;
    end
  end

  assign s_fab_snp_credit = snoop_credit_reg && rst_n;
  assign s_fab_rsp_credit = rsp_in_credit_reg && rst_n;
  assign s_fab_dat_credit = dat_in_credit_reg && rst_n;

endmodule
