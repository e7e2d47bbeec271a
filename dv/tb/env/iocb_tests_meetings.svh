typedef enum int {
  PORT_SNOOP,
  PORT_SNOOP_ANSWER,
  PORT_GRANT_ACK,
  PORT_GRANT,                           // GRANT or GRANT_DATA
  PORT_RETRY,
  PORT_CREDIT_GRANT,
  PORT_COMPLETION,
  PORT_ATOMIC_RESULT,
  PORT_READ_DATA,
  PORT_WRITE_REQUEST,
  PORT_READ_REQUEST,
  PORT_WRITE_BACK,
  PORT_DEVICE_WRITE,
  PORT_ATOMIC,
  PORT_AW,
  PORT_AR,
  PORT_B,
  PORT_R_LAST
} port_event_e;

class port_event;
  int          cycle;
  port_event_e kind;
  bit [3:0]    opcode;
  bit [8:0]    txn;
  bit [41:0]   line;
  int          id;                      // AXI ID, or the snoop ID of a snoop and its answer
  bit          allow_retry;
endclass

typedef port_event port_event_list[$];

// The home places its answers and snoops at chosen cycles, and offsets are
// measured between port events, so a sweep still lands where it should when
// the bridge gains pipeline stages.
class iocb_meeting_test extends iocb_directed_test;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int SNOOP_BOUND = 24;

  port_event port_log[$];
  bit [41:0] txn_line[int];
  bit [41:0] snoop_lines[int];
  int        failures_before;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function int now();
    return env.home.now;
  endfunction

  // PORT MONITOR
  // The ports are sampled at the falling edge. There the home's cycle count
  // already names the clock period on the wires, so a message in either
  // direction gets the cycle in which it was valid.
  task start_monitor();
    fork
      forever begin
        @(negedge env.axi_vif.clk);
        if (env.fabric_vif.m_fab_link_req && env.fabric_vif.m_fab_link_ack) sample_fabric();
        if (env.axi_vif.rst_n) sample_axi();
      end
    join_none
  endtask

  function void record(port_event_e kind, bit [41:0] line, bit [3:0] opcode = 0, bit [8:0] txn = 0, int id = 0,
                       bit allow_retry = 0);
    port_event entry = new();
    entry.cycle = now();
    entry.kind = kind;
    entry.line = line;
    entry.opcode = opcode;
    entry.txn = txn;
    entry.id = id;
    entry.allow_retry = allow_retry;
    port_log.push_back(entry);
  endfunction

  function bit [41:0] line_of(bit [8:0] txn);
    return txn_line.exists(int'(txn)) ? txn_line[int'(txn)] : '0;
  endfunction

  function void sample_fabric();
    virtual iocb_fabric_if fabric = env.fabric_vif;

    // Bridge to home
    if (fabric.m_fab_wreq_valid) begin
      txn_line[int'(fabric.m_fab_wreq_txn)] = fabric.m_fab_wreq_addr;
      record(PORT_WRITE_REQUEST, fabric.m_fab_wreq_addr, fabric.m_fab_wreq_opcode, fabric.m_fab_wreq_txn, 0,
             fabric.m_fab_wreq_allow_retry);
    end
    if (fabric.m_fab_rreq_valid) begin
      txn_line[int'(fabric.m_fab_rreq_txn)] = fabric.m_fab_rreq_addr;
      record(PORT_READ_REQUEST, fabric.m_fab_rreq_addr, fabric.m_fab_rreq_opcode, fabric.m_fab_rreq_txn, 0,
             fabric.m_fab_rreq_allow_retry);
    end
    if (fabric.m_fab_dat_valid) begin
      port_event_e kind = (fabric.m_fab_dat_opcode == IOCB_DAT_ATOMIC) ? PORT_ATOMIC
                        : fabric.m_fab_dat_comp ? PORT_DEVICE_WRITE : PORT_WRITE_BACK;
      txn_line[int'(fabric.m_fab_dat_txn)] = fabric.m_fab_dat_addr;
      record(kind, fabric.m_fab_dat_addr, fabric.m_fab_dat_opcode, fabric.m_fab_dat_txn);
    end
    if (fabric.m_fab_rsp_valid) begin
      int key = int'(fabric.m_fab_rsp_home) * 256 + int'(fabric.m_fab_rsp_snoop_id);
      if (fabric.m_fab_rsp_opcode == IOCB_RSP_GRANT_ACK)
        record(PORT_GRANT_ACK, line_of(fabric.m_fab_rsp_txn), fabric.m_fab_rsp_opcode, fabric.m_fab_rsp_txn);
      else
        record(PORT_SNOOP_ANSWER, snoop_lines.exists(key) ? snoop_lines[key] : '0, fabric.m_fab_rsp_opcode, 0, key);
    end

    // Home to bridge
    if (fabric.s_fab_snp_valid) begin
      int key = int'(fabric.s_fab_snp_home) * 256 + int'(fabric.s_fab_snp_id);
      snoop_lines[key] = fabric.s_fab_snp_addr;
      record(PORT_SNOOP, fabric.s_fab_snp_addr, fabric.s_fab_snp_opcode, 0, key);
    end
    if (fabric.s_fab_rsp_valid) begin
      bit [8:0] txn = fabric.s_fab_rsp_txn;
      case (fabric.s_fab_rsp_opcode)
        IOCB_RSP_GRANT: record(PORT_GRANT, line_of(txn), fabric.s_fab_rsp_opcode, txn);
        IOCB_RSP_RETRY: record(PORT_RETRY, line_of(txn), fabric.s_fab_rsp_opcode, txn);
        IOCB_RSP_CREDIT_GRANT: record(PORT_CREDIT_GRANT, '0, fabric.s_fab_rsp_opcode, 0, fabric.s_fab_rsp_class);
        IOCB_RSP_COMPLETION: record(PORT_COMPLETION, line_of(txn), fabric.s_fab_rsp_opcode, txn);
        default: ;
      endcase
    end
    if (fabric.s_fab_dat_valid) begin
      bit [8:0] txn = fabric.s_fab_dat_txn;
      case (fabric.s_fab_dat_opcode)
        IOCB_DAT_READ_DATA: record(PORT_READ_DATA, line_of(txn), fabric.s_fab_dat_opcode, txn);
        IOCB_DAT_GRANT_DATA: record(PORT_GRANT, line_of(txn), fabric.s_fab_dat_opcode, txn);
        IOCB_DAT_ATOMIC_RESULT: record(PORT_ATOMIC_RESULT, line_of(txn), fabric.s_fab_dat_opcode, txn);
        default: ;
      endcase
    end
  endfunction

  function void sample_axi();
    virtual iocb_axi_if axi = env.axi_vif;
    if (axi.awvalid && axi.awready) record(PORT_AW, axi.awaddr >> 6, 0, 0, int'(axi.awid));
    if (axi.arvalid && axi.arready) record(PORT_AR, axi.araddr >> 6, 0, 0, int'(axi.arid));
    if (axi.bvalid && axi.bready) record(PORT_B, '0, 4'(axi.bresp), 0, int'(axi.bid));
    if (axi.rvalid && axi.rready && axi.rlast) record(PORT_R_LAST, '0, 4'(axi.rresp), 0, int'(axi.rid));
  endfunction

  // PORT LOG
  function port_event_list find(port_event_e kind, bit [41:0] line, int after, int opcode = -1);
    port_event_list found;
    foreach (port_log[n]) begin
      port_event entry = port_log[n];
      if (entry.kind == kind && entry.line == line && entry.cycle >= after && (opcode < 0 || entry.opcode == opcode))
        found.push_back(entry);
    end
    return found;
  endfunction

  function port_event first(port_event_e kind, bit [41:0] line, int after, int opcode = -1);
    port_event_list found = find(kind, line, after, opcode);
    return (found.size() > 0) ? found[0] : null;
  endfunction

  function port_event first_of_id(port_event_e kind, int id, int after);
    foreach (port_log[n])
      if (port_log[n].kind == kind && port_log[n].id == id && port_log[n].cycle >= after) return port_log[n];
    return null;
  endfunction

  task wait_port(port_event_e kind, bit [41:0] line, int after, string what, int total = 1, int opcode = -1);
    int waited = 0;
    while (find(kind, line, after, opcode).size() < total) begin
      if (waited++ >= wait_limit) give_up(what);
      @(negedge env.axi_vif.clk);
    end
  endtask

  task wait_id(port_event_e kind, int id, int after, string what);
    int waited = 0;
    while (first_of_id(kind, id, after) == null) begin
      if (waited++ >= wait_limit) give_up(what);
      @(negedge env.axi_vif.clk);
    end
  endtask

  task wait_until(int cycle);
    while (now() < cycle) @(negedge env.axi_vif.clk);
  endtask

  // SNOOPS
  task wait_answer(port_event snoop, output port_event answer);
    wait_id(PORT_SNOOP_ANSWER, snoop.id, snoop.cycle, $sformatf("the answer to the snoop of line %h", snoop.line));
    answer = first_of_id(PORT_SNOOP_ANSWER, snoop.id, snoop.cycle);
  endtask

  function void check_answer(port_event snoop, port_event answer, string where);
    int answers = 0;
    foreach (port_log[n])
      if (port_log[n].kind == PORT_SNOOP_ANSWER && port_log[n].id == snoop.id && port_log[n].cycle >= snoop.cycle)
        answers++;
    if (answers != 1) env.fail($sformatf("%s: the snoop of line %h got %0d answers", where, snoop.line, answers));
    if (answer.cycle - snoop.cycle > SNOOP_BOUND)
      env.fail($sformatf("%s: the snoop of line %h in cycle %0d was answered in cycle %0d, more than %0d cycles later",
                         where, snoop.line, snoop.cycle, answer.cycle, SNOOP_BOUND));
  endfunction

  static function string answer_name(int opcode);
    case (opcode)
      IOCB_RSP_SNOOP_INVALID: return "SNOOP_INVALID";
      IOCB_RSP_SNOOP_RELEASED: return "SNOOP_RELEASED";
      default: return $sformatf("opcode %0d", opcode);
    endcase
  endfunction

  // WRITES
  // One 8-byte beat, so the write asks with OWN_DATA and is granted on the
  // data channel.
  function iocb_axi_burst partial_write(int id, bit [41:0] line);
    return make_burst(1, id, {line, 6'h0}, 0, 3);
  endfunction

  task wait_write_back(bit [41:0] line, int after);
    wait_port(PORT_WRITE_BACK, line, after, $sformatf("the write-back of line %h", line));
  endtask

  function void check_one_write_back(bit [41:0] line, int after, string where);
    int count = find(PORT_WRITE_BACK, line, after).size();
    if (count != 1) env.fail($sformatf("%s: line %h written back %0d times, expected once", where, line, count));
  endfunction

  function void check_resend(bit [41:0] line, int after, string where);
    port_event_list requests = find(PORT_WRITE_REQUEST, line, after);
    if (requests.size() != 2) begin
      env.fail($sformatf("%s: write of line %h sent %0d times, expected 2", where, line, requests.size()));
      return;
    end
    if (!requests[0].allow_retry || requests[1].allow_retry || requests[1].txn != requests[0].txn
        || requests[1].opcode != requests[0].opcode)
      env.fail($sformatf("%s: resend of line %h has opcode %0d txn %h allow_retry %0d, first opcode %0d txn %h",
                         where, line, requests[1].opcode, requests[1].txn, requests[1].allow_retry,
                         requests[0].opcode, requests[0].txn));
  endfunction

  // REACH
  // An offset that the stimulus never reached leaves its meeting untested,
  // so the test fails on it.
  function void check_reach(string what, int reached[int], int offsets[$]);
    foreach (offsets[n])
      if (!reached.exists(offsets[n]))
        env.fail($sformatf("%s: offset %0d was never reached", what, offsets[n]));
  endfunction
endclass

// SNOOP AND GRANT
// A snoop meets the grant of a write to its line, from three cycles before
// the GRANT to eight after it, with and without an older write of the stream
// still waiting for ownership. A write with no older one commits before the
// first snoop that H3 allows, so a third kind holds its commit back with a
// data credit shortage, which gives a hold. The home keeps H3 and H5. A
// snoop aimed before the GRANT_ACK waits for it, and a grant may follow a
// snoop only after its answer, so the three offsets before the grant are
// counted from the cycle after the answer.
class iocb_test_meet_snoop_grant extends iocb_meeting_test;
  localparam int ALONE = 0;
  localparam int BEHIND = 1;
  localparam int SHORT_OF_CREDITS = 2;

  int reached_alone[int];               // snoop offset from the grant, no older write
  int reached_behind[int];              // the same behind an older write
  int reached_short[int];               // the same with no unreserved data credit
  int first_after[3];
  int answer_delay = 4;                 // snoop to answer, as measured

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 4;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 20;
  endfunction

  virtual task run();
    int round = 0;
    no_backpressure();
    env.wait_link();
    start_monitor();
    first_after = '{NEVER, NEVER, NEVER};
    for (int kind = ALONE; kind <= SHORT_OF_CREDITS; kind++) begin
      for (int offset = -3; offset <= 8; offset++) begin
        snoop_case(test_line(1, 8 * round), test_line(1, 8 * round + 3), test_line(3, 8 * round), offset, kind);
        round++;
      end
    end

    check_sweep("snoop_grant without an older write", reached_alone, first_after[0]);
    check_sweep("snoop_grant behind an older write", reached_behind, first_after[1]);
    check_sweep("snoop_grant short of data credits", reached_short, first_after[2]);
  endtask

  // Offsets after the grant start at the first one that H3 allows.
  function void check_sweep(string what, int reached[int], int first_offset);
    int offsets[$];
    int earlier = 0;
    foreach (reached[offset]) if (offset < 0) earlier++;
    if (earlier < 3) env.fail($sformatf("%s: %0d offsets before the grant reached, expected 3", what, earlier));
    for (int offset = first_offset; offset <= 8; offset++) offsets.push_back(offset);
    check_reach(what, reached, offsets);
  endfunction

  // Data credits down to the reserve, so that no write commits before a snoop
  // holds it.
  task drain_data_credits(bit [41:0] filler);
    int fillers;
    int waited = 0;
    while (env.home.bridge_hand[HOME_CHANNEL_DAT] != env.cfg.dat_credits) begin
      if (waited++ >= wait_limit) give_up("the return of every data credit");
      @(negedge env.axi_vif.clk);
    end
    env.home.hold_credits(HOME_CHANNEL_DAT);
    fillers = env.home.bridge_hand[HOME_CHANNEL_DAT] - env.cfg.snoop_depth;
    for (int n = 0; n < fillers; n++) env.send(line_burst(1, 2, filler + 42'(n), 1));
    waited = 0;
    while (env.home.bridge_hand[HOME_CHANNEL_DAT] != env.cfg.snoop_depth) begin
      if (waited++ >= wait_limit) give_up("the write-backs of the filler writes");
      @(negedge env.axi_vif.clk);
    end
  endtask

  task snoop_case(bit [41:0] line, bit [41:0] blocker, bit [41:0] filler, int offset, int kind);
    int        start = now();
    int        grant_cycle;
    int        actual;
    int        expected;
    bit        older = kind == BEHIND;
    string     where = $sformatf("snoop_grant, kind %0d, aimed at %0d", kind, offset);
    port_event snoop;
    port_event grant;
    port_event answer;

    if (kind == SHORT_OF_CREDITS) drain_data_credits(filler);
    if (older) begin
      env.home.answer_line_at(blocker, NEVER);
      env.send(line_burst(1, 1, blocker, 1));
      wait_port(PORT_WRITE_REQUEST, blocker, start, "the ownership request of the older write");
    end
    env.home.answer_line_at(line, NEVER);
    env.send(line_burst(1, 1, line, 1));
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));

    grant_cycle = now() + 8;
    if (offset < 0) begin
      env.home.snoop_line_at(line, grant_cycle);
      grant_cycle += answer_delay - offset;
    end else begin
      env.home.snoop_line_at(line, grant_cycle + offset);
    end
    env.home.answer_line_at(line, grant_cycle);
    wait_port(PORT_SNOOP, line, start, $sformatf("the snoop of line %h", line));
    snoop = first(PORT_SNOOP, line, start);
    wait_answer(snoop, answer);
    wait_port(PORT_GRANT, line, start, $sformatf("the grant of line %h", line));
    grant = first(PORT_GRANT, line, start);
    if (older) env.home.answer_line_at(blocker, now() + 1);
    if (kind == SHORT_OF_CREDITS) env.home.release_credits(HOME_CHANNEL_DAT);
    wait_quiet_bounded($sformatf("the end of %s", where));

    // EXPECTED ANSWER
    actual = snoop.cycle - grant.cycle;
    answer_delay = answer.cycle - snoop.cycle;
    case (kind)
      ALONE: reached_alone[actual]++;
      BEHIND: reached_behind[actual]++;
      default: reached_short[actual]++;
    endcase
    if (actual > 0 && actual < first_after[kind]) first_after[kind] = actual;
    expected = (actual < 0 || !older) ? IOCB_RSP_SNOOP_INVALID : IOCB_RSP_SNOOP_RELEASED;
    $display("snoop_grant: kind %0d, aimed at %0d, snoop at grant %0d, %s after %0d cycles, write-back at grant %0d",
             kind, offset, actual, answer_name(answer.opcode), answer.cycle - snoop.cycle,
             (first(PORT_WRITE_BACK, line, start) != null) ? first(PORT_WRITE_BACK, line, start).cycle - grant.cycle : 0);
    if (actual < 0 && grant.cycle <= answer.cycle)
      env.fail($sformatf("%s: the home granted line %h before the answer to its snoop", where, line));
    check_answer(snoop, answer, where);
    if (actual == 0) env.fail($sformatf("%s: the home sent the snoop in the cycle of the grant", where));
    if (answer.opcode != expected)
      env.fail($sformatf("%s: snoop %0d cycles from the grant answered %s, expected %s", where, actual,
                         answer_name(answer.opcode), answer_name(expected)));

    // WRITE-BACKS
    check_one_write_back(line, start, where);
    if (older) begin
      port_event line_back = first(PORT_WRITE_BACK, line, start);
      port_event older_back = first(PORT_WRITE_BACK, blocker, start);
      check_one_write_back(blocker, start, where);
      if (line_back != null && older_back != null && line_back.cycle <= older_back.cycle)
        env.fail($sformatf("%s: line %h written back in cycle %0d, before the older write in cycle %0d", where, line,
                           line_back.cycle, older_back.cycle));
      if (answer.opcode == IOCB_RSP_SNOOP_RELEASED) begin
        port_event_list requests = find(PORT_WRITE_REQUEST, line, start);
        port_event_list grants = find(PORT_GRANT, line, start);
        if (requests.size() != 2 || !requests[1].allow_retry || requests[1].cycle <= answer.cycle)
          env.fail($sformatf("%s: released write of line %h did not ask again with a new request", where, line));
        if (grants.size() != 2 || (line_back != null && line_back.cycle <= grants[1].cycle))
          env.fail($sformatf("%s: released write of line %h was written back without a new grant", where, line));
      end
    end else if (actual > 0) begin
      port_event line_back = first(PORT_WRITE_BACK, line, start);
      if (line_back != null && line_back.cycle > snoop.cycle + SNOOP_BOUND)
        env.fail($sformatf("%s: write-back of line %h in cycle %0d, more than %0d cycles after its snoop", where, line,
                           line_back.cycle, SNOOP_BOUND));
      if (kind == SHORT_OF_CREDITS && line_back != null && line_back.cycle <= snoop.cycle)
        env.fail($sformatf("%s: line %h written back in cycle %0d without an unreserved data credit", where, line,
                           line_back.cycle));
    end
  endtask
endclass

// SNOOP AND THE COMMIT OF AN OLDER WRITE
// A granted write waits for the older write of its stream. The older one is
// granted so that it commits one cycle before, in or one cycle after the
// cycle in which the snoop of the younger line arrives.
class iocb_test_meet_snoop_commit extends iocb_meeting_test;
  int reached[int];
  int commit_delay = 3;                 // GRANT of the older write to its write-back, as measured

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 4;
  endfunction

  virtual task run();
    int round = 0;
    int offsets[$] = '{-1, 0, 1};
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int pass = 0; pass < 2; pass++) begin
      foreach (offsets[n]) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          int actual;
          commit_case(test_line(1, 8 * round), test_line(1, 8 * round + 3), offsets[n], pass == 1, actual);
          round++;
          if (actual == offsets[n]) break;
        end
      end
    end
    check_reach("snoop_commit", reached, offsets);
  endtask

  // The second pass uses a partial younger write, granted with data.
  task commit_case(bit [41:0] older_line, bit [41:0] line, int offset, bit partial, output int actual);
    int        start = now();
    int        grant_cycle;
    string     where = $sformatf("snoop_commit, aimed at %0d", offset);
    port_event snoop;
    port_event answer;
    port_event older_grant;
    port_event older_back;
    port_event line_back;

    env.home.answer_line_at(older_line, NEVER);
    env.send(line_burst(1, 1, older_line, 1));
    wait_port(PORT_WRITE_REQUEST, older_line, start, "the ownership request of the older write");
    env.send(partial ? partial_write(1, line) : line_burst(1, 1, line, 1));
    wait_port(PORT_GRANT_ACK, line, start, $sformatf("the GRANT_ACK of line %h", line));

    grant_cycle = now() + 6;
    env.home.answer_line_at(older_line, grant_cycle);
    env.home.snoop_line_at(line, grant_cycle + commit_delay + offset);
    wait_port(PORT_SNOOP, line, start, $sformatf("the snoop of line %h", line));
    snoop = first(PORT_SNOOP, line, start);
    wait_answer(snoop, answer);
    wait_quiet_bounded($sformatf("the end of %s", where));

    older_grant = first(PORT_GRANT, older_line, start);
    older_back = first(PORT_WRITE_BACK, older_line, start);
    line_back = first(PORT_WRITE_BACK, line, start);
    if (older_grant == null || older_back == null || line_back == null) begin
      env.fail($sformatf("%s: a grant or write-back is missing", where));
      actual = NEVER;
      return;
    end
    commit_delay = older_back.cycle - older_grant.cycle;
    actual = snoop.cycle - older_back.cycle;
    reached[actual]++;
    $display("snoop_commit: aimed at %0d, snoop at the older commit %0d, %s after %0d cycles, younger write-back %0d",
             offset, actual, answer_name(answer.opcode), answer.cycle - snoop.cycle, line_back.cycle - snoop.cycle);

    // CHECKS
    // Hold or release may both be right near the commit, and the reference
    // model judges a release. A snoop after the younger write-back misses.
    check_answer(snoop, answer, where);
    check_one_write_back(line, start, where);
    check_one_write_back(older_line, start, where);
    if (!(answer.opcode inside {IOCB_RSP_SNOOP_INVALID, IOCB_RSP_SNOOP_RELEASED}))
      env.fail($sformatf("%s: snoop answered with opcode %0d", where, answer.opcode));
    if (line_back.cycle <= older_back.cycle)
      env.fail($sformatf("%s: line %h written back in cycle %0d, before the older write in cycle %0d", where, line,
                         line_back.cycle, older_back.cycle));
    if (line_back.cycle < snoop.cycle && answer.opcode != IOCB_RSP_SNOOP_INVALID)
      env.fail($sformatf("%s: snoop after the write-back of line %h answered %s", where, line,
                         answer_name(answer.opcode)));
    if (answer.opcode == IOCB_RSP_SNOOP_INVALID && line_back.cycle > snoop.cycle + SNOOP_BOUND)
      env.fail($sformatf("%s: write-back of line %h in cycle %0d, more than %0d cycles after its held snoop", where,
                         line, line_back.cycle, SNOOP_BOUND));
    if (answer.opcode == IOCB_RSP_SNOOP_RELEASED) begin
      port_event_list requests = find(PORT_WRITE_REQUEST, line, start);
      port_event_list grants = find(PORT_GRANT, line, start);
      if (requests.size() != 2 || requests[1].cycle <= answer.cycle)
        env.fail($sformatf("%s: released write of line %h did not ask again after the answer", where, line));
      if (grants.size() != 2 || line_back.cycle <= grants[1].cycle)
        env.fail($sformatf("%s: released write of line %h was written back without a new grant", where, line));
    end
  endtask
endclass

// TRACKERS FULL
// Every write tracker waits for a grant, and four more AWs wait on the port.
// None of them may be taken while the trackers' bursts wait for B. The
// first write is then granted, and the first waiting AW must be taken no
// earlier than the B handshake of that write and no later than the next
// cycle. The same for read trackers, the read data and RLAST. In the second
// round B or R is stopped for a while after the commit or the data.
class iocb_test_meet_tracker_refill extends iocb_meeting_test;
  localparam int STALL_CYCLES = 30;
  localparam int EXTRA_BURSTS = 4;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 6;
    env.cfg.mem_latency_min = 2;
    env.cfg.mem_latency_max = 6;
    wait_limit = 20000;
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int round = 0; round < 2; round++) begin
      refill_case(1, round, round == 1);
      refill_case(0, round, round == 1);
    end
  endtask

  function int tracker_id(int n);
    return n % ids();
  endfunction

  task refill_case(bit is_write, int round, bit stop_response);
    int          trackers = is_write ? env.write_trackers : env.read_trackers;
    int          start = now();
    port_event_e request = is_write ? PORT_WRITE_REQUEST : PORT_READ_REQUEST;
    port_event_e address = is_write ? PORT_AW : PORT_AR;
    port_event_e response = is_write ? PORT_B : PORT_R_LAST;
    string       channel = is_write ? "AW" : "AR";
    string       where = $sformatf("tracker_refill %s, round %0d", is_write ? "writes" : "reads", round);
    bit [41:0]   lines[$];
    bit [41:0]   extra_base = test_line(5, 16 * (2 * round + int'(is_write)));
    bit [41:0]   waiting = '1;
    int          taken = 0;
    port_event   retire;
    port_event   accept;

    // FILL
    for (int n = 0; n < trackers; n++) begin
      bit [41:0] line = test_line(is_write ? 2 + round : 6 + round, n);
      lines.push_back(line);
      env.home.answer_line_at(line, NEVER);
      env.send(line_burst(is_write, tracker_id(n), line, 1));
    end
    foreach (lines[n]) wait_port(request, lines[n], start, $sformatf("the requests of the filling %s", where));
    for (int k = 0; k < EXTRA_BURSTS; k++) env.send(line_burst(is_write, 0, extra_base + 42'(k), 1));
    env.wait_cycles(STALL_CYCLES);
    for (int k = 0; k < EXTRA_BURSTS; k++) begin
      if (first(address, extra_base + 42'(k), start) != null) taken++;
      else if (waiting == '1) waiting = extra_base + 42'(k);
    end
    if (taken > 0)
      env.fail($sformatf("%s: %0d more %s taken while %0d bursts wait for their last %s", where, taken, channel,
                         trackers, is_write ? "B" : "R"));
    if (waiting == '1) begin
      env.fail($sformatf("%s: %s never stalled", where, channel));
      waiting = extra_base + 42'(EXTRA_BURSTS - 1);
    end

    // RETIRE THE FIRST
    if (stop_response) begin
      if (is_write) env.master.b_stopped = 1;
      else env.master.r_stopped = 1;
    end
    env.home.answer_line_at(lines[0], now() + 1);
    if (is_write) wait_write_back(lines[0], start);
    else wait_port(PORT_READ_DATA, lines[0], start, "the data of the first read");
    if (stop_response) begin
      env.wait_cycles(STALL_CYCLES);
      env.master.b_stopped = 0;
      env.master.r_stopped = 0;
    end
    wait_id(response, tracker_id(0), start, $sformatf("the last %s of the first burst", is_write ? "B" : "R"));
    retire = first_of_id(response, tracker_id(0), start);
    wait_port(address, waiting, start, $sformatf("the waiting %s", channel));
    accept = first(address, waiting, start);
    $display("tracker_refill: %s, round %0d, %0d extra bursts taken early, %s of the first in cycle %0d, last response in cycle %0d, waiting %s taken in cycle %0d",
             is_write ? "writes" : "reads", round, taken, is_write ? "write-back" : "data",
             first(is_write ? PORT_WRITE_BACK : PORT_READ_DATA, lines[0], start).cycle, retire.cycle, channel,
             accept.cycle);
    if (accept.cycle < retire.cycle || accept.cycle > retire.cycle + 1)
      env.fail($sformatf("%s: waiting %s taken in cycle %0d, last response of the retired burst in cycle %0d", where,
                         channel, accept.cycle, retire.cycle));

    foreach (lines[n]) env.home.answer_line_at(lines[n], now() + 1);
    wait_quiet_bounded($sformatf("the end of %s", where));
  endtask
endclass

// RETRY AND GRANT
// A RETRY of one write meets the GRANT_DATA of another from two cycles
// before to two after. Then a RETRY is followed as closely as the home can
// by its CREDIT_GRANT and the resend by its grant, in the cycle after the
// resend.
class iocb_test_meet_retry_grant extends iocb_meeting_test;
  int reached[int];

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 4;
    env.cfg.credit_grant_delay_min = 4;
    env.cfg.credit_grant_delay_max = 12;
  endfunction

  virtual task run();
    int offsets[$] = '{-2, -1, 0, 1, 2};
    int round = 0;
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int pass = 0; pass < 2; pass++) begin
      foreach (offsets[n]) begin
        retry_beside_grant(test_line(1, 4 * round), test_line(2, 4 * round), offsets[n]);
        round++;
      end
    end
    check_reach("retry_grant", reached, offsets);

    env.home.resend_latency = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int repeat_count = 0; repeat_count < 2; repeat_count++) begin
        quick_resend(test_line(3, 4 * round), kind);
        round++;
      end
    end
    env.home.resend_latency = -1;
  endtask

  task retry_beside_grant(bit [41:0] granted_line, bit [41:0] retried_line, int offset);
    int        start = now();
    int        grant_cycle;
    int        actual;
    string     where = $sformatf("retry_grant, aimed at %0d", offset);
    port_event grant;
    port_event retry;

    env.home.answer_line_at(granted_line, NEVER);
    env.home.answer_line_at(retried_line, NEVER);
    env.home.retry_next(retried_line);
    env.send(partial_write(1, granted_line));
    env.send(line_burst(1, 2, retried_line, 1));
    wait_port(PORT_WRITE_REQUEST, granted_line, start, "the ownership request of the granted write");
    wait_port(PORT_WRITE_REQUEST, retried_line, start, "the ownership request of the retried write");

    grant_cycle = now() + 6;
    env.home.answer_line_at(granted_line, grant_cycle);
    env.home.answer_line_at(retried_line, grant_cycle + offset);
    wait_write_back(granted_line, start);
    wait_write_back(retried_line, start);
    wait_quiet_bounded($sformatf("the end of %s", where));

    grant = first(PORT_GRANT, granted_line, start);
    retry = first(PORT_RETRY, retried_line, start);
    if (grant == null || retry == null) begin
      env.fail($sformatf("%s: the grant or the RETRY is missing", where));
      return;
    end
    actual = retry.cycle - grant.cycle;
    reached[actual]++;
    $display("retry_grant: aimed at %0d, RETRY at GRANT_DATA %0d", offset, actual);
    check_resend(retried_line, start, where);
    check_one_write_back(granted_line, start, where);
    check_one_write_back(retried_line, start, where);
  endtask

  // Kind 0 sends the CREDIT_GRANT ahead of the RETRY, kinds 1 and 2 one and
  // two cycles after it.
  task quick_resend(bit [41:0] line, int kind);
    int             start = now();
    string          where = $sformatf("retry_grant, quick resend kind %0d", kind);
    port_event_list requests;
    port_event      retry;
    port_event      grant;

    env.cfg.early_grant_percent = (kind == 0) ? 100 : 0;
    env.cfg.credit_grant_delay_min = kind;
    env.cfg.credit_grant_delay_max = kind;
    env.home.retry_next(line);
    env.send(line_burst(1, 2, line, 1));
    wait_write_back(line, start);
    wait_quiet_bounded($sformatf("the end of %s", where));
    env.cfg.early_grant_percent = 0;
    env.cfg.credit_grant_delay_min = 4;
    env.cfg.credit_grant_delay_max = 12;

    check_resend(line, start, where);
    check_one_write_back(line, start, where);
    requests = find(PORT_WRITE_REQUEST, line, start);
    retry = first(PORT_RETRY, line, start);
    grant = first(PORT_GRANT, line, start);
    if (requests.size() != 2 || retry == null || grant == null) return;
    $display("retry_grant: quick resend kind %0d, RETRY %0d, resend %0d, grant %0d, write-back %0d", kind, retry.cycle,
             requests[1].cycle, grant.cycle, first(PORT_WRITE_BACK, line, start).cycle);
    if (grant.cycle != requests[1].cycle + 1)
      env.fail($sformatf("%s: the home granted the resend of cycle %0d in cycle %0d, not in the next cycle", where,
                         requests[1].cycle, grant.cycle));
  endtask
endclass

// READ AND COMMIT
// A read of a line is taken on AR one cycle before, in or one cycle after the
// cycle in which a write to that line commits. The write's line was
// allocated first, so the read must return its bytes. Then the ordering
// point of a watched read, the commit of an older write of its stream to
// another line, meets the commit of a younger write of another stream to
// the read's line.
class iocb_test_meet_read_commit extends iocb_meeting_test;
  int ar_reached[int];
  int point_reached[int];
  int write_delay = 3;                  // GRANT to write-back, as measured
  int data_write_delay = 3;             // GRANT_DATA to write-back
  int ar_lag = 1;                       // queueing of a read to its AR handshake

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 4;
    env.cfg.mem_latency_min = 10;
    env.cfg.mem_latency_max = 20;
  endfunction

  virtual task run();
    int ar_offsets[$] = '{-1, 0, 1};
    int point_offsets[$] = '{-2, -1, 1, 2};
    int round = 0;
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int same_id = 0; same_id < 2; same_id++) begin
      foreach (ar_offsets[n]) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          int actual;
          read_beside_commit(test_line(2, 4 * round), ar_offsets[n], same_id, actual);
          round++;
          if (actual == ar_offsets[n]) break;
        end
      end
    end
    check_reach("read_commit, AR", ar_reached, ar_offsets);

    for (int pass = 0; pass < 2; pass++) begin
      foreach (point_offsets[n]) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          int actual;
          commit_beside_point(test_line(1, 4 * round), test_line(2, 4 * round), point_offsets[n], actual);
          round++;
          if (actual == point_offsets[n]) break;
        end
      end
    end
    check_reach("read_commit, ordering point", point_reached, point_offsets);
  endtask

  task read_beside_commit(bit [41:0] line, int offset, bit same_id, output int actual);
    int            start = now();
    int            grant_cycle;
    int            queued;
    string         where = $sformatf("read_commit, AR aimed at %0d, same ID %0d", offset, same_id);
    iocb_axi_burst read = line_burst(0, same_id ? 2 : 3, line, 1);
    int            version;
    port_event     grant;
    port_event     write_back;
    port_event     accept;

    env.home.answer_line_at(line, NEVER);
    env.send(line_burst(1, 2, line, 1));
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));
    version = env.model.versions(line);

    grant_cycle = now() + 8;
    env.home.answer_line_at(line, grant_cycle);
    queued = grant_cycle + write_delay + offset - ar_lag;
    wait_until(queued);
    env.send(read);
    wait_port(PORT_AR, line, start, "the AR of the read");
    env.scoreboard.require_version(read, 0, version);
    wait_quiet_bounded($sformatf("the end of %s", where));

    grant = first(PORT_GRANT, line, start);
    write_back = first(PORT_WRITE_BACK, line, start);
    accept = first(PORT_AR, line, start);
    if (grant == null || write_back == null) begin
      env.fail($sformatf("%s: the grant or the write-back is missing", where));
      actual = NEVER;
      return;
    end
    write_delay = write_back.cycle - grant.cycle;
    ar_lag = accept.cycle - queued;
    actual = accept.cycle - write_back.cycle;
    ar_reached[actual]++;
    $display("read_commit: AR aimed at %0d, same ID %0d, AR at the commit %0d", offset, same_id, actual);
    check_one_write_back(line, start, where);
  endtask

  task commit_beside_point(bit [41:0] older_line, bit [41:0] line, int offset, output int actual);
    int             start = now();
    int             grant_cycle;
    string          where = $sformatf("read_commit, commit aimed at %0d from the ordering point", offset);
    iocb_axi_burst  read = line_burst(0, 1, line, 1);
    port_event      older_grant;
    port_event      older_back;
    port_event      grant;
    port_event      write_back;
    port_event_list requests;

    env.home.answer_line_at(older_line, NEVER);
    env.send(partial_write(1, older_line));
    wait_port(PORT_WRITE_REQUEST, older_line, start, "the ownership request of the older write");
    env.send(read);
    wait_port(PORT_READ_DATA, line, start, $sformatf("the first data of the read of line %h", line));
    env.home.answer_line_at(line, NEVER);
    env.send(line_burst(1, 2, line, 1));
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));

    grant_cycle = now() + 8;
    env.home.answer_line_at(older_line, grant_cycle);
    env.home.answer_line_at(line, grant_cycle + data_write_delay - write_delay + offset);
    wait_quiet_bounded($sformatf("the end of %s", where));

    older_grant = first(PORT_GRANT, older_line, start);
    older_back = first(PORT_WRITE_BACK, older_line, start);
    grant = first(PORT_GRANT, line, start);
    write_back = first(PORT_WRITE_BACK, line, start);
    if (older_grant == null || older_back == null || grant == null || write_back == null) begin
      env.fail($sformatf("%s: a grant or write-back is missing", where));
      actual = NEVER;
      return;
    end
    data_write_delay = older_back.cycle - older_grant.cycle;
    write_delay = write_back.cycle - grant.cycle;
    actual = write_back.cycle - older_back.cycle;
    point_reached[actual]++;
    requests = find(PORT_READ_REQUEST, line, start);
    $display("read_commit: commit aimed at %0d, at the ordering point %0d, %0d read requests", offset, actual,
             requests.size());

    // A commit before the ordering point marks the watched read, which then
    // sends one READ_ONCE from its ordering point on. The data is checked
    // by the scoreboard.
    if (requests.size() == 0 || requests[0].opcode != IOCB_REQ_READ_WATCHED)
      env.fail($sformatf("%s: the read of line %h was not sent watched", where, line));
    if (actual < 0) begin
      if (requests.size() != 2 || requests[1].opcode != IOCB_REQ_READ_ONCE || requests[1].cycle < older_back.cycle)
        env.fail($sformatf("%s: the read of line %h, marked by a commit in cycle %0d, sent %0d requests", where, line,
                           write_back.cycle, requests.size()));
    end
  endtask
endclass

// DEVICE COMPLETION AND RETIRE
// A device write or an atomic of a stream completes one cycle before, in or
// one cycle after the cycle in which a relaxed ordinary write of the same
// stream commits. Both leave the stream's lists, and a younger ordered
// write of the stream must commit after both.
class iocb_test_meet_device_retire extends iocb_meeting_test;
  bit [47:0] device_base = 48'h0000_3000_0000;
  int        reached_device[int];
  int        reached_atomic[int];
  int        write_delay = 3;           // GRANT to write-back, as measured

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 4;
    env.cfg.mem_latency_min = 4;
    env.cfg.mem_latency_max = 8;
    env.cfg.atomic_latency_min = 4;
    env.cfg.atomic_latency_max = 8;
  endfunction

  virtual task run();
    int offsets[$] = '{-1, 0, 1};
    int round = 0;
    no_backpressure();
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    start_monitor();
    for (int atomic = 0; atomic < 2; atomic++) begin
      for (int pass = 0; pass < 2; pass++) begin
        foreach (offsets[n]) begin
          for (int attempt = 0; attempt < 4; attempt++) begin
            int actual;
            retire_case(round, offsets[n], atomic, actual);
            round++;
            if (actual == offsets[n]) break;
          end
        end
      end
    end
    check_reach("device_retire, device write", reached_device, offsets);
    check_reach("device_retire, atomic", reached_atomic, offsets);
  endtask

  task retire_case(int round, int offset, bit atomic, output int actual);
    int            start = now();
    int            grant_cycle;
    string         where = $sformatf("device_retire, %s aimed at %0d", atomic ? "atomic" : "device write", offset);
    bit [41:0]     device_line = atomic ? test_line(3, 4 * round) : (device_base >> 6) + 42'(round);
    bit [41:0]     relaxed_line = test_line(1, 4 * round);
    bit [41:0]     younger_line = test_line(1, 4 * round + 2);
    iocb_axi_burst device;
    iocb_axi_burst relaxed = line_burst(1, 1, relaxed_line, 1);
    iocb_axi_burst younger = line_burst(1, 1, younger_line, 1);
    port_event     done;
    port_event     grant;
    port_event     relaxed_back;
    port_event     younger_back;

    device = atomic ? atomic_burst(1, {device_line, 6'h0}, IOCB_AXOP_ATOMIC_ADD, 2) : line_burst(1, 1, device_line, 1);
    relaxed.relaxed = 1;
    env.home.answer_line_at(device_line, NEVER);
    env.home.answer_line_at(relaxed_line, NEVER);
    env.send(device);
    env.send(relaxed);
    env.send(younger);
    wait_port(atomic ? PORT_ATOMIC : PORT_DEVICE_WRITE, device_line, start,
              $sformatf("the %s to line %h", atomic ? "ATOMIC" : "device write", device_line));
    wait_port(PORT_WRITE_REQUEST, relaxed_line, start, "the ownership request of the relaxed write");

    grant_cycle = now() + 8;
    env.home.answer_line_at(relaxed_line, grant_cycle);
    env.home.answer_line_at(device_line, grant_cycle + write_delay + offset);
    wait_quiet_bounded($sformatf("the end of %s", where));

    done = first(atomic ? PORT_ATOMIC_RESULT : PORT_COMPLETION, device_line, start);
    grant = first(PORT_GRANT, relaxed_line, start);
    relaxed_back = first(PORT_WRITE_BACK, relaxed_line, start);
    younger_back = first(PORT_WRITE_BACK, younger_line, start);
    if (done == null || grant == null || relaxed_back == null || younger_back == null) begin
      env.fail($sformatf("%s: a completion, grant or write-back is missing", where));
      actual = NEVER;
      return;
    end
    write_delay = relaxed_back.cycle - grant.cycle;
    actual = done.cycle - relaxed_back.cycle;
    if (atomic) reached_atomic[actual]++;
    else reached_device[actual]++;
    $display("device_retire: %s aimed at %0d, answer at the relaxed commit %0d, younger write-back %0d later",
             atomic ? "atomic" : "device write", offset, actual,
             younger_back.cycle - ((done.cycle > relaxed_back.cycle) ? done.cycle : relaxed_back.cycle));

    check_one_write_back(relaxed_line, start, where);
    check_one_write_back(younger_line, start, where);
    if (younger_back.cycle <= done.cycle || younger_back.cycle <= relaxed_back.cycle)
      env.fail($sformatf("%s: younger write of line %h committed in cycle %0d, answer in %0d, relaxed commit in %0d",
                         where, younger_line, younger_back.cycle, done.cycle, relaxed_back.cycle));
  endtask
endclass
