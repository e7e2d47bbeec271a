module tb_error_unit #(
    parameter WRITE_TRACKERS = 8,
    parameter ID_WIDTH = 4
);

  `include "iocb_defs.vh"

  // Random fields are wider than the ports and cut to size.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  localparam ADDR_WIDTH = 48;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);
  localparam int WT_COUNT_MAX = 2 * WRITE_TRACKERS;
  localparam int FP_COUNT_MAX = (1 << IOCB_FP_ERROR_COUNT_WIDTH) - 1;
  localparam int COUNT_SATURATED = 'hFFFF;
  localparam int PRESCALE = 256;
  localparam int MAX_ERRORS = 20;

  typedef struct {
    bit valid;
    int kind;
    bit [ADDR_WIDTH-1:0] addr;
    int id;
    int tag;
  } log_t;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic fe_err_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] fe_err_type;
  logic [ADDR_WIDTH-1:0] fe_err_addr;
  logic [ID_WIDTH-1:0] fe_err_id;
  logic [IOCB_TAG_WIDTH-1:0] fe_err_tag;
  logic wt_err_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] wt_err_type;
  logic [LINE_ADDR_WIDTH-1:0] wt_err_line;
  logic [ID_WIDTH-1:0] wt_err_id;
  logic [IOCB_TAG_WIDTH-1:0] wt_err_tag;
  logic [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] wt_err_counts;
  logic rt_err_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] rt_err_type;
  logic [LINE_ADDR_WIDTH-1:0] rt_err_line;
  logic [ID_WIDTH-1:0] rt_err_id;
  logic [IOCB_TAG_WIDTH-1:0] rt_err_tag;
  logic fp_err_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] fp_err_type;
  logic [LINE_ADDR_WIDTH-1:0] fp_err_line;
  logic [IOCB_FP_ERROR_COUNT_WIDTH-1:0] fp_err_count;
  logic [IOCB_TIMEOUT_WIDTH-1:0] cfg_timeout;
  logic [IOCB_ERR_TYPES-1:0] int_mask;
  logic [IOCB_ERR_TYPES-1:0] int_clear;
  logic log_clear;
  logic timeout_tick;
  logic [IOCB_ERR_TYPES-1:0] int_status;
  logic log_valid;
  logic [IOCB_ERR_TYPE_WIDTH-1:0] log_type;
  logic [ADDR_WIDTH-1:0] log_addr;
  logic [ID_WIDTH-1:0] log_id;
  logic [IOCB_TAG_WIDTH-1:0] log_tag;
  logic [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] err_counts;
  logic irq;

  iocb_error_unit #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) dut (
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

  // REPORTING
  int errors;
  int checks;
  int cycle;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL error_unit: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int count_of(int kind);
    return int'(err_counts[kind*IOCB_ERR_COUNT_WIDTH+:IOCB_ERR_COUNT_WIDTH]);
  endfunction

  function automatic bit [ADDR_WIDTH-1:0] line_address(bit [LINE_ADDR_WIDTH-1:0] line);
    return {line, {IOCB_LINE_OFFSET{1'b0}}};
  endfunction

  // REFERENCE MODEL
  // The rules of the interface specification, section Registers: INT_STATUS,
  // the log and the counters change two cycles after an error reaches the
  // unit, irq follows INT_STATUS by one cycle, and an error that reaches the
  // unit in the cycle of a clear or in the cycle before wins. The log takes
  // the first report of a cycle in the order front end, write tracker, read
  // tracker, fabric port.
  int model_counts[IOCB_ERR_TYPES];
  bit [IOCB_ERR_TYPES-1:0] model_status;
  bit model_irq;
  log_t model_log;
  int staged_counts[IOCB_ERR_TYPES];
  log_t staged_first;
  bit model_armed;

  function automatic log_t first_report();
    log_t first;
    first.valid = 1'b1;
    if (fe_err_valid) begin
      first.kind = int'(fe_err_type);
      first.addr = fe_err_addr;
      first.id = int'(fe_err_id);
      first.tag = int'(fe_err_tag);
    end else if (wt_err_valid) begin
      first.kind = int'(wt_err_type);
      first.addr = line_address(wt_err_line);
      first.id = int'(wt_err_id);
      first.tag = int'(wt_err_tag);
    end else if (rt_err_valid) begin
      first.kind = int'(rt_err_type);
      first.addr = line_address(rt_err_line);
      first.id = int'(rt_err_id);
      first.tag = int'(rt_err_tag);
    end else if (fp_err_valid) begin
      first.kind = int'(fp_err_type);
      first.addr = line_address(fp_err_line);
      first.id = 0;
      first.tag = 0;
    end else begin
      first = '{valid: 1'b0, kind: 0, addr: '0, id: 0, tag: 0};
    end
    return first;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_armed <= 1'b1;
      model_status <= '0;
      model_irq <= 1'b0;
      model_log <= '{valid: 1'b0, kind: 0, addr: '0, id: 0, tag: 0};
      staged_first <= '{valid: 1'b0, kind: 0, addr: '0, id: 0, tag: 0};
      for (int kind = 0; kind < IOCB_ERR_TYPES; kind++) begin
        model_counts[kind] <= 0;
        staged_counts[kind] <= 0;
      end
    end else if (model_armed) begin
      bit [IOCB_ERR_TYPES-1:0] staged_seen;
      int sum;
      int arrived;

      // compare
      for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
        expect_true(count_of(kind) == model_counts[kind],
                    $sformatf("count of type %0d is %0d, expected %0d", kind, count_of(kind),
                              model_counts[kind]));
      expect_true(int_status == model_status,
                  $sformatf("INT_STATUS %b, expected %b", int_status, model_status));
      expect_true(irq == model_irq, $sformatf("irq %b, expected %b", irq, model_irq));
      expect_true(log_valid == model_log.valid && int'(log_type) == model_log.kind &&
                  log_addr == model_log.addr && int'(log_id) == model_log.id &&
                  int'(log_tag) == model_log.tag,
                  $sformatf("log %b type %0d address %h ID %h tag %h, expected %b %0d %h %h %h",
                            log_valid, log_type, log_addr, log_id, log_tag, model_log.valid,
                            model_log.kind, model_log.addr, model_log.id, model_log.tag));

      // update
      staged_seen = '0;
      for (int kind = 0; kind < IOCB_ERR_TYPES; kind++) begin
        sum = model_counts[kind] + staged_counts[kind];
        model_counts[kind] <= sum > COUNT_SATURATED ? COUNT_SATURATED : sum;
        staged_seen[kind] = staged_counts[kind] > 0;
      end
      model_status <= (model_status & ~int_clear) | staged_seen;
      model_irq <= |(model_status & int_mask);
      if (staged_first.valid && (!model_log.valid || log_clear)) begin
        model_log <= staged_first;
      end else if (log_clear) begin
        model_log <= '{valid: 1'b0, kind: 0, addr: '0, id: 0, tag: 0};
      end

      // arrivals of this cycle
      staged_first <= first_report();
      for (int kind = 0; kind < IOCB_ERR_TYPES; kind++) begin
        arrived = int'(wt_err_counts[kind*WT_COUNT_WIDTH+:WT_COUNT_WIDTH]);
        if (fe_err_valid && int'(fe_err_type) == kind) arrived++;
        if (rt_err_valid && int'(rt_err_type) == kind) arrived++;
        if (fp_err_valid && int'(fp_err_type) == kind) arrived += int'(fp_err_count);
        staged_counts[kind] <= arrived;
      end
    end
  end

  // DRIVERS
  task automatic idle();
    fe_err_valid = 1'b0;
    fe_err_type = '0;
    fe_err_addr = '0;
    fe_err_id = '0;
    fe_err_tag = '0;
    wt_err_valid = 1'b0;
    wt_err_type = '0;
    wt_err_line = '0;
    wt_err_id = '0;
    wt_err_tag = '0;
    wt_err_counts = '0;
    rt_err_valid = 1'b0;
    rt_err_type = '0;
    rt_err_line = '0;
    rt_err_id = '0;
    rt_err_tag = '0;
    fp_err_valid = 1'b0;
    fp_err_type = '0;
    fp_err_line = '0;
    fp_err_count = '0;
    int_clear = '0;
    log_clear = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    idle();
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic front_end(int kind, bit [ADDR_WIDTH-1:0] addr, int id, int tag);
    fe_err_valid = 1'b1;
    fe_err_type = IOCB_ERR_TYPE_WIDTH'(kind);
    fe_err_addr = addr;
    fe_err_id = ID_WIDTH'(id);
    fe_err_tag = IOCB_TAG_WIDTH'(tag);
  endtask

  // The write tracker reports one error and counts every error of the cycle,
  // the reported one included.
  task automatic write_tracker(int kind, bit [LINE_ADDR_WIDTH-1:0] line, int id, int tag,
                               int counts[IOCB_ERR_TYPES]);
    wt_err_valid = 1'b1;
    wt_err_type = IOCB_ERR_TYPE_WIDTH'(kind);
    wt_err_line = line;
    wt_err_id = ID_WIDTH'(id);
    wt_err_tag = IOCB_TAG_WIDTH'(tag);
    for (int other = 0; other < IOCB_ERR_TYPES; other++)
      wt_err_counts[other*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = WT_COUNT_WIDTH'(counts[other]);
  endtask

  task automatic write_tracker_one(int kind, bit [LINE_ADDR_WIDTH-1:0] line, int id, int tag);
    int counts[IOCB_ERR_TYPES];
    foreach (counts[other]) counts[other] = 0;
    counts[kind] = 1;
    write_tracker(kind, line, id, tag, counts);
  endtask

  task automatic read_tracker(int kind, bit [LINE_ADDR_WIDTH-1:0] line, int id, int tag);
    rt_err_valid = 1'b1;
    rt_err_type = IOCB_ERR_TYPE_WIDTH'(kind);
    rt_err_line = line;
    rt_err_id = ID_WIDTH'(id);
    rt_err_tag = IOCB_TAG_WIDTH'(tag);
  endtask

  task automatic fabric_port(int kind, bit [LINE_ADDR_WIDTH-1:0] line, int count);
    fp_err_valid = 1'b1;
    fp_err_type = IOCB_ERR_TYPE_WIDTH'(kind);
    fp_err_line = line;
    fp_err_count = IOCB_FP_ERROR_COUNT_WIDTH'(count);
  endtask

  task automatic reset_unit(int timeout);
    idle();
    cfg_timeout = IOCB_TIMEOUT_WIDTH'(timeout);
    int_mask = '0;
    rst_n = 1'b0;
    steps(3);
    rst_n = 1'b1;
  endtask

  task automatic clear_log();
    log_clear = 1'b1;
    step();
    step();
    expect_true(!log_valid && log_type == '0 && log_addr == '0 && log_id == '0 && log_tag == '0,
                "log fields not zero after a clear");
  endtask

  task automatic expect_log(int kind, bit [ADDR_WIDTH-1:0] addr, int id, int tag, string what);
    expect_true(log_valid && int'(log_type) == kind && log_addr == addr &&
                int'(log_id) == (id & ((1 << ID_WIDTH) - 1)) && int'(log_tag) == (tag & 'hFFFF),
                $sformatf("%s: log %b type %0d address %h ID %h tag %h, expected type %0d address %h ID %h tag %h",
                          what, log_valid, log_type, log_addr, log_id, log_tag, kind, addr, id, tag));
  endtask

  // DIRECTED
  // One report from each source, each checked two cycles later with its
  // own address, ID and tag.
  task automatic run_sources();
    bit [ADDR_WIDTH-1:0] fe_addr = 48'hA5_1234_5678_9A;
    bit [LINE_ADDR_WIDTH-1:0] wt_line = LINE_ADDR_WIDTH'(42'h2AB_CDEF_0123);
    bit [LINE_ADDR_WIDTH-1:0] rt_line = LINE_ADDR_WIDTH'(42'h155_3210_FEDC);
    bit [LINE_ADDR_WIDTH-1:0] fp_line = LINE_ADDR_WIDTH'(42'h0F0_0F0F_5A5A);
    int earlier;

    // front end, with the exact cycle of the change
    earlier = count_of(IOCB_ERR_UNMAPPED);
    front_end(IOCB_ERR_UNMAPPED, fe_addr, 3, 'h1234);
    step();
    expect_true(!log_valid && int_status == '0 && count_of(IOCB_ERR_UNMAPPED) == earlier,
                "front end: state changed one cycle after the error");
    step();
    expect_log(IOCB_ERR_UNMAPPED, fe_addr, 3, 'h1234, "front end");
    expect_true(count_of(IOCB_ERR_UNMAPPED) == earlier + 1, "front end: count");
    expect_true(int_status == (1 << IOCB_ERR_UNMAPPED), "front end: INT_STATUS");
    clear_log();

    // write tracker
    write_tracker_one(IOCB_ERR_GRANT, wt_line, 6, 'h0042);
    steps(2);
    expect_log(IOCB_ERR_GRANT, line_address(wt_line), 6, 'h0042, "write tracker");
    expect_true(count_of(IOCB_ERR_GRANT) == 1, "write tracker: count");
    clear_log();

    // read tracker
    read_tracker(IOCB_ERR_READ, rt_line, 7, 'h0777);
    steps(2);
    expect_log(IOCB_ERR_READ, line_address(rt_line), 7, 'h0777, "read tracker");
    expect_true(count_of(IOCB_ERR_READ) == 1, "read tracker: count");
    clear_log();

    // fabric port, one report for three protocol errors, ID and tag zero
    fabric_port(IOCB_ERR_PROTOCOL, fp_line, 3);
    steps(2);
    expect_log(IOCB_ERR_PROTOCOL, line_address(fp_line), 0, 0, "fabric port");
    expect_true(count_of(IOCB_ERR_PROTOCOL) == 3, "fabric port: count of three errors");
    expect_true(int_status == ((1 << IOCB_ERR_UNMAPPED) | (1 << IOCB_ERR_GRANT) |
                               (1 << IOCB_ERR_READ) | (1 << IOCB_ERR_PROTOCOL)),
                "INT_STATUS after one error of four types");

    // the log holds the first error until it is cleared
    read_tracker(IOCB_ERR_READ_TIMEOUT, rt_line + 1, 9, 'h0909);
    steps(2);
    expect_log(IOCB_ERR_PROTOCOL, line_address(fp_line), 0, 0, "log kept while valid");
    expect_true(count_of(IOCB_ERR_READ_TIMEOUT) == 1, "error counted while the log is full");
    expect_true(int_status[IOCB_ERR_READ_TIMEOUT], "INT_STATUS set while the log is full");
    clear_log();
  endtask

  // Two and more reports in one cycle: each is counted and sets its bit,
  // and the log takes the first in source order.
  task automatic run_same_cycle();
    bit [ADDR_WIDTH-1:0] fe_addr = 48'h00_0000_1000_04;
    bit [LINE_ADDR_WIDTH-1:0] wt_line = 'h111;
    bit [LINE_ADDR_WIDTH-1:0] rt_line = 'h222;
    bit [LINE_ADDR_WIDTH-1:0] fp_line = 'h333;
    int counts[IOCB_ERR_TYPES];
    int earlier[IOCB_ERR_TYPES];

    foreach (earlier[kind]) earlier[kind] = count_of(kind);
    int_clear = '1;
    step();
    step();
    expect_true(int_status == '0, "INT_STATUS not cleared");

    // all four sources
    foreach (counts[kind]) counts[kind] = 0;
    counts[IOCB_ERR_WRITE_TIMEOUT] = WT_COUNT_MAX / 2;
    counts[IOCB_ERR_POISON_OUT] = 2;
    counts[IOCB_ERR_PROTOCOL] = WT_COUNT_MAX / 2;
    front_end(IOCB_ERR_UNSUPPORTED, fe_addr, 5, 'hBEEF);
    write_tracker(IOCB_ERR_POISON_OUT, wt_line, 4, 'h0404, counts);
    read_tracker(IOCB_ERR_POISON_IN, rt_line, 1, 'h0101);
    fabric_port(IOCB_ERR_PROTOCOL, fp_line, FP_COUNT_MAX);
    steps(2);
    expect_log(IOCB_ERR_UNSUPPORTED, fe_addr, 5, 'hBEEF, "four sources, front end first");
    expect_true(count_of(IOCB_ERR_UNSUPPORTED) == earlier[IOCB_ERR_UNSUPPORTED] + 1,
                "four sources: front end count");
    expect_true(count_of(IOCB_ERR_POISON_OUT) == earlier[IOCB_ERR_POISON_OUT] + 2,
                "four sources: write tracker count");
    expect_true(count_of(IOCB_ERR_WRITE_TIMEOUT) == earlier[IOCB_ERR_WRITE_TIMEOUT] + WT_COUNT_MAX / 2,
                "four sources: write timeouts of many trackers in one cycle");
    expect_true(count_of(IOCB_ERR_POISON_IN) == earlier[IOCB_ERR_POISON_IN] + 1,
                "four sources: read tracker count");
    expect_true(count_of(IOCB_ERR_PROTOCOL) ==
                earlier[IOCB_ERR_PROTOCOL] + WT_COUNT_MAX / 2 + FP_COUNT_MAX,
                "four sources: protocol errors of the write tracker and fabric port");
    expect_true(int_status == ((1 << IOCB_ERR_UNSUPPORTED) | (1 << IOCB_ERR_POISON_OUT) |
                               (1 << IOCB_ERR_WRITE_TIMEOUT) | (1 << IOCB_ERR_POISON_IN) |
                               (1 << IOCB_ERR_PROTOCOL)),
                $sformatf("four sources: INT_STATUS %b", int_status));
    clear_log();

    // write tracker ahead of the read tracker and the fabric port
    write_tracker_one(IOCB_ERR_COMPLETION, wt_line, 2, 'h2222);
    read_tracker(IOCB_ERR_READ, rt_line, 7, 'h0777);
    fabric_port(IOCB_ERR_PROTOCOL, fp_line, 1);
    steps(2);
    expect_log(IOCB_ERR_COMPLETION, line_address(wt_line), 2, 'h2222,
               "three sources, write tracker first");
    clear_log();

    // read tracker ahead of the fabric port
    read_tracker(IOCB_ERR_READ_TIMEOUT, rt_line, 10, 'h0A0A);
    fabric_port(IOCB_ERR_PROTOCOL, fp_line, 2);
    steps(2);
    expect_log(IOCB_ERR_READ_TIMEOUT, line_address(rt_line), 10, 'h0A0A,
               "two sources, read tracker first");
    clear_log();

    // two cycles in a row, the first stays logged
    fabric_port(IOCB_ERR_PROTOCOL, fp_line, 1);
    step();
    front_end(IOCB_ERR_UNMAPPED, fe_addr, 3, 'h3333);
    steps(2);
    expect_log(IOCB_ERR_PROTOCOL, line_address(fp_line), 0, 0, "first of two cycles");
    clear_log();
  endtask

  // Clears: an error that reaches the unit in the cycle of a clear or in the
  // cycle before wins.
  task automatic run_clears();
    bit [LINE_ADDR_WIDTH-1:0] line = 'h4444;

    // log clear in the cycle the error arrives
    front_end(IOCB_ERR_UNMAPPED, 48'h1000, 1, 1);
    steps(2);
    write_tracker_one(IOCB_ERR_GRANT, line, 2, 2);
    log_clear = 1'b1;
    steps(2);
    expect_log(IOCB_ERR_GRANT, line_address(line), 2, 2, "error in the cycle of a log clear");

    // log clear in the cycle after the error arrives
    read_tracker(IOCB_ERR_READ, line + 1, 3, 3);
    step();
    log_clear = 1'b1;
    step();
    expect_log(IOCB_ERR_READ, line_address(line + 1), 3, 3, "error in the cycle before a log clear");
    clear_log();

    // INT_STATUS clear of the same type
    int_clear = '1;
    steps(2);
    read_tracker(IOCB_ERR_READ, line, 3, 3);
    int_clear = IOCB_ERR_TYPES'(1 << IOCB_ERR_READ);
    steps(2);
    expect_true(int_status[IOCB_ERR_READ], "error in the cycle of an INT_STATUS clear");
    read_tracker(IOCB_ERR_READ, line, 3, 3);
    step();
    int_clear = IOCB_ERR_TYPES'(1 << IOCB_ERR_READ);
    step();
    expect_true(int_status[IOCB_ERR_READ], "error in the cycle before an INT_STATUS clear");
    int_clear = IOCB_ERR_TYPES'(1 << IOCB_ERR_READ);
    step();
    step();
    expect_true(!int_status[IOCB_ERR_READ], "INT_STATUS bit not cleared");
    clear_log();
  endtask

  // irq follows INT_STATUS and INT_MASK by one cycle.
  task automatic run_interrupt();
    int_clear = '1;
    steps(2);
    int_mask = IOCB_ERR_TYPES'(1 << IOCB_ERR_POISON_IN);
    read_tracker(IOCB_ERR_READ, 'h10, 0, 0);
    steps(3);
    expect_true(!irq, "irq for a masked type");
    read_tracker(IOCB_ERR_POISON_IN, 'h11, 0, 0);
    steps(2);
    expect_true(int_status[IOCB_ERR_POISON_IN] && !irq, "irq in the cycle INT_STATUS is set");
    step();
    expect_true(irq, "irq one cycle after INT_STATUS");
    int_clear = IOCB_ERR_TYPES'(1 << IOCB_ERR_POISON_IN);
    step();
    expect_true(!int_status[IOCB_ERR_POISON_IN] && irq, "irq in the cycle INT_STATUS is cleared");
    step();
    expect_true(!irq, "irq one cycle after the clear");
    int_mask = '0;
    clear_log();
  endtask

  // Counts saturate at 0xFFFF.
  task automatic run_saturation();
    int counts[IOCB_ERR_TYPES];
    foreach (counts[kind]) counts[kind] = 0;
    counts[IOCB_ERR_WRITE_TIMEOUT] = WT_COUNT_MAX;
    while (count_of(IOCB_ERR_WRITE_TIMEOUT) < COUNT_SATURATED - WT_COUNT_MAX) begin
      write_tracker(IOCB_ERR_WRITE_TIMEOUT, 'h55, 1, 1, counts);
      step();
    end
    repeat (4) begin
      write_tracker(IOCB_ERR_WRITE_TIMEOUT, 'h55, 1, 1, counts);
      step();
    end
    steps(2);
    expect_true(count_of(IOCB_ERR_WRITE_TIMEOUT) == COUNT_SATURATED, "count does not saturate");
    clear_log();
  endtask

  // The tick comes every TIMEOUT x 256 cycles, counted from the cycle in
  // which rst_n rises, TIMEOUT 0 stops it, and a lower TIMEOUT ends a period
  // already past it at the next 256-cycle boundary.
  task automatic run_tick();
    int ticks[$];
    int start;

    reset_unit(2);
    start = cycle;
    repeat (5 * PRESCALE + 4) begin
      if (timeout_tick) ticks.push_back(cycle - start);
      step();
    end
    expect_true(ticks.size() == 2 && ticks[0] == 2 * PRESCALE && ticks[1] == 4 * PRESCALE,
                $sformatf("ticks with TIMEOUT 2 at %p", ticks));

    cfg_timeout = 0;
    ticks.delete();
    repeat (4 * PRESCALE) begin
      if (timeout_tick) ticks.push_back(cycle - start);
      step();
    end
    expect_true(ticks.size() == 0, "tick with TIMEOUT 0");

    reset_unit(4);
    start = cycle;
    ticks.delete();
    while (cycle - start < 2 * PRESCALE + PRESCALE / 2) step();
    cfg_timeout = 1;
    repeat (2 * PRESCALE) begin
      if (timeout_tick) ticks.push_back(cycle - start);
      step();
    end
    expect_true(ticks.size() >= 1 && ticks[0] == 3 * PRESCALE,
                $sformatf("ticks after TIMEOUT 4 to 1 at %p", ticks));
  endtask

  // RANDOM
  // Reports from every source with random fields, clears and masks, checked
  // against the reference model in every cycle.
  task automatic run_random(int cycles);
    int logged = 0;
    for (int count = 0; count < cycles; count++) begin
      if ($urandom_range(99) < 15)
        front_end($urandom_range(1), {$urandom, $urandom}, $urandom, $urandom);
      if ($urandom_range(99) < 20) begin
        int counts[IOCB_ERR_TYPES];
        int kind;
        foreach (counts[other]) counts[other] = 0;
        kind = 2 + $urandom_range(4);
        counts[kind] = 1 + $urandom_range(WT_COUNT_MAX / 4);
        if ($urandom_range(3) == 0) counts[IOCB_ERR_PROTOCOL] = $urandom_range(WT_COUNT_MAX / 2);
        write_tracker(kind, LINE_ADDR_WIDTH'({$urandom, $urandom}), $urandom, $urandom, counts);
      end
      if ($urandom_range(99) < 20)
        read_tracker($urandom_range(2) == 0 ? IOCB_ERR_READ :
                     $urandom_range(1) == 0 ? IOCB_ERR_POISON_IN : IOCB_ERR_READ_TIMEOUT,
                     LINE_ADDR_WIDTH'({$urandom, $urandom}), $urandom, $urandom);
      if ($urandom_range(99) < 10)
        fabric_port(IOCB_ERR_PROTOCOL, LINE_ADDR_WIDTH'({$urandom, $urandom}),
                    1 + $urandom_range(FP_COUNT_MAX - 1));
      if ($urandom_range(99) < 10) log_clear = 1'b1;
      if ($urandom_range(99) < 10) int_clear = IOCB_ERR_TYPES'($urandom);
      if ($urandom_range(99) < 2) int_mask = IOCB_ERR_TYPES'($urandom);
      if (log_valid) logged++;
      step();
    end
    expect_true(logged > 0, "random: nothing logged");
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    int cycles;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    errors = 0;
    checks = 0;
    cycle = 0;
    clk = 1'b0;
    reset_unit(64);

    case (test)
      "directed": begin
        run_sources();
        run_same_cycle();
        run_clears();
        run_interrupt();
        run_saturation();
        run_tick();
      end
      "random": run_random(cycles);
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("PASS error_unit %s, %0d checks in %0d cycles", test, checks, cycle);
    end else begin
      $display("FAIL error_unit %s, %0d errors", test, errors);
    end
    $finish;
  end

  always #5 clk = ~clk;

endmodule
