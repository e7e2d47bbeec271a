// Both CPUs read and steal sixteen lines while one stream writes them and
// four streams read them back.
class iocb_test_home_snoop extends iocb_test;
  bit        done;
  bit [41:0] lines[$];

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 120;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 60;
  endfunction

  task cpu_loop(int cpu);
    while (!done) begin
      bit [41:0]  line = lines[$urandom_range(lines.size() - 1, 0)];
      bit [511:0] data;
      if ($urandom_range(1, 0)) env.cpu[cpu].steal_line(line);
      else env.cpu[cpu].read_line(line, data);
      env.wait_cycles(int'($urandom_range(8, 1)));
    end
  endtask

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    for (int n = 0; n < 16; n++) lines.push_back(base + 42'(n));
    random_backpressure();
    fork
      cpu_loop(0);
      cpu_loop(1);
    join_none

    // WRITES
    for (int n = 0; n < 200; n++) begin
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(1, n % 2, base + 42'(n % 16), 1));
    end

    // READS
    for (int n = 0; n < 200; n++) begin
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, n % 4, base + 42'($urandom_range(12, 0)), 1 + (n % 4)));
    end

    env.wait_quiet();
    done = 1;
    env.wait_cycles(100);
    if (env.home.snoop_count == 0) env.fail("no snoop was sent");
  endtask
endclass

// One stream of single-line writes, each with a token at byte 0, watched
// by both CPUs.
class iocb_test_home_observe extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 150;
    env.cfg.retry_percent = 15;
    env.cfg.early_grant_percent = 30;
  endfunction

  virtual task run();
    bit [41:0]    base = window(0) >> 6;
    ordered_write list[$];
    int           count = 240;
    random_backpressure();
    for (int n = 0; n < count; n++) begin
      ordered_write entry;
      entry.line = base + 42'(n);
      entry.token = {56'h0, 8'(n + 1)};
      list.push_back(entry);
    end

    fork
      env.cpu[0].observe(list, 0, 1500);
      env.cpu[1].observe(list, 0, 1500);
      begin
        for (int n = 0; n < count; n++) begin
          iocb_axi_burst burst = line_burst(1, 0, base + 42'(n), 1);
          burst.wdata[0][63:0] = {56'h0, 8'(n + 1)};
          while (env.master.queued() >= 4) @(posedge env.axi_vif.clk);
          env.send(burst);
        end
        env.wait_quiet();
      end
    join

    $display("home_observe: %0d and %0d observations, %0d and %0d ordered pairs",
             env.cpu[0].observations, env.cpu[1].observations,
             env.cpu[0].ordered_pairs, env.cpu[1].ordered_pairs);
  endtask
endclass

// Four homes through HOME_TABLE, with retries, early credit grants and
// CPU steals.
class iocb_test_home_multi extends iocb_test;
  bit done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.set_homes(4);
    env.cfg.retry_percent = 20;
    env.cfg.early_grant_percent = 30;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 100;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 100;
  endfunction

  task thief(int cpu);
    while (!done) begin
      int id = int'($urandom_range(ids() - 1, 0));
      env.cpu[cpu].steal_line((window(id) >> 6) + 42'($urandom_range(window_pages * 64 - 1, 0)));
      env.wait_cycles(int'($urandom_range(6, 1)));
    end
  endtask

  virtual task run();
    env.apb.write(IOCB_REG_HOME_TABLE_LO, 32'h3210_3210);
    env.apb.write(IOCB_REG_HOME_TABLE_HI, 32'h3210_3210);
    env.wait_cycles(2);
    fork
      thief(0);
      thief(1);
    join_none
    random_traffic(400);
    env.wait_quiet();
    done = 1;
    env.wait_cycles(50);
  endtask
endclass

// W bus use of ordered full-line writes with AxUSER nosnoop set.
class iocb_test_no_snoop_rate extends iocb_test;
  localparam int OWN_LATENCY = 90;
  localparam int PAGES = 16;            // 64 KB

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = OWN_LATENCY;
    env.cfg.own_latency_max = OWN_LATENCY;
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    real       percent;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);

    for (int page = 0; page < PAGES; page++) begin
      iocb_axi_burst burst = line_burst(1, 0, base + 42'(64 * page), 64);
      burst.nosnoop = 1;
      burst.w_lead = 1;
      env.send(burst);
    end
    env.wait_quiet();

    percent = 100.0 * env.master.w_beats / (env.master.w_last_cycle - env.master.w_first_cycle + 1);
    measured({"no_snoop_write_rate_", env.build_name}, percent, "percent");
    if (percent < 90.0) env.fail($sformatf("no-snoop write rate %0.1f%% is below 90%%", percent));
  endtask
endclass

// W bus use of 256-byte writes that start 32 bytes into a line, so every
// burst has a partial line at each end.
class iocb_test_unaligned_rate extends iocb_test;
  localparam int OWN_LATENCY = 90;
  localparam int BURSTS = 256;
  localparam int BURST_BYTES = 256;
  localparam int START_OFFSET = 32;
  localparam int LINES_PER_BURST = 5;
  localparam int BURSTS_PER_PAGE = 12;  // 60 of 64 lines, to keep clear of the 4 KB boundary

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = OWN_LATENCY;
    env.cfg.own_latency_max = OWN_LATENCY;
  endfunction

  // Bursts touch disjoint lines, so that none waits for an older write to
  // its line. Consecutive bursts sharing a line would be serialized by the
  // ownership rule and measure that instead.
  function iocb_axi_burst unaligned_burst(bit [41:0] line);
    iocb_axi_burst burst;
    int            beats = (START_OFFSET + BURST_BYTES + env.bus_bytes - 1) / env.bus_bytes;
    int            tail = (START_OFFSET + BURST_BYTES) % env.bus_bytes;
    burst = make_burst(1, 0, {line, 6'h0} + 48'(START_OFFSET), beats - 1, full_size());
    if (tail != 0)
      for (int lane = tail; lane < env.bus_bytes; lane++) burst.wstrb[beats - 1][lane] = 1'b0;
    burst.w_lead = 1;
    return burst;
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    real       percent;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);

    for (int n = 0; n < BURSTS; n++) begin
      bit [41:0] line = base + 42'(64 * (n / BURSTS_PER_PAGE) + LINES_PER_BURST * (n % BURSTS_PER_PAGE));
      env.send(unaligned_burst(line));
    end
    env.wait_quiet();

    percent = 100.0 * env.master.w_beats / (env.master.w_last_cycle - env.master.w_first_cycle + 1);
    measured({"unaligned_write_rate_", env.build_name}, percent, "percent");
    if (percent < 90.0) env.fail($sformatf("unaligned write rate %0.1f%% is below 90%%", percent));
  endtask
endclass
