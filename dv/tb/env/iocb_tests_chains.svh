// A chain is a run of writes of ID 1 whose grants are held and then let go
// in one cycle. Its write-backs are timed once from the release, and later
// cases are aimed from the cycles measured in the case before, so the sweeps
// follow the bridge when stages are added to its ordering.
class iocb_chain_test extends iocb_sweep_test;
  localparam int CHAIN = 4;             // writes of a chain on four lines
  localparam int LINE_CHAIN = 3;        // writes of a chain on one line
  localparam int GAP_MAX = 8;
  localparam int RELEASE_LEAD = 10;

  int release_to_back[int][$];          // chain shape, then write-back of each write from the release
  int observers_open;

  function new(iocb_env env);
    super.new(env);
  endfunction

  // Fixed latencies make a chain repeat its timing from case to case, so a
  // case can be aimed from the one before.
  virtual function void configure();
    super.configure();
    env.cfg.own_latency_min = 3;
    env.cfg.own_latency_max = 3;
    env.cfg.mem_latency_min = 6;
    env.cfg.mem_latency_max = 6;
  endfunction

  // CHAIN
  task start_chain(bit one_line, output bit [41:0] lines[$], output int release_cycle, output int after);
    int        start = now();
    int        writes = one_line ? LINE_CHAIN : CHAIN;
    int        waited = 0;
    bit [41:0] first_line = fresh(one_line ? 1 : CHAIN);

    lines.delete();
    for (int n = 0; n < writes; n++) lines.push_back(one_line ? first_line : first_line + 42'(n));
    foreach (lines[n]) env.home.answer_line_at(lines[n], NEVER);
    foreach (lines[n]) env.send(line_burst(1, 1, lines[n], 1));
    while (count_of_id(PORT_AW, 1, start) < writes) begin
      if (waited++ >= wait_limit) give_up("the acceptance of the chain");
      @(negedge env.axi_vif.clk);
    end
    after = now() + 1;
    if (one_line) wait_port(PORT_WRITE_REQUEST, first_line, start, "the first ownership request of the chain");
    else wait_requests(PORT_WRITE_REQUEST, lines, start, "the ownership requests of the chain");
    release_cycle = now() + RELEASE_LEAD;
    foreach (lines[n]) env.home.answer_line_at(lines[n], release_cycle);
  endtask

  // Write-back of each chain write, NEVER where it is missing. The n-th
  // write of a line owns the n-th write-back of the line.
  function void chain_backs(bit [41:0] lines[$], int after, output int backs[$]);
    backs.delete();
    foreach (lines[n]) begin
      port_event_list found = find(PORT_WRITE_BACK, lines[n], after);
      int turn = 0;
      for (int k = 0; k < n; k++) if (lines[k] == lines[n]) turn++;
      backs.push_back((found.size() > turn) ? found[turn].cycle : NEVER);
    end
  endfunction

  function bit check_chain(bit one_line, bit [41:0] lines[$], int backs[$], int release_cycle, string where);
    foreach (backs[n]) begin
      if (backs[n] == NEVER) begin
        env.fail($sformatf("%s: chain write %0d to line %h was never written back", where, n, lines[n]));
        return 0;
      end
      if (n > 0 && backs[n] <= backs[n - 1])
        env.fail($sformatf("%s: chain write %0d committed in cycle %0d, the older write %0d in cycle %0d", where, n,
                           backs[n], n - 1, backs[n - 1]));
    end
    release_to_back[one_line].delete();
    foreach (backs[n]) release_to_back[one_line].push_back(backs[n] - release_cycle);
    return 1;
  endfunction

  function int planned_back(bit one_line, int index, int release_cycle);
    if (release_to_back.exists(one_line) && release_to_back[one_line].size() > index)
      return release_cycle + release_to_back[one_line][index];
    return release_cycle + commit_delay + 3 + index;
  endfunction

  // Every write of a line waits for the commit of the one before, so its
  // ownership requests and write-backs alternate.
  function void check_line_turns(bit [41:0] line, int after, int writes, string where);
    port_event_list requests = find(PORT_WRITE_REQUEST, line, after);
    port_event_list backs = find(PORT_WRITE_BACK, line, after);
    if (requests.size() != writes || backs.size() != writes) begin
      env.fail($sformatf("%s: line %h asked for %0d times and written back %0d times, expected %0d and %0d", where,
                         line, requests.size(), backs.size(), writes, writes));
      return;
    end
    for (int n = 1; n < writes; n++)
      if (requests[n].cycle < backs[n - 1].cycle)
        env.fail($sformatf("%s: write %0d of line %h asked for ownership in cycle %0d, write %0d committed in cycle %0d",
                           where, n, line, requests[n].cycle, n - 1, backs[n - 1].cycle));
  endfunction

  function port_event_list events_of_id(port_event_e kind, int id, int after);
    port_event_list found;
    foreach (port_log[n]) if (port_log[n].kind == kind && port_log[n].id == id && port_log[n].cycle >= after) found.push_back(port_log[n]);
    return found;
  endfunction

  // OBSERVER
  // Once the last write of the chain is written back, a CPU must see every
  // older write of the stream.
  task observe_chain(bit [41:0] lines[$], int after, string where);
    observers_open++;
    wait_write_back(lines[lines.size() - 1], after);
    for (int n = 0; n < lines.size() - 1; n++) begin
      bit [511:0] seen;
      bit [511:0] expected;
      bit         poison;
      env.cpu[0].read_line(lines[n], seen);
      env.model.version(lines[n], 1, expected, poison);
      if (seen != expected)
        env.fail($sformatf("%s: a CPU saw the last chain write but not chain write %0d on line %h", where, n, lines[n]));
    end
    observers_open--;
  endtask

  task wait_observers();
    int waited = 0;
    while (observers_open > 0) begin
      if (waited++ >= wait_limit) give_up("the CPU reads of the chain");
      @(negedge env.axi_vif.clk);
    end
  endtask
endclass

// CHAIN RETIRE AND A NEW ACCESS OF ITS LINE
// Three writes of line X, each waiting for the commit of the one before, or
// four writes of four lines ending with X, which retire one per cycle. A
// write of X or a read of X, both of ID 1, is accepted from zero to eight
// cycles after each retire of the chain. The read of X is followed by a read
// of ID 1 to another line, so that R order is checked by the data.
class iocb_test_chain_retire extends iocb_chain_test;
  localparam int NONE = -1;
  localparam int NEW_WRITE = 0;
  localparam int NEW_READ = 1;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function int key(bit one_line, int kind, int index, int gap);
    return int'(one_line) * 100000 + kind * 10000 + index * 100 + gap;
  endfunction

  static function string shape_name(bit one_line);
    if (one_line) return "one line";
    return "four lines";
  endfunction

  static function string kind_name(int kind);
    if (kind == NONE) return "no access";
    if (kind == NEW_READ) return "read";
    return "write";
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int shape = 1; shape >= 0; shape--) begin
      bit one_line = shape[0];
      int writes = one_line ? LINE_CHAIN : CHAIN;
      chain_case(one_line, NONE, 0, 0);
      for (int kind = NEW_WRITE; kind <= NEW_READ; kind++) begin
        for (int index = 0; index < writes; index++)
          for (int gap = 0; gap <= GAP_MAX; gap++)
            for (int attempt = 0; attempt < ATTEMPTS && !reached.exists(key(one_line, kind, index, gap)); attempt++)
              chain_case(one_line, kind, index, gap);
        for (int index = 0; index < writes; index++)
          for (int gap = 0; gap <= GAP_MAX; gap++)
            if (!reached.exists(key(one_line, kind, index, gap)))
              env.fail($sformatf("chain_retire, %s, %s: %0d cycles after retire %0d was never reached",
                                 shape_name(one_line), kind_name(kind), gap, index));
      end
    end
    wait_observers();
  endtask

  task chain_case(bit one_line, int kind, int index, int gap);
    int            start = now();
    int            release_cycle;
    int            after;
    int            writes = one_line ? LINE_CHAIN : CHAIN;
    int            chain_end;
    bit [41:0]     lines[$];
    bit [41:0]     line;
    bit [41:0]     other_line = fresh(1);
    int            backs[$];
    string         offsets = "";
    string         where = $sformatf("chain_retire, %s, %s aimed %0d cycles after retire %0d", shape_name(one_line),
                                     kind_name(kind), gap, index);
    iocb_axi_burst newcomer;
    iocb_axi_burst second_read;
    port_event     accept;

    start_chain(one_line, lines, release_cycle, after);
    line = lines[writes - 1];
    if (!one_line) fork observe_chain(lines, start, where); join_none
    if (kind == NEW_WRITE) newcomer = line_burst(1, 1, line, 1);
    if (kind == NEW_READ) begin
      newcomer = line_burst(0, 1, line, 1);
      second_read = line_burst(0, 1, other_line, 1);
    end
    if (newcomer != null) begin
      send_at(newcomer, planned_back(one_line, index, release_cycle) + gap);
      if (second_read != null) env.send(second_read);
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    chain_backs(lines, start, backs);
    if (!check_chain(one_line, lines, backs, release_cycle, where)) return;
    chain_end = backs[writes - 1];
    if (!one_line) for (int n = 0; n < writes - 1; n++) check_one_write_back(lines[n], start, where);
    if (newcomer == null) begin
      check_line_turns(line, start, one_line ? writes : 1, where);
      return;
    end

    // REACH
    accept = accepted(newcomer, after);
    if (accept == null) begin
      env.fail($sformatf("%s: the acceptance is missing", where));
      return;
    end
    note_lag(newcomer, planned_back(one_line, index, release_cycle) + gap, accept);
    foreach (backs[n]) begin
      int offset = accept.cycle - backs[n];
      if (offset >= 0 && offset <= GAP_MAX) reached[key(one_line, kind, n, offset)]++;
      offsets = {offsets, $sformatf(" %0d", offset)};
    end
    $display("chain_retire: %s, %s aimed %0d after retire %0d, accepted at the retires%s", shape_name(one_line),
             kind_name(kind), gap, index, offsets);

    // NEW WRITE OF THE LINE
    if (kind == NEW_WRITE) begin
      port_event_list line_backs = find(PORT_WRITE_BACK, line, start);
      check_line_turns(line, start, one_line ? writes + 1 : 2, where);
      if (line_backs.size() > 0 && line_backs[line_backs.size() - 1].cycle <= chain_end)
        env.fail($sformatf("%s: new write of line %h committed in cycle %0d, the chain ended in cycle %0d", where, line,
                           line_backs[line_backs.size() - 1].cycle, chain_end));
    end

    // NEW READ OF THE LINE
    if (kind == NEW_READ) begin
      port_event request = first(PORT_READ_REQUEST, line, start);
      check_line_turns(line, start, one_line ? writes : 1, where);
      if (request == null || request.cycle < chain_end)
        env.fail($sformatf("%s: read of line %h sent in cycle %0d, the older write of its ID to the line committed in cycle %0d",
                           where, line, (request == null) ? -1 : request.cycle, chain_end));
      if (events_of_id(PORT_R_LAST, 1, start).size() != 2)
        env.fail($sformatf("%s: %0d read bursts of ID 1 completed, expected 2", where,
                           events_of_id(PORT_R_LAST, 1, start).size()));
    end
  endtask
endclass

// RETIRE MEETING TWO NEW ACCESSES OF ITS LINE
// Write W of ID 1 to line X is let go so that it commits from eight cycles
// before to four after the cycle in which a partial write of X from ID 2
// and a read of X from ID 3 are both accepted. In the second variant W has
// a successor of its stream on line Y, let go in the same cycle. W's line
// was allocated first, so the read must be sent after W commits and return
// W's bytes or later data.
class iocb_test_chain_three_way extends iocb_chain_test;
  int release_to_commit[2];

  function new(iocb_env env);
    super.new(env);
  endfunction

  static function string variant_name(bit successor);
    if (successor) return "with a successor";
    return "alone";
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int variant = 0; variant < 2; variant++) begin
      int unused;
      release_to_commit[variant] = commit_delay + 3;
      three_way_case(variant, 0, 1, unused);
      for (int offset = -4; offset <= GAP_MAX; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          three_way_case(variant, offset, 0, actual);
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("chain_three_way, %s", variant_name(variant[0])), variant, -4, GAP_MAX);
    end
  endtask

  task three_way_case(bit successor, int offset, bit calibrating, output int actual);
    int             start = now();
    int             release_cycle;
    int             aim;
    bit [41:0]      line = fresh(1);
    bit [41:0]      next_line = fresh(1);
    string          where = $sformatf("chain_three_way, %s, aimed at %0d", variant_name(successor),
                                      offset);
    iocb_axi_burst  other_write = line_burst(1, 2, line, 1);
    iocb_axi_burst  read = line_burst(0, 3, line, 1);
    port_event      write_accept;
    port_event      read_accept;
    port_event      request;
    port_event_list backs;

    actual = NEVER;
    other_write.fill(50);
    env.home.answer_line_at(line, NEVER);
    env.send(line_burst(1, 1, line, 1));
    if (successor) begin
      env.home.answer_line_at(next_line, NEVER);
      env.send(line_burst(1, 1, next_line, 1));
      wait_port(PORT_WRITE_REQUEST, next_line, start, "the ownership request of the successor");
    end
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));
    release_cycle = now() + RELEASE_LEAD;
    env.home.answer_line_at(line, release_cycle);
    if (successor) env.home.answer_line_at(next_line, release_cycle);

    if (!calibrating) begin
      aim = release_cycle + release_to_commit[successor] + offset;
      send_pair(other_write, aim, read, aim);
      wait_accepted(read, start);
      env.scoreboard.require_version(read, 0, 1);
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    backs = find(PORT_WRITE_BACK, line, start);
    if (backs.size() == 0) begin
      env.fail($sformatf("%s: line %h was never written back", where, line));
      return;
    end
    release_to_commit[successor] = backs[0].cycle - release_cycle;
    if (successor) begin
      port_event next_back = first(PORT_WRITE_BACK, next_line, start);
      check_one_write_back(next_line, start, where);
      if (next_back != null && next_back.cycle <= backs[0].cycle)
        env.fail($sformatf("%s: successor committed in cycle %0d, W in cycle %0d", where, next_back.cycle,
                           backs[0].cycle));
    end
    if (calibrating) begin
      check_one_write_back(line, start, where);
      return;
    end

    // REACH
    write_accept = accepted(other_write, start);
    read_accept = accepted(read, start);
    if (write_accept == null || read_accept == null) begin
      env.fail($sformatf("%s: an acceptance is missing", where));
      return;
    end
    note_lag(other_write, aim, write_accept);
    note_lag(read, aim, read_accept);
    if (write_accept.cycle == read_accept.cycle) begin
      actual = write_accept.cycle - backs[0].cycle;
      reached[int'(successor) * 1000 + actual]++;
    end
    $display("chain_three_way: %s, aimed at %0d, AW at the commit %0d, AR at the commit %0d",
             variant_name(successor), offset, write_accept.cycle - backs[0].cycle,
             read_accept.cycle - backs[0].cycle);

    // ORDER ON THE LINE
    check_line_turns(line, start, 2, where);
    request = first(PORT_READ_REQUEST, line, start);
    if (request == null || request.cycle < backs[0].cycle)
      env.fail($sformatf("%s: read of ID 3 sent in cycle %0d, W, allocated first, committed in cycle %0d", where,
                         (request == null) ? -1 : request.cycle, backs[0].cycle));
  endtask
endclass

// BARRIER AND DEVICE WRITE BESIDE A RETIRING CHAIN
// Four writes of ID 1 to four lines retire one per cycle. A barrier of ID 1
// or a device write of ID 1 is accepted from three cycles before the first
// retire to eight after it, followed by a write of ID 1 and a write of ID 2.
class iocb_test_chain_barrier extends iocb_chain_test;
  localparam int BARRIER = 0;
  localparam int DEVICE = 1;

  int device_index;

  function new(iocb_env env);
    super.new(env);
  endfunction

  static function string variant_name(int variant);
    if (variant == BARRIER) return "barrier";
    return "device write";
  endfunction

  virtual task run();
    no_backpressure();
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    start_monitor();
    for (int variant = BARRIER; variant <= DEVICE; variant++) begin
      int unused;
      barrier_case(variant, 0, 1, unused);
      for (int offset = -3; offset <= GAP_MAX; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          barrier_case(variant, offset, 0, actual);
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("chain_barrier, %s", variant_name(variant)), variant, -3,
                  GAP_MAX);
    end
    wait_observers();
  endtask

  task barrier_case(int variant, int offset, bit calibrating, output int actual);
    int             start = now();
    int             release_cycle;
    int             after;
    int             aim;
    int             last_back;
    bit [41:0]      lines[$];
    bit [41:0]      device_write_line = device_line(device_index++);
    bit [41:0]      follower_line = fresh(1);
    bit [41:0]      other_line = fresh(1);
    int             backs[$];
    string          what = variant_name(variant);
    string          where = $sformatf("chain_barrier, %s aimed at %0d", what, offset);
    iocb_axi_burst  newcomer;
    iocb_axi_burst  follower = line_burst(1, 1, follower_line, 1);
    iocb_axi_burst  other_write = line_burst(1, 2, other_line, 1);
    port_event      accept;
    port_event      follower_request;
    port_event      follower_back;
    port_event      other_request;

    actual = NEVER;
    if (variant == BARRIER) begin
      newcomer = make_burst(1, 1, {fresh(1), 6'h0}, 0, full_size());
      newcomer.opcode = IOCB_AXOP_BARRIER;
    end else begin
      newcomer = line_burst(1, 1, device_write_line, 1);
    end

    start_chain(0, lines, release_cycle, after);
    fork observe_chain(lines, start, where); join_none
    if (!calibrating) begin
      aim = planned_back(0, 0, release_cycle) + offset;
      send_at(newcomer, aim);
      env.send(follower);
      env.send(other_write);
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    chain_backs(lines, start, backs);
    if (!check_chain(0, lines, backs, release_cycle, where) || calibrating) return;
    last_back = backs[CHAIN - 1];
    accept = accepted(newcomer, after);
    follower_request = first(PORT_WRITE_REQUEST, follower_line, start);
    follower_back = first(PORT_WRITE_BACK, follower_line, start);
    other_request = first(PORT_WRITE_REQUEST, other_line, start);
    if (accept == null || follower_request == null || follower_back == null || other_request == null) begin
      env.fail($sformatf("%s: an acceptance, request or write-back is missing", where));
      return;
    end
    note_lag(newcomer, aim, accept);
    actual = accept.cycle - backs[0];
    reached[variant * 1000 + actual]++;
    $display("chain_barrier: %s aimed at %0d, accepted at the first retire %0d, last retire %0d", what, offset, actual,
             last_back - backs[0]);
    check_one_write_back(follower_line, start, where);
    check_one_write_back(other_line, start, where);

    // BARRIER
    if (variant == BARRIER) begin
      port_event_list answers = events_of_id(PORT_B, 1, start);
      if (answers.size() != CHAIN + 2) begin
        env.fail($sformatf("%s: %0d B of ID 1, expected %0d", where, answers.size(), CHAIN + 2));
        return;
      end
      if (answers[CHAIN].cycle < last_back)
        env.fail($sformatf("%s: barrier B in cycle %0d, last older write committed in cycle %0d", where,
                           answers[CHAIN].cycle, last_back));
      if (follower_request.cycle < last_back || other_request.cycle < last_back)
        env.fail($sformatf("%s: writes of ID 1 and ID 2 after the barrier asked for ownership in cycles %0d and %0d, last older write committed in cycle %0d",
                           where, follower_request.cycle, other_request.cycle, last_back));
      return;
    end

    // DEVICE WRITE
    begin
      port_event message = first(PORT_DEVICE_WRITE, device_write_line, start);
      port_event completion = first(PORT_COMPLETION, device_write_line, start);
      if (message == null || completion == null) begin
        env.fail($sformatf("%s: the device write or its COMPLETION is missing", where));
        return;
      end
      if (message.cycle < last_back)
        env.fail($sformatf("%s: device write sent in cycle %0d, last older write of its stream committed in cycle %0d",
                           where, message.cycle, last_back));
      if (follower_back.cycle <= completion.cycle)
        env.fail($sformatf("%s: write of ID 1 after the device write committed in cycle %0d, COMPLETION in cycle %0d",
                           where, follower_back.cycle, completion.cycle));
    end
  endtask
endclass

// RESET AFTER A RETIRE
// A chain of four lines, which retires one per cycle, or of three writes of
// one line, whose retires are further apart. The bridge is reset from one to
// three cycles after each retire, counted to the first cycle with rst_n low
// at the ports. The home must then hold exactly the chain writes that were
// written back. In the first cycle after reset a write and a read of ID 1 to
// the line retired last and an APB read of ID arrive, and a write of ID 1 to
// another line follows. A clean chain comes after each reset.
class iocb_test_chain_reset extends iocb_chain_test;
  localparam int DELAY_MAX = 3;

  int reset_cycle = -1;                 // first cycle with rst_n low at the ports
  int reset_lead = 2;                   // reset request to reset_cycle, as measured

  function new(iocb_env env);
    super.new(env);
  endfunction

  function int key(bit one_line, int index, int delay);
    return int'(one_line) * 1000 + index * 100 + delay;
  endfunction

  static function string shape_name(bit one_line);
    if (one_line) return "one line";
    return "four lines";
  endfunction

  // A later retire of the four-line chain comes in the cycle after, so only
  // its last retire can be followed by a longer gap.
  function bit wanted(bit one_line, int index, int delay);
    return one_line || delay == 1 || index == CHAIN - 1;
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    fork watch_reset(); join_none
    for (int shape = 0; shape < 2; shape++) begin
      bit one_line = shape[0];
      int writes = one_line ? LINE_CHAIN : CHAIN;
      clean_chain(one_line);
      for (int index = 0; index < writes; index++) begin
        for (int delay = 1; delay <= DELAY_MAX; delay++) begin
          if (!wanted(one_line, index, delay)) continue;
          for (int attempt = 0; attempt < ATTEMPTS && !reached.exists(key(one_line, index, delay)); attempt++) begin
            reset_case(one_line, index, delay);
            clean_chain(one_line);
          end
          if (!reached.exists(key(one_line, index, delay)))
            env.fail($sformatf("chain_reset, %s: rst_n low %0d cycles after retire %0d was never reached",
                               shape_name(one_line), delay, index));
        end
      end
    end
  endtask

  // The Reset section names what is low while rst_n is low. The first such
  // cycle is left out, because the bridge samples rst_n only at its end.
  task watch_reset();
    bit low_before;
    forever begin
      @(negedge env.axi_vif.clk);
      if (!env.axi_vif.rst_n && !low_before) reset_cycle = now();
      if (!env.axi_vif.rst_n && low_before) check_reset_outputs();
      low_before = !env.axi_vif.rst_n;
    end
  endtask

  function void check_reset_outputs();
    virtual iocb_axi_if    axi = env.axi_vif;
    virtual iocb_fabric_if fabric = env.fabric_vif;
    bit [12:0] outputs = {axi.awready, axi.wready, axi.arready, axi.bvalid, axi.rvalid, env.apb_vif.pready,
                          fabric.m_fab_link_req, fabric.m_fab_rreq_valid | fabric.m_fab_wreq_valid,
                          fabric.m_fab_dat_valid, fabric.m_fab_rsp_valid, fabric.s_fab_snp_credit,
                          fabric.s_fab_rsp_credit | fabric.s_fab_dat_credit, env.apb_vif.irq};
    if (outputs != 0)
      env.fail($sformatf("cycle %0d: outputs high in reset (awready wready arready bvalid rvalid pready link_req request dat rsp snp_credit in_credit irq = %b)",
                         now(), outputs));
  endfunction

  task clean_chain(bit one_line);
    int        start = now();
    int        release_cycle;
    int        after;
    int        backs[$];
    bit [41:0] lines[$];
    start_chain(one_line, lines, release_cycle, after);
    if (!one_line) fork observe_chain(lines, start, "chain_reset, clean chain"); join_none
    wait_quiet_bounded("the end of a clean chain");
    chain_backs(lines, start, backs);
    void'(check_chain(one_line, lines, backs, release_cycle, "chain_reset, clean chain"));
    wait_observers();
  endtask

  task reset_case(bit one_line, int index, int delay);
    int            start = now();
    int            release_cycle;
    int            after;
    int            requested;
    int            retired = -1;
    int            reset_end;
    int            backs[$];
    bit            apb_done = 0;
    bit [31:0]     id_word;
    bit [41:0]     lines[$];
    bit [41:0]     line;
    bit [41:0]     next_line;
    string         message;
    string         where = $sformatf("chain_reset, %s, rst_n aimed %0d cycles after retire %0d", shape_name(one_line),
                                     delay, index);
    iocb_axi_burst first_write;
    iocb_axi_burst first_read;
    iocb_axi_burst next_write;

    start_chain(one_line, lines, release_cycle, after);
    wait_until(planned_back(one_line, index, release_cycle) + delay - reset_lead);
    requested = now();
    env.reset_hold_begin();
    while (reset_cycle < requested) @(negedge env.axi_vif.clk);
    reset_lead = reset_cycle - requested;
    env.wait_cycles(2);
    env.master.forget();
    env.scoreboard.forget();
    env.wait_cycles(12);

    // COMMITTED WRITES KEPT
    chain_backs(lines, start, backs);
    foreach (backs[n]) begin
      if (backs[n] == NEVER) continue;
      if (retired != n - 1)
        env.fail($sformatf("%s: chain write %0d written back without the older write %0d", where, n, n - 1));
      if (backs[n] > reset_cycle)
        env.fail($sformatf("%s: line %h written back in cycle %0d, rst_n low from cycle %0d", where, lines[n],
                           backs[n], reset_cycle));
      retired = n;
    end
    foreach (lines[n]) begin
      int         kept = 0;
      bit [511:0] expected;
      bit [511:0] seen;
      bit         poison;
      if (n > 0 && lines[n] == lines[n - 1]) continue;
      foreach (lines[k]) if (lines[k] == lines[n] && backs[k] != NEVER) kept++;
      if (find(PORT_WRITE_BACK, lines[n], start).size() != kept)
        env.fail($sformatf("%s: line %h written back %0d times, %0d of them for chain writes", where, lines[n],
                           find(PORT_WRITE_BACK, lines[n], start).size(), kept));
      env.model.version(lines[n], kept, expected, poison);
      env.model.home_line(lines[n], seen);
      if (seen != expected)
        env.fail($sformatf("%s: after reset the home holds %h for line %h, expected the line after its %0d written-back chain writes",
                           where, seen, lines[n], kept));
    end
    if (retired >= 0) begin
      int offset = reset_cycle - backs[retired];
      if (offset >= 1 && offset <= DELAY_MAX && wanted(one_line, retired, offset))
        reached[key(one_line, retired, offset)]++;
      $display("chain_reset: %s, aimed %0d after retire %0d, rst_n low %0d cycles after retire %0d",
               shape_name(one_line), delay, index, offset, retired);
    end
    if (env.model.resync(message) > 0) env.fail({where, ": ", message});

    // FIRST ACCESSES AFTER RESET
    line = lines[(retired >= 0) ? retired : 0];
    next_line = one_line ? fresh(1) : lines[((retired >= 0) ? retired + 1 : 1) % CHAIN];
    first_write = line_burst(1, 1, line, 1);
    first_read = line_burst(0, 1, line, 1);
    next_write = line_burst(1, 1, next_line, 1);
    env.send(first_write);
    env.send(first_read);
    env.send(next_write);
    fork
      begin
        bit [31:0] value;
        bit        slverr;
        env.wait_reset_release();
        env.apb.transfer(1'b0, IOCB_REG_ID, 32'h0, value, slverr, 1'b1);
        id_word = value;
        apb_done = 1;
      end
    join_none
    env.reset_hold_end();
    reset_end = now();
    wait_quiet_bounded($sformatf("the first bursts after %s", where));
    wait (apb_done);

    if (first_write.accept_cycle != env.reset_done_cycle + 1 || first_read.accept_cycle != env.reset_done_cycle + 1)
      env.fail($sformatf("%s: AW and AR accepted in cycles %0d and %0d, first cycle after reset is %0d", where,
                         first_write.accept_cycle, first_read.accept_cycle, env.reset_done_cycle + 1));
    if (id_word != IOCB_BLOCK_ID)
      env.fail($sformatf("%s: APB read of ID in the first cycle after reset gave %h", where, id_word));
    check_one_write_back(line, reset_end, where);
    check_one_write_back(next_line, reset_end, where);
    begin
      port_event back = first(PORT_WRITE_BACK, line, reset_end);
      port_event request = first(PORT_READ_REQUEST, line, reset_end);
      if (back == null || request == null)
        env.fail($sformatf("%s: the write-back or the read request of line %h after reset is missing", where, line));
      else if (request.cycle < back.cycle)
        env.fail($sformatf("%s: read of line %h after reset sent in cycle %0d, the write of its ID accepted with it committed in cycle %0d",
                           where, line, request.cycle, back.cycle));
    end
  endtask
endclass
