// R1. An AR of the same ID right behind a long write burst, aimed at the
// burst's last lines while the burst may still be split.
class iocb_test_case_r1 extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int lines = 256 * env.bus_bytes / 64;
    if (lines > 64) lines = 64;
    env.home.log_enable = 1;
    env.wait_link();
    for (int round = 0; round < 8; round++) begin
      bit [41:0]     base = test_line(round % 4, 64 * (round / 4));
      iocb_axi_burst write = line_burst(1, 3, base, lines);
      int            target = (round % 2 == 0) ? lines - 1 : lines - 4;
      int            accepted = env.scoreboard.writes_accepted;

      random_backpressure();
      env.master.w_percent = 20 + 10 * (round % 4);
      env.master.ar_percent = 100;
      env.send(write);
      while (env.scoreboard.writes_accepted == accepted) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, 3, base + 42'(target), 1));
      env.send(line_burst(0, 4, base + 42'(target), 1));
      env.send(line_burst(0, 3, base + 42'(lines - 1), 1));
      wait_quiet_bounded("the end of the round");
    end
  endtask
endclass

// R7 and P6. A watched read is marked by the bridge's own commit to its
// line. With relaxed_writer the writer is a relaxed write of the read's
// own ID (P6), otherwise a write of another ID (R7).
class iocb_test_case_r7 extends iocb_directed_test;
  bit relaxed_writer;

  function new(iocb_env env, bit relaxed_writer = 0);
    super.new(env);
    this.relaxed_writer = relaxed_writer;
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
    for (int round = 0; round < 8; round++) begin
      if (round == 4) random_backpressure();
      one_case(test_line(1, 4 * round + 1), test_line(2, 4 * round + 'h22), round % 2 == 1);
    end
  endtask

  task one_case(bit [41:0] blocker, bit [41:0] line, bit partial);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    iocb_axi_burst write = line_burst(1, relaxed_writer ? 1 : 2, line, 1);
    int            commit_cycle;

    if (partial) write.fill(60);
    write.relaxed = relaxed_writer;
    hold_stream(blocker);
    env.send(read);
    wait_event(HOME_LOG_DAT_OUT, line, 1, "the answer to the watched read");
    env.wait_cycles(10);

    env.send(write);
    wait_event(HOME_LOG_DAT_IN, line, 1, "the write-back of the younger write");
    env.scoreboard.require_version(read, 0, 1);
    env.wait_cycles(20);
    if (count(HOME_LOG_RREQ, line) != 1)
      env.fail($sformatf("read of line %h replayed before its ordering point", line));
    release_stream(blocker, commit_cycle);
    check_requests(relaxed_writer ? "P6" : "R7", line, 1, 1, commit_cycle);
  endtask
endclass

// P1. Every first request is retried and its CREDIT_GRANT overtakes the
// RETRY. Each request is sent again once with allow_retry low.
class iocb_test_case_p1 extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.retry_percent = 100;
    env.cfg.early_grant_percent = 100;
  endfunction

  virtual task run();
    int first = 0;
    int resent = 0;

    env.home.log_enable = 1;
    random_backpressure();
    for (int n = 0; n < 60; n++) begin
      bit [41:0] line = test_line(n % 4, n);
      iocb_axi_burst burst = line_burst(n % 3 != 0, n % 4, line, 1 + n % 3);
      if (n % 5 == 1) burst.fill(50);
      while (env.master.queued() >= 4) @(posedge env.axi_vif.clk);
      env.send(burst);
    end
    wait_quiet_bounded("the end of the traffic");
    env.wait_cycles(100);

    foreach (env.home.log[n]) begin
      home_event entry = env.home.log[n];
      if (entry.kind inside {HOME_LOG_RREQ, HOME_LOG_WREQ}) begin
        if (entry.allow_retry) first++;
        else resent++;
      end
    end
    if (env.home.credit_grants != env.home.retries || env.home.retries != first || resent != first)
      env.fail($sformatf("%0d requests, %0d retries, %0d credit grants and %0d resends should all match", first,
                         env.home.retries, env.home.credit_grants, resent));
    if (env.read_retries == 0 || env.write_retries == 0) env.fail("a lane saw no RETRY");
  endtask
endclass

// P10 and S6. The home returns no data credits and leaves the bridge one
// free data credit above its reserve. Writes that head their own streams
// are granted, and all but the first must wait for a credit. CPU steals
// then snoop every line together. Each snoop of a waiting write is held and
// its write-back goes on a reserved credit within the bound, and the home
// model checks the snoop credit rule on every credit.
class iocb_test_case_held_snoops extends iocb_directed_test;
  int writes;

  function new(iocb_env env, int writes);
    super.new(env);
    this.writes = writes;
  endfunction

  virtual function void configure();
    env.cfg.dat_credits = env.cfg.snoop_depth + 1;
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 20;
    env.cfg.cpu_latency_min = 1;
    env.cfg.cpu_latency_max = 1;
  endfunction

  virtual task run();
    no_backpressure();
    env.home.log_enable = 1;
    env.wait_link();
    for (int round = 0; round < 2; round++) begin
      bit [41:0]     lines[$];
      iocb_axi_burst bursts[$];
      int            snooped = env.home.snoops_sent;
      int            waited = 0;
      int            early = 0;
      int            stuck;

      while (env.home.bridge_hand[HOME_CHANNEL_DAT] < env.cfg.dat_credits) @(posedge env.axi_vif.clk);
      env.home.hold_credits(HOME_CHANNEL_DAT);
      for (int n = 0; n < writes; n++) begin
        lines.push_back(test_line(n % 4, 64 * round + 2 * n + 1));
        bursts.push_back(line_burst(1, n, lines[n], 1));
        env.send(bursts[n]);
      end
      while (count_granted(lines) < writes || env.home.pending_acks.size() > 0) begin
        if (waited++ >= wait_limit) give_up("the grants of every write");
        @(posedge env.axi_vif.clk);
      end
      env.wait_cycles(30);

      // B only after the line's write-back has left
      foreach (bursts[n]) if (env.model.b_done.exists(bursts[n].serial) && count(HOME_LOG_DAT_IN, lines[n]) == 0) early++;
      if (early > 0)
        env.fail($sformatf("round %0d: %0d writes answered on B while their write-backs wait for a data credit", round,
                           early));

      foreach (lines[n]) void'(env.home.cpu_submit(CPU_STEAL, n % 2, lines[n], '0));
      waited = 0;
      while (env.home.snoops_sent - snooped < writes - 1 || env.home.snoops_out.size() > 0) begin
        if (waited++ >= wait_limit) give_up("the answers to the snoops");
        @(posedge env.axi_vif.clk);
      end
      env.wait_cycles(40);
      stuck = 0;
      foreach (lines[n]) if (count(HOME_LOG_DAT_IN, lines[n]) == 0) stuck++;
      if (stuck > 0)
        env.fail($sformatf("round %0d: %0d snooped lines still wait for their write-backs 40 cycles after the answers",
                           round, stuck));
      env.home.release_credits(HOME_CHANNEL_DAT);
      wait_quiet_bounded("the end of the round");
      env.wait_cycles(50);
    end
    if (env.home.reserved_data_messages == 0) env.fail("no write-back used a reserved data credit");
  endtask

  function int count_granted(bit [41:0] lines[$]);
    int total = 0;
    foreach (lines[n]) if (env.home.grants_by_line.exists(lines[n])) total++;
    return total;
  endfunction
endclass

// P12. Two strict writes of one stream to a line. The second waits for
// its own grant, which the home holds after the first commits.
class iocb_test_case_p12 extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 8; round++) begin
      bit [41:0]     line = test_line(round % 4, 5 * round + 3);
      iocb_axi_burst first = line_burst(1, 0, line, 1);
      iocb_axi_burst second = line_burst(1, 0, line, 1);
      int            waited = 0;

      if (round % 2 == 1) second.fill(60);
      if (round >= 4) env.send(line_burst(1, 0, test_line((round + 1) % 4, 40 + round), 1));
      env.send(first);
      env.send(second);
      while (!(env.home.grants_by_line.exists(line) && env.home.grants_by_line[line] == 1)) begin
        if (waited++ >= wait_limit) give_up("the first grant");
        @(posedge env.axi_vif.clk);
      end
      env.home.hold_grants(line);
      wait_event(HOME_LOG_WREQ, line, 2, "the ownership request of the second write");
      env.wait_cycles(100);
      if (count(HOME_LOG_DAT_IN, line) != 1)
        env.fail($sformatf("%0d write-backs of line %h while the second write waits for its grant",
                           count(HOME_LOG_DAT_IN, line), line));
      if (env.model.b_done.exists(second.serial)) env.fail("the second write got its B before its grant");
      env.home.release_grants(line);
      wait_quiet_bounded("the end of the round");
      if (count(HOME_LOG_DAT_IN, line) != 2)
        env.fail($sformatf("%0d write-backs of line %h, expected 2", count(HOME_LOG_DAT_IN, line), line));
    end
  endtask
endclass

// S3. A store-and-forward master reads 16 lines on ID 0, then issues the
// destination AW on ID 0 and holds W until the read has completed.
class iocb_test_case_s3 extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.wait_link();
    for (int round = 0; round < 4; round++) begin
      iocb_axi_burst read = line_burst(0, 0, test_line(0, 16 * round), 16);
      iocb_axi_burst write = line_burst(1, 0, test_line(2, 16 * round), 16);
      int            accepted = env.scoreboard.writes_accepted;

      if (round >= 2) random_backpressure();
      env.master.w_paused = 1;
      env.send(read);
      while (env.master.ar_queue.size() > 0) @(posedge env.axi_vif.clk);
      env.send(write);
      wait_r(read);
      if (env.scoreboard.writes_accepted == accepted)
        env.fail("the destination AW was not accepted before the read completed");
      env.master.w_paused = 0;
      wait_quiet_bounded("the write");
    end
  endtask
endclass

// S5. A CPU writes the line just as the bridge asks for it without data,
// and the bridge's grant is released to a second CPU before it commits.
// The second CPU must see the first CPU's data.
class iocb_test_case_s5 extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 6;
  endfunction

  virtual task run();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    for (int round = 0; round < 8; round++) begin
      bit [41:0]     blocker = test_line(1, 4 * round + 1);
      bit [41:0]     line = test_line(2, 4 * round + 'h23);
      bit [511:0]    value = random_line();
      bit [511:0]    seen;
      iocb_axi_burst write = line_burst(1, 1, line, 1);
      cpu_operation  writer;
      int            released = env.released_snoops;
      int            commit_cycle;
      int            waited = 0;

      if (round % 2 == 1) write.fill(60);
      hold_stream(blocker);
      writer = env.home.cpu_submit(CPU_WRITE, 0, line, value);
      env.send(write);
      wait_done(writer, "the CPU write");
      while (!(env.home.grants_by_line.exists(line) && env.home.lines[line].grant_sent
               && !env.home.lines[line].ack_pending)) begin
        if (waited++ >= wait_limit) give_up("the grant of the line");
        @(posedge env.axi_vif.clk);
      end

      env.cpu[1].read_line(line, seen);
      if (seen != value) env.fail($sformatf("CPU read of line %h after the release returned %h, expected %h", line,
                                            seen, value));
      if (env.released_snoops == released) env.fail($sformatf("the grant of line %h was not released", line));
      release_stream(blocker, commit_cycle);
    end
  endtask
endclass

// Grant acknowledgements still leaving when AXI goes quiet. With one
// unreserved response credit that returns after 40 cycles, every write
// tracker ends the writes holding an acknowledgement, and the end of the
// test must wait for all of them.
class iocb_test_ack_backlog extends iocb_directed_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.rsp_credits = env.cfg.snoop_depth + 1;
    env.cfg.credit_return_delay_min = 40;
    env.cfg.credit_return_delay_max = 40;
    env.cfg.own_latency_min = 1;
    env.cfg.own_latency_max = 4;
  endfunction

  virtual task run();
    int backlog;
    env.wait_link();
    for (int line = 0; line < 2 * env.write_trackers; line += 4)
      env.send(line_burst(1, 0, test_line(0, line), 4));
    wait_quiet_bounded("the writes");

    backlog = env.home.unacknowledged();
    $display("ack_backlog: %0d grants unacknowledged when AXI went quiet", backlog);
    if (backlog < env.write_trackers / 2)
      env.fail($sformatf("only %0d grants unacknowledged when AXI went quiet, expected at least %0d", backlog,
                         env.write_trackers / 2));
  endtask
endclass
