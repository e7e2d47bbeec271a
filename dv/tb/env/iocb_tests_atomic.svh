class iocb_atomic_test extends iocb_test;
  int counts_before[IOCB_ERR_TYPES];

  function new(iocb_env env);
    super.new(env);
  endfunction

  task wait_room(int limit = 6);
    while (env.master.queued() >= limit) @(posedge env.axi_vif.clk);
  endtask

  // ERROR REGISTERS
  task read_count(int kind, output int count);
    bit [31:0] value;
    env.apb.read(IOCB_REG_ERR_COUNT + 12'(4 * kind), value);
    count = int'(value[15:0]);
  endtask

  task snapshot_counts();
    foreach (counts_before[kind]) read_count(kind, counts_before[kind]);
  endtask

  // The counters move two cycles after an error reaches the error unit.
  task check_counts(int expected[IOCB_ERR_TYPES], string what);
    env.wait_cycles(20);
    foreach (expected[kind]) begin
      int count;
      read_count(kind, count);
      if (count - counts_before[kind] != expected[kind])
        env.fail($sformatf("%s: ERR_COUNT %0d rose by %0d, expected %0d", what, kind, count - counts_before[kind],
                           expected[kind]));
    end
  endtask

  task clear_log();
    env.apb.write(IOCB_REG_ERR_INFO, 32'h8000_0000);
    env.wait_cycles(4);
  endtask

  task check_log(bit [3:0] kind, int id, bit [15:0] tag, bit [47:0] addr, string what);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] logged_tag;
    env.wait_cycles(20);
    env.apb.read(IOCB_REG_ERR_INFO, info);
    env.apb.read(IOCB_REG_ERR_ADDR_LO, low);
    env.apb.read(IOCB_REG_ERR_ADDR_HI, high);
    env.apb.read(IOCB_REG_ERR_TAG, logged_tag);
    if (!info[31] || info[3:0] != kind || info[23:8] != 16'(id))
      env.fail($sformatf("%s: ERR_INFO %h, expected valid, type %0d and ID %0h", what, info, kind, id));
    if ({high[15:0], low} != addr)
      env.fail($sformatf("%s: logged address %h, expected %h", what, {high[15:0], low}, addr));
    if (logged_tag[15:0] != tag)
      env.fail($sformatf("%s: logged tag %h, expected %h", what, logged_tag[15:0], tag));
  endtask

  // BURSTS
  function iocb_axi_burst atomic_in_line(int id, bit [41:0] line);
    iocb_axi_burst burst = random_atomic(id, {line, 6'h0}, 1);
    burst.addr = {line, burst.addr[5:0]};
    return burst;
  endfunction

  function iocb_axi_burst barrier_burst(int id);
    iocb_axi_burst burst = make_burst(1, id, window(id), 0, full_size());
    burst.opcode = IOCB_AXOP_BARRIER;
    return burst;
  endfunction
endclass

// Every opcode at every legal size and every aligned offset of a line, with
// compare-and-swaps that hit and miss and adds that wrap.
class iocb_test_atomic_forms extends iocb_atomic_test;
  localparam int LINES = 8;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    int count = 0;
    random_backpressure();

    for (int opcode = IOCB_AXOP_ATOMIC_ADD; opcode <= IOCB_AXOP_ATOMIC_CAS; opcode++) begin
      int size_max = (opcode == IOCB_AXOP_ATOMIC_CAS) ? cas_size_max() : 3;
      for (int size = 2; size <= size_max; size++) begin
        int bytes = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 2 << size : 1 << size;
        for (int offset = 0; offset < 64; offset += bytes) begin
          for (int match = 0; match <= int'(opcode == IOCB_AXOP_ATOMIC_CAS); match++) begin
            int id = count % 4;
            bit [41:0] line = base + 42'(count % LINES);
            iocb_axi_burst burst = atomic_burst(id, {line, 6'(offset)}, 4'(opcode), size);
            burst.cas_match = match;
            if (opcode == IOCB_AXOP_ATOMIC_ADD && count % 3 == 0) burst.set_atomic_operand(0, '1);
            wait_room();
            env.send(burst);
            if (count % 4 == 0) env.send(line_burst(0, id, line, 1));
            count++;
          end
        end
      end
    end
    env.wait_quiet();

    // READ BACK
    for (int n = 0; n < LINES; n++) env.send(line_burst(0, 0, base + 42'(n), 1));
    env.wait_quiet();
    if (env.scoreboard.atomic_r_beats != count)
      env.fail($sformatf("%0d atomic R beats for %0d atomics", env.scoreboard.atomic_r_beats, count));
  endtask
endclass

// Every broken form, and atomics to unmapped and device regions, between
// legal atomics, writes and reads of the same IDs.
class iocb_test_atomic_broken extends iocb_atomic_test;
  localparam int KINDS = 9;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  bit [47:0] device_base = 48'h0000_3000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function iocb_axi_burst broken_atomic(int id, int kind, bit [3:0] opcode);
    bit [41:0] line = (window(id) >> 6) + 42'($urandom_range(63, 0));
    int size = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 2 : int'($urandom_range(3, 2));
    iocb_axi_burst burst = atomic_burst(id, {line, 6'h0}, opcode, size);
    case (kind)
      0: burst.len = int'($urandom_range(3, 1));
      1: burst.burst = IOCB_BURST_WRAP;
      2: burst.burst = IOCB_BURST_FIXED;
      3: begin
        if ($urandom_range(1, 0)) burst.size = int'($urandom_range(1, 0));
        else burst.size = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 5 : 4;
      end
      4: burst.addr += (opcode == IOCB_AXOP_ATOMIC_CAS) ? 48'(burst.size_bytes()) : 48'(burst.size_bytes() / 2);
      5: begin
        burst.opcode = IOCB_AXOP_ATOMIC_CAS;
        burst.size = (full_size() > 4) ? 5 : full_size();
      end
      6: burst.size = full_size() + 1;
      7: burst.addr = unmapped_base + {36'($urandom_range(127, 0)), 6'h0};
      default: burst.addr = device_base + {36'($urandom_range(127, 0)), 6'h0};
    endcase
    if (kind == 1) burst.len = 1;
    if (kind == 1 || kind == 6) burst.addr &= ~48'((1 << burst.size) - 1);
    burst.fill(int'($urandom_range(100, 0)));
    return burst;
  endfunction

  virtual task run();
    int expected[IOCB_ERR_TYPES];
    env.set_region(0, unmapped_base, unmapped_base + 48'h1fff, IOCB_RTYPE_UNMAPPED);
    env.set_region(1, device_base, device_base + 48'h1fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    snapshot_counts();
    random_backpressure();

    for (int n = 0; n < 6 * KINDS; n++) begin
      int id = n % 3;
      int kind = n % KINDS;
      bit [3:0] opcode = 4'(IOCB_AXOP_ATOMIC_ADD + (n / KINDS) % 3);
      wait_room();
      env.send(broken_atomic(id, kind, opcode));
      if (kind == 7) expected[IOCB_ERR_UNMAPPED]++;
      else expected[IOCB_ERR_UNSUPPORTED]++;
      case (n % 4)
        0: env.send(random_atomic(id, window(id), 1));
        1: env.send(line_burst(1, id, (window(id) >> 6) + 42'(n % 16), 1));
        2: env.send(line_burst(0, id, (window(id) >> 6) + 42'(n % 16), 1));
        default: ;
      endcase
    end
    env.wait_quiet();
    check_counts(expected, "broken atomics");
  endtask
endclass

// Error codes and poison on ATOMIC_RESULT, poisoned lines and poisoned AW,
// with both settings of CTRL.POISON_SLVERR.
class iocb_test_atomic_errors extends iocb_atomic_test;
  localparam int LINES = 24;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [41:0] base = window(5) >> 6;
    int expected[IOCB_ERR_TYPES];
    int poisoned_writes = 0;
    iocb_axi_burst atomics[$];

    // INJECTION
    for (int n = 0; n < LINES; n++) begin
      bit [41:0] line = base + 42'(4 * n);
      case (n % 6)
        0, 1, 2: env.inject_atomic_error(line, 2'(1 + n % 3));
        3: env.inject_atomic_poison(line);
        4: begin
          env.inject_atomic_error(line, IOCB_FAB_DATA_ERROR);
          env.inject_atomic_poison(line);
        end
        default: ;
      endcase
    end
    env.wait_link();
    snapshot_counts();

    // FIRST ERROR IN THE LOG
    clear_log();
    begin
      iocb_axi_burst first = atomic_in_line(5, base);
      first.tag = 16'h0C5;
      atomics.push_back(first);
      send_and_wait(first);
      check_log(IOCB_ERR_READ, 5, 16'h0C5, {base, 6'h0}, "atomic with an error code");
    end

    // POISONED LINES
    random_backpressure();
    for (int n = 0; n < LINES; n++) begin
      if (n % 6 == 5) begin
        iocb_axi_burst write = line_burst(1, n % 4, base + 42'(4 * n), 1);
        write.poison = 1;
        env.send(write);
        poisoned_writes++;
      end
    end

    // ATOMICS
    for (int round = 0; round < 3; round++) begin
      if (round == 2) begin
        env.wait_quiet();
        env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b1);
      end
      for (int n = 0; n < LINES; n++) begin
        iocb_axi_burst burst = atomic_in_line(n % 4, base + 42'(4 * n));
        burst.poison = (round == 0 && n % 4 == 1);
        atomics.push_back(burst);
        wait_room();
        env.send(burst);
      end
    end
    env.wait_quiet();

    // COUNTS
    foreach (atomics[n]) begin
      iocb_write_record record = env.model.atomic_records[atomics[n].serial];
      if (record.fabric_error != IOCB_FAB_OK) expected[IOCB_ERR_READ]++;
      if (record.old_poison) expected[IOCB_ERR_POISON_IN]++;
      if (record.burst.poison) expected[IOCB_ERR_POISON_OUT]++;
    end
    expected[IOCB_ERR_POISON_OUT] += poisoned_writes;
    check_counts(expected, "atomic errors");
    if (env.scoreboard.atomic_poisoned == 0 || env.scoreboard.atomic_errors == 0)
      env.fail("no atomic result carried poison or an error code");
    env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b0);
  endtask
endclass

// The home answers an atomic after TIMEOUT. The atomic completes with
// SLVERR, a younger write of its stream goes ahead, and the late result is
// dropped. A later atomic to the line sees the value of the late one.
class iocb_test_atomic_timeout extends iocb_atomic_test;
  localparam int LATE_LATENCY = 1400;
  localparam int TICK_UNITS = 1;        // TIMEOUT value, 256 cycles a tick

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [41:0] line = (window(2) >> 6) + 42'd3;
    int expected[IOCB_ERR_TYPES];
    iocb_axi_burst late;
    iocb_axi_burst younger;

    env.wait_link();
    no_backpressure();
    env.apb.write(IOCB_REG_TIMEOUT, TICK_UNITS);
    env.model.timeout_cycles = 2 * 256 * TICK_UNITS;
    env.wait_cycles(2 * 256 * TICK_UNITS);
    snapshot_counts();
    clear_log();

    // LATE ATOMIC
    env.cfg.atomic_latency_min = LATE_LATENCY;
    env.cfg.atomic_latency_max = LATE_LATENCY;
    env.expect_atomic_timeout(line);
    late = atomic_burst(2, {line, 6'h10}, IOCB_AXOP_ATOMIC_SWAP, 3);
    late.tag = 16'h5A5;
    younger = line_burst(1, 2, line + 42'd4, 1);
    env.send(late);
    env.send(younger);
    env.wait_quiet();
    while (env.model.atomics_sent.size() > 0) @(posedge env.axi_vif.clk);

    expected[IOCB_ERR_READ_TIMEOUT] = 1;
    check_counts(expected, "atomic timeout");
    check_log(IOCB_ERR_READ_TIMEOUT, 2, 16'h5A5, {line, 6'h0}, "atomic timeout");

    // NEXT ATOMIC TO THE LINE
    env.apb.write(IOCB_REG_TIMEOUT, 64);
    env.wait_cycles(2);
    env.model.atomic_timeout.delete(line);
    env.cfg.atomic_latency_min = 20;
    env.cfg.atomic_latency_max = 40;
    send_and_wait(atomic_burst(2, {line, 6'h10}, IOCB_AXOP_ATOMIC_ADD, 3));
    send_and_wait(line_burst(0, 2, line, 1));
  endtask
endclass

// Atomics among writes and reads of the same IDs and lines, with B and R
// held back, so that B order, R order and R after B are all exercised.
class iocb_test_atomic_order extends iocb_atomic_test;
  localparam int LINES = 6;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int bursts = (env.data_width >= 512) ? 160 : 400;
    for (int n = 0; n < bursts; n++) begin
      int id = n % 3;
      bit [41:0] line = (window(id) >> 6) + 42'($urandom_range(LINES - 1, 0));
      int pick = int'($urandom_range(99, 0));
      iocb_axi_burst burst;
      if (n % 40 == 0) begin
        random_backpressure();
        env.master.b_ready_percent = 10 + int'($urandom_range(60, 0));
      end
      if (pick < 35) begin
        burst = line_burst(1, id, line, 1 + int'($urandom_range(1, 0)));
        burst.fill(chance(30) ? int'($urandom_range(100, 0)) : 100);
      end else if (pick < 65) begin
        burst = line_burst(0, id, line, 1 + int'($urandom_range(1, 0)));
      end else begin
        burst = atomic_in_line(id, line);
      end
      burst.relaxed = chance(10);
      wait_room(8);
      env.send(burst);
    end
    env.wait_quiet();
    if (env.scoreboard.atomic_r_beats == 0) env.fail("no atomic returned its R beat");
  endtask
endclass

// One ordered stream of token writes and token swaps to other lines, read
// by both CPUs. A CPU that sees a newer token must see every older one.
class iocb_test_atomic_observe extends iocb_atomic_test;
  localparam int TOKEN_OFFSET = 8;
  localparam int COUNT = 180;
  localparam int LINES = 20;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function iocb_axi_burst token_write(bit [41:0] line, bit [63:0] token);
    iocb_axi_burst burst = line_burst(1, 0, line, 1);
    for (int beat = 0; beat <= burst.len; beat++) begin
      for (int lane = 0; lane < env.bus_bytes; lane++) begin
        int offset = beat * env.bus_bytes + lane;
        if (offset >= TOKEN_OFFSET && offset < TOKEN_OFFSET + 8)
          burst.wdata[beat][8*lane+:8] = token[8*(offset-TOKEN_OFFSET)+:8];
      end
    end
    return burst;
  endfunction

  function iocb_axi_burst token_swap(bit [41:0] line, bit [63:0] token);
    iocb_axi_burst burst = atomic_burst(0, {line, 6'(TOKEN_OFFSET)}, IOCB_AXOP_ATOMIC_SWAP, 3);
    burst.set_atomic_operand(0, 128'(token));
    return burst;
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    ordered_write list[$];
    iocb_axi_burst bursts[$];

    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 120;
    env.cfg.atomic_latency_min = 5;
    env.cfg.atomic_latency_max = 120;
    for (int n = 0; n < COUNT; n++) begin
      ordered_write entry;
      entry.line = base + 42'((7 * n) % LINES);
      entry.token = {$urandom(), $urandom()};
      list.push_back(entry);
      bursts.push_back((n % 3 == 1) ? token_swap(entry.line, entry.token) : token_write(entry.line, entry.token));
    end

    random_backpressure();
    fork
      env.cpu[0].observe(list, TOKEN_OFFSET, 300);
      env.cpu[1].observe(list, TOKEN_OFFSET, 300);
      begin
        foreach (bursts[n]) begin
          wait_room(4);
          env.send(bursts[n]);
        end
        env.wait_quiet();
      end
    join
    if (env.cpu[0].ordered_pairs + env.cpu[1].ordered_pairs == 0)
      env.fail("no observation saw a newer write of the stream");
  endtask
endclass

// Atomics on both sides of barriers while other IDs write with slow grants.
class iocb_test_atomic_barrier extends iocb_atomic_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.cfg.own_latency_min = 40;
    env.cfg.own_latency_max = 150;
    random_backpressure();
    for (int round = 0; round < 16; round++) begin
      bit [41:0] line = (window(0) >> 6) + 42'(round % 8);
      for (int id = 1; id <= 3; id++) env.send(line_burst(1, id, (window(id) >> 6) + 42'(round % 12), 1));
      env.send(atomic_in_line(0, line));
      env.send(barrier_burst(int'($urandom_range(3, 0))));
      env.send(atomic_in_line(0, line + 42'd16));
      env.send(atomic_in_line(2, (window(2) >> 6) + 42'(32 + round % 4)));
      env.send(line_burst(1, 1, (window(1) >> 6) + 42'(32 + round % 4), 1));
      wait_room(10);
      if (round % 4 == 3) random_backpressure();
    end
    env.wait_quiet();
  endtask
endclass

// CPUs steal the lines of atomics while the atomics wait behind older
// writes of their line or at the home.
class iocb_test_atomic_steal extends iocb_atomic_test;
  localparam int LINES = 6;
  bit done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task thief(int cpu);
    while (!done) begin
      env.cpu[cpu].steal_line((window(0) >> 6) + 42'($urandom_range(LINES - 1, 0)));
      env.wait_cycles(int'($urandom_range(40, 5)));
    end
  endtask

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    env.cfg.steal_hold_min = 40;
    env.cfg.steal_hold_max = 160;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 80;
    env.cfg.atomic_latency_min = 2;
    env.cfg.atomic_latency_max = 30;
    env.cfg.atomic_snoop_percent = 50;
    random_backpressure();
    fork
      thief(0);
      thief(1);
    join_none

    for (int n = 0; n < 80; n++) begin
      int id = n % 2;
      bit [41:0] line = base + 42'($urandom_range(LINES - 1, 0));
      wait_room(4);
      if (n % 3 == 0) env.send(line_burst(1, id, line, 1));
      env.send(atomic_in_line(id, line));
      if (n % 5 == 0) env.send(line_burst(0, id, line, 1));
    end
    env.wait_quiet();
    done = 1;
    env.wait_cycles(200);
    if (env.home.atomics_behind_cpu == 0) env.fail("no atomic found its line held by a CPU");
    if (env.home.snoop_count == 0) env.fail("no snoop was sent");
  endtask
endclass

// Reads of ID 1 hold all read trackers but one, a two-line burst of ID 2
// takes the last, and an atomic of ID 2 arrives. The home holds the answers
// to all of them, so no tracker frees early, and then answers the reads of
// ID 1 one at a time. The burst must get the next tracker that frees, before
// the atomic, and everything must finish.
class iocb_test_atomic_trackers extends iocb_atomic_test;
  localparam int GAP = 80;              // cycles between released reads
  int second_line_cycle = -1;
  int atomic_cycle = -1;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task watch(bit [41:0] second_line);
    forever begin
      @(posedge env.axi_vif.clk);
      if (env.fabric_vif.m_fab_rreq_valid && env.fabric_vif.m_fab_rreq_addr == second_line
          && second_line_cycle < 0)
        second_line_cycle = env.cycle;
      if (env.fabric_vif.m_fab_dat_valid && env.fabric_vif.m_fab_dat_opcode == IOCB_DAT_ATOMIC && atomic_cycle < 0)
        atomic_cycle = env.cycle;
    end
  endtask

  virtual task run();
    int holders = env.read_trackers - 1;
    bit [41:0] held = window(1) >> 6;
    bit [41:0] pair = window(2) >> 6;
    int requests;

    env.cfg.mem_latency_min = 20;
    env.cfg.mem_latency_max = 40;
    for (int n = 0; n < holders; n++) env.home.hold_reads(held + 42'(n));
    env.home.hold_reads(pair);
    no_backpressure();
    env.wait_link();
    fork
      watch(pair + 42'd1);
    join_none

    // ID 1 TAKES ALL TRACKERS BUT ONE
    requests = env.rreq_count;
    for (int n = 0; n < holders; n++) env.send(make_burst(0, 1, {held + 42'(n), 6'h0}, 0, full_size()));
    while (env.rreq_count < requests + holders) @(posedge env.axi_vif.clk);

    // TWO-LINE BURST AND THE ATOMIC
    env.send(line_burst(0, 2, pair, 2));
    while (env.rreq_count < requests + holders + 1) @(posedge env.axi_vif.clk);
    env.wait_cycles(GAP);
    env.send(atomic_burst(2, {(window(3) >> 6), 6'h0}, IOCB_AXOP_ATOMIC_ADD, 2));
    env.wait_cycles(GAP);
    if (second_line_cycle >= 0)
      env.fail($sformatf("second line of the burst asked in cycle %0d with every read tracker busy", second_line_cycle));

    // RELEASE THE READS OF ID 1, THEN THE BURST
    for (int n = 0; n < holders; n++) begin
      env.home.release_reads(held + 42'(n));
      if (n < 4) env.wait_cycles(GAP);
    end
    env.home.release_reads(pair);
    env.wait_quiet();

    if (second_line_cycle < 0 || atomic_cycle < 0)
      env.fail($sformatf("second line of the burst asked in cycle %0d, atomic sent in cycle %0d",
                         second_line_cycle, atomic_cycle));
    else if (atomic_cycle < second_line_cycle)
      env.fail($sformatf("atomic sent in cycle %0d, before the second line of the waiting burst asked in cycle %0d",
                         atomic_cycle, second_line_cycle));
  endtask
endclass

// Data messages that answer nothing the bridge waits for: READ_DATA to an
// atomic, ATOMIC_RESULT with the read bit clear and ATOMIC_RESULT to a read.
// Each is a protocol error, and the atomic and the read still complete.
class iocb_test_atomic_protocol extends iocb_atomic_test;
  int read_txn = -1;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task watch_read(bit [41:0] line);
    while (read_txn < 0) begin
      @(posedge env.axi_vif.clk);
      if (env.fabric_vif.m_fab_rreq_valid && env.fabric_vif.m_fab_rreq_addr == line)
        read_txn = int'(env.fabric_vif.m_fab_rreq_txn);
    end
  endtask

  virtual task run();
    bit [41:0] atomic_line = (window(1) >> 6) + 42'd2;
    bit [41:0] read_line = (window(2) >> 6) + 42'd5;
    int expected[IOCB_ERR_TYPES];

    env.cfg.atomic_latency_min = 300;
    env.cfg.atomic_latency_max = 300;
    env.cfg.mem_latency_min = 300;
    env.cfg.mem_latency_max = 300;
    env.wait_link();
    snapshot_counts();

    // READ_DATA TO AN ATOMIC
    env.send(atomic_in_line(1, atomic_line));
    while (env.model.atomics_sent.size() == 0) @(posedge env.axi_vif.clk);
    foreach (env.model.atomics_sent[txn]) env.home.send_stray_data(IOCB_DAT_READ_DATA, 9'(txn), atomic_line);

    // ATOMIC_RESULT WITH THE READ BIT CLEAR
    env.model.stray_results[1] = 1;
    env.home.send_stray_data(IOCB_DAT_ATOMIC_RESULT, 9'd1, atomic_line);

    // ATOMIC_RESULT TO A READ
    fork
      watch_read(read_line);
    join_none
    env.send(line_burst(0, 2, read_line, 1));
    while (read_txn < 0) @(posedge env.axi_vif.clk);
    env.model.stray_results[read_txn] = 1;
    env.home.send_stray_data(IOCB_DAT_ATOMIC_RESULT, 9'(read_txn), read_line);

    env.wait_quiet();
    expected[IOCB_ERR_PROTOCOL] = 3;
    check_counts(expected, "stray data messages");
    env.cfg.atomic_latency_min = 20;
    env.cfg.atomic_latency_max = 40;
    env.cfg.mem_latency_min = 20;
    env.cfg.mem_latency_max = 40;
  endtask
endclass

// Random traffic with a few percent of atomics, AW poison, barriers and a
// CPU stealing recent lines. Streams use one page each so that atomics
// often meet writes and reads of their line.
class iocb_test_atomic_random extends iocb_atomic_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int bursts = (env.data_width >= 512) ? 150 : 500;
    void'($value$plusargs("BURSTS=%d", bursts));
    window_pages = 1;
    traffic.atomic_percent = 5;
    traffic.poison_percent = 3;
    traffic.barrier_percent = 3;
    env.cfg.atomic_snoop_percent = 30;
    fork
      cpu_thief(0);
    join_none
    random_traffic(bursts);
    env.wait_quiet();
    thief_done = 1;
    env.wait_cycles(100);
    if (env.scoreboard.atomics_accepted == 0) env.fail("no atomic was sent");
  endtask
endclass

// The directed atomic tests one after another in one run, for the full
// build, where each run costs a long compile and a slow simulation.
class iocb_test_atomic_directed extends iocb_atomic_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  task phase(iocb_atomic_test test, string name);
    int cycle = env.cycle;
    test.run();
    env.wait_quiet();
    no_backpressure();
    $display("atomic_directed: %s done after %0d cycles", name, env.cycle - cycle);
  endtask

  virtual task run();
    iocb_test_atomic_forms forms = new(env);
    iocb_test_atomic_broken broken = new(env);
    iocb_test_atomic_errors errors = new(env);
    iocb_test_atomic_order order = new(env);
    iocb_test_atomic_observe observe = new(env);
    iocb_test_atomic_barrier barrier = new(env);
    iocb_test_atomic_steal steal = new(env);
    iocb_test_atomic_protocol protocol = new(env);
    iocb_test_atomic_timeout timeout = new(env);
    phase(forms, "forms");
    phase(broken, "broken forms");
    phase(errors, "errors");
    phase(order, "order");
    phase(observe, "observers");
    phase(barrier, "barriers");
    phase(steal, "steals");
    phase(protocol, "protocol errors");
    phase(timeout, "timeout");
  endtask
endclass

// POISONED AW TO A CLEAN LINE
// Each atomic is poisoned on AW and goes to a line that holds no poison and
// has nothing injected, so the home answers a clean ATOMIC_RESULT. B and the
// R beat must be OKAY with RUSER 0 and the old value, whatever
// CTRL.POISON_SLVERR says, and the only error is one POISON_OUT with the
// line address, ID and tag. The home poisons the line after the operation,
// also after a compare-and-swap that misses, so a read of the line and a
// second atomic without AW poison must both see poison.
class iocb_test_atomic_aw_poison extends iocb_atomic_test;
  // Port observations of the case in progress
  int         watch_id = -1;
  bit [41:0]  watch_line;
  int         atomic_messages;
  bit         atomic_poison;
  bit [8:0]   atomic_txn;
  int         results;
  bit         result_poison;
  bit [1:0]   result_error;
  int         b_count;
  bit [1:0]   b_resp;
  int         r_count;
  bit [1:0]   r_resp;
  bit         r_user;
  bit [511:0] r_data;
  int         cases;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.atomic_latency_min = 10;
    env.cfg.atomic_latency_max = 30;
  endfunction

  // PORT MONITOR
  task monitor();
    forever begin
      @(negedge env.axi_vif.clk);
      if (watch_id < 0) continue;
      if (env.fabric_vif.m_fab_link_req && env.fabric_vif.m_fab_link_ack) begin
        if (env.fabric_vif.m_fab_dat_valid && env.fabric_vif.m_fab_dat_opcode == IOCB_DAT_ATOMIC
            && env.fabric_vif.m_fab_dat_addr == watch_line) begin
          atomic_messages++;
          atomic_poison = env.fabric_vif.m_fab_dat_poison;
          atomic_txn = env.fabric_vif.m_fab_dat_txn;
        end
        if (env.fabric_vif.s_fab_dat_valid && env.fabric_vif.s_fab_dat_opcode == IOCB_DAT_ATOMIC_RESULT
            && atomic_messages > 0 && env.fabric_vif.s_fab_dat_txn == atomic_txn) begin
          results++;
          result_poison = env.fabric_vif.s_fab_dat_poison;
          result_error = env.fabric_vif.s_fab_dat_error;
        end
      end
      if (env.axi_vif.bvalid && env.axi_vif.bready && int'(env.axi_vif.bid) == watch_id) begin
        b_count++;
        b_resp = env.axi_vif.bresp;
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready && int'(env.axi_vif.rid) == watch_id) begin
        r_count++;
        r_resp = env.axi_vif.rresp;
        r_user = env.axi_vif.ruser;
        r_data = env.axi_vif.rdata;
      end
    end
  endtask

  function void watch(int id, bit [41:0] line);
    watch_id = id;
    watch_line = line;
    atomic_messages = 0;
    results = 0;
    b_count = 0;
    r_count = 0;
  endfunction

  task clear_errors();
    env.apb.write(IOCB_REG_INT_STATUS, 32'((1 << IOCB_ERR_TYPES) - 1));
    clear_log();
    snapshot_counts();
  endtask

  task check_status(int kind, string what);
    bit [31:0] status;
    env.apb.read(IOCB_REG_INT_STATUS, status);
    if (status != (32'd1 << kind))
      env.fail($sformatf("%s: INT_STATUS is %h, expected only bit %0d", what, status, kind));
  endtask

  // Old value in the lanes of the S bytes at the address.
  function bit [127:0] r_value(iocb_axi_burst burst);
    bit [127:0] value = '0;
    int lane = int'(burst.addr % env.bus_bytes);
    for (int index = 0; index < burst.size_bytes(); index++)
      value[8*index+:8] = r_data[8*((lane+index)%env.bus_bytes)+:8];
    return value;
  endfunction

  function iocb_axi_burst poisoned_atomic(int id, bit [41:0] line, bit [3:0] opcode, int size);
    int bytes = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 2 << size : 1 << size;
    int offset = bytes * int'($urandom_range(64 / bytes - 1, 0));
    iocb_axi_burst burst = atomic_burst(id, {line, 6'(offset)}, opcode, size);
    burst.poison = 1;
    return burst;
  endfunction

  virtual task run();
    bit [47:0] noncoherent_base = window(7);

    no_backpressure();
    env.wait_link();
    env.set_region(0, noncoherent_base, noncoherent_base + 48'h3fff, IOCB_RTYPE_NONCOHERENT);
    fork
      monitor();
    join_none

    for (int slverr = 0; slverr <= 1; slverr++) begin
      env.set_ctrl(IOCB_RTYPE_COHERENT, 1'(slverr));
      for (int opcode = IOCB_AXOP_ATOMIC_ADD; opcode <= IOCB_AXOP_ATOMIC_CAS; opcode++) begin
        int size_max = (opcode == IOCB_AXOP_ATOMIC_CAS) ? cas_size_max() : 3;
        for (int size = 2; size <= size_max; size++) begin
          for (int variant = 0; variant < 2; variant++) begin
            int        id = (cases % 4) + 4;
            bit [41:0] line = ((variant == 1 ? noncoherent_base : window(6)) >> 6) + 42'(2 * cases);
            one_case(id, line, 4'(opcode), size, variant == 1, 1'(slverr));
            cases++;
          end
        end
      end
    end
    env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b0);
    watch_id = -1;
    $display("atomic_aw_poison: %0d poisoned atomics to clean lines, each followed by a read and a second atomic",
             cases);
  endtask

  task one_case(int id, bit [41:0] line, bit [3:0] opcode, int size, bit variant, bit slverr);
    iocb_axi_burst first;
    iocb_axi_burst read;
    iocb_axi_burst second;
    bit [511:0]    value;
    bit [127:0]    expected = '0;
    bit [1:0]      poison_resp = slverr ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY;
    int            counts[IOCB_ERR_TYPES];
    string         where;

    for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom();
    env.model.preload(line, value);
    first = poisoned_atomic(id, line, opcode, size);
    first.tag = 16'h0A00 + 16'(cases);
    first.nosnoop = variant;
    first.cas_match = (cases % 3 == 0);
    where = $sformatf("poisoned %s, POISON_SLVERR %0d", first.describe(), slverr);
    for (int index = 0; index < first.size_bytes(); index++)
      expected[8*index+:8] = value[8*(int'(first.addr[5:0])+index)+:8];

    // POISONED ATOMIC
    clear_errors();
    watch(id, line);
    send_and_wait(first);
    if (atomic_messages != 1 || !atomic_poison)
      env.fail($sformatf("%s: %0d ATOMIC messages, poison %0d, expected one with poison", where, atomic_messages,
                         atomic_poison));
    if (results != 1 || result_poison || result_error != IOCB_FAB_OK) begin
      env.fail($sformatf("%s: the home answered %0d ATOMIC_RESULT, poison %0d error %0d, so the clean case was not reached",
                         where, results, result_poison, result_error));
      return;
    end
    if (b_count != 1 || b_resp != IOCB_RESP_OKAY)
      env.fail($sformatf("%s: %0d B, last resp %0d, expected one OKAY", where, b_count, b_resp));
    if (r_count != 1 || r_resp != IOCB_RESP_OKAY || r_user)
      env.fail($sformatf("%s: %0d R beats, resp %0d ruser %0d, expected one with OKAY and RUSER 0 after a clean result",
                         where, r_count, r_resp, r_user));
    else if (r_value(first) != expected)
      env.fail($sformatf("%s: R old value %h, expected %h", where, r_value(first), expected));
    foreach (counts[kind]) counts[kind] = 0;
    counts[IOCB_ERR_POISON_OUT] = 1;
    check_counts(counts, where);
    check_log(IOCB_ERR_POISON_OUT, id, first.tag, {line, 6'h0}, where);
    check_status(IOCB_ERR_POISON_OUT, where);
    if (!env.home.line_poison(line)) env.fail($sformatf("%s: the home did not poison line %h", where, line));

    // READ OF THE POISONED LINE
    clear_errors();
    watch(id, line);
    read = line_burst(0, id, line, 1);
    send_and_wait(read);
    if (r_count != 64 / env.bus_bytes || r_resp != poison_resp || r_user == slverr)
      env.fail($sformatf("%s: read after it has %0d beats, last resp %0d ruser %0d, expected %0d with resp %0d ruser %0d",
                         where, r_count, r_resp, r_user, 64 / env.bus_bytes, poison_resp, !slverr));

    // SECOND ATOMIC, AW CLEAN
    watch(id, line);
    second = atomic_burst(id, first.addr, opcode, size);
    second.tag = first.tag;
    send_and_wait(second);
    if (results != 1 || !result_poison || result_error != IOCB_FAB_OK)
      env.fail($sformatf("%s: the next atomic was answered %0d times, poison %0d error %0d, expected once with poison",
                         where, results, result_poison, result_error));
    if (atomic_messages != 1 || atomic_poison)
      env.fail($sformatf("%s: the next atomic sent %0d ATOMIC messages, poison %0d", where, atomic_messages,
                         atomic_poison));
    if (b_count != 1 || b_resp != IOCB_RESP_OKAY)
      env.fail($sformatf("%s: the next atomic got %0d B, last resp %0d, expected one OKAY", where, b_count, b_resp));
    if (r_count != 1 || r_resp != poison_resp || r_user == slverr)
      env.fail($sformatf("%s: the next atomic's R beat has resp %0d ruser %0d, expected %0d and %0d", where, r_resp,
                         r_user, poison_resp, !slverr));
    foreach (counts[kind]) counts[kind] = 0;
    counts[IOCB_ERR_POISON_IN] = 2;
    check_counts(counts, $sformatf("%s, read and next atomic", where));
    check_status(IOCB_ERR_POISON_IN, $sformatf("%s, read and next atomic", where));
  endtask
endclass
