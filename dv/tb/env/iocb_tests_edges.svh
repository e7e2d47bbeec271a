// The lines of one long write burst are granted out of order, by reverse
// grants, random ownership latency and CPU steals, and must still commit in
// split order unless the burst is relaxed. The reference model checks every
// write-back against the earlier lines of its burst.
class iocb_test_burst_order extends iocb_directed_test;
  int        out_of_order_grants;
  bit        done;
  bit [41:0] stolen[$];                 // recent lines of the bursts, for the CPU steals

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 1;
    env.cfg.own_latency_max = 200;
    env.cfg.steal_hold_min = 5;
    env.cfg.steal_hold_max = 40;
    window_pages = 8;
  endfunction

  // Longest INCR burst of whole lines in one page: 4 KB, or 256 beats on a
  // narrow bus.
  function int longest_lines();
    int lines = 256 * env.bus_bytes / 64;
    return (lines > 64) ? 64 : lines;
  endfunction

  task thief(int cpu);
    while (!done) begin
      if (stolen.size() > 0) env.cpu[cpu].steal_line(stolen[$urandom_range(stolen.size() - 1, 0)]);
      env.wait_cycles(int'($urandom_range(30, 5)));
    end
  endtask

  // Lines of a burst, in split order, whose grant came before the grant of
  // an earlier line of the same burst.
  function void count_grant_order(iocb_axi_burst burst);
    int first_grant[$];
    foreach (burst.ops[n]) begin
      home_event_list grants = events(HOME_LOG_RSP_OUT, burst.ops[n].line, IOCB_RSP_GRANT);
      home_event_list data_grants = events(HOME_LOG_DAT_OUT, burst.ops[n].line, IOCB_DAT_GRANT_DATA);
      int cycle = -1;
      foreach (grants[k]) if (grants[k].cycle >= burst.accept_cycle && (cycle < 0 || grants[k].cycle < cycle)) cycle = grants[k].cycle;
      foreach (data_grants[k])
        if (data_grants[k].cycle >= burst.accept_cycle && (cycle < 0 || data_grants[k].cycle < cycle))
          cycle = data_grants[k].cycle;
      first_grant.push_back(cycle);
    end
    for (int n = 1; n < first_grant.size(); n++)
      for (int k = 0; k < n; k++)
        if (first_grant[n] >= 0 && first_grant[k] >= 0 && first_grant[n] < first_grant[k]) begin
          out_of_order_grants++;
          break;
        end
  endfunction

  virtual task run();
    int lines = longest_lines();
    int line_commits;

    env.home.log_enable = 1;
    env.wait_link();
    fork
      thief(0);
      thief(1);
    join_none

    for (int round = 0; round < 8; round++) begin
      int streams = (round % 2 == 0) ? 2 : 3;
      iocb_axi_burst round_bursts[$];

      env.cfg.reverse_grants = (round % 4 < 2) ? env.write_trackers : 0;
      if (round >= 4) random_backpressure();
      else no_backpressure();
      for (int stream = 0; stream < streams; stream++) begin
        int            id = (round + stream) % 4;
        bit [41:0]     base = test_line(id, 64 * (round % 8));
        iocb_axi_burst burst;
        case ((round + stream) % 4)
          0: burst = line_burst(1, id, base, lines);
          1: begin
            burst = line_burst(1, id, base, lines);
            burst.fill(70);
          end
          2: begin
            // WRAP of 16 full-size beats, starting inside its container
            burst = make_burst(1, id, {base, 6'h0} + 48'(env.bus_bytes * 5), 15, full_size(), IOCB_BURST_WRAP);
          end
          default: begin
            // Unaligned INCR up to the end of the page
            int beats = (4096 - 96) / env.bus_bytes;
            if (beats > 256) beats = 256;
            burst = make_burst(1, id, {base, 6'h0} + 48'(96), beats - 1, full_size());
          end
        endcase
        burst.tag = 16'(stream);
        burst.ido = (round % 3 == 1);
        burst.relaxed = (round == 5 && stream == 0);
        round_bursts.push_back(burst);
        env.send(burst);
        stolen.push_back(base + 42'(lines / 2));
        stolen.push_back(base + 42'(lines - 1));
        if (stolen.size() > 8) void'(stolen.pop_front());
      end
      wait_limit = 20000;
      wait_quiet_bounded($sformatf("the end of round %0d", round));
      foreach (round_bursts[n]) begin
        count_grant_order(round_bursts[n]);
        line_commits += round_bursts[n].ops.size();
      end
    end
    done = 1;
    env.cfg.reverse_grants = 0;
    env.wait_cycles(200);
    if (out_of_order_grants == 0) env.fail("no line of a burst was granted ahead of an earlier line of its burst");
    $display("burst_order: bursts of up to %0d lines, %0d line commits, %0d lines granted ahead of an earlier line",
             lines, line_commits, out_of_order_grants);
  endtask
endclass

// INVALIDATE must leave no CPU copy behind. Both CPUs keep clean copies of
// the lines, which their next reads hit, and a third of the lines are left
// dirty in one CPU instead. After the last R beat of the INVALIDATE every
// copy must be gone, so each CPU misses, and a dirty line must have been
// written back to the home.
class iocb_test_invalidate_copies extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 6;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 60;
  endfunction

  virtual task run();
    int kept = 0;
    int removed = 0;
    int dirty_collected = 0;

    env.wait_link();
    for (int round = 0; round < 24; round++) begin
      int            id = round % 4;
      int            count = 1 + round % 4;
      bit [41:0]     first = test_line(id, 8 * round);
      iocb_axi_burst invalidate = line_burst(0, id, first, count);
      bit            dirty[$];

      if (round % 6 == 5) random_backpressure();
      else no_backpressure();

      // CPU COPIES
      for (int n = 0; n < count; n++) begin
        bit [41:0]  line = first + 42'(n);
        bit [511:0] data;
        bit         hit;
        dirty.push_back((round + n) % 3 == 2);
        if (dirty[n]) begin
          env.cpu[n % 2].write_line(line, random_line(), '1, 1);
          continue;
        end
        foreach (env.cpu[cpu]) begin
          env.cpu[cpu].read_cached(line, data, hit);
          env.cpu[cpu].read_cached(line, data, hit);
          if (!hit) env.fail($sformatf("cpu%0d missed on line %h right after keeping a copy", cpu, line));
          else kept++;
        end
      end

      // OLDER WRITE OF THE STREAM TO ANOTHER LINE, THEN THE INVALIDATE
      if (round % 2 == 1) env.send(line_burst(1, id, first + 42'(6), 1));
      invalidate.opcode = IOCB_AXOP_INVALIDATE;
      invalidate.tag = 16'(round % 3);
      env.send(invalidate);
      wait_r(invalidate);

      for (int n = 0; n < count; n++) begin
        bit [41:0] line = first + 42'(n);
        if (dirty[n]) begin
          if (env.home.lines[line].dirty)
            env.fail($sformatf("line %h is still dirty in a CPU after the R of %s", line, invalidate.describe()));
          else dirty_collected++;
          continue;
        end
        foreach (env.cpu[cpu]) begin
          bit [511:0] data;
          bit         hit;
          env.cpu[cpu].read_cached(line, data, hit);
          if (hit)
            env.fail($sformatf("cpu%0d still hit its copy of line %h after the R of %s", cpu, line,
                               invalidate.describe()));
          else removed++;
        end
      end
      wait_quiet_bounded($sformatf("the end of round %0d", round));
    end
    if (kept == 0 || removed == 0 || dirty_collected == 0) env.fail("no copy was kept, removed or collected");
    $display("invalidate_copies: %0d copies kept and removed (%0d misses after INVALIDATE), %0d dirty lines collected",
             kept, removed, dirty_collected);
  endtask
endclass

// A new error reaches the error unit around an APB write-one-to-clear of
// INT_STATUS, or of the log through ERR_INFO bit 31. The error arrives in
// cycle t, which is three cycles before irq rises: INT_STATUS changes two
// cycles after the error reaches the unit and irq follows one cycle later.
// With the clear's access phase in cycle A, the error must stay set and
// logged when t >= A - 1, and must be gone when t <= A - 2. The error is an
// AR to an unmapped region, and a sweep of the delay between the AR and the
// clear places A on both sides of t.
class iocb_test_clear_window extends iocb_periph_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  int        covered[int];              // outcomes seen per A - t

  // Cycles counted by one monitor, so that the three events share a clock.
  int        handshake_cycle;
  int        access_cycle;
  int        irq_cycle;
  bit        watching;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task monitor(bit [11:0] offset);
    int count = 0;
    bit irq_before = env.apb_vif.irq;
    handshake_cycle = -1;
    access_cycle = -1;
    irq_cycle = -1;
    while (watching) begin
      @(posedge env.axi_vif.clk);
      count++;
      if (env.axi_vif.arvalid && env.axi_vif.arready && handshake_cycle < 0) handshake_cycle = count;
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pwrite && env.apb_vif.paddr == offset
          && access_cycle < 0)
        access_cycle = count;
      if (env.apb_vif.irq && !irq_before && irq_cycle < 0) irq_cycle = count;
      irq_before = env.apb_vif.irq;
    end
  endtask

  task unmapped_read(int id);
    iocb_axi_burst burst = make_burst(0, id, unmapped_base + 48'(64 * $urandom_range(63, 0)), 0, full_size());
    env.send(burst);
  endtask

  task refused_read(int id);
    iocb_axi_burst burst = make_burst(0, id, window(id), 0, full_size(), IOCB_BURST_FIXED);
    env.send(burst);
  endtask

  // Start from INT_STATUS clear and irq low, with the log empty, or holding
  // an UNSUPPORTED error when the log clear is tested.
  task prepare(bit log_case);
    bit [31:0] value;
    env.apb.write(IOCB_REG_ERR_INFO, 32'h8000_0000);
    if (log_case) begin
      refused_read(2);
      env.wait_quiet();
      env.wait_cycles(10);
    end
    clear_status();
    env.wait_cycles(6);
    env.apb.read(IOCB_REG_INT_STATUS, value);
    if (value != 0 || env.apb_vif.irq) env.fail($sformatf("INT_STATUS %h and irq %0d after the clear", value, env.apb_vif.irq));
    if (log_case) begin
      env.apb.read(IOCB_REG_ERR_INFO, value);
      if (!value[31] || value[3:0] != IOCB_ERR_UNSUPPORTED)
        env.fail($sformatf("ERR_INFO %h before the sweep, expected the UNSUPPORTED error", value));
    end
  endtask

  // A positive delay starts the clear after the AR is queued, a negative one
  // queues the AR after the clear has started.
  task one_shot(bit log_case, int delay);
    bit [11:0] offset = log_case ? IOCB_REG_ERR_INFO : IOCB_REG_INT_STATUS;
    bit [31:0] clear = log_case ? 32'h8000_0000 : 32'h3FF;
    bit [31:0] value;
    int        id = 1 + ($urandom_range(2, 0));
    int        error_cycle;
    int        distance;
    bit        kept;
    bit        expected;

    prepare(log_case);
    watching = 1;
    fork
      monitor(offset);
    join_none
    @(posedge env.axi_vif.clk);
    if (delay >= 0) begin
      unmapped_read(id);
      env.wait_cycles(delay);
      env.apb.write(offset, clear);
    end else begin
      fork
        env.apb.write(offset, clear);
      join_none
      env.wait_cycles(-delay);
      unmapped_read(id);
    end
    env.wait_quiet();
    env.wait_cycles(10);
    watching = 0;
    env.wait_cycles(2);
    if (handshake_cycle < 0 || access_cycle < 0 || irq_cycle < 0) begin
      env.fail($sformatf("delay %0d: AR handshake %0d, clear %0d or irq rise %0d not seen", delay, handshake_cycle,
                         access_cycle, irq_cycle));
      return;
    end
    error_cycle = irq_cycle - 3;
    distance = access_cycle - error_cycle;
    expected = distance <= 1;

    if (log_case) begin
      env.apb.read(IOCB_REG_ERR_INFO, value);
      kept = value[31];
      if (kept && (value[3:0] != IOCB_ERR_UNMAPPED || value[23:8] != 16'(id)))
        env.fail($sformatf("clear of the log %0d cycles after the error: ERR_INFO %h, expected the UNMAPPED error of ID %0h",
                           distance, value, id));
    end else begin
      env.apb.read(IOCB_REG_INT_STATUS, value);
      kept = value[IOCB_ERR_UNMAPPED];
    end
    if (kept != expected)
      env.fail($sformatf("%s cleared in cycle %0d, error reached the unit in cycle %0d (irq in %0d): the error is %s, expected %s",
                         log_case ? "log" : "INT_STATUS", access_cycle, error_cycle, irq_cycle,
                         kept ? "kept" : "gone", expected ? "kept" : "gone"));
    covered[(log_case ? 100 : 0) + distance] = 1;
  endtask

  virtual task run();
    no_backpressure();
    env.set_region(1, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    env.apb.write(IOCB_REG_INT_MASK, 32'h3FF);
    env.wait_link();
    for (int log_case = 0; log_case < 2; log_case++)
      for (int delay = -8; delay <= 12; delay++) one_shot(log_case, delay);

    for (int log_case = 0; log_case < 2; log_case++)
      for (int distance = -1; distance <= 2; distance++)
        if (!covered.exists(100 * log_case + distance))
          env.fail($sformatf("the sweep never placed the %s clear %0d cycles after the error", log_case ? "log" : "INT_STATUS",
                             distance));
    env.apb.write(IOCB_REG_INT_MASK, 32'h0);
    clear_status();
    check_error_counts("after the sweep");
    $display("clear_window: %0d clear positions around the error", covered.size());
  endtask
endclass

// CLEAN and INVALIDATE behind a write of their stream whose grant the home
// holds. The reference model checks each request against the commit cycles
// of the older writes, with no slack, and the test prints the closest
// request. A request of another tag with ID-based ordering is not behind
// the write.
class iocb_test_maintenance_order extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 2;
    env.cfg.mem_latency_max = 20;
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 20;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    env.wait_link();
    for (int round = 0; round < 24; round++) begin
      int            id = round % 4;
      bit [41:0]     blocker = test_line(id, 16 * round);
      iocb_axi_burst write = line_burst(1, id, blocker, 1);
      iocb_axi_burst maintenance = line_burst(0, id, blocker + 42'(2 + round % 3), 1 + round % 3);
      iocb_axi_burst other = line_burst(0, id, blocker + 42'(8), 1);
      int            commit_cycle;

      if (round >= 12) random_backpressure();
      else no_backpressure();
      write.tag = 16'(round % 2);
      write.ido = (round % 4 == 3);
      if (round % 3 == 0) write.fill(60);
      maintenance.opcode = (round % 2 == 0) ? IOCB_AXOP_CLEAN : IOCB_AXOP_INVALIDATE;
      maintenance.tag = write.tag;
      maintenance.ido = write.ido;
      other.opcode = IOCB_AXOP_CLEAN;
      other.ido = 1;
      other.tag = write.tag + 16'h10;

      env.home.hold_grants(blocker);
      env.send(write);
      wait_event(HOME_LOG_WREQ, blocker, 1, $sformatf("the ownership request for line %h", blocker));
      if (round % 2 == 1) env.send(line_burst(1, id, blocker + 42'(1), 2));
      env.send(maintenance);
      env.send(other);
      env.wait_cycles(40 + int'($urandom_range(40, 0)));
      if (count(HOME_LOG_RREQ, maintenance.ops[0].line) != 0)
        env.fail($sformatf("%s reached the home while the older write to line %h waits for its grant",
                           maintenance.describe(), blocker));
      env.home.release_grants(blocker);
      wait_event(HOME_LOG_DAT_IN, blocker, 1, $sformatf("the write-back of line %h", blocker));
      wait_limit = 5000;
      wait_quiet_bounded($sformatf("the end of round %0d", round));
    end
    if (env.model.maintenance_behind_writes == 0) env.fail("no CLEAN or INVALIDATE followed an older write");
    $display("maintenance_order: %0d requests checked, %0d behind older writes, closest %0d cycles after the last commit",
             env.model.maintenance_checked, env.model.maintenance_behind_writes, env.model.maintenance_closest);
  endtask
endclass

// Reset while a held snoop is in flight. The home gives one data credit
// above the reserve and returns none, so granted stream heads stay granted
// without committing. A CPU steal then snoops one of them, and the reset is
// asserted zero to three cycles after the snoop. A round counts when the
// snoop's line was granted and acknowledged and no answer or write-back of
// it had left when reset took effect. The bridge must then come back clean.
class iocb_test_reset_held_snoop extends iocb_directed_test;
  bit        watching;
  int        snoop_cycle;
  bit [7:0]  snoop_id;
  bit [41:0] snoop_line;
  bit        answered;
  bit        written_back;
  int        reset_cycle;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.dat_credits = env.cfg.snoop_depth + 1;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 20;
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 1;
  endfunction

  // Follows one snoop from its arrival to the cycle the bridge is in reset.
  task follow_snoop(int reset_delay);
    while (watching) begin
      @(posedge env.axi_vif.clk);
      if (snoop_cycle >= 0 && env.axi_vif.rst_n) begin
        if (env.fabric_vif.m_fab_rsp_valid && env.fabric_vif.m_fab_rsp_opcode != IOCB_RSP_GRANT_ACK
            && env.fabric_vif.m_fab_rsp_snoop_id == snoop_id)
          answered = 1;
        if (env.fabric_vif.m_fab_dat_valid && env.fabric_vif.m_fab_dat_addr == snoop_line) written_back = 1;
      end
      if (snoop_cycle >= 0 && !env.axi_vif.rst_n && reset_cycle < 0) reset_cycle = env.cycle;
      if (snoop_cycle < 0 && env.fabric_vif.s_fab_snp_valid) begin
        snoop_cycle = env.cycle;
        snoop_id = env.fabric_vif.s_fab_snp_id;
        snoop_line = env.fabric_vif.s_fab_snp_addr;
        fork
          begin
            env.wait_cycles(reset_delay);
            env.reset_hold_begin();
          end
        join_none
      end
    end
  endtask

  virtual task run();
    int    confirmed = 0;
    string message;

    no_backpressure();
    env.home.log_enable = 1;
    for (int round = 0; round < 8; round++) begin
      bit [41:0]     lines[$];
      int            writes = 3 + round % 4;
      int            waited = 0;
      int            round_start;
      bit            granted;

      env.wait_link();
      while (env.home.bridge_hand[HOME_CHANNEL_DAT] < env.cfg.dat_credits) @(posedge env.axi_vif.clk);
      env.home.hold_credits(HOME_CHANNEL_DAT);
      round_start = env.home.now;
      for (int n = 0; n < writes; n++) begin
        lines.push_back(test_line(n % 4, 32 * round + 2 * n + 1));
        env.send(line_burst(1, n, lines[n], 1));
      end
      while (count_granted(lines) < writes || env.home.pending_acks.size() > 0) begin
        if (waited++ >= wait_limit) give_up("the grants of every write");
        @(posedge env.axi_vif.clk);
      end
      env.wait_cycles(20);

      // Steal a line that is still granted, and reset around its snoop
      snoop_cycle = -1;
      answered = 0;
      written_back = 0;
      reset_cycle = -1;
      watching = 1;
      fork
        follow_snoop(round % 4);
      join_none
      foreach (lines[n]) begin
        // The traffic after an earlier reset may have written the line back.
        if (env.home.lines[lines[n]].owner == OWNER_BRIDGE
            && last_cycle(HOME_LOG_DAT_IN, lines[n]) < round_start) begin
          void'(env.home.cpu_submit(CPU_STEAL, n % 2, lines[n], '0));
          granted = 1;
          break;
        end
      end
      if (!granted) env.fail($sformatf("round %0d: no granted write was left waiting for a data credit", round));
      waited = 0;
      while (reset_cycle < 0) begin
        if (waited++ >= wait_limit) give_up("the reset after the snoop");
        @(posedge env.axi_vif.clk);
      end
      watching = 0;
      @(posedge env.axi_vif.clk);
      if (!answered && !written_back && env.home.grants_by_line.exists(snoop_line)) confirmed++;
      $display("reset_held_snoop: round %0d, snoop of line %h in cycle %0d, reset from cycle %0d, %s", round,
               snoop_line, snoop_cycle, reset_cycle,
               answered ? "answered first" : written_back ? "written back first" : "held at reset");

      env.wait_cycles(2);
      env.master.forget();
      env.scoreboard.forget();
      env.home.release_credits(HOME_CHANNEL_DAT);
      env.wait_cycles(10 + int'($urandom_range(10, 0)));
      if (env.model.resync(message) > 0) env.fail(message);
      env.reset_hold_end();
      env.wait_reset_release();

      // Traffic after the reset, with steals of the same lines
      env.wait_link();
      random_traffic(40);
      foreach (lines[n]) env.cpu[n % 2].steal_line(lines[n]);
      wait_quiet_bounded($sformatf("the traffic after reset %0d", round));
    end
    if (confirmed < 4) env.fail($sformatf("only %0d of 8 resets came with a held snoop in flight", confirmed));
    $display("reset_held_snoop: %0d of 8 resets with a held snoop in flight", confirmed);
  endtask

  function int count_granted(bit [41:0] lines[$]);
    int total = 0;
    foreach (lines[n]) if (env.home.grants_by_line.exists(lines[n])) total++;
    return total;
  endfunction
endclass

// Reads behind an older device write of their stream. The home answers
// device writes slowly, and the scoreboard fails any R beat of an ordered
// read before the cycle after the COMPLETION. Reads of another tag with
// ID-based ordering, and relaxed reads, may pass.
class iocb_test_read_device_order extends iocb_directed_test;
  bit [47:0] device_base = 48'h0000_3000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 20;
    env.cfg.mem_latency_max = 160;
  endfunction

  virtual task run();
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    for (int round = 0; round < 120; round++) begin
      int            id = round % 4;
      iocb_axi_burst device = line_burst(1, id, (device_base >> 6) + 42'(round % 64), 1 + round % 2);
      iocb_axi_burst read = line_burst(0, id, test_line(id, round % 48), 1 + round % 3);

      if (round % 20 == 0) random_backpressure();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (round % 4 == 1) device.fill(50);
      device.tag = 16'(round % 2);
      device.ido = (round % 6 == 5);
      read.tag = (round % 8 == 7) ? device.tag + 16'h1 : device.tag;
      read.ido = device.ido || (round % 8 == 7);
      read.relaxed = (round % 10 == 9);
      if (round % 5 == 2) env.send(line_burst(1, id, test_line(id, 50 + round % 8), 1));
      env.send(device);
      env.send(read);
      if (round % 7 == 3) env.send(line_burst(0, id, test_line(id, 60), 1));
    end
    env.wait_quiet();
    if (env.model.device_ordered_reads == 0) env.fail("no read had its ordering point behind a device write");
    $display("read_device_order: %0d reads ordered behind device writes, %0d device accesses",
             env.model.device_ordered_reads, env.model.device_accesses);
  endtask
endclass

// CPU writes and far atomics on the same few lines. The home performs an
// atomic after the CPU writes that reached it first, so its old value can
// differ from the line at the AW's acceptance. The reference model takes it
// from the line's history at the commit, and the test fails unless some
// atomic saw such a CPU write.
class iocb_test_atomic_cpu_writers extends iocb_atomic_test;
  localparam int LINES = 4;
  bit done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.atomic_latency_min = 10;
    env.cfg.atomic_latency_max = 80;
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 8;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 40;
  endfunction

  task writer(int cpu);
    bit [41:0] base = window(0) >> 6;
    while (!done) begin
      bit [41:0]  line = base + 42'($urandom_range(LINES - 1, 0));
      bit [511:0] data;
      bit [63:0]  mask;
      for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom();
      mask = {$urandom, $urandom};
      case ($urandom_range(3, 0))
        0: env.cpu[cpu].write_line(line, data);
        1: env.cpu[cpu].write_line(line, data, mask);
        2: env.cpu[cpu].write_line(line, data, mask, 1);
        default: env.cpu[cpu].read_line(line, data);
      endcase
      env.wait_cycles(int'($urandom_range(25, 2)));
    end
  endtask

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    random_backpressure();
    env.wait_link();
    fork
      writer(0);
      writer(1);
    join_none

    for (int n = 0; n < 160; n++) begin
      int        id = n % 4;
      bit [41:0] line = base + 42'($urandom_range(LINES - 1, 0));
      wait_room(6);
      if (n % 6 == 0) begin
        iocb_axi_burst write = line_burst(1, id, line, 1);
        write.fill(40);
        env.send(write);
      end
      env.send(atomic_in_line(id, line));
      if (n % 5 == 0) env.send(line_burst(0, id, line, 1));
    end
    env.wait_quiet();
    done = 1;
    env.wait_cycles(200);
    if (env.model.atomics_moved == 0) env.fail("no atomic found its line changed by a CPU after its acceptance");
    $display("atomic_cpu_writers: %0d atomics done, %0d with an old value changed by a CPU write after acceptance",
             env.model.atomics_done, env.model.atomics_moved);
  endtask
endclass

// Pairs of device accesses, a write and a read in either order, the second
// sent a little later each round. A device allocation is queued one cycle
// after the ordering table makes it, and some round has the second access
// reach the head of the device order in the cycle the first one completes
// (cover points device_write_at_head_done and device_read_at_head_done). The
// model checks device order, data and responses.
class iocb_test_device_handover extends iocb_directed_test;
  bit [47:0] device_base = 48'h0000_3000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 2;
    env.cfg.mem_latency_max = 4;
  endfunction

  virtual task run();
    bit [41:0] first_line = device_base >> 6;

    no_backpressure();
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    for (int round = 0; round < 96; round++) begin
      int gap = round % 48;
      bit write_first = (round < 48);

      env.send(line_burst(write_first, 0, first_line + 42'(round % 32), 1));
      env.wait_cycles(gap);
      env.send(line_burst(!write_first, 1, first_line + 42'(32 + round % 32), 1));
      wait_quiet_bounded($sformatf("the end of round %0d", round));
    end
    if (env.model.device_accesses < 192)
      env.fail($sformatf("%0d device accesses reached the fabric, expected 192", env.model.device_accesses));
    $display("device_handover: %0d device accesses", env.model.device_accesses);
  endtask
endclass

// INVALIDATE WITH NO-SNOOP OR IN A NON-COHERENT REGION
// An INVALIDATE removes every cached copy and makes memory current whatever
// its attributes, so NOSNOOP and NONCOHERENT, which let a home skip CPU
// snoops elsewhere, must not leave a CPU copy behind after the R. The lines
// are in a non-coherent region, under a non-coherent default type, or
// coherent with AxUSER nosnoop. Every fourth round sends CLEAN instead,
// which must collect a dirty copy and may leave clean ones.
class iocb_test_invalidate_attributes extends iocb_directed_test;
  bit [47:0] region_base = 48'h0000_5000_0000;
  bit [47:0] default_base = 48'h0000_6000_0000;

  // Port observations of the round in progress
  int        watch_id = -1;
  bit [41:0] watch_lines[$];
  bit [2:0]  expected_attr;
  int        requests[bit [41:0]];
  bit [41:0] request_line[int];         // by transaction ID
  int        completion_cycle[bit [41:0]];
  int        beat_valid;                // first cycle of RVALID for the beat in progress
  int        beat_cycles[$];            // that cycle for every beat taken

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 6;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 60;
  endfunction

  // PORT MONITOR
  function bit watched(bit [41:0] line);
    foreach (watch_lines[n]) if (watch_lines[n] == line) return 1;
    return 0;
  endfunction

  task monitor();
    forever begin
      @(negedge env.axi_vif.clk);
      if (watch_id < 0) continue;
      if (env.fabric_vif.m_fab_link_req && env.fabric_vif.m_fab_link_ack) begin
        bit [41:0] line = env.fabric_vif.m_fab_rreq_addr;
        if (env.fabric_vif.m_fab_rreq_valid && watched(line)) begin
          if (!(env.fabric_vif.m_fab_rreq_opcode inside {IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE}))
            env.fail($sformatf("cycle %0d: line %h of the maintenance burst sent with opcode %0d", env.home.now, line,
                               env.fabric_vif.m_fab_rreq_opcode));
          if (env.fabric_vif.m_fab_rreq_attr != expected_attr)
            env.fail($sformatf("cycle %0d: maintenance request of line %h has attributes %b, expected %b",
                               env.home.now, line, env.fabric_vif.m_fab_rreq_attr, expected_attr));
          if (env.fabric_vif.m_fab_rreq_allow_retry) requests[line]++;
          request_line[int'(env.fabric_vif.m_fab_rreq_txn)] = line;
        end
        if (env.fabric_vif.s_fab_rsp_valid && env.fabric_vif.s_fab_rsp_opcode == IOCB_RSP_COMPLETION
            && request_line.exists(int'(env.fabric_vif.s_fab_rsp_txn)))
          completion_cycle[request_line[int'(env.fabric_vif.s_fab_rsp_txn)]] = env.home.now;
      end
      if (env.axi_vif.rvalid && int'(env.axi_vif.rid) == watch_id) begin
        if (beat_valid < 0) beat_valid = env.home.now;
        if (env.axi_vif.rready) begin
          beat_cycles.push_back(beat_valid);
          beat_valid = -1;
        end
      end
    end
  endtask

  virtual task run();
    int kept = 0;
    int removed = 0;
    int collected = 0;
    int cleans = 0;

    env.home.log_enable = 1;
    env.wait_link();
    env.set_region(2, region_base, region_base + 48'h7fff, IOCB_RTYPE_NONCOHERENT);
    fork
      monitor();
    join_none

    for (int round = 0; round < 32; round++) begin
      int            id = round % 4;
      int            count = 1 + round % 4;
      int            kind = (round >= 24) ? 3 : round % 3;
      bit            nosnoop = (kind == 0) || (kind == 2) || (kind == 3 && round % 2 == 1);
      bit            noncoherent = (kind != 0);
      bit            clean = (round % 4 == 3);
      bit [41:0]     first;
      iocb_axi_burst burst;
      bit            dirty[$];
      string         where;

      if (round == 24) env.set_ctrl(IOCB_RTYPE_NONCOHERENT, 1'b0);
      case (kind)
        0: first = test_line(id, 8 * round);
        1, 2: first = (region_base >> 6) + 42'(8 * round);
        default: first = (default_base >> 6) + 42'(8 * round);
      endcase
      burst = line_burst(0, id, first, count);
      burst.opcode = clean ? IOCB_AXOP_CLEAN : IOCB_AXOP_INVALIDATE;
      burst.nosnoop = nosnoop;
      burst.tag = 16'(round % 3);
      where = $sformatf("round %0d, %s", round, burst.describe());
      if (round % 6 == 5) random_backpressure();
      else no_backpressure();

      // CPU COPIES
      for (int n = 0; n < count; n++) begin
        bit [41:0]  line = first + 42'(n);
        bit [511:0] data;
        bit         hit;
        dirty.push_back((round + n) % 3 == 2);
        if (dirty[n]) begin
          env.cpu[n % 2].write_line(line, random_line(), '1, 1);
          continue;
        end
        foreach (env.cpu[cpu]) begin
          env.cpu[cpu].read_cached(line, data, hit);
          env.cpu[cpu].read_cached(line, data, hit);
          if (!hit) env.fail($sformatf("cpu%0d missed on line %h right after keeping a copy", cpu, line));
          else kept++;
        end
      end

      // OLDER WRITE OF THE STREAM, THEN THE MAINTENANCE BURST
      watch_lines.delete();
      requests.delete();
      request_line.delete();
      completion_cycle.delete();
      for (int n = 0; n < count; n++) watch_lines.push_back(first + 42'(n));
      expected_attr = '0;
      expected_attr[IOCB_ATTR_NOSNOOP_BIT] = nosnoop;
      expected_attr[IOCB_ATTR_NONCOHERENT_BIT] = noncoherent;
      beat_valid = -1;
      beat_cycles.delete();
      watch_id = id;
      if (round % 2 == 1) env.send(line_burst(1, id, first + 42'(6), 1));
      env.send(burst);
      wait_r(burst);

      // CHECKS AT THE LAST R BEAT
      // The beats of a line wait for its own COMPLETION, not for those of
      // the later lines.
      for (int n = 0; n < count; n++) begin
        bit [41:0] line = first + 42'(n);
        int        beat = n * 64 / env.bus_bytes;
        if (!requests.exists(line) || requests[line] != 1)
          env.fail($sformatf("%s: line %h sent %0d first requests, expected one", where, line,
                             requests.exists(line) ? requests[line] : 0));
        else if (!completion_cycle.exists(line))
          env.fail($sformatf("%s: R ended before the COMPLETION of line %h", where, line));
        else if (beat >= beat_cycles.size())
          env.fail($sformatf("%s: %0d R beats seen, none for line %h", where, beat_cycles.size(), line));
        else if (beat_cycles[beat] < completion_cycle[line])
          env.fail($sformatf("%s: RVALID of line %h in cycle %0d, before its COMPLETION in cycle %0d", where, line,
                             beat_cycles[beat], completion_cycle[line]));
        if (env.home.lines[line].dirty)
          env.fail($sformatf("%s: line %h is still dirty in a CPU after the R", where, line));
        else if (dirty[n])
          collected++;
        if (!clean && env.home.lines[line].cpu_copy != '0)
          env.fail($sformatf("%s: the home still lists CPU copies %b of line %h after the R", where,
                             env.home.lines[line].cpu_copy, line));
      end
      watch_id = -1;

      // CPU READS AFTER THE R
      for (int n = 0; n < count && !clean; n++) begin
        bit [41:0] line = first + 42'(n);
        if (dirty[n]) continue;
        foreach (env.cpu[cpu]) begin
          bit [511:0] data;
          bit         hit;
          env.cpu[cpu].read_cached(line, data, hit);
          if (hit) env.fail($sformatf("%s: cpu%0d still hit its copy of line %h after the R", where, cpu, line));
          else removed++;
        end
      end
      if (clean) cleans++;
      wait_quiet_bounded($sformatf("the end of round %0d", round));
    end
    env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b0);
    if (kept == 0 || removed == 0 || collected == 0 || cleans == 0)
      env.fail("no copy was kept, removed or collected, or no CLEAN was sent");
    $display("invalidate_attributes: %0d copies kept, %0d CPU misses after INVALIDATE, %0d dirty lines collected, %0d CLEAN rounds",
             kept, removed, collected, cleans);
  endtask
endclass
