class iocb_periph_test extends iocb_test;
  int counts_at_clear[IOCB_ERR_TYPES];   // expected counts when INT_STATUS was last cleared

  function new(iocb_env env);
    super.new(env);
  endfunction

  // REGISTERS
  task read_register(bit [11:0] offset, output bit [31:0] value, output bit slverr);
    env.apb.transfer(1'b0, offset, 32'h0, value, slverr);
  endtask

  task write_register(bit [11:0] offset, bit [31:0] value, output bit slverr);
    bit [31:0] unused;
    env.apb.transfer(1'b1, offset, value, unused, slverr);
  endtask

  task expect_register(bit [11:0] offset, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    bit        slverr;
    read_register(offset, value, slverr);
    if (slverr) env.fail($sformatf("%s: read of offset %h gave PSLVERR", what, offset));
    else if ((value & mask) != (expected & mask))
      env.fail($sformatf("%s: offset %h reads %h, expected %h under mask %h", what, offset, value, expected, mask));
  endtask

  // Counters and INT_STATUS settle two cycles after the last error.
  task check_error_counts(string when);
    bit [31:0] status;
    bit        slverr;
    env.wait_cycles(8);
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      expect_register(IOCB_REG_ERR_COUNT + 12'(4 * kind), 32'(env.model.expected_errors[kind]), 32'hFFFF_FFFF,
                      $sformatf("%s, ERR_COUNT %0d", when, kind));
    read_register(IOCB_REG_INT_STATUS, status, slverr);
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      if (status[kind] != (env.model.expected_errors[kind] > counts_at_clear[kind]))
        env.fail($sformatf("%s: INT_STATUS bit %0d is %0d with %0d errors of that type since it was cleared", when,
                           kind, status[kind], env.model.expected_errors[kind] - counts_at_clear[kind]));
  endtask

  task clear_status();
    bit slverr;
    write_register(IOCB_REG_INT_STATUS, 32'h3FF, slverr);
    foreach (counts_at_clear[kind]) counts_at_clear[kind] = env.model.expected_errors[kind];
  endtask

  // A reset clears the counters and the status.
  function void forget_errors();
    foreach (counts_at_clear[kind]) begin
      counts_at_clear[kind] = 0;
      env.model.expected_errors[kind] = 0;
    end
  endfunction

  // A CPU takes the line and keeps it until released, so that bridge
  // requests for it wait at the home.
  task hold_line(int cpu, bit [41:0] line, output cpu_operation operation);
    int hold_min = env.cfg.steal_hold_min;
    int hold_max = env.cfg.steal_hold_max;
    env.cfg.steal_hold_min = 1000000;
    env.cfg.steal_hold_max = 1000000;
    operation = env.home.cpu_submit(CPU_STEAL, cpu, line, '0);
    while (operation.phase != CPU_HOLD) @(posedge env.axi_vif.clk);
    env.cfg.steal_hold_min = hold_min;
    env.cfg.steal_hold_max = hold_max;
  endtask

  function void release_line(cpu_operation operation);
    operation.hold_until = env.home.now;
  endfunction

  // FABRIC MESSAGES
  function home_message fabric_message(bit [3:0] opcode, bit [8:0] txn);
    home_message message = new();
    message.opcode = opcode;
    message.txn = txn;
    message.home = 0;
    return message;
  endfunction

  function home_message snoop_message(bit [3:0] opcode, bit [41:0] line);
    home_message message = new();
    message.opcode = opcode;
    message.line = line;
    message.home = env.cfg.home_of(line);
    return message;
  endfunction

  function void inject(home_message snoop, home_message response, home_message data);
    home_inject_set set = new();
    set.snoop = snoop;
    set.response = response;
    set.data = data;
    env.home.inject(set);
  endfunction

  task wait_injected();
    while (env.home.inject_queue.size() > 0) @(posedge env.axi_vif.clk);
  endtask

  // LOCAL ERRORS
  function iocb_axi_burst local_error_burst(bit is_write, int id, bit [47:0] unmapped_base);
    iocb_axi_burst burst = make_burst(is_write, id, window(id) + 48'(64 * $urandom_range(63, 0)), 0,
                                      full_size());
    case ($urandom_range(3, 0))
      0: burst.burst = IOCB_BURST_FIXED;
      1: burst.addr = unmapped_base + 48'(64 * $urandom_range(63, 0));
      2: burst.opcode = is_write ? IOCB_AXOP_CLEAN : IOCB_AXOP_BARRIER;
      default: begin
        burst.addr = {burst.addr[47:12], 12'hFC0};
        burst.len = 128 / env.bus_bytes;
      end
    endcase
    if (is_write) burst.fill(100);
    return burst;
  endfunction
endclass

// Several errors in one cycle, and two errors of one type on one tracker
// before the first is reported, are all counted.
class iocb_test_periph_error_count extends iocb_periph_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  bit [41:0] spare_line = 42'h0300_0000;
  int        protocol_errors;
  int        protocol_count;              // as last read
  bit        readers_done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 1;
    env.cfg.own_latency_max = 4;
    env.cfg.mem_latency_min = 4;
    env.cfg.mem_latency_max = 20;
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 1;
  endfunction

  // PROTOCOL ERRORS
  // Every message below is dropped by the bridge and counts one PROTOCOL
  // error. Trackers named here are idle, so none of them waits for it.
  task protocol_case(string what, int errors);
    bit [31:0] count;
    bit        slverr;
    wait_injected();
    env.wait_cycles(8);
    read_register(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_PROTOCOL), count, slverr);
    if (int'(count) - protocol_count != errors)
      env.fail($sformatf("%s: PROTOCOL count went from %0d to %0d, expected %0d more", what, protocol_count,
                         count, errors));
    protocol_count = int'(count);
    protocol_errors += errors;
    env.model.expected_errors[IOCB_ERR_PROTOCOL] = protocol_errors;
  endtask

  task protocol_round();
    int       write_index = int'($urandom_range(env.write_trackers - 1, 0));
    int       read_index = int'($urandom_range(env.read_trackers - 1, 0));
    bit [8:0] write_txn = {1'b0, 8'(write_index)};
    bit [8:0] read_txn = {1'b1, 8'(read_index)};

    inject(snoop_message(4'hF, spare_line), fabric_message(4'hE, write_txn), fabric_message(4'hD, read_txn));
    protocol_case("undefined opcodes on the snoop, response and data channels in one cycle", 3);

    inject(null, fabric_message(IOCB_RSP_GRANT, write_txn), null);
    inject(null, fabric_message(IOCB_RSP_GRANT, write_txn), null);
    protocol_case($sformatf("GRANT to idle write tracker %0d in two cycles in a row", write_index), 2);

    inject(null, null, fabric_message(IOCB_DAT_READ_DATA, read_txn));
    inject(null, null, fabric_message(IOCB_DAT_READ_DATA, read_txn));
    protocol_case($sformatf("READ_DATA to idle read tracker %0d in two cycles in a row", read_index), 2);

    inject(null, fabric_message(IOCB_RSP_GRANT, read_txn), fabric_message(IOCB_DAT_READ_DATA, write_txn));
    protocol_case("GRANT to a read txn and READ_DATA to a write txn in one cycle", 2);

    inject(snoop_message(4'h7, spare_line + 1), fabric_message(IOCB_RSP_GRANT, write_txn),
           fabric_message(IOCB_DAT_READ_DATA, read_txn));
    protocol_case("undefined snoop, GRANT to an idle write tracker and READ_DATA to an idle read tracker in one cycle",
                  3);

    if (env.write_trackers < 256) begin
      inject(null, fabric_message(IOCB_RSP_GRANT, 9'(env.write_trackers)), null);
      protocol_case("GRANT to a write tracker index beyond the build", 1);
    end

    inject(null, null, fabric_message(IOCB_DAT_GRANT_DATA, write_txn));
    inject(null, null, fabric_message(IOCB_DAT_GRANT_DATA, write_txn));
    protocol_case($sformatf("GRANT_DATA to idle write tracker %0d in two cycles in a row", write_index), 2);
  endtask

  // AW AND AR IN ONE CYCLE
  task local_pairs(int pairs);
    no_backpressure();
    for (int n = 0; n < pairs; n++) begin
      env.wait_quiet();
      env.send(local_error_burst(1, n % ids(), unmapped_base));
      env.send(local_error_burst(0, (n + 1) % ids(), unmapped_base));
    end
    env.wait_quiet();
  endtask

  // FABRIC ERRORS AND RELEASES
  // The head write of the stream waits on a line that a CPU holds. The
  // writes behind it are granted with an error and cannot commit, so CPU
  // reads of their lines release them and every new grant carries the
  // error again. Each line has its own reader, so that grant errors reach
  // the write tracker faster than it reports them. The readers start from
  // the last follower, whose first grant came last.
  task readers(bit [41:0] lines[$]);
    cpu_operation operations[$];
    foreach (lines[n]) operations.push_back(null);
    while (!readers_done) begin
      for (int n = lines.size() - 1; n >= 0; n--)
        if (operations[n] == null || operations[n].done)
          operations[n] = env.home.cpu_submit(CPU_READ, n % 2, lines[n], '0);
      @(posedge env.axi_vif.clk);
    end
    foreach (operations[n]) while (!operations[n].done) @(posedge env.axi_vif.clk);
  endtask

  task fabric_errors();
    cpu_operation holds[1];
    cpu_operation follower_holds[$];
    bit [41:0]    followers[$];
    bit [41:0]    poison_lines[$];
    bit [41:0]    error_lines[$];
    int           streams = 1;
    int           behind = env.write_trackers - 1;
    int           requests = env.home.write_requests;

    for (int stream = 0; stream < streams; stream++) begin
      bit [41:0] base = window(stream) >> 6;
      hold_line(stream, base, holds[stream]);
      for (int n = 1; n <= behind; n++) begin
        cpu_operation hold;
        env.inject_grant_error(base + 42'(n), 2'(1 + (n + stream) % 3));
        followers.push_back(base + 42'(n));
        hold_line(n % 2, base + 42'(n), hold);
        follower_holds.push_back(hold);
      end
    end
    for (int n = 0; n < 8; n++) begin
      bit [41:0] line = (window(4) >> 6) + 42'(2 * n);
      if (n % 2 == 0) env.inject_read_poison(line);
      if (n % 3 != 2) env.inject_read_error(line, 2'(1 + n % 3));
      error_lines.push_back(line);
      poison_lines.push_back(line + 1);
    end

    random_backpressure();
    for (int stream = 0; stream < streams; stream++) begin
      bit [41:0] base = window(stream) >> 6;
      env.send(line_burst(1, stream, base, 1));
      for (int n = 1; n <= behind; n++) begin
        iocb_axi_burst burst = line_burst(1, stream, base + 42'(n), 1);
        if (n % 2 == 0) burst.fill(60);
        env.send(burst);
      end
    end
    // Every follower is granted within a few cycles of the others, and the
    // releases start while those reports are still queued.
    while (env.home.write_requests < requests + behind + 1) @(posedge env.axi_vif.clk);
    env.wait_cycles(20);
    foreach (follower_holds[n]) release_line(follower_holds[n]);
    readers_done = 0;
    fork
      readers(followers);
    join_none

    // Reads with error codes and poison alongside
    for (int n = 0; n < 40; n++) begin
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, 2 + n % 2, error_lines[$urandom_range(error_lines.size() - 1, 0)], 1));
    end
    env.wait_cycles(1500);
    readers_done = 1;
    env.wait_cycles(50);
    foreach (holds[stream]) release_line(holds[stream]);
    env.wait_quiet();

    // Lines written poisoned from AW, then written partially over it
    foreach (poison_lines[n]) begin
      iocb_axi_burst burst = line_burst(1, 4, poison_lines[n], 1);
      burst.poison = 1;
      env.send(burst);
    end
    env.wait_quiet();
    foreach (poison_lines[n]) env.send(make_burst(1, 5, {poison_lines[n], 6'h10}, 0, 2));
    env.wait_quiet();
    env.wait_cycles(50);
  endtask

  // TIMEOUTS AHEAD OF GRANT ERRORS
  // Most write trackers time out at one tick, so the write tracker has a
  // long queue of reports while three writes behind a held head are granted
  // with an error, released and granted again.
  task timeouts_and_regrants();
    cpu_operation holds[$];
    bit [41:0]    followers[$];
    bit [41:0]    head = (window(8) >> 6) + 42'd40;
    int           waiting = env.write_trackers - 4;
    bit           slverr;

    write_register(IOCB_REG_TIMEOUT, 1, slverr);
    for (int n = 1; n < waiting; n++) begin
      cpu_operation hold;
      hold_line(n % 2, (window(9) >> 6) + 42'(n), hold);
      holds.push_back(hold);
    end
    begin
      cpu_operation hold;
      hold_line(0, head, hold);
      holds.push_back(hold);
    end
    for (int n = 1; n < waiting; n++) env.send(line_burst(1, 1 + n % (ids() - 1), (window(9) >> 6) + 42'(n), 1));
    env.send(line_burst(1, 0, head, 1));
    for (int n = 1; n <= 3; n++) begin
      followers.push_back(head + 42'(n));
      env.inject_grant_error(head + 42'(n), 2'(n));
      env.send(line_burst(1, 0, head + 42'(n), 1));
    end
    readers_done = 0;
    fork
      readers(followers);
    join_none
    env.wait_cycles(4 * 256 + 100);
    readers_done = 1;
    env.wait_cycles(50);
    foreach (holds[n]) release_line(holds[n]);
    env.wait_quiet();
    env.model.expected_errors[IOCB_ERR_WRITE_TIMEOUT] += waiting;
    write_register(IOCB_REG_TIMEOUT, 64, slverr);
  endtask

  virtual task run();
    env.wait_link();
    env.set_region(0, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    env.wait_cycles(20);

    timeouts_and_regrants();
    check_error_counts("after write timeouts ahead of repeated grant errors");

    for (int round = 0; round < 2; round++) protocol_round();
    check_error_counts("after protocol errors");

    local_pairs(24);
    check_error_counts("after local errors on AW and AR together");

    fabric_errors();
    if (env.home.releases == 0) env.fail("no granted write was released");
    check_error_counts("after fabric errors and releases");
    $display("periph_error_count: %0d protocol errors, %0d releases, %0d grant errors expected",
             protocol_errors, env.home.releases, env.model.expected_errors[IOCB_ERR_GRANT]);
  endtask
endclass

// A store-and-forward master reads a block on one ID and writes it on the
// same ID, sending the W beats only after the read has completed. The read
// has more lines than there are read trackers, so it still has lines to
// allocate while more than 1,024 writes that complete locally are accepted
// between its AR and the destination AW.
class iocb_test_periph_store_forward extends iocb_periph_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 30;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 30;
  endfunction

  function bit read_done(int id);
    return !env.scoreboard.r_expect.exists(id) || env.scoreboard.r_expect[id].size() == 0;
  endfunction

  virtual task run();
    int            local_bursts = 2500;
    int            lines = env.read_trackers + 8;
    bit [41:0]     source = window(0) >> 6;
    bit [41:0]     destination = window(1) >> 6;
    cpu_operation  hold;
    iocb_axi_burst read;
    iocb_axi_burst write;
    int            accepted;

    void'($value$plusargs("LOCAL_BURSTS=%d", local_bursts));
    if (lines < 16) lines = 16;
    if (lines > 64) lines = 64;
    env.wait_link();
    env.set_region(0, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    no_backpressure();

    // The read waits far longer than a timeout period, so ticks are off.
    env.apb.write(IOCB_REG_TIMEOUT, 32'h0);

    // READ WITH LINES LEFT TO ALLOCATE
    hold_line(0, source, hold);
    read = line_burst(0, 0, source, lines);
    env.send(read);
    while (env.master.queued() > 0) @(posedge env.axi_vif.clk);

    // LOCAL ERRORS, THEN THE DESTINATION WRITE
    accepted = env.scoreboard.writes_accepted;
    for (int n = 0; n < local_bursts; n++) begin
      while (env.master.queued() >= 4) @(posedge env.axi_vif.clk);
      env.send(local_error_burst(1, n % ids(), unmapped_base));
    end
    write = line_burst(1, 0, destination, lines);
    write.w_hold = 1;
    env.send(write);
    while (env.master.queued() > 0) @(posedge env.axi_vif.clk);
    accepted = env.scoreboard.writes_accepted - accepted - 1;
    if (read_done(0)) env.fail("the read completed before the destination write was accepted");

    // DATA ARRIVES, THEN W
    release_line(hold);
    while (!read_done(0)) @(posedge env.axi_vif.clk);
    write.w_hold = 0;
    env.wait_quiet();
    $display("periph_store_forward: %0d-line read and write, %0d local error writes between them", lines,
             accepted);
  endtask
endclass

// CLEAN and INVALIDATE bursts behind writes of their own ID, with
// completion errors, CPU traffic on the lines and bursts into unmapped
// regions.
class iocb_test_periph_maintenance extends iocb_periph_test;
  bit [47:0]     unmapped_base = 48'h0000_2000_0000;
  iocb_axi_burst pending[bit [41:0]][$];  // maintenance bursts by line, oldest first
  int            requests;
  bit            done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 60;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 40;
  endfunction

  // Each CLEAN or INVALIDATE leaves at its ordering point, so every older
  // write of its stream has committed by then. The request and the
  // write-backs use different channels, which have no order between them,
  // so an older write-back may show on the data channel up to
  // WRITE_BACK_SKEW cycles after the request.
  localparam int WRITE_BACK_SKEW = 4;

  task check_older_writes(iocb_axi_burst burst, bit [41:0] line, iocb_write_record older[$]);
    env.wait_cycles(WRITE_BACK_SKEW);
    foreach (older[n])
      if (!older[n].committed)
        env.fail($sformatf("line %h of %s sent, and the older write of its stream to line %h was still not written back %0d cycles later",
                           line, burst.describe(), older[n].line, WRITE_BACK_SKEW));
  endtask

  task monitor();
    while (!done) begin
      @(posedge env.axi_vif.clk);
      if (env.fabric_vif.m_fab_rreq_valid
          && env.fabric_vif.m_fab_rreq_opcode inside {IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE}
          && env.fabric_vif.m_fab_rreq_allow_retry)
        request_seen(env.fabric_vif.m_fab_rreq_addr, env.fabric_vif.m_fab_rreq_opcode,
                     env.fabric_vif.m_fab_rreq_attr, env.fabric_vif.m_fab_rreq_mask);
    end
  endtask

  function void request_seen(bit [41:0] line, bit [3:0] opcode, bit [2:0] attr, bit [63:0] mask);
    iocb_axi_burst    burst;
    bit [3:0]         expected;
    bit               mask_found;
    iocb_write_record older[$];
    requests++;
    if (!pending.exists(line) || pending[line].size() == 0) begin
      env.fail($sformatf("%s of line %h with no maintenance burst on that line",
                         opcode == IOCB_REQ_CLEAN ? "CLEAN" : "INVALIDATE", line));
      return;
    end
    burst = pending[line].pop_front();
    expected = (burst.opcode == IOCB_AXOP_CLEAN) ? IOCB_REQ_CLEAN : IOCB_REQ_INVALIDATE;
    if (opcode != expected)
      env.fail($sformatf("line %h of %s sent with opcode %0d", line, burst.describe(), opcode));
    if (attr[IOCB_ATTR_DEVICE_BIT] || attr[IOCB_ATTR_NOSNOOP_BIT] != burst.nosnoop)
      env.fail($sformatf("line %h of %s sent with attributes %b", line, burst.describe(), attr));
    foreach (burst.ops[n]) if (burst.ops[n].line == line && burst.ops[n].mask == mask) mask_found = 1;
    if (!mask_found) env.fail($sformatf("line %h of %s sent with mask %h", line, burst.describe(), mask));
    foreach (env.model.uncommitted[n]) begin
      if (env.model.uncommitted[n].order >= burst.accept_order) break;
      if (env.model.uncommitted[n].id == burst.id && (!burst.ido || env.model.uncommitted[n].tag == burst.tag))
        older.push_back(env.model.uncommitted[n]);
    end
    if (older.size() > 0) fork
      check_older_writes(burst, line, older);
    join_none
  endfunction

  function iocb_axi_burst maintenance_burst(int id, bit [47:0] base, int pages);
    iocb_axi_burst burst = random_burst(0, id, base, pages);
    burst.opcode = chance(50) ? IOCB_AXOP_CLEAN : IOCB_AXOP_INVALIDATE;
    burst.relaxed = 0;
    return burst;
  endfunction

  // One burst at a time per line, so that a request names its burst.
  task send_maintenance(iocb_axi_burst burst);
    if (env.model.local_result(burst) == IOCB_RESP_OKAY) begin
      burst.split();
      foreach (burst.ops[n])
        while (pending.exists(burst.ops[n].line) && pending[burst.ops[n].line].size() > 0)
          @(posedge env.axi_vif.clk);
      foreach (burst.ops[n]) pending[burst.ops[n].line].push_back(burst);
    end
    env.send(burst);
  endtask

  task cpu_loop(int cpu, bit [41:0] base);
    while (!done) begin
      bit [41:0]  line = base + 42'($urandom_range(63, 0));
      bit [511:0] data;
      if (chance(30)) env.cpu[cpu].steal_line(line);
      else env.cpu[cpu].read_line(line, data);
      env.wait_cycles(int'($urandom_range(20, 1)));
    end
  endtask

  virtual task run();
    int lines_checked;
    traffic.max_lines = 3;
    traffic.ido_percent = 30;
    env.set_region(1, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    for (int n = 0; n < 12; n++) env.inject_completion_error((window(n % 4) >> 6) + 42'(5 * n), 2'(1 + n % 3));

    fork
      monitor();
      cpu_loop(0, window(0) >> 6);
      cpu_loop(1, window(1) >> 6);
    join_none

    // WRITES, THEN CLEAN OR INVALIDATE OF THEIR LINES
    for (int round = 0; round < 120; round++) begin
      int id = round % 4;
      iocb_axi_burst write;
      iocb_axi_burst maintenance;
      if (round % 30 == 0) random_backpressure();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      write = random_burst(1, id, window(id), 1);
      write.relaxed = 0;
      env.send(write);
      if (chance(50)) env.send(random_burst(1, id, window(id), 1));
      maintenance = maintenance_burst(id, window(id), 1);
      maintenance.addr = write.addr;
      maintenance.tag = write.tag;
      if (maintenance.burst == IOCB_BURST_WRAP) maintenance.addr &= ~48'(maintenance.size_bytes() - 1);
      if (maintenance.crosses_page()) maintenance.len = 0;
      send_maintenance(maintenance);
      if (round % 10 == 9) send_maintenance(maintenance_burst(id, unmapped_base, 1));
    end
    env.wait_quiet();

    // THE HOME HOLDS THE CURRENT DATA
    for (int n = 0; n < 16; n++) begin
      bit [41:0]  line = (window(n % 4) >> 6) + 42'($urandom_range(63, 0));
      bit [511:0] seen;
      bit [511:0] expected;
      bit         poison;
      env.cpu[n % 2].read_line(line, seen);
      env.model.touch(line);
      env.model.version(line, env.model.versions(line), expected, poison);
      lines_checked++;
      if (seen != expected) env.fail($sformatf("CPU read of line %h after its maintenance gives %h, expected %h",
                                               line, seen, expected));
    end
    done = 1;
    env.wait_cycles(50);
    foreach (pending[line])
      if (pending[line].size() > 0) env.fail($sformatf("line %h of %s was never sent", line,
                                                       pending[line][0].describe()));
    if (requests == 0) env.fail("no CLEAN or INVALIDATE reached the fabric");
    check_error_counts("after maintenance");
    $display("periph_maintenance: %0d CLEAN and INVALIDATE requests, %0d lines read back", requests, lines_checked);
  endtask
endclass

// Device accesses on AR and AW of the same IDs as coherent traffic. The
// model checks device order, masks, data, and B after COMPLETION.
class iocb_test_periph_device extends iocb_periph_test;
  bit [47:0] device_base = 48'h0000_3000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 40;
    env.cfg.mem_latency_min = 3;
    env.cfg.mem_latency_max = 30;
  endfunction

  virtual task run();
    traffic.max_lines = 3;
    env.set_region(2, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    for (int n = 0; n < 16; n++) begin
      bit [41:0] line = (device_base >> 6) + 42'(7 * n);
      if (n % 2 == 0) env.inject_completion_error(line, 2'(1 + n % 3));
      else env.inject_read_error(line, 2'(1 + n % 3));
    end

    for (int n = 0; n < 400; n++) begin
      int id = int'($urandom_range(3, 0));
      bit is_write = chance(50);
      iocb_axi_burst burst;
      if (n % 50 == 0) random_backpressure();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (chance(50)) burst = random_burst(is_write, id, device_base, 4);
      else burst = random_burst(is_write, id, window(id), window_pages);
      env.send(burst);
    end
    env.wait_quiet();
    if (env.model.device_accesses == 0) env.fail("no device access reached the fabric");
    check_error_counts("after device traffic");
    $display("periph_device: %0d device accesses, %0d device writes at the home", env.model.device_accesses,
             env.home.device_writes);
  endtask
endclass

// CLEAN and INVALIDATE into a device region complete locally with SLVERR
// among device reads and writes of the same IDs.
class iocb_test_periph_maintenance_device extends iocb_periph_test;
  bit [47:0] device_base = 48'h0000_3000_0000;
  int        requests;
  bit        done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task monitor();
    while (!done) begin
      @(posedge env.axi_vif.clk);
      if (env.fabric_vif.m_fab_rreq_valid
          && env.fabric_vif.m_fab_rreq_opcode inside {IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE}) begin
        requests++;
        if (requests <= 4)
          env.fail($sformatf("request opcode %0d for device line %h, which must complete locally",
                             env.fabric_vif.m_fab_rreq_opcode, env.fabric_vif.m_fab_rreq_addr));
      end
    end
  endtask

  virtual task run();
    traffic.max_lines = 2;
    env.set_region(0, device_base, device_base + 48'h1fff, IOCB_RTYPE_DEVICE);
    fork
      monitor();
    join_none
    for (int n = 0; n < 120; n++) begin
      int            id = n % 4;
      iocb_axi_burst burst = random_burst(chance(50), id, device_base, 2);
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (n % 3 == 0) begin
        burst = random_burst(0, id, device_base, 2);
        burst.opcode = chance(50) ? IOCB_AXOP_CLEAN : IOCB_AXOP_INVALIDATE;
      end
      env.send(burst);
    end
    env.wait_quiet();
    done = 1;
    check_error_counts("after device maintenance");
    $display("periph_maintenance_device: %0d CLEAN or INVALIDATE requests reached the fabric", requests);
  endtask
endclass

// Region types and the CTRL default type, reprogrammed between phases.
// Every request must carry the attributes of the type that its burst
// decodes to.
class iocb_test_periph_regions extends iocb_periph_test;
  bit done;
  int checked[4];

  function new(iocb_env env);
    super.new(env);
  endfunction

  task program_region(int n, bit [47:0] base, bit [47:0] limit, bit [1:0] kind, bit enable);
    bit [11:0] offset = IOCB_REG_REGION + 12'(IOCB_REGION_STRIDE * n);
    env.apb.write(offset + IOCB_REGION_BASE_HI, 32'(base[47:32]));
    env.apb.write(offset + IOCB_REGION_LIMIT_LO, {limit[31:12], 12'h0});
    env.apb.write(offset + IOCB_REGION_LIMIT_HI, 32'(limit[47:32]));
    env.apb.write(offset + IOCB_REGION_BASE_LO, {base[31:12], 9'h0, enable, kind});
    env.model.region[n].enable = enable;
    env.model.region[n].kind = kind;
    env.model.region[n].base_page = base[47:12];
    env.model.region[n].limit_page = limit[47:12];
    env.wait_cycles(2);
  endtask

  function void check_attributes(bit [41:0] line, bit [2:0] attr, string what);
    bit [1:0] kind = env.model.decode({line, 6'h0});
    checked[kind]++;
    if (kind == IOCB_RTYPE_UNMAPPED)
      env.fail($sformatf("%s for line %h, which is unmapped", what, line));
    else if (attr[IOCB_ATTR_NONCOHERENT_BIT] != (kind == IOCB_RTYPE_NONCOHERENT)
             || attr[IOCB_ATTR_DEVICE_BIT] != (kind == IOCB_RTYPE_DEVICE))
      env.fail($sformatf("%s for line %h of region type %0d has attributes %b", what, line, kind, attr));
  endfunction

  task monitor();
    while (!done) begin
      @(posedge env.axi_vif.clk);
      if (env.fabric_vif.m_fab_wreq_valid)
        check_attributes(env.fabric_vif.m_fab_wreq_addr, env.fabric_vif.m_fab_wreq_attr, "ownership request");
      if (env.fabric_vif.m_fab_rreq_valid)
        check_attributes(env.fabric_vif.m_fab_rreq_addr, env.fabric_vif.m_fab_rreq_attr, "read request");
    end
  endtask

  task phase(int bursts);
    for (int n = 0; n < bursts; n++) begin
      int id = int'($urandom_range(7, 0));
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (n % 40 == 0) random_backpressure();
      env.send(random_burst(chance(50), id, window(id), window_pages));
    end
    env.wait_quiet();
  endtask

  virtual task run();
    traffic.max_lines = 3;
    fork
      monitor();
    join_none

    // Non-coherent, device and unmapped windows over a coherent default
    program_region(0, window(0), window(1) + 48'h3fff, IOCB_RTYPE_NONCOHERENT, 1);
    program_region(1, window(2), window(2) + 48'h3fff, IOCB_RTYPE_DEVICE, 1);
    program_region(2, window(3), window(3) + 48'h3fff, IOCB_RTYPE_UNMAPPED, 1);
    program_region(3, window(4) + 48'h3000, window(4), IOCB_RTYPE_UNMAPPED, 1);
    phase(200);

    // Non-coherent default, the lower region wins where two overlap
    env.set_ctrl(IOCB_RTYPE_NONCOHERENT, 0);
    program_region(0, window(0), window(0) + 48'h3fff, IOCB_RTYPE_COHERENT, 1);
    program_region(1, window(0), window(2) + 48'h3fff, IOCB_RTYPE_DEVICE, 1);
    program_region(2, 48'h0, 48'h0, IOCB_RTYPE_UNMAPPED, 0);
    phase(200);

    // Device default
    env.set_ctrl(IOCB_RTYPE_DEVICE, 0);
    program_region(1, window(5), window(7) + 48'h3fff, IOCB_RTYPE_NONCOHERENT, 1);
    phase(150);

    // Unmapped default with every region off but one
    env.set_ctrl(IOCB_RTYPE_UNMAPPED, 0);
    program_region(0, window(1), window(1) + 48'h3fff, IOCB_RTYPE_COHERENT, 1);
    program_region(1, 48'h0, 48'h0, IOCB_RTYPE_COHERENT, 0);
    program_region(3, 48'h0, 48'h0, IOCB_RTYPE_COHERENT, 0);
    phase(150);

    env.set_ctrl(IOCB_RTYPE_COHERENT, 0);
    done = 1;
    foreach (checked[kind])
      if (kind != IOCB_RTYPE_UNMAPPED && checked[kind] == 0)
        env.fail($sformatf("no request of region type %0d was seen", kind));
    check_error_counts("after region phases");
    $display("periph_regions: requests checked by type %0d %0d %0d", checked[0], checked[1], checked[2]);
  endtask
endclass

// Barriers between token writes of many streams. CPU observers check that
// no write after a barrier is visible while a write ahead of it is not.
// A held line then keeps more barriers open than the table holds.
class iocb_test_periph_barriers extends iocb_periph_test;
  bit [41:0] write_line[$];
  bit [63:0] write_token[$];
  int        write_epoch[$];
  bit [63:0] line_tokens[bit [41:0]][$];  // tokens of each line in order of acceptance
  int        epoch;
  int        checked_pairs;
  bit        done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 80;
  endfunction

  function void token_write(int id, bit [41:0] line);
    iocb_axi_burst burst = line_burst(1, id, line, 1);
    bit [63:0]     token = {$urandom(), $urandom()};
    burst.wdata[0][63:0] = token;
    burst.relaxed = chance(15);
    burst.ido = chance(20);
    burst.tag = 16'($urandom_range(3, 0));
    write_line.push_back(line);
    write_token.push_back(token);
    write_epoch.push_back(epoch);
    line_tokens[line].push_back(token);
    env.send(burst);
  endfunction

  function iocb_axi_burst barrier(int id);
    iocb_axi_burst burst = make_burst(1, id, window(id), 0, full_size());
    burst.opcode = IOCB_AXOP_BARRIER;
    epoch++;
    env.send(burst);
    return burst;
  endfunction

  function int position(bit [41:0] line, bit [63:0] token);
    if (!line_tokens.exists(line)) return -1;
    for (int index = line_tokens[line].size() - 1; index >= 0; index--)
      if (line_tokens[line][index] == token) return index;
    return -1;
  endfunction

  function int index_in_line(int write);
    int index = -1;
    for (int n = 0; n <= write; n++) if (write_line[n] == write_line[write]) index++;
    return index;
  endfunction

  task observer(int cpu);
    while (!done) begin
      int         later;
      int         earlier;
      bit [511:0] data;
      env.wait_cycles(int'($urandom_range(10, 1)));
      if (write_line.size() < 2 || write_epoch[$] == 0) continue;
      later = int'($urandom_range(write_line.size() - 1, 0));
      if (write_epoch[later] == 0) continue;
      env.cpu[cpu].read_line(write_line[later], data);
      if (position(write_line[later], data[63:0]) < index_in_line(later)) continue;
      do earlier = int'($urandom_range(later, 0)); while (write_epoch[earlier] >= write_epoch[later]);
      env.cpu[cpu].read_line(write_line[earlier], data);
      checked_pairs++;
      if (position(write_line[earlier], data[63:0]) < index_in_line(earlier))
        env.fail($sformatf("cpu%0d saw line %h of a write after barrier %0d, but line %h of a write ahead of it holds older data",
                           cpu, write_line[later], write_epoch[later], write_line[earlier]));
    end
  endtask

  virtual task run();
    cpu_operation  hold;
    int            requests;
    iocb_axi_burst waiting[$];
    iocb_axi_burst read;

    // RANDOM BARRIERS AMONG MANY STREAMS
    fork
      observer(0);
      observer(1);
    join_none
    for (int n = 0; n < 600; n++) begin
      int id = int'($urandom_range(7, 0));
      if (n % 100 == 0) random_backpressure();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (chance(6)) void'(barrier(id));
      else token_write(id, (window(id) >> 6) + 42'($urandom_range(15, 0)));
    end
    env.wait_quiet();
    done = 1;
    env.wait_cycles(100);
    if (checked_pairs == 0) env.fail("no observation saw a write after a barrier");

    // MORE BARRIERS THAN THE TABLE HOLDS
    // The fifth barrier is accepted on AW and waits, and a read of an idle
    // ID completes meanwhile.
    no_backpressure();
    hold_line(0, window(8) >> 6, hold);
    requests = env.home.write_requests;
    token_write(0, window(8) >> 6);
    // Each barrier gets a write behind it where the build lets that many
    // write bursts wait for B. At the small build only the first does, so
    // the held write, six barriers and one write fit its eight.
    for (int n = 0; n < IOCB_BARRIERS + 2; n++) begin
      waiting.push_back(barrier(n % 4));
      if (n == 0 || env.write_trackers > 2 * (IOCB_BARRIERS + 2))
        token_write(n % 4, (window(9) >> 6) + 42'(n));
    end
    read = line_burst(0, 6, (window(6) >> 6) + 5, 1);
    env.send(read);
    env.wait_cycles(400);
    if (env.home.write_requests != requests + 1)
      env.fail($sformatf("%0d ownership requests while the first barrier waited, expected only the held write",
                         env.home.write_requests - requests));
    foreach (waiting[n]) begin
      if (waiting[n].done) env.fail($sformatf("barrier %0d completed while the held write waited", n));
      if (n == IOCB_BARRIERS && waiting[n].accept_cycle == 0)
        env.fail("the fifth barrier was not accepted on AW while four were outstanding");
    end
    if (!read.done) env.fail("a read of another ID did not complete while the barriers waited");
    release_line(hold);
    env.wait_quiet();
    $display("periph_barriers: %0d barriers, %0d observed pairs", epoch, checked_pairs);
  endtask
endclass

// A write that times out is logged and keeps waiting, then commits in
// order under observers. A read that times out returns SLVERR and its
// tracker serves later reads. TIMEOUT takes the values of its field.
class iocb_test_periph_timeouts extends iocb_periph_test;
  localparam int TICK = 256;
  bit observed;
  bit committed;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 20;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 20;
  endfunction

  task expect_irq(bit expected, string what);
    env.wait_cycles(3);
    if (env.apb_vif.irq != expected) env.fail($sformatf("%s: irq is %0d", what, env.apb_vif.irq));
  endtask

  virtual task run();
    cpu_operation hold;
    bit [41:0]    base = window(0) >> 6;
    bit [41:0]    read_line = window(1) >> 6;
    ordered_write list[$];
    bit           slverr;

    env.wait_link();
    write_register(IOCB_REG_TIMEOUT, 1, slverr);
    write_register(IOCB_REG_INT_MASK, (1 << IOCB_ERR_WRITE_TIMEOUT) | (1 << IOCB_ERR_READ_TIMEOUT), slverr);
    no_backpressure();

    // WRITE TIMEOUT
    hold_line(0, base, hold);
    for (int n = 0; n < 8; n++) begin
      ordered_write entry;
      iocb_axi_burst burst = line_burst(1, 0, base + 42'(n), 1);
      entry.line = base + 42'(n);
      entry.token = {$urandom(), $urandom()};
      burst.wdata[0][63:0] = entry.token;
      list.push_back(entry);
      env.send(burst);
    end
    observed = 0;
    committed = 0;
    fork
      begin
        while (!committed) env.cpu[1].observe(list, 0, 20);
        env.cpu[1].observe(list, 0, 40);
        observed = 1;
      end
    join_none
    env.wait_cycles(5 * TICK);
    env.model.expected_errors[IOCB_ERR_WRITE_TIMEOUT] = 1;
    check_error_counts("write held for five tick periods");
    expect_irq(1, "after the write timeout");
    if (env.model.uncommitted.size() != 8) env.fail("a write committed past the write that timed out");
    release_line(hold);
    env.wait_quiet();
    committed = 1;
    wait (observed);
    if (env.cpu[1].ordered_pairs == 0) env.fail("no observation saw a newer write of the stream");
    clear_status();
    expect_irq(0, "after INT_STATUS was cleared");

    // READ TIMEOUT
    hold_line(0, read_line, hold);
    env.model.read_timeout[read_line] = 1;
    env.send(line_burst(0, 1, read_line, 2));
    env.wait_quiet();
    env.model.expected_errors[IOCB_ERR_READ_TIMEOUT] = 1;
    check_error_counts("read held past its timeout");
    expect_irq(1, "after the read timeout");
    env.model.read_timeout.delete(read_line);
    release_line(hold);
    env.wait_cycles(100);
    for (int n = 0; n < 4 * env.read_trackers; n++) begin
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, 1 + n % 3, read_line + 42'(n % 3), 1));
    end
    env.wait_quiet();
    check_error_counts("reads after the late data");

    // TIMEOUT FIELD
    write_register(IOCB_REG_TIMEOUT, 0, slverr);
    expect_register(IOCB_REG_TIMEOUT, 0, 32'hFFFF_FFFF, "TIMEOUT written 0");
    hold_line(0, read_line + 8, hold);
    env.send(line_burst(0, 2, read_line + 8, 1));
    env.wait_cycles(6 * TICK);
    release_line(hold);
    env.wait_quiet();
    check_error_counts("read held with the ticks stopped");
    write_register(IOCB_REG_TIMEOUT, 32'hFFFF_FFFF, slverr);
    expect_register(IOCB_REG_TIMEOUT, 32'h0000_FFFF, 32'hFFFF_FFFF, "TIMEOUT written all ones");
    write_register(IOCB_REG_TIMEOUT, 32'h0001_2345, slverr);
    expect_register(IOCB_REG_TIMEOUT, 32'h0000_2345, 32'hFFFF_FFFF, "TIMEOUT written 0x12345");
    write_register(IOCB_REG_TIMEOUT, 64, slverr);
  endtask
endclass

// Reset values and access types of every register from the table in
// dv/tests/cases, and PSLVERR outside the map.
class iocb_test_periph_registers extends iocb_periph_test;
  localparam string TABLE = "dv/tests/cases/iocb_registers.txt";
  localparam int REGIONS = 8;           // every shipped build
  int rows;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function bit [31:0] build_word();
    return {8'(REGIONS), 4'($clog2(env.data_width / 64)), 4'(env.id_width - 1), 8'(env.read_trackers - 1),
            8'(env.write_trackers - 1)};
  endfunction

  task check_row(bit [11:0] offset, string name, string access, bit [31:0] reset, bit [31:0] writable);
    bit [31:0] value;
    bit        slverr;
    string     what = $sformatf("%s at %h", name, offset);
    rows++;

    if (access == "NONE") begin
      read_register(offset, value, slverr);
      if (!slverr || value != 0) env.fail($sformatf("%s: read gives PSLVERR %0d data %h", what, slverr, value));
      write_register(offset, 32'hFFFF_FFFF, slverr);
      if (!slverr) env.fail($sformatf("%s: write without PSLVERR", what));
      return;
    end

    // RESET VALUE
    read_register(offset, value, slverr);
    if (slverr) env.fail($sformatf("%s: read gives PSLVERR", what));
    if (value != reset) env.fail($sformatf("%s: reads %h after reset, expected %h", what, value, reset));

    // ACCESS
    write_register(offset, 32'hFFFF_FFFF, slverr);
    if (slverr) env.fail($sformatf("%s: write gives PSLVERR", what));
    read_register(offset, value, slverr);
    if (access == "RW") begin
      if (value != writable) env.fail($sformatf("%s: reads %h after writing ones, expected %h", what, value, writable));
      write_register(offset, 32'h0, slverr);
      read_register(offset, value, slverr);
      if (value != 0) env.fail($sformatf("%s: reads %h after writing zero", what, value));
      write_register(offset, reset, slverr);
    end else if (value != reset) begin
      env.fail($sformatf("%s: %s register reads %h after writing ones, expected %h", what, access, value, reset));
    end
  endtask

  virtual task run();
    int        file;
    string     text;
    bit [11:0] offset;
    string     name;
    string     access;
    string     reset_text;
    bit [31:0] reset;
    bit [31:0] writable;
    string     scope;

    env.wait_link();
    env.wait_cycles(4);
    file = $fopen(TABLE, "r");
    if (file == 0) begin
      env.fail($sformatf("cannot open %s", TABLE));
      return;
    end
    while ($fgets(text, file) > 0) begin
      if (text.len() < 2 || text[0] == "#") continue;
      if ($sscanf(text, "%h %s %s %s %h %s", offset, name, access, reset_text, writable, scope) != 6) begin
        env.fail($sformatf("%s: cannot read the line %s", TABLE, text));
        continue;
      end
      if (reset_text == "BUILD") reset = build_word();
      else if (reset_text == "LINK") reset = 32'h1;
      else void'($sscanf(reset_text, "%h", reset));
      if (scope == "REGION") begin
        for (int n = 0; n < REGIONS; n++)
          check_row(offset + 12'(IOCB_REGION_STRIDE * n), $sformatf("REGION%0d_%s", n, name), access, reset,
                    writable);
      end else if (scope == "BEYOND") begin
        check_row(offset + 12'(IOCB_REGION_STRIDE * REGIONS), $sformatf("REGION%0d_%s", REGIONS, name), access,
                  reset, writable);
      end else begin
        check_row(offset, name, access, reset, writable);
      end
    end
    $fclose(file);
    if (env.apb_vif.irq) env.fail("irq is high with no error logged");
    if (rows < 40) env.fail($sformatf("only %0d register rows checked", rows));
    $display("periph_registers: %0d offsets checked", rows);

    // Traffic still works with the reset values put back.
    for (int n = 0; n < 20; n++) env.send(random_burst(chance(50), n % 4, window(n % 4), window_pages));
  endtask
endclass

// Every error type at the top level, read back from the log, the counters,
// INT_STATUS and irq, with write-one-to-clear on the log and the status.
class iocb_test_periph_error_log extends iocb_periph_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  bit [47:0] device_base = 48'h0000_3000_0000;
  int        protocol_errors;
  int        timeouts[2];

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 20;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 20;
  endfunction

  task clear_all();
    bit slverr;
    clear_status();
    write_register(IOCB_REG_ERR_INFO, 32'h8000_0000, slverr);
    expect_register(IOCB_REG_ERR_INFO, 0, 32'h8000_0000, "ERR_INFO valid after clearing");
    expect_register(IOCB_REG_INT_STATUS, 0, 32'hFFFF_FFFF, "INT_STATUS after clearing");
  endtask

  task expect_log(int kind, int id, bit [47:0] addr, bit [15:0] tag, string what);
    bit slverr;
    env.wait_cycles(6);
    expect_register(IOCB_REG_ERR_INFO, {1'b1, 7'h0, 16'(id), 4'h0, 4'(kind)}, 32'hFFFF_FFFF, {what, ", ERR_INFO"});
    expect_register(IOCB_REG_ERR_ADDR_LO, addr[31:0], 32'hFFFF_FFFF, {what, ", ERR_ADDR_LO"});
    expect_register(IOCB_REG_ERR_ADDR_HI, 32'(addr[47:32]), 32'hFFFF_FFFF, {what, ", ERR_ADDR_HI"});
    expect_register(IOCB_REG_ERR_TAG, 32'(tag), 32'hFFFF_FFFF, {what, ", ERR_TAG"});
    expect_register(IOCB_REG_INT_STATUS, 1 << kind, 32'hFFFF_FFFF, {what, ", INT_STATUS"});
    check_error_counts(what);

    // IRQ FOLLOWS STATUS AND MASK
    write_register(IOCB_REG_INT_MASK, 1 << kind, slverr);
    env.wait_cycles(3);
    if (!env.apb_vif.irq) env.fail($sformatf("%s: irq low with the type unmasked", what));
    write_register(IOCB_REG_INT_MASK, 32'h3FF & ~(1 << kind), slverr);
    env.wait_cycles(3);
    if (env.apb_vif.irq) env.fail($sformatf("%s: irq high with only other types unmasked", what));
    write_register(IOCB_REG_INT_MASK, 32'h3FF, slverr);
    write_register(IOCB_REG_INT_STATUS, 32'h3FF & ~(1 << kind), slverr);
    env.wait_cycles(3);
    if (!env.apb_vif.irq) env.fail($sformatf("%s: irq dropped when other status bits were written", what));
    clear_status();
    env.wait_cycles(3);
    if (env.apb_vif.irq) env.fail($sformatf("%s: irq high after INT_STATUS was cleared", what));
    write_register(IOCB_REG_INT_MASK, 0, slverr);
    expect_register(IOCB_REG_ERR_INFO, 32'h8000_0000, 32'h8000_0000,
                    {what, ", ERR_INFO valid after clearing INT_STATUS only"});
  endtask

  function iocb_axi_burst with_tag(iocb_axi_burst burst, bit [15:0] tag);
    burst.tag = tag;
    return burst;
  endfunction

  virtual task run();
    bit [41:0]     line;
    iocb_axi_burst burst;
    cpu_operation  hold;
    bit            slverr;

    env.wait_link();
    env.set_region(0, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    env.set_region(1, device_base, device_base + 48'h0fff, IOCB_RTYPE_DEVICE);
    no_backpressure();

    // UNMAPPED, THEN A SECOND ERROR THAT THE LOG MUST NOT TAKE
    clear_all();
    burst = with_tag(make_burst(0, 3, unmapped_base + 48'h128, 0, 2), 16'h1234);
    send_and_wait(burst);
    send_and_wait(with_tag(make_burst(0, 4, unmapped_base + 48'h200, 0, 2), 16'h4444));
    expect_log(IOCB_ERR_UNMAPPED, 3, burst.addr, 16'h1234, "unmapped read");

    // UNSUPPORTED
    clear_all();
    burst = with_tag(make_burst(1, 5, window(5) + 48'h210, 1, 2, IOCB_BURST_FIXED), 16'hBEEF);
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNSUPPORTED, 5, burst.addr, 16'hBEEF, "FIXED write");

    // GRANT
    clear_all();
    line = (window(6) >> 6) + 3;
    env.inject_grant_error(line, IOCB_FAB_NONEXISTENT);
    send_and_wait(with_tag(line_burst(1, 6, line, 1), 16'h0042));
    expect_log(IOCB_ERR_GRANT, 6, {line, 6'h0}, 16'h0042, "grant error");

    // READ
    clear_all();
    line = (window(7) >> 6) + 5;
    env.inject_read_error(line, IOCB_FAB_DATA_ERROR);
    send_and_wait(with_tag(make_burst(0, 7, {line, 6'h20}, 0, 2), 16'h0777));
    expect_log(IOCB_ERR_READ, 7, {line, 6'h0}, 16'h0777, "read data error");

    // COMPLETION
    clear_all();
    line = (device_base >> 6) + 9;
    env.inject_completion_error(line, IOCB_FAB_PROTOCOL);
    send_and_wait(with_tag(line_burst(1, 2, line, 1), 16'h2222));
    expect_log(IOCB_ERR_COMPLETION, 2, {line, 6'h0}, 16'h2222, "device write completion error");

    // POISON_IN
    clear_all();
    line = (window(1) >> 6) + 7;
    env.inject_read_poison(line);
    send_and_wait(with_tag(line_burst(0, 1, line, 1), 16'h0101));
    expect_log(IOCB_ERR_POISON_IN, 1, {line, 6'h0}, 16'h0101, "poisoned read data");

    // POISON_OUT
    clear_all();
    line = (window(4) >> 6) + 11;
    burst = with_tag(line_burst(1, 4, line, 1), 16'h0404);
    burst.poison = 1;
    send_and_wait(burst);
    expect_log(IOCB_ERR_POISON_OUT, 4, {line, 6'h0}, 16'h0404, "write poisoned on AW");

    // WRITE_TIMEOUT
    clear_all();
    write_register(IOCB_REG_TIMEOUT, 1, slverr);
    line = (window(9) >> 6) + 1;
    hold_line(0, line, hold);
    env.send(with_tag(line_burst(1, 9, line, 1), 16'h0909));
    env.wait_cycles(4 * 256);
    env.model.expected_errors[IOCB_ERR_WRITE_TIMEOUT]++;
    expect_log(IOCB_ERR_WRITE_TIMEOUT, 9, {line, 6'h0}, 16'h0909, "write timeout");
    release_line(hold);
    env.wait_quiet();

    // READ_TIMEOUT
    clear_all();
    line = (window(10) >> 6) + 2;
    hold_line(0, line, hold);
    env.model.read_timeout[line] = 1;
    send_and_wait(with_tag(line_burst(0, 10, line, 1), 16'h0A0A));
    env.model.expected_errors[IOCB_ERR_READ_TIMEOUT]++;
    expect_log(IOCB_ERR_READ_TIMEOUT, 10, {line, 6'h0}, 16'h0A0A, "read timeout");
    release_line(hold);
    env.wait_cycles(50);
    env.model.read_timeout.delete(line);
    write_register(IOCB_REG_TIMEOUT, 64, slverr);

    // PROTOCOL, WITH AND WITHOUT A LINE ADDRESS
    clear_all();
    line = 42'h0300_0040;
    inject(snoop_message(4'hC, line), null, null);
    wait_injected();
    env.model.expected_errors[IOCB_ERR_PROTOCOL]++;
    expect_log(IOCB_ERR_PROTOCOL, 0, {line, 6'h0}, 16'h0, "undefined snoop opcode");
    clear_all();
    inject(null, fabric_message(4'hB, 9'h003), null);
    wait_injected();
    env.model.expected_errors[IOCB_ERR_PROTOCOL]++;
    expect_log(IOCB_ERR_PROTOCOL, 0, 48'h0, 16'h0, "undefined response opcode");
  endtask
endclass

// Errors of several types with a clear of the log after each. Every log
// register must read zero after the clear, until the next error is logged
// with its own type, ID, address and tag.
class iocb_test_periph_log_clear extends iocb_periph_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  task expect_empty_log(string what);
    expect_register(IOCB_REG_ERR_INFO, 0, 32'hFFFF_FFFF, {what, ", ERR_INFO"});
    expect_register(IOCB_REG_ERR_ADDR_LO, 0, 32'hFFFF_FFFF, {what, ", ERR_ADDR_LO"});
    expect_register(IOCB_REG_ERR_ADDR_HI, 0, 32'hFFFF_FFFF, {what, ", ERR_ADDR_HI"});
    expect_register(IOCB_REG_ERR_TAG, 0, 32'hFFFF_FFFF, {what, ", ERR_TAG"});
  endtask

  task expect_log(int kind, int id, bit [47:0] addr, bit [15:0] tag, string what);
    env.wait_cycles(6);
    expect_register(IOCB_REG_ERR_INFO, {1'b1, 7'h0, 16'(id), 4'h0, 4'(kind)}, 32'hFFFF_FFFF, {what, ", ERR_INFO"});
    expect_register(IOCB_REG_ERR_ADDR_LO, addr[31:0], 32'hFFFF_FFFF, {what, ", ERR_ADDR_LO"});
    expect_register(IOCB_REG_ERR_ADDR_HI, 32'(addr[47:32]), 32'hFFFF_FFFF, {what, ", ERR_ADDR_HI"});
    expect_register(IOCB_REG_ERR_TAG, 32'(tag), 32'hFFFF_FFFF, {what, ", ERR_TAG"});
  endtask

  task clear_log();
    bit slverr;
    write_register(IOCB_REG_ERR_INFO, 32'h8000_0000, slverr);
  endtask

  virtual task run();
    iocb_axi_burst burst;
    bit [41:0]     line;

    env.wait_link();
    no_backpressure();
    expect_empty_log("after reset");

    // UNMAPPED WITH A HIGH ADDRESS
    env.set_region(0, 48'hA5C3_0000_0000, 48'hA5C3_0000_0fff, IOCB_RTYPE_UNMAPPED);
    burst = make_burst(0, 3, 48'hA5C3_0000_0140, 0, 2);
    burst.tag = 16'hC1EA;
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNMAPPED, 3, burst.addr, 16'hC1EA, "unmapped read");
    clear_log();
    expect_empty_log("after the clear of the unmapped read");

    // READ DATA ERROR
    line = (window(7) >> 6) + 5;
    env.inject_read_error(line, IOCB_FAB_DATA_ERROR);
    burst = line_burst(0, 7, line, 1);
    burst.tag = 16'h0777;
    send_and_wait(burst);
    expect_log(IOCB_ERR_READ, 7, {line, 6'h0}, 16'h0777, "read data error");
    clear_log();
    expect_empty_log("after the clear of the read data error");

    // REFUSED WRITE
    burst = make_burst(1, 5, window(5) + 48'h210, 1, 2, IOCB_BURST_FIXED);
    burst.tag = 16'hBEEF;
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNSUPPORTED, 5, burst.addr, 16'hBEEF, "FIXED write");
    clear_log();
    expect_empty_log("after the clear of the FIXED write");
    check_error_counts("at the end");
  endtask
endclass

// Link activation held off by the home, a fall of the acknowledge, and
// resets that drop the link in mid-traffic.
class iocb_test_periph_link extends iocb_periph_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.link_delay_min = 300;
    env.cfg.link_delay_max = 300;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 60;
  endfunction

  task check_credits_given(string when);
    env.wait_cycles(40);
    if (env.home.snp_credits != env.cfg.snoop_depth || env.home.rsp_in_credits != IOCB_RSP_IN_CREDITS
        || env.home.dat_in_credits != IOCB_DAT_IN_CREDITS)
      env.fail($sformatf("%s: the home holds %0d snoop, %0d response and %0d data credits, expected %0d, %0d and %0d",
                         when, env.home.snp_credits, env.home.rsp_in_credits, env.home.dat_in_credits,
                         env.cfg.snoop_depth, IOCB_RSP_IN_CREDITS, IOCB_DAT_IN_CREDITS));
  endtask

  task wait_link_up(int ups, string when);
    for (int waited = 0; waited < 2000 && env.home.link_ups == ups; waited++) @(posedge env.axi_vif.clk);
    if (env.home.link_ups != ups + 1) env.fail($sformatf("the link did not come up %s", when));
  endtask

  // The home model fails on any message or credit while the link is down.
  task reset_in_traffic(int cycles);
    string message;
    stop_traffic = 0;
    thief_done = 0;
    fork
      random_traffic(100000);
      cpu_thief(0);
    join_none
    env.wait_cycles(cycles);
    stop_traffic = 1;
    env.reset_hold_begin();
    env.wait_cycles(2);
    env.master.forget();
    env.scoreboard.forget();
    env.wait_cycles(20);
    thief_done = 1;
    foreach (env.home.lines[line])
      if (env.home.lines[line].owner == OWNER_BRIDGE)
        env.fail($sformatf("the home still records the bridge as owner of line %h after reset", line));
    if (env.model.resync(message) > 0) env.fail(message);
    forget_errors();
    env.reset_hold_end();
    env.wait_reset_release();
  endtask

  virtual task run();
    int ups;

    // TRAFFIC BEFORE LINK UP
    expect_register(IOCB_REG_STATUS, 0, 32'hFFFF_FFFF, "STATUS before link up");
    for (int n = 0; n < 6; n++) env.send(random_burst(chance(50), n % 4, window(n % 4), window_pages));
    env.wait_link();
    if (env.scoreboard.b_count + env.scoreboard.r_bursts > 0)
      env.fail("a coherent burst was answered before the link came up");
    env.wait_quiet();
    expect_register(IOCB_REG_STATUS, 1, 32'hFFFF_FFFF, "STATUS with the link up");
    check_credits_given("after link up");

    // ACKNOWLEDGE FALLS
    ups = env.home.link_ups;
    env.home.link_drop(30);
    env.wait_cycles(60);
    env.model.expected_errors[IOCB_ERR_PROTOCOL] = 1;
    check_error_counts("after the link acknowledge fell");
    expect_register(IOCB_REG_STATUS, 0, 32'h1, "STATUS after the link acknowledge fell");
    env.reset_bridge(10);
    forget_errors();
    wait_link_up(ups, "again after reset");
    check_error_counts("after reset");
    for (int n = 0; n < 40; n++) env.send(random_burst(chance(50), n % 4, window(n % 4), window_pages));
    env.wait_quiet();
    check_credits_given("after the second link up");

    // RESETS IN MID-TRAFFIC
    env.cfg.link_delay_min = 1;
    env.cfg.link_delay_max = 20;
    for (int round = 0; round < 3; round++) begin
      ups = env.home.link_ups;
      reset_in_traffic(200 + int'($urandom_range(800, 0)));
      wait_link_up(ups, "after a reset in mid-traffic");
      stop_traffic = 0;
      random_traffic(60);
      env.wait_quiet();
      check_credits_given("after a reset in mid-traffic");
    end
    clear_status();
  endtask
endclass

// Resets in mid-traffic with device accesses, barriers and held snoops in
// flight, then AW, AR and APB in the first cycle after each reset.
class iocb_test_periph_reset extends iocb_periph_test;
  bit [47:0] device_base = 48'h0000_3000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 80;
  endfunction

  task program_map();
    env.set_region(0, window(3), window(3) + 48'(window_pages * 4096 - 1), IOCB_RTYPE_DEVICE);
  endtask

  // The region registers are back at zero after reset.
  function void forget_map();
    foreach (env.model.region[n]) env.model.region[n].enable = 0;
    env.model.default_type = IOCB_RTYPE_COHERENT;
    env.model.poison_slverr = 0;
  endfunction

  virtual task run();
    iocb_axi_burst first_write;
    iocb_axi_burst first_read;
    string         message;
    bit [31:0]     id_word;
    bit            apb_done;
    int            rounds = (env.data_width >= 512) ? 2 : 3;

    traffic.barrier_percent = 5;
    program_map();
    for (int round = 0; round < rounds; round++) begin
      stop_traffic = 0;
      thief_done = 0;
      fork
        random_traffic(100000);
        cpu_thief(0);
        cpu_thief(1);
      join_none
      env.wait_cycles(400 + int'($urandom_range(1200, 0)));
      stop_traffic = 1;

      env.reset_hold_begin();
      env.wait_cycles(2);
      env.master.forget();
      env.scoreboard.forget();
      env.wait_cycles(20 + int'($urandom_range(20, 0)));
      thief_done = 1;
      if (env.model.resync(message) > 0) env.fail(message);
      forget_map();

      no_backpressure();
      first_write = line_burst(1, 1, window(1) >> 6, 1);
      first_read = line_burst(0, 2, window(2) >> 6, 1);
      env.send(first_write);
      env.send(first_read);
      apb_done = 0;
      fork
        begin
          bit [31:0] value;
          bit slverr;
          env.wait_reset_release();
          env.apb.transfer(1'b0, IOCB_REG_ID, 32'h0, value, slverr, 1'b1);
          id_word = value;
          apb_done = 1;
        end
      join_none
      env.reset_hold_end();
      env.wait_quiet();
      wait (apb_done);
      if (first_write.accept_cycle != env.reset_done_cycle + 1)
        env.fail($sformatf("AW after reset accepted in cycle %0d, first cycle after reset is %0d",
                           first_write.accept_cycle, env.reset_done_cycle + 1));
      if (first_read.accept_cycle != env.reset_done_cycle + 1)
        env.fail($sformatf("AR after reset accepted in cycle %0d, first cycle after reset is %0d",
                           first_read.accept_cycle, env.reset_done_cycle + 1));
      if (id_word != IOCB_BLOCK_ID) env.fail($sformatf("APB read of ID in the first cycle after reset gave %h", id_word));
      program_map();
    end
    // The last traffic after the last reset has CPU thieves as well, so that
    // a run whose rounds were cut short before a steal met an owned line
    // still sends a snoop.
    stop_traffic = 0;
    thief_done = 0;
    fork
      cpu_thief(0);
      cpu_thief(1);
    join_none
    random_traffic(100);
    env.wait_quiet();
    thief_done = 1;
    env.wait_cycles(100);
    env.wait_quiet();
    if (env.model.device_accesses == 0) env.fail("no device access reached the fabric");
    if (env.home.snoops_sent == 0) env.fail("no snoop was sent");
  endtask
endclass
