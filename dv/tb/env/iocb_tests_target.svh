class iocb_test_write_bandwidth extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int latency = (env.write_trackers >= 128) ? 90 : 45;
    env.cfg.own_latency_min = latency;
    env.cfg.own_latency_max = latency;
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    real       percent;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);
    for (int page = 0; page < 16; page++) begin
      iocb_axi_burst burst = line_burst(1, 0, base + 42'(64 * page), 64);
      burst.w_lead = 1;
      env.send(burst);
    end
    env.wait_quiet();
    percent = 100.0 * env.master.w_beats / (env.master.w_last_cycle - env.master.w_first_cycle + 1);
    measured({"write_bandwidth_", env.build_name}, percent, "percent");
    if (percent < 90.0) env.fail($sformatf("write bandwidth %0.1f%% is below 90%%", percent));
  endtask
endclass

class iocb_test_read_bandwidth extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int latency = (env.read_trackers >= 256) ? 180 : 90;
    env.cfg.mem_latency_min = latency;
    env.cfg.mem_latency_max = latency;
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    real       percent;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);
    for (int n = 0; n < 64; n++) env.send(line_burst(0, n % 8, base + 42'(16 * n), 16));
    env.wait_quiet();
    percent = 100.0 * env.master.r_beats / (env.master.r_last_cycle - env.master.r_first_cycle + 1);
    measured({"read_bandwidth_", env.build_name}, percent, "percent");
    if (percent < 90.0) env.fail($sformatf("read bandwidth %0.1f%% is below 90%%", percent));
  endtask
endclass

// Cycles from an AR handshake on an idle bridge to its m_fab_rreq_valid.
class iocb_test_read_latency extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    int        worst = 0;
    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);
    for (int n = 0; n < 8; n++) begin
      iocb_axi_burst burst = line_burst(0, n % ids(), base + 42'(n), 1);
      int seen = env.rreq_count;
      env.send(burst);
      while (env.rreq_count == seen) @(posedge env.axi_vif.clk);
      if (env.rreq_last_cycle - burst.accept_cycle > worst) worst = env.rreq_last_cycle - burst.accept_cycle;
      env.wait_quiet();
      env.wait_cycles(50);
    end
    measured({"idle_read_latency_", env.build_name}, worst, "cycles");
    if (worst > 4) env.fail($sformatf("idle read latency %0d cycles is above 4", worst));
  endtask
endclass

// MIXED READ AND WRITE RATE
typedef enum int {MIXED_ONE_ID, MIXED_TWO_IDS, MIXED_RELAXED} iocb_mixed_kind;

class iocb_test_mixed_rate extends iocb_test;
  localparam int LINES_EACH_WAY = 1024;

  iocb_mixed_kind kind;
  int             lines;                // lines per burst

  function new(iocb_env env, iocb_mixed_kind kind, int lines);
    super.new(env);
    this.kind = kind;
    this.lines = lines;
  endfunction

  virtual function void configure();
    bit full = env.write_trackers >= 128;
    env.cfg.own_latency_min = full ? 90 : 45;
    env.cfg.own_latency_max = full ? 90 : 45;
    env.cfg.mem_latency_min = full ? 180 : 90;
    env.cfg.mem_latency_max = full ? 180 : 90;
  endfunction

  function string name();
    case (kind)
      MIXED_ONE_ID: return $sformatf("mixed_one_id_%0d", lines);
      MIXED_TWO_IDS: return $sformatf("mixed_two_ids_%0d", lines);
      default: return $sformatf("mixed_relaxed_%0d", lines);
    endcase
  endfunction

  virtual task run();
    bit [41:0] write_base = window(0) >> 6;
    bit [41:0] read_base = write_base + 42'(LINES_EACH_WAY);
    int        read_id = (kind == MIXED_TWO_IDS) ? 1 : 0;
    real       w_percent;
    real       r_percent;

    no_backpressure();
    env.wait_link();
    env.wait_cycles(100);

    // ALTERNATE AR AND AW
    for (int n = 0; n < LINES_EACH_WAY / lines; n++) begin
      iocb_axi_burst write = line_burst(1, 0, write_base + 42'(n * lines), lines);
      write.w_lead = 1;
      write.relaxed = (kind == MIXED_RELAXED);
      env.send(line_burst(0, read_id, read_base + 42'(n * lines), lines));
      env.send(write);
    end
    env.wait_quiet();

    // RATES
    w_percent = 100.0 * env.master.w_beats / (env.master.w_last_cycle - env.master.w_first_cycle + 1);
    r_percent = 100.0 * env.master.r_beats / (env.master.r_last_cycle - env.master.r_first_cycle + 1);
    measured({name(), "_w_", env.build_name}, w_percent, "percent");
    measured({name(), "_r_", env.build_name}, r_percent, "percent");
    if (w_percent < 90.0) env.fail($sformatf("%s: W rate %0.1f%% is below 90%%", name(), w_percent));
    if (r_percent < 90.0) env.fail($sformatf("%s: R rate %0.1f%% is below 90%%", name(), r_percent));
  endtask
endclass
