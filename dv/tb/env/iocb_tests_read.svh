typedef home_event home_event_list[$];

// Directed tests drive one case at a time and follow it in the home log.
class iocb_directed_test extends iocb_test;
  int wait_limit = 5000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function bit [41:0] test_line(int window_id, int offset);
    return (window(window_id) >> 6) + 42'(offset);
  endfunction

  static function bit [511:0] random_line();
    bit [511:0] value;
    for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  // HOME LOG
  function home_event_list events(home_log_e kind, bit [41:0] line, int opcode = -1);
    home_event_list found;
    foreach (env.home.log[n]) begin
      home_event entry = env.home.log[n];
      if (entry.kind == kind && entry.line == line && (opcode < 0 || entry.opcode == opcode))
        found.push_back(entry);
    end
    return found;
  endfunction

  function int count(home_log_e kind, bit [41:0] line, int opcode = -1);
    home_event_list found = events(kind, line, opcode);
    return found.size();
  endfunction

  function int last_cycle(home_log_e kind, bit [41:0] line);
    home_event_list found = events(kind, line);
    return (found.size() > 0) ? found[$].cycle : -1;
  endfunction

  // WAITS
  // A wait that runs out ends the test, because the steps after it would
  // only add noise.
  function void give_up(string what);
    env.fail($sformatf("cycle %0d: %s did not happen within %0d cycles", env.cycle, what, wait_limit));
    env.conclude();
  endfunction

  task wait_event(home_log_e kind, bit [41:0] line, int total, string what, int opcode = -1);
    int waited = 0;
    while (count(kind, line, opcode) < total) begin
      if (waited++ >= wait_limit) give_up(what);
      @(posedge env.axi_vif.clk);
    end
  endtask

  task wait_sharer(bit [41:0] line);
    int waited = 0;
    while (!(env.home.lines.exists(line) && env.home.lines[line].sharer)) begin
      if (waited++ >= wait_limit) give_up($sformatf("the answer to the watched read of line %h", line));
      @(posedge env.axi_vif.clk);
    end
  endtask

  task wait_b(iocb_axi_burst burst);
    int waited = 0;
    while (!env.model.b_done.exists(burst.serial)) begin
      if (waited++ >= wait_limit) give_up($sformatf("B of %s", burst.describe()));
      @(posedge env.axi_vif.clk);
    end
  endtask

  task wait_r(iocb_axi_burst burst);
    int waited = 0;
    while (r_pending(burst)) begin
      if (waited++ >= wait_limit) give_up($sformatf("R of %s", burst.describe()));
      @(posedge env.axi_vif.clk);
    end
  endtask

  function bit r_pending(iocb_axi_burst burst);
    if (env.master.ar_queue.size() > 0) foreach (env.master.ar_queue[n]) if (env.master.ar_queue[n] == burst) return 1;
    if (!env.scoreboard.r_expect.exists(burst.id)) return 0;
    foreach (env.scoreboard.r_expect[burst.id][n]) if (env.scoreboard.r_expect[burst.id][n].burst == burst) return 1;
    return 0;
  endfunction

  task wait_done(cpu_operation operation, string what);
    int waited = 0;
    while (!operation.done) begin
      if (waited++ >= wait_limit) give_up(what);
      @(posedge env.axi_vif.clk);
    end
  endtask

  task wait_quiet_bounded(string what);
    int waited = 0;
    while (!env.quiet()) begin
      if (waited++ >= wait_limit) give_up(what);
      @(posedge env.axi_vif.clk);
    end
  endtask

  // HELD STREAM
  // An ungranted write of ID 1 keeps every later read of ID 1 before its
  // ordering point until the write is let through.
  task hold_stream(bit [41:0] blocker);
    env.home.hold_grants(blocker);
    env.send(line_burst(1, 1, blocker, 1));
    wait_event(HOME_LOG_WREQ, blocker, 1, $sformatf("the ownership request for line %h", blocker));
  endtask

  task release_stream(bit [41:0] blocker, output int commit_cycle);
    env.home.release_grants(blocker);
    wait_event(HOME_LOG_DAT_IN, blocker, 1, $sformatf("the write-back of line %h", blocker));
    commit_cycle = last_cycle(HOME_LOG_DAT_IN, blocker);
    wait_quiet_bounded("the end of the case");
  endtask

  // Read requests of one line as the home saw them: the first must be
  // watched, and a replay is one READ_ONCE of the same tracker sent after
  // the first answer and not before the ordering point.
  function void check_requests(string name, bit [41:0] line, bit watched, int replays, int order_cycle);
    home_event_list requests = events(HOME_LOG_RREQ, line);
    home_event_list answers = events(HOME_LOG_DAT_OUT, line, IOCB_DAT_READ_DATA);

    if (requests.size() != 1 + replays) begin
      env.fail($sformatf("%s: %0d read requests for line %h, expected %0d", name, requests.size(), line,
                         1 + replays));
      return;
    end
    if (requests[0].opcode != (watched ? IOCB_REQ_READ_WATCHED : IOCB_REQ_READ_ONCE))
      env.fail($sformatf("%s: first read of line %h has opcode %0d", name, line, requests[0].opcode));
    if (replays == 0) return;
    if (requests[1].opcode != IOCB_REQ_READ_ONCE || requests[1].txn != requests[0].txn || !requests[1].allow_retry)
      env.fail($sformatf("%s: replay of line %h has opcode %0d txn %h allow_retry %0d, first txn %h", name, line,
                         requests[1].opcode, requests[1].txn, requests[1].allow_retry, requests[0].txn));
    if (answers.size() == 0 || requests[1].cycle <= answers[0].cycle)
      env.fail($sformatf("%s: replay of line %h sent in cycle %0d, before the first answer", name, line,
                         requests[1].cycle));
    if (requests[1].cycle < order_cycle)
      env.fail($sformatf("%s: replay of line %h sent in cycle %0d, before the older write committed in cycle %0d",
                         name, line, requests[1].cycle, order_cycle));
  endfunction
endclass

// Watched and unwatched reads meet snoops and the bridge's own commits.
class iocb_test_read_replay extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.share_snoop_percent = 100;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 3; round++) begin
      int offset = 16 * round;
      invalidate_in_flight(test_line(1, offset + 'h1), test_line(2, offset + 'h2e));
      invalidate_after_data(test_line(1, offset + 'h3), test_line(2, offset + 'h2c));
      snoop_in_write_back_window(test_line(1, offset + 'h5), test_line(2, offset + 'h2a), 0);
      snoop_in_write_back_window(test_line(1, offset + 'h7), test_line(2, offset + 'h28), 1);
      relaxed_unwatched(test_line(1, offset + 'h9), test_line(2, offset + 'h26));
      if (round == 1) random_backpressure();
    end
  endtask

  // SNP_INVALIDATE while the READ_DATA of the watched read is held in the
  // data channel. The first answer carries the old line.
  task invalidate_in_flight(bit [41:0] blocker, bit [41:0] line);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    bit [511:0]    value = random_line();
    int            commit_cycle;

    env.home.hold_read_data(line);
    hold_stream(blocker);
    env.send(read);
    wait_event(HOME_LOG_RREQ, line, 1, "the watched read request");
    wait_sharer(line);

    env.cpu[0].write_line(line, value);
    if (count(HOME_LOG_SNP_OUT, line, IOCB_SNP_INVALIDATE) != 1)
      env.fail($sformatf("CPU write of line %h sent no SNP_INVALIDATE to the bridge", line));
    if (count(HOME_LOG_DAT_OUT, line) != 0) env.fail("read data left the home while held");
    env.home.release_read_data(line);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the held read data");

    env.wait_cycles(40);
    if (count(HOME_LOG_RREQ, line) != 1)
      env.fail($sformatf("read of line %h replayed before its ordering point", line));
    release_stream(blocker, commit_cycle);
    check_requests("invalidate with data in flight", line, 1, 1, commit_cycle);
  endtask

  // SNP_INVALIDATE after the first answer has reached the bridge.
  task invalidate_after_data(bit [41:0] blocker, bit [41:0] line);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    bit [511:0]    value = random_line();
    int            commit_cycle;

    hold_stream(blocker);
    env.send(read);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the answer to the watched read");
    env.wait_cycles(20);

    env.cpu[1].write_line(line, value);
    if (count(HOME_LOG_SNP_OUT, line, IOCB_SNP_INVALIDATE) != 1)
      env.fail($sformatf("CPU write of line %h sent no SNP_INVALIDATE to the bridge", line));

    env.wait_cycles(40);
    if (count(HOME_LOG_RREQ, line) != 1)
      env.fail($sformatf("read of line %h replayed before its ordering point", line));
    release_stream(blocker, commit_cycle);
    check_requests("invalidate after the data", line, 1, 1, commit_cycle);
  endtask

  // A write of ID 2 commits the line, and the home applies its write-back
  // late, so it still records the bridge as owner when the watched read of
  // ID 1 arrives and a CPU asks for the line. The snoop finds only the
  // read. SNP_SHARE must not mark it, SNP_INVALIDATE must.
  task snoop_in_write_back_window(bit [41:0] blocker, bit [41:0] line, bit invalidate);
    iocb_axi_burst write = line_burst(1, 2, line, 1);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    cpu_operation  operation;
    int            answered;
    int            commit_cycle;
    int            waited = 0;
    string         name = invalidate ? "invalidate in the write-back window" : "share in the write-back window";

    hold_stream(blocker);
    env.home.hold_write_backs(line);
    env.send(write);
    wait_event(HOME_LOG_DAT_IN, line, 1, "the write-back of the write of ID 2");
    wait_b(write);

    env.send(read);
    wait_event(HOME_LOG_RREQ, line, 1, "the watched read request");
    answered = env.home.snoop_count;
    operation = env.home.cpu_submit(invalidate ? CPU_STEAL : CPU_READ, 0, line, '0);
    wait_event(HOME_LOG_SNP_OUT, line, 1, "the snoop", invalidate ? IOCB_SNP_INVALIDATE : IOCB_SNP_SHARE);
    while (env.home.snoop_count == answered) begin
      if (waited++ >= wait_limit) give_up("the snoop answer");
      @(posedge env.axi_vif.clk);
    end

    env.home.release_write_backs(line);
    wait_done(operation, "the CPU request");
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the answer to the watched read");
    release_stream(blocker, commit_cycle);
    check_requests(name, line, 1, invalidate ? 1 : 0, commit_cycle);
  endtask

  // A relaxed read is at its ordering point at once. It is sent unwatched,
  // returns while the older write of its ID still waits, and a younger
  // write's commit to its line does not replay it. The younger write asks
  // for ownership only after the read's answer.
  task relaxed_unwatched(bit [41:0] blocker, bit [41:0] line);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    iocb_axi_burst write = line_burst(1, 2, line, 1);
    int            commit_cycle;

    read.relaxed = 1;
    hold_stream(blocker);
    env.home.hold_read_data(line);
    env.send(read);
    wait_event(HOME_LOG_RREQ, line, 1, "the relaxed read request");
    env.send(write);
    env.wait_cycles(60);
    if (count(HOME_LOG_WREQ, line) != 0)
      env.fail($sformatf("younger write of line %h asked for ownership while the read's answer was held", line));
    env.home.release_read_data(line);
    wait_event(HOME_LOG_DAT_IN, line, 1, "the write-back of the younger write");

    wait_r(read);
    if (count(HOME_LOG_DAT_IN, blocker) != 0)
      env.fail($sformatf("relaxed read of line %h returned only after the older write of its ID", line));
    release_stream(blocker, commit_cycle);
    check_requests("relaxed read", line, 0, 0, commit_cycle);
  endtask
endclass

// A watched read is retried and its CREDIT_GRANT is held. A read that has
// passed its ordering point when the grant comes is sent again as
// READ_ONCE, and one that has not is sent again as READ_WATCHED and is
// still marked by a later snoop.
class iocb_test_read_resend extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 4; round++) begin
      if (round == 2) random_backpressure();
      resend_after_order_point(test_line(1, 8 * round + 1), test_line(2, 8 * round + 'h31));
      resend_before_order_point(test_line(1, 8 * round + 3), test_line(2, 8 * round + 'h33));
    end
  endtask

  task start_retried_read(bit [41:0] blocker, bit [41:0] line);
    env.home.retry_next(line);
    env.home.hold_credit_grant(line);
    hold_stream(blocker);
    env.send(line_burst(0, 1, line, 1));
    wait_event(HOME_LOG_RSP_OUT, line, 1, "the RETRY of the watched read", IOCB_RSP_RETRY);
    env.wait_cycles(5);
  endtask

  function void check_resend(string name, bit [41:0] line, bit [3:0] opcode);
    home_event_list requests = events(HOME_LOG_RREQ, line);
    if (requests.size() < 2) begin
      env.fail($sformatf("%s: read of line %h was not sent again", name, line));
      return;
    end
    if (requests[0].opcode != IOCB_REQ_READ_WATCHED || !requests[0].allow_retry)
      env.fail($sformatf("%s: first read of line %h has opcode %0d allow_retry %0d", name, line, requests[0].opcode,
                         requests[0].allow_retry));
    if (requests[1].opcode != opcode || requests[1].allow_retry || requests[1].txn != requests[0].txn)
      env.fail($sformatf("%s: resend of line %h has opcode %0d allow_retry %0d txn %h, expected opcode %0d txn %h",
                         name, line, requests[1].opcode, requests[1].allow_retry, requests[1].txn, opcode,
                         requests[0].txn));
  endfunction

  task resend_after_order_point(bit [41:0] blocker, bit [41:0] line);
    start_retried_read(blocker, line);
    env.home.release_grants(blocker);
    wait_event(HOME_LOG_DAT_IN, blocker, 1, "the write-back of the older write");
    env.wait_cycles(20);
    env.home.release_credit_grant(line);
    wait_quiet_bounded("the resent read");
    check_resend("resend after the ordering point", line, IOCB_REQ_READ_ONCE);
    if (count(HOME_LOG_RREQ, line) != 2)
      env.fail($sformatf("read of line %h sent %0d times, expected 2", line, count(HOME_LOG_RREQ, line)));
  endtask

  task resend_before_order_point(bit [41:0] blocker, bit [41:0] line);
    bit [511:0]     value = random_line();
    home_event_list requests;
    int             commit_cycle;

    start_retried_read(blocker, line);
    env.home.release_credit_grant(line);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the answer to the resent read");
    env.wait_cycles(10);
    check_resend("resend before the ordering point", line, IOCB_REQ_READ_WATCHED);

    env.cpu[0].write_line(line, value);
    release_stream(blocker, commit_cycle);
    requests = events(HOME_LOG_RREQ, line);
    if (requests.size() != 3 || requests[2].opcode != IOCB_REQ_READ_ONCE || !requests[2].allow_retry
        || requests[2].cycle < commit_cycle)
      env.fail($sformatf("read of line %h sent %0d times, expected a third send as a replay after cycle %0d", line,
                         requests.size(), commit_cycle));
  endtask
endclass

// A read tracker times out while the home holds its request. The line
// returns SLVERR with zero data in its place, the late answer is dropped,
// and the tracker serves later reads.
class iocb_test_read_timeout extends iocb_directed_test;
  localparam int TICK = 256;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 40;
  endfunction

  virtual task run();
    bit [41:0]     line = test_line(2, 'h13);
    iocb_axi_burst late;
    iocb_axi_burst behind;
    home_event_list first;
    bit [8:0]      txn;
    int            start;
    int            elapsed;
    int            reused = 0;
    bit [31:0]     value;

    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    env.apb.write(IOCB_REG_TIMEOUT, 32'd1);
    env.wait_cycles(2 * TICK);

    // TIMED OUT LINE
    env.home.hold_reads(line);
    late = line_burst(0, 2, line, 2);
    behind = line_burst(0, 2, line + 8, 1);
    env.model.read_timeout_burst[late.serial][line] = 1;
    env.send(late);
    env.send(behind);
    wait_event(HOME_LOG_RREQ, line, 1, "the read request");
    first = events(HOME_LOG_RREQ, line);
    txn = first[0].txn;
    start = first[0].cycle;
    wait_r(behind);
    elapsed = env.home.now - start;
    if (elapsed <= 2 * TICK || elapsed > 3 * TICK + 40)
      env.fail($sformatf("timed out read completed %0d cycles after its request, expected within ticks 2 to 3 of %0d",
                         elapsed, TICK));

    // LATE ANSWER
    if (count(HOME_LOG_DAT_OUT, line) != 0) env.fail("the held read was answered early");
    env.home.release_reads(line);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the late answer");
    env.wait_cycles(50);

    // TRACKER REUSE
    for (int n = 0; n < 64 && reused == 0; n++) begin
      env.send(line_burst(0, n % 4, (n == 0) ? line : test_line(3, 3 * n), 1));
      env.wait_quiet();
      foreach (env.home.log[k])
        if (env.home.log[k].kind == HOME_LOG_RREQ && env.home.log[k].txn == txn
            && env.home.log[k].cycle > first[0].cycle)
          reused++;
    end
    if (reused == 0) env.fail($sformatf("read tracker %h was not used again in 64 reads", txn));

    // ERROR LOG
    env.apb.read(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_READ_TIMEOUT), value);
    if (value != 1) env.fail($sformatf("ERR_COUNT of READ_TIMEOUT is %0d, expected 1", value));
    env.apb.read(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_READ), value);
    if (value != 0) env.fail($sformatf("ERR_COUNT of READ is %0d after a dropped late answer, expected 0", value));
    env.apb.read(IOCB_REG_INT_STATUS, value);
    if (value != (32'd1 << IOCB_ERR_READ_TIMEOUT))
      env.fail($sformatf("INT_STATUS is %h, expected only the READ_TIMEOUT bit", value));
    env.apb.read(IOCB_REG_ERR_INFO, value);
    if (value[3:0] != IOCB_ERR_READ_TIMEOUT || value[23:8] != 16'd2 || !value[31])
      env.fail($sformatf("ERR_INFO is %h, expected type %0d, ID 2 and valid", value, IOCB_ERR_READ_TIMEOUT));
    env.apb.read(IOCB_REG_ERR_ADDR_LO, value);
    if (value != 32'({line, 6'h0})) env.fail($sformatf("ERR_ADDR_LO is %h, expected %h", value, 32'({line, 6'h0})));
  endtask
endclass

// Poisoned lines in long bursts while R is held back, first with RUSER
// poison and then with CTRL.POISON_SLVERR set.
class iocb_test_read_poison_ctrl extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    for (int n = 0; n < 16; n++) env.inject_read_poison(base + 42'(8 * n + 3));
    for (int pass = 0; pass < 2; pass++) begin
      int poisoned = env.scoreboard.r_poisoned_lines;
      env.set_ctrl(IOCB_RTYPE_COHERENT, pass[0]);
      random_backpressure();
      env.master.r_ready_percent = 25;
      for (int n = 0; n < 48; n++) begin
        int id = n % 3;
        while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
        env.send(line_burst(0, id, base + 42'(8 * (n % 16)), 8));
      end
      env.wait_quiet();
      if (env.scoreboard.r_poisoned_lines == poisoned)
        env.fail($sformatf("no poisoned line reached R with POISON_SLVERR %0d", pass));
    end
  endtask
endclass

// Per-ID R order with random memory latency, R backpressure, every ID
// and long bursts.
class iocb_test_read_order extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 1;
    env.cfg.mem_latency_max = 150;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 80;
  endfunction

  virtual task run();
    int bursts = 160;
    void'($value$plusargs("BURSTS=%d", bursts));
    traffic.write_percent = 10;
    traffic.max_lines = 16;
    traffic.relaxed_percent = 30;
    for (int n = 0; n < bursts; n++) begin
      int id = int'($urandom_range(ids() - 1, 0));
      bit is_write = chance(traffic.write_percent);
      while (env.master.queued() >= 12) @(posedge env.axi_vif.clk);
      if (n % 40 == 0) begin
        random_backpressure();
        env.master.r_ready_percent = 20 + int'($urandom_range(60, 0));
      end
      env.send(random_burst(is_write, id, window(id), window_pages));
    end
  endtask
endclass

// A SNP_SHARE of a line where the bridge has only a watched read. It must
// be a miss that marks nothing, and the home keeps the bridge on the sharer
// list, so a CPU write afterwards still invalidates the read and replays it.
class iocb_test_read_share_reader extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 4; round++) begin
      if (round == 2) random_backpressure();
      share_to_reader(test_line(1, 8 * round + 1), test_line(2, 8 * round + 'h31));
    end
    if (env.home.shares_to_sharer != 4)
      env.fail($sformatf("%0d SNP_SHARE answered by a sharer only, expected 4", env.home.shares_to_sharer));
  endtask

  function void inject_share(bit [41:0] line);
    home_inject_set set = new();
    home_message    snoop = new();
    snoop.opcode = IOCB_SNP_SHARE;
    snoop.line = line;
    snoop.home = env.cfg.home_of(line);
    set.snoop = snoop;
    env.home.inject(set);
  endfunction

  task share_to_reader(bit [41:0] blocker, bit [41:0] line);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    bit [511:0]    value = random_line();
    int            answered;
    int            released;
    int            commit_cycle;
    int            waited = 0;

    hold_stream(blocker);
    env.send(read);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the answer to the watched read");
    wait_sharer(line);
    env.wait_cycles(10);

    // SHARE TO A READER
    answered = env.home.snoop_count;
    released = env.released_snoops;
    inject_share(line);
    while (env.home.snoop_count == answered) begin
      if (waited++ >= wait_limit) give_up("the answer to the SNP_SHARE");
      @(posedge env.axi_vif.clk);
    end
    if (env.released_snoops != released)
      env.fail($sformatf("SNP_SHARE of line %h, where the bridge only reads, was answered SNOOP_RELEASED", line));
    if (!env.home.lines[line].sharer)
      env.fail($sformatf("home dropped the bridge as a sharer of line %h after SNP_SHARE", line));
    env.wait_cycles(40);
    if (count(HOME_LOG_RREQ, line) != 1)
      env.fail($sformatf("read of line %h was sent again after a SNP_SHARE that should mark nothing", line));

    // INVALIDATE STILL REACHES THE READ
    env.cpu[0].write_line(line, value);
    if (count(HOME_LOG_SNP_OUT, line, IOCB_SNP_INVALIDATE) != 1)
      env.fail($sformatf("CPU write of line %h sent no SNP_INVALIDATE to the bridge", line));
    release_stream(blocker, commit_cycle);
    check_requests("share to a reader", line, 1, 1, commit_cycle);
  endtask
endclass

// The first READ_DATA of a watched read carries an error code or poison,
// and a CPU write then marks the read. The replay's clean data must reach R
// with OKAY, and the replaced answer must still be logged and counted.
class iocb_test_read_replay_error extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  task check_register(bit [11:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read(offset, value);
    if (value != expected) env.fail($sformatf("%s reads %h, expected %h", what, value, expected));
  endtask

  task check_counts(string when);
    env.wait_cycles(8);
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      check_register(IOCB_REG_ERR_COUNT + 12'(4 * kind), 32'(env.model.expected_errors[kind]),
                     $sformatf("%s, ERR_COUNT %0d", when, kind));
  endtask

  task clear_log();
    env.apb.write(IOCB_REG_INT_STATUS, 32'((1 << IOCB_ERR_TYPES) - 1));
    env.apb.write(IOCB_REG_ERR_INFO, 32'h8000_0000);
  endtask

  virtual task run();
    bit [41:0] line;

    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();

    // ERROR CODE ON THE REPLACED DATA
    clear_log();
    line = test_line(2, 'h21);
    replaced_answer(test_line(1, 'h1), line, 0);
    check_counts("replaced READ_DATA with an error code");
    check_register(IOCB_REG_ERR_INFO, {1'b1, 7'h0, 16'd1, 4'h0, 4'(IOCB_ERR_READ)}, "ERR_INFO");
    check_register(IOCB_REG_ERR_ADDR_LO, 32'({line, 6'h0}), "ERR_ADDR_LO");
    check_register(IOCB_REG_INT_STATUS, 32'd1 << IOCB_ERR_READ, "INT_STATUS");

    // POISON ON THE REPLACED DATA
    clear_log();
    line = test_line(2, 'h23);
    replaced_answer(test_line(1, 'h3), line, 1);
    check_counts("replaced READ_DATA with poison");
    check_register(IOCB_REG_ERR_INFO, {1'b1, 7'h0, 16'd1, 4'h0, 4'(IOCB_ERR_POISON_IN)}, "ERR_INFO");
    check_register(IOCB_REG_ERR_ADDR_LO, 32'({line, 6'h0}), "ERR_ADDR_LO");
    check_register(IOCB_REG_INT_STATUS, 32'd1 << IOCB_ERR_POISON_IN, "INT_STATUS");

    // MORE ROUNDS UNDER BACKPRESSURE
    random_backpressure();
    for (int round = 0; round < 6; round++)
      replaced_answer(test_line(1, 8 * round + 5), test_line(2, 8 * round + 'h45), round[0]);
    check_counts("after the rounds under backpressure");
  endtask

  // The home answers the read with the fault, and the fault is taken away
  // before the replay, so only the first answer carries it.
  task replaced_answer(bit [41:0] blocker, bit [41:0] line, bit poison);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    bit [511:0]    value = random_line();
    int            commit_cycle;

    if (poison) env.cfg.set_read_poison(line);
    else env.cfg.set_read_error(line, IOCB_FAB_DATA_ERROR);
    hold_stream(blocker);
    env.send(read);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the first answer to the watched read");
    env.cfg.read_poison.delete(line);
    env.cfg.read_error.delete(line);
    env.wait_cycles(10);

    env.cpu[0].write_line(line, value);
    if (count(HOME_LOG_SNP_OUT, line, IOCB_SNP_INVALIDATE) != 1)
      env.fail($sformatf("CPU write of line %h sent no SNP_INVALIDATE to the bridge", line));
    release_stream(blocker, commit_cycle);
    check_requests(poison ? "replaced poisoned data" : "replaced data with an error code", line, 1, 1, commit_cycle);
  endtask
endclass

// A watched read is retried and times out while its CREDIT_GRANT is held.
// Its resend leaves before the ordering point, so it is watched again, and
// a CPU write marks it. The ordering point passes before the late answer
// comes back. The line must return SLVERR only after the ordering point,
// and the late answer must be discarded without a replay.
class iocb_test_read_timeout_replay extends iocb_directed_test;
  localparam int TICK = 256;
  int timeouts;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
  endfunction

  virtual task run();
    bit [31:0] value;

    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    env.apb.write(IOCB_REG_TIMEOUT, 32'd1);
    env.wait_cycles(2 * TICK);

    for (int round = 0; round < 3; round++) begin
      if (round == 2) random_backpressure();
      marked_resend(test_line(1, 8 * round + 'h5), test_line(2, 8 * round + 'h17));
    end

    env.apb.read(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_READ), value);
    if (value != 0) env.fail($sformatf("ERR_COUNT of READ is %0d after dropped late answers, expected 0", value));
  endtask

  task wait_read_timeout(int start);
    bit [31:0] value;
    int        elapsed;

    do begin
      env.wait_cycles(8);
      env.apb.read(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_READ_TIMEOUT), value);
      elapsed = env.home.now - start;
    end while (value == timeouts && elapsed <= 4 * TICK);
    if (value != timeouts + 1) begin
      env.fail($sformatf("ERR_COUNT of READ_TIMEOUT is %0d %0d cycles after the retried read, expected %0d", value,
                         elapsed, timeouts + 1));
      env.conclude();
    end
    if (elapsed <= 2 * TICK) env.fail($sformatf("read timed out %0d cycles after its request, before two ticks", elapsed));
    timeouts++;
  endtask

  task marked_resend(bit [41:0] blocker, bit [41:0] line);
    iocb_axi_burst  read = line_burst(0, 1, line, 1);
    home_event_list requests;
    int             commit_cycle;
    bit             early_r;

    // RETRIED READ BEHIND A HELD WRITE
    env.home.retry_next(line);
    env.home.hold_credit_grant(line);
    hold_stream(blocker);
    env.model.read_timeout_burst[read.serial][line] = 1;
    env.send(read);
    wait_event(HOME_LOG_RSP_OUT, line, 1, "the RETRY of the watched read", IOCB_RSP_RETRY);
    requests = events(HOME_LOG_RREQ, line);
    wait_read_timeout(requests[0].cycle);

    // RESEND BEFORE THE ORDERING POINT
    env.home.hold_read_data(line);
    env.home.release_credit_grant(line);
    wait_event(HOME_LOG_RREQ, line, 2, "the resend of the timed-out read");
    wait_sharer(line);
    requests = events(HOME_LOG_RREQ, line);
    if (requests[1].opcode != IOCB_REQ_READ_WATCHED || requests[1].allow_retry || requests[1].txn != requests[0].txn)
      env.fail($sformatf("resend of line %h has opcode %0d allow_retry %0d txn %h, expected READ_WATCHED txn %h", line,
                         requests[1].opcode, requests[1].allow_retry, requests[1].txn, requests[0].txn));

    // MARK AND ORDERING POINT
    env.cpu[0].write_line(line, random_line());
    if (count(HOME_LOG_SNP_OUT, line, IOCB_SNP_INVALIDATE) != 1)
      env.fail($sformatf("CPU write of line %h sent no SNP_INVALIDATE to the bridge", line));
    early_r = !r_pending(read);
    env.home.release_grants(blocker);
    wait_event(HOME_LOG_DAT_IN, blocker, 1, $sformatf("the write-back of line %h", blocker));
    commit_cycle = last_cycle(HOME_LOG_DAT_IN, blocker);
    env.wait_cycles(20);
    if (early_r)
      env.fail($sformatf("R of the timed-out read of line %h left before the older write of line %h committed", line,
                         blocker));

    // LATE ANSWER
    if (count(HOME_LOG_DAT_OUT, line) != 0) env.fail($sformatf("held answer for line %h left the home", line));
    env.home.release_read_data(line);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the late answer");
    wait_quiet_bounded("the end of the case");
    env.wait_cycles(50);

    requests = events(HOME_LOG_RREQ, line);
    if (requests.size() > 2)
      env.fail($sformatf("timed-out read of line %h was sent %0d times, the third in cycle %0d with opcode %0d after the commit of cycle %0d",
                         line, requests.size(), requests[2].cycle, requests[2].opcode, commit_cycle));
  endtask
endclass

// Short reads against a home that answers in one cycle, sent with small
// random gaps, then one read longer than the tracker count. The reorder unit
// sees each line allocation one cycle late. The gaps make that cycle meet the
// start of the older burst of the ID, and the long read's later lines take
// trackers that its earlier lines have released.
class iocb_test_read_line_stage extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 1;
    env.cfg.mem_latency_max = 1;
  endfunction

  virtual task run();
    bit [41:0] base = test_line(0, 0);
    int        long_lines = 256 * env.bus_bytes / 64;
    if (long_lines > 64) long_lines = 64;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 8; round++) begin
      for (int n = 0; n < 24; n++) begin
        env.send(line_burst(0, round % 2, base + 42'(48 * (round % 4) + 2 * n),
                            1 + int'($urandom_range(1, 0))));
        env.wait_cycles(int'($urandom_range(6, 0)));
      end
      env.send(line_burst(0, round % 2, test_line(1, 64 * (round % 4)), long_lines));
      env.wait_quiet();
    end
  endtask
endclass
