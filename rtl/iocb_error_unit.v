// Error log, counters, timeout tick and interrupt.
module iocb_error_unit #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128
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
    wt_err_line,
    wt_err_id,
    wt_err_tag,
    wt_err_counts,
    rt_err_valid,
    rt_err_type,
    rt_err_line,
    rt_err_id,
    rt_err_tag,
    fp_err_valid,
    fp_err_type,
    fp_err_line,
    fp_err_count,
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
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);
  localparam INCREMENT_WIDTH = WT_COUNT_WIDTH + 2;  // room for one error from each other source
  localparam PRESCALE_WIDTH = 8;
  localparam [PRESCALE_WIDTH-1:0] PRESCALE_LAST = {PRESCALE_WIDTH{1'b1}};
  localparam [IOCB_ERR_COUNT_WIDTH-1:0] COUNT_SATURATED = {IOCB_ERR_COUNT_WIDTH{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire fe_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] fe_err_type;
  input wire [ADDR_WIDTH-1:0] fe_err_addr;
  input wire [ID_WIDTH-1:0] fe_err_id;
  input wire [IOCB_TAG_WIDTH-1:0] fe_err_tag;
  input wire wt_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] wt_err_type;
  input wire [LINE_ADDR_WIDTH-1:0] wt_err_line;
  input wire [ID_WIDTH-1:0] wt_err_id;
  input wire [IOCB_TAG_WIDTH-1:0] wt_err_tag;
  input wire [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] wt_err_counts;
  input wire rt_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] rt_err_type;
  input wire [LINE_ADDR_WIDTH-1:0] rt_err_line;
  input wire [ID_WIDTH-1:0] rt_err_id;
  input wire [IOCB_TAG_WIDTH-1:0] rt_err_tag;
  input wire fp_err_valid;
  input wire [IOCB_ERR_TYPE_WIDTH-1:0] fp_err_type;
  input wire [LINE_ADDR_WIDTH-1:0] fp_err_line;
  input wire [IOCB_FP_ERROR_COUNT_WIDTH-1:0] fp_err_count;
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

  // SOURCE ADDRESSES
  wire [ADDR_WIDTH-1:0] wt_addr;
  wire [ADDR_WIDTH-1:0] rt_addr;
  wire [ADDR_WIDTH-1:0] fp_addr;

  assign wt_addr = {wt_err_line, {IOCB_LINE_OFFSET{1'b0}}};
  assign rt_addr = {rt_err_line, {IOCB_LINE_OFFSET{1'b0}}};
  assign fp_addr = {fp_err_line, {IOCB_LINE_OFFSET{1'b0}}};

  // FIRST EVENT OF THE CYCLE
  reg [IOCB_ERR_TYPE_WIDTH-1:0] first_type;
  reg [ADDR_WIDTH-1:0] first_addr;
  reg [ID_WIDTH-1:0] first_id;
  reg [IOCB_TAG_WIDTH-1:0] first_tag;
  wire any_event;

  assign any_event = fe_err_valid || wt_err_valid || rt_err_valid || fp_err_valid;

  always @* begin
    first_type = fp_err_type;
    first_addr = fp_addr;
    first_id   = {ID_WIDTH{1'b0}};
    first_tag  = {IOCB_TAG_WIDTH{1'b0}};

    if (fe_err_valid) begin
      first_type = fe_err_type;
      first_addr = fe_err_addr;
      first_id   = fe_err_id;
      first_tag  = fe_err_tag;
    end else if (wt_err_valid) begin
      first_type = wt_err_type;
      first_addr = wt_addr;
      first_id   = wt_err_id;
      first_tag  = wt_err_tag;
    end else if (rt_err_valid) begin
      first_type = rt_err_type;
      first_addr = rt_addr;
      first_id   = rt_err_id;
      first_tag  = rt_err_tag;
    end
  end

  // EVENTS PER TYPE
  // Write tracker and fabric port errors are counted from their own event
  // counts, because one report can stand for several errors. Write tracker
  // counts also set INT_STATUS, since its report names only one of the types
  // seen in its cycle.
  wire [IOCB_ERR_TYPES*INCREMENT_WIDTH-1:0] increment;
  wire [IOCB_ERR_TYPES-1:0] type_seen;

  genvar type_index;
  generate
    for (type_index = 0; type_index < IOCB_ERR_TYPES; type_index = type_index + 1) begin : g_type
      localparam [IOCB_ERR_TYPE_WIDTH-1:0] TYPE_CODE = type_index;
      wire [INCREMENT_WIDTH-1:0] fe_hit;
      wire [INCREMENT_WIDTH-1:0] rt_hit;
      wire [INCREMENT_WIDTH-1:0] fp_hit;
      wire [INCREMENT_WIDTH-1:0] wt_events;
      wire [INCREMENT_WIDTH-1:0] fp_events;

      assign fe_hit = {{(INCREMENT_WIDTH - 1) {1'b0}}, fe_err_valid && fe_err_type == TYPE_CODE};
      assign rt_hit = {{(INCREMENT_WIDTH - 1) {1'b0}}, rt_err_valid && rt_err_type == TYPE_CODE};
      assign fp_hit = {{(INCREMENT_WIDTH - 1) {1'b0}}, fp_err_valid && fp_err_type == TYPE_CODE};

      assign wt_events = {
        {(INCREMENT_WIDTH - WT_COUNT_WIDTH) {1'b0}},
        wt_err_counts[type_index*WT_COUNT_WIDTH+:WT_COUNT_WIDTH]
      };
      assign fp_events = {
        {(INCREMENT_WIDTH - IOCB_FP_ERROR_COUNT_WIDTH) {1'b0}}, fp_err_count
      } & {INCREMENT_WIDTH{fp_hit[0]}};

      assign increment[type_index*INCREMENT_WIDTH+:INCREMENT_WIDTH] = fe_hit + wt_events + rt_hit + fp_events;
      assign type_seen[type_index] = |{fe_hit, wt_events, rt_hit, fp_hit};
    end
  endgenerate

  // EVENT STAGE
  reg event_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] event_type_reg;
  reg [ADDR_WIDTH-1:0] event_addr_reg;
  reg [ID_WIDTH-1:0] event_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] event_tag_reg;
  reg [IOCB_ERR_TYPES*INCREMENT_WIDTH-1:0] increment_reg;
  reg [IOCB_ERR_TYPES-1:0] type_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= 1'b0;
      increment_reg   <= {(IOCB_ERR_TYPES * INCREMENT_WIDTH) {1'b0}};
      type_seen_reg   <= {IOCB_ERR_TYPES{1'b0}};
    end else begin
      event_valid_reg <= any_event;
      increment_reg   <= increment;
      type_seen_reg   <= type_seen;
    end
  end

  always @(posedge clk) begin
    if (any_event) begin
      event_type_reg <= first_type;
      event_addr_reg <= first_addr;
      event_id_reg   <= first_id;
      event_tag_reg  <= first_tag;
    end
  end

  // ERROR LOG
  reg log_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] log_type_reg;
  reg [ADDR_WIDTH-1:0] log_addr_reg;
  reg [ID_WIDTH-1:0] log_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] log_tag_reg;
  wire log_capture;

  // A clear and a new error in the same cycle leave the new error logged.
  assign log_capture = event_valid_reg && (!log_valid_reg || log_clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      log_valid_reg <= 1'b0;
      log_type_reg <= {IOCB_ERR_TYPE_WIDTH{1'b0}};
      log_addr_reg <= {ADDR_WIDTH{1'b0}};
      log_id_reg <= {ID_WIDTH{1'b0}};
      log_tag_reg <= {IOCB_TAG_WIDTH{1'b0}};
    end else if (log_capture) begin
      log_valid_reg <= 1'b1;
      log_type_reg <= event_type_reg;
      log_addr_reg <= event_addr_reg;
      log_id_reg <= event_id_reg;
      log_tag_reg <= event_tag_reg;
    end else if (log_clear) begin
      log_valid_reg <= 1'b0;
      log_type_reg <= {IOCB_ERR_TYPE_WIDTH{1'b0}};
      log_addr_reg <= {ADDR_WIDTH{1'b0}};
      log_id_reg <= {ID_WIDTH{1'b0}};
      log_tag_reg <= {IOCB_TAG_WIDTH{1'b0}};
    end
  end

  // COUNTERS
  reg [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] counts_reg;
  reg [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] counts_next;
  reg [IOCB_ERR_COUNT_WIDTH:0] count_sum;
  integer count_type;

  always @* begin
    for (count_type = 0; count_type < IOCB_ERR_TYPES; count_type = count_type + 1) begin
      count_sum = {1'b0, counts_reg[count_type*IOCB_ERR_COUNT_WIDTH+:IOCB_ERR_COUNT_WIDTH]} +
          {{(IOCB_ERR_COUNT_WIDTH + 1 - INCREMENT_WIDTH) {1'b0}},
           increment_reg[count_type*INCREMENT_WIDTH+:INCREMENT_WIDTH]};
      counts_next[count_type*IOCB_ERR_COUNT_WIDTH+:IOCB_ERR_COUNT_WIDTH] =
          count_sum[IOCB_ERR_COUNT_WIDTH] ? COUNT_SATURATED : count_sum[IOCB_ERR_COUNT_WIDTH-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      counts_reg <= {(IOCB_ERR_TYPES * IOCB_ERR_COUNT_WIDTH) {1'b0}};
    end else begin
      counts_reg <= counts_next;
    end
  end

  // INTERRUPT
  reg [IOCB_ERR_TYPES-1:0] int_status_reg;
  reg irq_reg;

  // A new error of a type wins over a clear of that type in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      int_status_reg <= {IOCB_ERR_TYPES{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      int_status_reg <= (int_status_reg & ~int_clear) | type_seen_reg;
      irq_reg <= |(int_status_reg & int_mask);
    end
  end

  // TIMEOUT TICK
  reg [PRESCALE_WIDTH-1:0] prescale_reg;
  reg [IOCB_TIMEOUT_WIDTH-1:0] periods_reg;
  reg period_done_reg;
  reg tick_reg;
  wire prescale_wrap;
  wire [IOCB_TIMEOUT_WIDTH-1:0] periods_plus_one;

  assign prescale_wrap = prescale_reg == PRESCALE_LAST;
  assign periods_plus_one = periods_reg + 1'b1;

  // The period compare is registered a cycle ahead of the prescaler wrap. A
  // TIMEOUT write lands within one prescaler period, and a value below the
  // count already reached ends the current period at the next wrap.
  always @(posedge clk) begin
    if (!rst_n) begin
      prescale_reg <= {PRESCALE_WIDTH{1'b0}};
      periods_reg <= {IOCB_TIMEOUT_WIDTH{1'b0}};
      period_done_reg <= 1'b0;
      tick_reg <= 1'b0;
    end else begin
      prescale_reg <= prescale_reg + 1'b1;
      period_done_reg <= periods_plus_one >= cfg_timeout;
      tick_reg <= 1'b0;
      if (cfg_timeout == {IOCB_TIMEOUT_WIDTH{1'b0}}) begin
        periods_reg <= {IOCB_TIMEOUT_WIDTH{1'b0}};
      end else if (prescale_wrap) begin
        if (period_done_reg) begin
          periods_reg <= {IOCB_TIMEOUT_WIDTH{1'b0}};
          tick_reg <= 1'b1;
        end else begin
          periods_reg <= periods_plus_one;
        end
      end
    end
  end

  // OUTPUTS
  assign timeout_tick = tick_reg;
  assign int_status = int_status_reg;
  assign log_valid = log_valid_reg;
  assign log_type = log_type_reg;
  assign log_addr = log_addr_reg;
  assign log_id = log_id_reg;
  assign log_tag = log_tag_reg;
  assign err_counts = counts_reg;

  // irq_reg clears only at the first edge of reset, so the output is gated
  // to keep irq low in the reset cycle before that edge.
  assign irq = irq_reg && rst_n;

endmodule
