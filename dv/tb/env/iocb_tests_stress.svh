// Deep random traffic in phases. Each phase draws its own home latency
// range within 1 to 400 cycles, grant order, retry rate, credit and message
// stalls and AXI backpressure, while both CPUs snoop the lines in flight.
// The test fails unless every write and read tracker was in use at once.
class iocb_test_stress extends iocb_test;
  localparam int LATENCY_LIMIT = 400;
  localparam int FILL_HOLD_CYCLES = 3000;

  int        bursts;
  int        depth;                     // bursts waiting in the master per channel
  int        shared_percent = 30;       // bursts in the window that every ID shares
  bit        ample_credits;             // full outbound credits that return quickly
  bit [47:0] shared_base;
  bit        generators_done;
  int        generators_running;
  int        thieves_running;
  int        phases;
  int        sent;
  int        phase_bursts;
  bit        writes_paused;             // a phase of reads only
  bit        reads_paused;
  int        reverse_phases;
  bit [41:0] hot_lines[$];
  int        narrow_percent;            // traffic defaults outside the fill phases
  int        wrap_percent;
  int        fill_cursor[int];          // next line of each ID in a phase of writes only

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    home_config cfg = env.cfg;

    bursts = (env.data_width >= 512) ? 400 : 800;
    void'($value$plusargs("BURSTS=%d", bursts));
    depth = (env.read_trackers >= 64) ? 48 : 12;
    env.watchdog_cycles = (env.data_width >= 512) ? 120000 : 400000;
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));

    // Initial credits near the least that the interface allows, so that the
    // snoop credit reserve rule binds. +AMPLE_CREDITS keeps 16 outbound data
    // and response credits, to separate faults that need a credit shortage
    // from the others.
    ample_credits = $test$plusargs("AMPLE_CREDITS");
    cfg.track_occupancy = 1;
    cfg.rreq_credits = home_config::pick(4, 16);
    cfg.wreq_credits = home_config::pick(4, 16);
    cfg.dat_credits = ample_credits ? 16 : home_config::pick(cfg.snoop_depth + 1, 16);
    cfg.rsp_credits = ample_credits ? 16 : home_config::pick(cfg.snoop_depth + 1, 16);
    cfg.own_latency_min = 1;
    cfg.own_latency_max = LATENCY_LIMIT;
    cfg.mem_latency_min = 1;
    cfg.mem_latency_max = LATENCY_LIMIT;
    cfg.cpu_latency_min = 1;
    cfg.cpu_latency_max = 4;
  endfunction

  // PHASES
  function void latency_range(output int low, output int high);
    case ($urandom_range(3, 0))
      0: begin
        low = 1;
        high = 40;
      end
      1: begin
        low = 200;
        high = LATENCY_LIMIT;
      end
      default: begin
        low = 1;
        high = LATENCY_LIMIT;
      end
    endcase
  endfunction

  // Phase 2 is one of reads only and phase 3 one of writes only.
  virtual function int traffic_mix();
    return (phases == 2) ? 0 : (phases == 3) ? 1 : $urandom_range(4, 0);
  endfunction

  virtual function void new_phase();
    home_config cfg = env.cfg;
    phases++;
    latency_range(cfg.own_latency_min, cfg.own_latency_max);
    latency_range(cfg.mem_latency_min, cfg.mem_latency_max);

    // Grant order
    if (chance(30)) begin
      cfg.reverse_grants = home_config::pick(4, env.write_trackers);
      reverse_phases++;
    end else begin
      cfg.reverse_grants = 0;
    end

    // Retries on both lanes
    cfg.retry_percent = chance(70) ? home_config::pick(5, 30) : 0;
    cfg.early_grant_percent = home_config::pick(0, 50);
    cfg.retry_oldest_write = chance(50);
    cfg.credit_grant_delay_max = home_config::pick(cfg.credit_grant_delay_min, 120);

    // Credits and messages
    cfg.credit_return_delay_max = (ample_credits || chance(50)) ? 4 : home_config::pick(5, 80);
    cfg.credit_stall_percent = ample_credits ? 0 : home_config::pick(0, 3);
    cfg.send_stall_percent = home_config::pick(0, 3);

    // Traffic mix. Reads of an ID wait while its writes cannot allocate, so
    // phases of reads only are needed to fill the read trackers.
    case (traffic_mix())
      0: {writes_paused, reads_paused} = 2'b10;
      1: {writes_paused, reads_paused} = 2'b01;
      default: {writes_paused, reads_paused} = 2'b00;
    endcase
    traffic.max_lines = chance(50) ? 4 : 8;
    traffic.barrier_percent = chance(70) ? 0 : 1;
    traffic.narrow_percent = narrow_percent;
    traffic.wrap_percent = wrap_percent;
    random_backpressure();

    phase_bursts = home_config::pick(bursts / 40 + 1, bursts / 10 + 1);

    // A phase of reads only also fills the read trackers. The home sees a
    // read only until its data comes back, and a read whose data waits for
    // older reads of its ID still holds its tracker. So memory answers after
    // 380 to 400 cycles, and every read sent early in the phase is still
    // open when the first data returns. Credits come back at once, because
    // a request lane sends at most its credits per return delay.
    env.home.end_fill_hold();
    if (writes_paused || reads_paused) begin
      cfg.credit_return_delay_max = 4;
      cfg.credit_stall_percent = 0;
      fill_phase(reads_paused);
    end
    if (writes_paused) begin
      cfg.mem_latency_min = LATENCY_LIMIT - 20;
      cfg.mem_latency_max = LATENCY_LIMIT;
      traffic.max_lines = 8;
      env.master.r_ready_percent = 100;

      // Writes still waiting to allocate hold back later reads of their
      // IDs, and with them the AR channel, so the writes of the last phase
      // drain quickly and AR never waits.
      cfg.own_latency_min = 1;
      cfg.own_latency_max = 40;
      env.master.ar_percent = 100;
      if (phase_bursts < env.read_trackers / 2) phase_bursts = env.read_trackers / 2;
    end
    if (reads_paused) begin
      cfg.own_latency_min = LATENCY_LIMIT / 2;
      cfg.own_latency_max = LATENCY_LIMIT;
      if (phase_bursts < env.write_trackers / 2) phase_bursts = env.write_trackers / 2;
    end
  endfunction

  // Only a tracker with an open transaction at the home counts, so the
  // phases that fill the trackers leave out whatever keeps a line from
  // asking or holds a tracker after its answer. Narrow bursts hold read
  // trackers for many R beats, and a WRAP burst can visit its first line
  // twice. Lines of the shared window and random lines of one ID meet older
  // writes of their line, so the writes of such a phase walk through their
  // ID's window. Barriers, slow W beats and stopped B or R hold the trackers
  // back too.
  //
  // The home answers nothing on the filled lane until every tracker of that
  // lane has an open transaction, or the hold runs out, because answers
  // spread over its latency range free trackers before the last ones fill.
  // A retried request stays open at the home until its resend is answered,
  // so the filled lane also gets retries, at least one per phase.
  function void fill_phase(bit writes);
    env.cfg.retry_percent = home_config::pick(2, 10);
    env.cfg.retry_oldest_write = 0;
    if (env.cfg.reverse_grants > 0) begin
      env.cfg.reverse_grants = 0;
      reverse_phases--;
    end
    env.home.retry_next_lane[writes] = 1;
    env.home.start_fill_hold(writes, writes ? env.write_trackers : env.read_trackers, FILL_HOLD_CYCLES);
    traffic.narrow_percent = 0;
    traffic.wrap_percent = 0;
    traffic.barrier_percent = 0;
    env.master.aw_percent = 100;
    env.master.w_percent = 100;
    env.master.b_ready_percent = 100;
    env.master.b_stopped = 0;
    env.master.r_stopped = 0;
  endfunction

  // Whole lines from the ID's cursor, within one page.
  virtual function iocb_axi_burst fill_burst(int id);
    int            lines = int'($urandom_range(traffic.max_lines, 1));
    int            line = fill_cursor.exists(id) ? fill_cursor[id] : 0;
    iocb_axi_burst burst;
    if (line % 64 + lines > 64) line += 64 - line % 64;
    if (line + lines > window_pages * 64) line = 0;
    fill_cursor[id] = line + lines;
    burst = line_burst(1, id, (window(id) >> 6) + 42'(line), lines);
    burst.tag = 16'($urandom_range(traffic.tags - 1, 0));
    burst.relaxed = chance(traffic.relaxed_percent);
    burst.ido = chance(traffic.ido_percent);
    burst.nosnoop = chance(traffic.nosnoop_percent);
    burst.poison = chance(traffic.poison_percent);
    burst.fill(chance(traffic.partial_percent) ? int'($urandom_range(100, 0)) : 100);
    return burst;
  endfunction

  // A phase lasts for a number of bursts, because the builds run at very
  // different rates. A phase that fills the trackers also lasts until the
  // home's fill hold has ended, because the master may take every burst of
  // the phase into its queue before the last trackers have asked.
  task phase_driver();
    while (!generators_done) begin
      int phase_end;
      new_phase();
      phase_end = sent + phase_bursts;
      while (!generators_done && (sent < phase_end || env.home.fill_hold_lane >= 0))
        @(posedge env.axi_vif.clk);
    end
  endtask

  virtual function bit stops_allowed();
    return !writes_paused && !reads_paused;
  endfunction

  // R and B stop for whole windows now and then.
  task response_stalls();
    while (!generators_done) begin
      env.wait_cycles(home_config::pick(50, 600));
      if (generators_done || !stops_allowed() || !chance(50)) continue;
      env.master.b_stopped = chance(60);
      env.master.r_stopped = !env.master.b_stopped || chance(50);
      env.wait_cycles(home_config::pick(20, 400));
      env.master.b_stopped = 0;
      env.master.r_stopped = 0;
    end
  endtask

  // TRAFFIC
  virtual function void remember(iocb_axi_burst burst);
    bit [47:0] last = burst.addr + 48'((burst.len + 1) * burst.size_bytes() - 1);
    hot_lines.push_back(burst.addr >> 6);
    if (burst.burst == IOCB_BURST_INCR && last[47:12] == burst.addr[47:12]) hot_lines.push_back(last >> 6);
    while (hot_lines.size() > 32) void'(hot_lines.pop_front());
  endfunction

  // Both generators count as running from the fork, so that the first one
  // to start already waits in a phase that pauses it.
  task generator(bit is_write, int count);
    for (int n = 0; n < count; n++) begin
      int id = int'($urandom_range(ids() - 1, 0));
      iocb_axi_burst burst;
      while ((is_write ? env.master.aw_queue.size() : env.master.ar_queue.size()) >= depth
             || ((is_write ? writes_paused : reads_paused) && generators_running > 1))
        @(posedge env.axi_vif.clk);
      if (is_write && reads_paused) burst = fill_burst(id);
      else if (!writes_paused && chance(shared_percent)) burst = random_burst(is_write, id, shared_base, 2);
      else burst = random_burst(is_write, id, window(id), window_pages);
      remember(burst);
      env.send(burst);
      sent++;
    end
    generators_running--;
  endtask

  // A CPU reads or takes a line that the bridge has just asked for, or one
  // of the latest bursts, every few cycles.
  task thief(int cpu);
    thieves_running++;
    while (!generators_done) begin
      bit [41:0] line;
      bit        found = 1;
      if (env.home.requested_lines.size() > 0 && chance(70))
        line = env.home.requested_lines[$urandom_range(env.home.requested_lines.size() - 1, 0)];
      else if (hot_lines.size() > 0)
        line = hot_lines[$urandom_range(hot_lines.size() - 1, 0)];
      else
        found = 0;
      if (found && chance(70)) begin
        env.cpu[cpu].steal_line(line);
      end else if (found) begin
        bit [511:0] data;
        env.cpu[cpu].read_line(line, data);
      end
      env.wait_cycles(home_config::pick(1, 6));
    end
    thieves_running--;
  endtask

  // DRAIN
  // Stalls and reverse batches end before the drain, so that the drain
  // measures the bridge and not the home.
  function void calm();
    home_config cfg = env.cfg;
    cfg.credit_stall_percent = 0;
    cfg.send_stall_percent = 0;
    cfg.credit_return_delay_max = 4;
    cfg.reverse_grants = 0;
    cfg.retry_percent = 0;
    cfg.own_latency_min = 1;
    cfg.own_latency_max = 40;
    cfg.mem_latency_min = 1;
    cfg.mem_latency_max = 40;
    writes_paused = 0;
    reads_paused = 0;
    env.home.end_fill_hold();
    no_backpressure();
    env.master.b_stopped = 0;
    env.master.r_stopped = 0;
  endfunction

  function void check_stimulus();
    $display("stress: %0d phases (%0d with reverse grants), %0d write and %0d read retries, %0d releases",
             phases, reverse_phases, env.write_retries, env.read_retries, env.released_snoops);
    $display("stress: peak open transactions %0d of %0d write trackers, %0d of %0d read trackers",
             env.home.write_txns_peak, env.write_trackers, env.home.read_txns_peak, env.read_trackers);
    if (env.home.write_txns_peak < env.write_trackers)
      env.fail($sformatf("at most %0d of %0d write trackers were in use at once", env.home.write_txns_peak,
                         env.write_trackers));
    if (env.home.read_txns_peak < env.read_trackers)
      env.fail($sformatf("at most %0d of %0d read trackers were in use at once", env.home.read_txns_peak,
                         env.read_trackers));
    if (env.write_retries == 0 || env.read_retries == 0)
      env.fail("the home did not retry requests on both lanes");
    if (env.home.snoop_count == 0) env.fail("no snoop was sent");
  endfunction

  virtual task run();
    shared_base = window(ids());
    traffic.tags = 4;
    traffic.ido_percent = 30;
    traffic.relaxed_percent = 15;
    traffic.poison_percent = 2;
    narrow_percent = traffic.narrow_percent;
    wrap_percent = traffic.wrap_percent;
    new_phase();
    env.wait_link();

    generators_running = 2;
    fork
      phase_driver();
      response_stalls();
      thief(0);
      thief(1);
      generator(1, bursts / 2);
      generator(0, bursts - bursts / 2);
    join_none
    wait (generators_running > 0);
    wait (generators_running == 0);
    generators_done = 1;
    calm();
    wait (thieves_running == 0);
    env.wait_quiet();
    env.wait_cycles(100);
    check_stimulus();
  endtask
endclass
