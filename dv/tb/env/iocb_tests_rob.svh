// B of bursts without lines, of barriers and of refused atomics while the
// master offers W beats slowly. No B may be valid before the last W beat of
// as many bursts has been taken.
class iocb_test_local_b_after_w extends iocb_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  int        w_bursts;                  // W bursts whose last beat was taken
  int        b_handshakes;
  int        b_checked;

  function new(iocb_env env);
    super.new(env);
  endfunction

  // Sampled at the falling edge, where the signals hold the values of the
  // coming rising edge. A B in the cycle of the last W handshake is early.
  task monitor();
    forever begin
      @(negedge env.axi_vif.clk);
      if (!env.axi_vif.rst_n) continue;
      if (env.axi_vif.bvalid) begin
        b_checked++;
        if (b_handshakes >= w_bursts)
          env.fail($sformatf("cycle %0d: B of ID %0h resp %0d valid after %0d B and %0d W bursts", env.cycle,
                             env.axi_vif.bid, env.axi_vif.bresp, b_handshakes, w_bursts));
      end
      if (env.axi_vif.wvalid && env.axi_vif.wready && env.axi_vif.wlast) w_bursts++;
      if (env.axi_vif.bvalid && env.axi_vif.bready) b_handshakes++;
    end
  endtask

  function iocb_axi_burst local_burst(int kind, int id);
    iocb_axi_burst burst;
    case (kind)
      0: burst = make_burst(1, id, unmapped_base, 15, full_size());
      1: burst = make_burst(1, id, window(id) + 48'h40, 7, full_size(), IOCB_BURST_FIXED);
      2: begin
        burst = make_burst(1, id, window(id), 7, full_size());
        burst.opcode = IOCB_AXOP_BARRIER;
      end
      3: burst = atomic_burst(id, unmapped_base + 48'h80, IOCB_AXOP_ATOMIC_ADD, 3);
      default: begin
        burst = atomic_burst(id, window(id) + 48'h100, IOCB_AXOP_ATOMIC_SWAP, 3);
        burst.len = 3;
        burst.fill(100);
      end
    endcase
    return burst;
  endfunction

  virtual task run();
    int w_percents[3] = '{14, 5, 40};
    env.set_region(0, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
    no_backpressure();
    env.wait_link();
    fork
      monitor();
    join_none

    // One burst at a time, then each kind behind a tracked write of its ID
    foreach (w_percents[n]) begin
      env.master.w_percent = w_percents[n];
      for (int kind = 0; kind < 5; kind++) begin
        iocb_axi_burst burst = local_burst(kind, 1);
        burst.w_lead = (n == 2);
        send_and_wait(burst);
      end
      for (int kind = 0; kind < 5; kind++) begin
        env.send(line_burst(1, 2, (window(2) >> 6) + 42'(kind), 2));
        env.send(local_burst(kind, 2));
        env.send(local_burst((kind + 1) % 5, 3));
      end
      env.wait_quiet();
    end
    if (b_checked == 0) env.fail("no B was seen");
  endtask
endclass

// CTRL.POISON_SLVERR is chosen for a line in the first cycle its first beat
// is valid on R. The write is swept around that cycle, and a line also waits
// on R behind another burst of its ID while the setting changes.
class iocb_test_poison_line_setting extends iocb_test;
  bit [41:0] poisoned_line;
  bit [41:0] clean_line;
  bit        setting;                   // CTRL.POISON_SLVERR now
  bit        new_setting;               // value of the write under way
  bit        watching;
  int        access_cycle;
  int        first_valid_cycle;
  int        send_cycle;
  int        distance;                  // first R valid minus the APB access phase
  bit        poisoned[$];               // bursts on R, in order
  bit        covered[int];

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = 24;
    env.cfg.mem_latency_max = 24;
  endfunction

  // Every burst is one line of eight beats of 8 bytes. The expected setting
  // is handed to the reference model before the scoreboard checks the line.
  task monitor();
    int beat;
    bit shown;
    bit line_setting;
    forever begin
      @(negedge env.axi_vif.clk);
      if (!watching) continue;
      if (env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready && env.apb_vif.pwrite &&
          env.apb_vif.paddr == IOCB_REG_CTRL)
        access_cycle = env.cycle;
      if (!env.axi_vif.rvalid) continue;
      if (beat == 0 && !shown) begin
        first_valid_cycle = env.cycle;
        distance = (access_cycle >= 0) ? first_valid_cycle - access_cycle : -1000;
        line_setting = (access_cycle >= 0 && distance >= 2) ? new_setting : setting;
        if (poisoned.size() > 0 && poisoned[0]) env.model.poison_slverr = line_setting;
      end
      shown = !env.axi_vif.rready;
      if (env.axi_vif.rready) begin
        bit       line_poisoned = poisoned.size() > 0 && poisoned[0];
        bit [1:0] resp = (line_poisoned && line_setting) ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY;
        bit       user = line_poisoned && !line_setting;
        if (env.axi_vif.rresp != resp || env.axi_vif.ruser != user)
          env.fail($sformatf("cycle %0d: beat %0d of a %s line has RRESP %0d RUSER %0d, expected %0d %0d (first R valid %0d cycles after the CTRL write)",
                             env.cycle, beat, line_poisoned ? "poisoned" : "clean", env.axi_vif.rresp,
                             env.axi_vif.ruser, resp, user, distance));
        beat++;
        if (env.axi_vif.rlast) begin
          beat = 0;
          if (poisoned.size() > 0) void'(poisoned.pop_front());
        end
      end
    end
  endtask

  function void read_line(int id, bit [41:0] line);
    poisoned.push_back(line == poisoned_line);
    env.send(make_burst(0, id, {line, 6'h0}, 7, 3));
  endfunction

  task finish_trial();
    env.wait_quiet();
    env.wait_cycles(4);
    setting = new_setting;
    env.model.poison_slverr = setting;
  endtask

  // The APB write starts a given number of cycles after the read is queued,
  // or not at all for a negative delay.
  task trial(int delay);
    access_cycle = -1;
    first_valid_cycle = -1;
    new_setting = (delay < 0) ? setting : !setting;
    @(posedge env.axi_vif.clk);
    send_cycle = env.cycle;
    read_line(1, poisoned_line);
    if (delay >= 0) begin
      env.wait_cycles(delay);
      env.apb.write(IOCB_REG_CTRL, {29'h0, new_setting, IOCB_RTYPE_COHERENT});
    end
    finish_trial();
    if (delay >= 0 && access_cycle >= 0) covered[first_valid_cycle - access_cycle] = 1;
  endtask

  virtual task run();
    int latency;
    poisoned_line = (window(0) >> 6) + 42'd5;
    clean_line = (window(0) >> 6) + 42'd9;
    env.inject_read_poison(poisoned_line);
    no_backpressure();
    env.wait_link();
    watching = 1;
    fork
      monitor();
    join_none

    // Write swept across the first beat of the line
    trial(-1);
    latency = first_valid_cycle - send_cycle;
    for (int delay = latency - 10; delay <= latency + 4; delay++) trial(delay > 0 ? delay : 0);
    for (int k = -3; k <= 5; k++)
      if (!covered.exists(k)) env.fail($sformatf("no line had its first R beat %0d cycles after the CTRL write", k));
    $display("poison_line_setting: first R beat %0d cycles after the probe read, %0d write positions", latency,
             covered.size());

    // Line waiting behind a stalled burst of its ID
    for (int round = 0; round < 2; round++) begin
      access_cycle = -1;
      new_setting = !setting;
      env.master.r_stopped = 1;
      read_line(2, clean_line);
      read_line(2, poisoned_line);
      while (!env.axi_vif.rvalid) @(posedge env.axi_vif.clk);
      env.wait_cycles(20);
      env.apb.write(IOCB_REG_CTRL, {29'h0, new_setting, IOCB_RTYPE_COHERENT});
      env.wait_cycles(50);
      env.master.r_stopped = 0;
      finish_trial();
    end
    watching = 0;
  endtask
endclass

// irq stays low in every cycle of a short reset that follows an error.
class iocb_test_irq_reset extends iocb_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  int        low_cycles_seen;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task monitor();
    forever begin
      @(negedge env.axi_vif.clk);
      if (!env.started || env.axi_vif.rst_n) continue;
      low_cycles_seen++;
      if (env.apb_vif.irq) env.fail($sformatf("cycle %0d: irq high with rst_n low", env.cycle));
    end
  endtask

  virtual task run();
    no_backpressure();
    fork
      monitor();
    join_none
    for (int low_cycles = 1; low_cycles <= 3; low_cycles++) begin
      int waited = 0;
      env.wait_link();
      env.set_region(0, unmapped_base, unmapped_base + 48'h0fff, IOCB_RTYPE_UNMAPPED);
      env.apb.write(IOCB_REG_INT_MASK, 32'h3FF);
      send_and_wait(make_burst(1, 1, unmapped_base + 48'(64 * low_cycles), 0, full_size()));
      while (!env.apb_vif.irq && waited < 50) begin
        @(posedge env.axi_vif.clk);
        waited++;
      end
      if (!env.apb_vif.irq) env.fail("irq did not rise for the UNMAPPED error");

      low_cycles_seen = 0;
      env.reset_hold_begin();
      repeat (low_cycles - 1) @(negedge env.axi_vif.clk);
      env.reset_hold_end();
      env.wait_reset_release();
      if (low_cycles_seen != low_cycles)
        env.fail($sformatf("reset held for %0d cycles, expected %0d", low_cycles_seen, low_cycles));
      env.model.region[0].enable = 0;
    end
    env.wait_link();
    send_and_wait(line_burst(1, 2, window(2) >> 6, 1));
    send_and_wait(line_burst(0, 2, window(2) >> 6, 1));
  endtask
endclass
