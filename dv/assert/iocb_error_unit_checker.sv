module iocb_error_unit_checker #(
    parameter int ADDR_WIDTH = 48,
    parameter int ID_WIDTH = 8,
    parameter int ERR_TYPES = 10,
    parameter int TYPE_WIDTH = 4,
    parameter int COUNT_WIDTH = 16,
    parameter int TIMEOUT_WIDTH = 16,
    parameter int TAG_WIDTH = 16,
    parameter int WT_COUNT_WIDTH = 9,
    parameter int FP_COUNT_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic fe_err_valid,
    input logic [TYPE_WIDTH-1:0] fe_err_type,
    input logic [ADDR_WIDTH-1:0] fe_err_addr,
    input logic [ID_WIDTH-1:0] fe_err_id,
    input logic [TAG_WIDTH-1:0] fe_err_tag,
    input logic wt_err_valid,
    input logic [TYPE_WIDTH-1:0] wt_err_type,
    input logic [ADDR_WIDTH-7:0] wt_err_line,
    input logic [ID_WIDTH-1:0] wt_err_id,
    input logic [TAG_WIDTH-1:0] wt_err_tag,
    input logic [ERR_TYPES*WT_COUNT_WIDTH-1:0] wt_err_counts,
    input logic rt_err_valid,
    input logic [TYPE_WIDTH-1:0] rt_err_type,
    input logic [ADDR_WIDTH-7:0] rt_err_line,
    input logic [ID_WIDTH-1:0] rt_err_id,
    input logic [TAG_WIDTH-1:0] rt_err_tag,
    input logic fp_err_valid,
    input logic [TYPE_WIDTH-1:0] fp_err_type,
    input logic [ADDR_WIDTH-7:0] fp_err_line,
    input logic [FP_COUNT_WIDTH-1:0] fp_err_count,
    input logic [TIMEOUT_WIDTH-1:0] cfg_timeout,
    input logic [ERR_TYPES-1:0] int_mask,
    input logic [ERR_TYPES-1:0] int_clear,
    input logic log_clear,
    input logic timeout_tick,
    input logic [ERR_TYPES-1:0] int_status,
    input logic log_valid,
    input logic [TYPE_WIDTH-1:0] log_type,
    input logic [ADDR_WIDTH-1:0] log_addr,
    input logic [ID_WIDTH-1:0] log_id,
    input logic [TAG_WIDTH-1:0] log_tag,
    input logic [ERR_TYPES*COUNT_WIDTH-1:0] err_counts,
    input logic irq
);

  localparam int TICK_PRESCALE = 256;
  localparam logic [COUNT_WIDTH-1:0] SATURATED = '1;

  logic reset_seen;
  logic [ERR_TYPES-1:0] arrived;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    arrived = '0;
    if (fe_err_valid && int'(fe_err_type) < ERR_TYPES) arrived[fe_err_type] = 1'b1;
    for (int error_type = 0; error_type < ERR_TYPES; error_type++)
      if (wt_err_counts[error_type*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] != '0) arrived[error_type] = 1'b1;
    if (rt_err_valid && int'(rt_err_type) < ERR_TYPES) arrived[rt_err_type] = 1'b1;
    if (fp_err_valid && int'(fp_err_type) < ERR_TYPES) arrived[fp_err_type] = 1'b1;
  end

  // verilog_format: off
  // EVENT TYPES
  types_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fe_err_valid || int'(fe_err_type) < ERR_TYPES) && (!wt_err_valid || int'(wt_err_type) < ERR_TYPES) &&
      (!rt_err_valid || int'(rt_err_type) < ERR_TYPES) && (!fp_err_valid || int'(fp_err_type) < ERR_TYPES))
  else $error("%m: error event with a type outside the %0d known types", ERR_TYPES);

  // INTERRUPT STATUS
  // Status, log and counts trail the events by the two stages of the unit. A
  // new error of a type wins over a clear of that type in the same cycle.
  status_update :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) && $past(rst_n, 2) |->
      int_status == (($past(int_status) & ~$past(int_clear)) | $past(arrived, 2)))
  else $error("%m: INT_STATUS %h after %h with clear %h and errors %h", int_status,
              $past(int_status), $past(int_clear), $past(arrived, 2));

  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) |-> irq == |($past(int_status) & $past(int_mask)))
  else $error("%m: irq %0b does not follow INT_STATUS and INT_MASK", irq);

  irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("%m: irq high with rst_n low");

  // LOG
  log_holds_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_valid && !log_clear |=> log_valid && $stable(log_type) && $stable(log_addr) &&
                                  $stable(log_id) && $stable(log_tag))
  else $error("%m: error log changed while valid and not cleared");

  log_fills_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) && $past(rst_n, 2) && $rose(log_valid) |-> $past(arrived != '0, 2))
  else $error("%m: error log filled without an error");

  log_keeps_late_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) && $past(rst_n, 2) && $past(arrived != '0, 2) |-> log_valid)
  else $error("%m: error log empty after an error");
  // verilog_format: on

  // LOG CONTENTS
  // The log takes the fields of the first report of a cycle, in the order
  // front end, write tracker, read tracker, fabric port, as its reporter sent
  // them. The tracker and fabric port addresses are line addresses.
  logic first_valid;
  logic [TYPE_WIDTH-1:0] first_type;
  logic [ADDR_WIDTH-1:0] first_addr;
  logic [ID_WIDTH-1:0] first_id;
  logic [TAG_WIDTH-1:0] first_tag;
  logic staged_valid;
  logic [TYPE_WIDTH-1:0] staged_type;
  logic [ADDR_WIDTH-1:0] staged_addr;
  logic [ID_WIDTH-1:0] staged_id;
  logic [TAG_WIDTH-1:0] staged_tag;
  logic model_valid;
  logic [TYPE_WIDTH-1:0] model_type;
  logic [ADDR_WIDTH-1:0] model_addr;
  logic [ID_WIDTH-1:0] model_id;
  logic [TAG_WIDTH-1:0] model_tag;

  always_comb begin
    first_valid = fe_err_valid || wt_err_valid || rt_err_valid || fp_err_valid;
    first_type = fp_err_type;
    first_addr = {fp_err_line, 6'h0};
    first_id = '0;
    first_tag = '0;
    if (fe_err_valid) begin
      first_type = fe_err_type;
      first_addr = fe_err_addr;
      first_id = fe_err_id;
      first_tag = fe_err_tag;
    end else if (wt_err_valid) begin
      first_type = wt_err_type;
      first_addr = {wt_err_line, 6'h0};
      first_id = wt_err_id;
      first_tag = wt_err_tag;
    end else if (rt_err_valid) begin
      first_type = rt_err_type;
      first_addr = {rt_err_line, 6'h0};
      first_id = rt_err_id;
      first_tag = rt_err_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
      model_valid <= 1'b0;
      model_type <= '0;
      model_addr <= '0;
      model_id <= '0;
      model_tag <= '0;
    end else begin
      if (reset_seen) begin
        log_contents :
        assert (log_valid == model_valid && log_type == model_type && log_addr == model_addr &&
                log_id == model_id && log_tag == model_tag)
        else
          $error(
              "%m: log valid %0b type %0d address %h ID %h tag %h, expected %0b %0d %h %h %h",
              log_valid,
              log_type,
              log_addr,
              log_id,
              log_tag,
              model_valid,
              model_type,
              model_addr,
              model_id,
              model_tag
          );
      end
      staged_valid <= first_valid;
      staged_type <= first_type;
      staged_addr <= first_addr;
      staged_id <= first_id;
      staged_tag <= first_tag;
      if (staged_valid && (!model_valid || log_clear)) begin
        model_valid <= 1'b1;
        model_type <= staged_type;
        model_addr <= staged_addr;
        model_id <= staged_id;
        model_tag <= staged_tag;
      end else if (log_clear) begin
        model_valid <= 1'b0;
        model_type <= '0;
        model_addr <= '0;
        model_id <= '0;
        model_tag <= '0;
      end
    end
  end

  // COUNTERS
  // The counts are checked procedurally, because $past inside a generate
  // loop returns wrong history in Verilator 5.052. Write tracker and fabric
  // port errors come as counts per cycle, and a fabric port report stands
  // for at least one error.
  int events[ERR_TYPES];
  int events_reg[ERR_TYPES];
  int expected_count[ERR_TYPES];

  always_comb begin
    for (int error_type = 0; error_type < ERR_TYPES; error_type++) begin
      events[error_type] = int'(fe_err_valid && int'(fe_err_type) == error_type) +
                           int'(wt_err_counts[error_type*WT_COUNT_WIDTH+:WT_COUNT_WIDTH]) +
                           int'(rt_err_valid && int'(rt_err_type) == error_type) +
                           (fp_err_valid && int'(fp_err_type) == error_type ? int'(fp_err_count) : 0);
    end
  end

  always @(posedge clk) begin
    for (int error_type = 0; error_type < ERR_TYPES; error_type++) begin
      if (!rst_n) begin
        events_reg[error_type] <= 0;
        expected_count[error_type] <= 0;
      end else begin
        count_steps :
        assert (int'(err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH]) == expected_count[error_type])
        else
          $error(
              "%m: count of type %0d is %0d, expected %0d",
              error_type,
              err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH],
              expected_count[error_type]
          );
        events_reg[error_type] <= events[error_type];
        expected_count[error_type] <=
            (expected_count[error_type] + events_reg[error_type] > int'(SATURATED)) ?
            int'(SATURATED) : expected_count[error_type] + events_reg[error_type];
      end
    end
  end

  // AGREEMENT
  // Software must never see an error counted without its INT_STATUS bit, or
  // logged without being counted. Counts, status and log change together.
  logic [ERR_TYPES*COUNT_WIDTH-1:0] counts_before;
  logic [ERR_TYPES-1:0] status_before;
  logic log_valid_before;
  logic [TYPE_WIDTH-1:0] log_type_before;
  logic [ADDR_WIDTH-1:0] log_addr_before;
  logic agreement_armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      agreement_armed <= 1'b0;
    end else begin
      if (agreement_armed) begin
        for (int error_type = 0; error_type < ERR_TYPES; error_type++) begin
          logic rose;
          rose = err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH] !=
              counts_before[error_type*COUNT_WIDTH+:COUNT_WIDTH];

          count_with_status :
          assert (!rose || int_status[error_type])
          else $error("%m: count of type %0d rose to %0d without its INT_STATUS bit", error_type,
                      err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH]);

          status_with_count :
          assert (!int_status[error_type] || status_before[error_type] || rose ||
                  err_counts[error_type*COUNT_WIDTH+:COUNT_WIDTH] == SATURATED)
          else $error("%m: INT_STATUS bit %0d set without a new count", error_type);
        end

        log_with_count :
        assert (!log_valid || (log_valid_before && log_type == log_type_before && log_addr == log_addr_before) ||
                err_counts[log_type*COUNT_WIDTH+:COUNT_WIDTH] != counts_before[log_type*COUNT_WIDTH+:COUNT_WIDTH] ||
                err_counts[log_type*COUNT_WIDTH+:COUNT_WIDTH] == SATURATED)
        else $error("%m: error of type %0d logged without a new count", log_type);

        count_with_log :
        assert (err_counts == counts_before || log_valid)
        else $error("%m: error counted while the log stays empty");
      end
      counts_before <= err_counts;
      status_before <= int_status;
      log_valid_before <= log_valid;
      log_type_before <= log_type;
      log_addr_before <= log_addr;
      agreement_armed <= 1'b1;
    end
  end

  // TIMEOUT TICK
  logic [TIMEOUT_WIDTH-1:0] timeout_reg;
  int cycles_since_tick;
  logic tick_seen;
  logic timeout_steady;

  always @(posedge clk) begin
    timeout_reg <= cfg_timeout;
    if (!rst_n) begin
      cycles_since_tick <= 0;
      tick_seen <= 1'b0;
      timeout_steady <= 1'b0;
    end else if (timeout_tick) begin
      cycles_since_tick <= 1;
      tick_seen <= 1'b1;
      timeout_steady <= cfg_timeout == timeout_reg;
    end else begin
      cycles_since_tick <= cycles_since_tick + 1;
      if (cfg_timeout != timeout_reg) begin
        timeout_steady <= 1'b0;
      end
    end
  end

  // verilog_format: off
  tick_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_tick && tick_seen && timeout_steady && cfg_timeout == timeout_reg |->
      cycles_since_tick == int'(cfg_timeout) * TICK_PRESCALE)
  else $error("%m: tick after %0d cycles with TIMEOUT %0d", cycles_since_tick, cfg_timeout);

  tick_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      tick_seen && timeout_steady && cfg_timeout == timeout_reg && cfg_timeout != 0 |->
      cycles_since_tick <= int'(cfg_timeout) * TICK_PRESCALE)
  else $error("%m: no tick after %0d cycles with TIMEOUT %0d", cycles_since_tick, cfg_timeout);

  no_tick_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_reg == 0 |-> !timeout_tick)
  else $error("%m: tick with TIMEOUT zero");
  // verilog_format: on

endmodule

bind iocb_error_unit iocb_error_unit_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .ID_WIDTH(ID_WIDTH),
    .ERR_TYPES(IOCB_ERR_TYPES),
    .TYPE_WIDTH(IOCB_ERR_TYPE_WIDTH),
    .COUNT_WIDTH(IOCB_ERR_COUNT_WIDTH),
    .TIMEOUT_WIDTH(IOCB_TIMEOUT_WIDTH),
    .TAG_WIDTH(IOCB_TAG_WIDTH),
    .WT_COUNT_WIDTH(WT_COUNT_WIDTH),
    .FP_COUNT_WIDTH(IOCB_FP_ERROR_COUNT_WIDTH)
) u_error_unit_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fe_err_valid(fe_err_valid),
    .fe_err_type(fe_err_type),
    .fe_err_addr(fe_err_addr),
    .fe_err_id(fe_err_id),
    .fe_err_tag(fe_err_tag),
    .wt_err_valid(wt_err_valid),
    .wt_err_type(wt_err_type),
    .wt_err_line(wt_err_line),
    .wt_err_id(wt_err_id),
    .wt_err_tag(wt_err_tag),
    .wt_err_counts(wt_err_counts),
    .rt_err_valid(rt_err_valid),
    .rt_err_type(rt_err_type),
    .rt_err_line(rt_err_line),
    .rt_err_id(rt_err_id),
    .rt_err_tag(rt_err_tag),
    .fp_err_valid(fp_err_valid),
    .fp_err_type(fp_err_type),
    .fp_err_line(fp_err_line),
    .fp_err_count(fp_err_count),
    .cfg_timeout(cfg_timeout),
    .int_mask(int_mask),
    .int_clear(int_clear),
    .log_clear(log_clear),
    .timeout_tick(timeout_tick),
    .int_status(int_status),
    .log_valid(log_valid),
    .log_type(log_type),
    .log_addr(log_addr),
    .log_id(log_id),
    .log_tag(log_tag),
    .err_counts(err_counts),
    .irq(irq)
);
