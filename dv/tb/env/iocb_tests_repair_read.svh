class iocb_repair_test extends iocb_younger_test;
  localparam int READ_LATENCY = 30;
  localparam int HANG_LIMIT = 6000;
  localparam int DEVICE_REGION = 7;     // above the override, so the override wins
  localparam int OVERRIDE_REGION = 0;
  localparam int NONCOHERENT_REGION = 1;

  bit [47:0] noncoherent_base = 48'h0000_3800_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.mem_latency_min = READ_LATENCY;
    env.cfg.mem_latency_max = READ_LATENCY;
    if (!$test$plusargs("WATCHDOG")) env.watchdog_cycles = 30000;
  endfunction

  static function string at(port_event entry);
    if (entry == null) return "never";
    return $sformatf("in cycle %0d", entry.cycle);
  endfunction

  // First answer on the request's transaction ID after the request.
  function port_event answer_to(port_event request);
    if (request == null) return null;
    foreach (port_log[n])
      if (port_log[n].kind inside {PORT_READ_DATA, PORT_COMPLETION} && port_log[n].txn == request.txn
          && port_log[n].cycle > request.cycle)
        return port_log[n];
    return null;
  endfunction

  // Waits for RLAST of the read's ID and the given count of B of the write
  // ID. An R beat with an error is reported at the falling edge, ahead of
  // the scoreboard, which sees it at the next rising edge.
  task wait_bursts(int read_id, int write_id, int writes, int after, int limit, string where, output bit done);
    int waited = 0;
    bit reported = 0;
    while (waited < limit
           && (count_of_id(PORT_R_LAST, read_id, after) < 1 || count_of_id(PORT_B, write_id, after) < writes)) begin
      @(negedge env.axi_vif.clk);
      waited++;
      if (!reported && env.axi_vif.rvalid && env.axi_vif.rid == read_id && env.axi_vif.rresp != IOCB_RESP_OKAY) begin
        reported = 1;
        env.fail($sformatf("%s: R of ID %0h carried RRESP %0d in cycle %0d, expected OKAY because the home answers every request without an error",
                           where, read_id, env.axi_vif.rresp, now()));
      end
    end
    done = waited < limit;
  endtask

  function void check_okay(port_event_e kind, int id, int after, string where);
    foreach (port_log[n])
      if (port_log[n].kind == kind && port_log[n].id == id && port_log[n].cycle >= after
          && port_log[n].opcode != IOCB_RESP_OKAY)
        env.fail($sformatf("%s: %s of ID %0h in cycle %0d carried %0d, expected OKAY", where,
                           (kind == PORT_B) ? "B" : "R", id, port_log[n].cycle, port_log[n].opcode));
  endfunction

  // A read of the line takes the home's only read-lane credit, and the home
  // keeps back its return, so the next read request waits for the credit.
  task take_read_credit(bit [41:0] line, int after, string where);
    int waited = 0;
    while (env.home.bridge_hand[HOME_CHANNEL_RREQ] != env.cfg.rreq_credits) begin
      if (waited++ >= wait_limit) give_up($sformatf("%s: the return of the read-lane credit", where));
      @(negedge env.axi_vif.clk);
    end
    env.home.hold_credits(HOME_CHANNEL_RREQ);
    env.send(line_burst(0, 3, line, 1));
    wait_port(PORT_READ_REQUEST, line, after, $sformatf("%s: the read request of line %h", where, line));
  endtask

  task check_register_zero(bit [11:0] offset, string what, string where);
    bit [31:0] value;
    env.apb.read(offset, value);
    if (value != 0) env.fail($sformatf("%s: %s reads %0d, expected 0", where, what, value));
  endtask
endclass

// REGION CHANGE UNDER A WAITING DEVICE READ
// Region 7 makes the device pages P and P + 1. A device read of ID 4 to
// line X in P waits at the home, held or retried with its CREDIT_GRANT kept
// back. Region 0 then makes P coherent, and writes of ID 2 follow to Y in P
// + 1 (a device write) and to X. The home lets the read go once X is
// granted or 60 cycles after the AW of X. All three bursts must complete
// with OKAY. With TIMEOUT 1 the read must not time out either.
class iocb_test_region_change_hang extends iocb_repair_test;
  localparam int READ_ID = 4;
  localparam int WRITE_ID = 2;
  localparam int HOLD = 60;

  bit short_timeout;

  function new(iocb_env env, bit short_timeout);
    super.new(env);
    this.short_timeout = short_timeout;
  endfunction

  virtual task run();
    string name = "region_change_hang";
    if (short_timeout) name = "region_change_timeout";
    env.set_region(DEVICE_REGION, device_base, device_base + 48'hffff, IOCB_RTYPE_DEVICE);
    if (short_timeout) env.apb.write(IOCB_REG_TIMEOUT, 32'd1);
    begin_test();
    for (int retried = 0; retried < 2; retried++) region_case(name, retried);
    check_register_zero(IOCB_REG_ERR_COUNT + 12'(4 * IOCB_ERR_READ_TIMEOUT), "ERR_COUNT of READ_TIMEOUT", name);
  endtask

  task region_case(string name, bit retried);
    int            start = now();
    int            waited = 0;
    bit [47:0]     page = device_base + 48'(retried * 32'h2000);
    bit [41:0]     line = page >> 6;
    bit [41:0]     device_line = (page + 48'h1000) >> 6;
    string         where = {name, ", held device read"};
    iocb_axi_burst read = line_burst(0, READ_ID, line, 1);
    iocb_axi_burst device_write = line_burst(1, WRITE_ID, device_line, 1);
    iocb_axi_burst write = line_burst(1, WRITE_ID, line, 1);
    port_event     accept;
    bit            done;

    if (retried) where = {name, ", retried device read"};

    // DEVICE READ AT THE HOME
    if (retried) begin
      env.home.retry_next(line);
      env.home.hold_credit_grant(line);
    end else begin
      env.home.hold_reads(line);
    end
    env.send(read);
    wait_port(PORT_READ_REQUEST, line, start, $sformatf("%s: READ_DEVICE of line %h", where, line), 1,
              IOCB_REQ_READ_DEVICE);
    if (retried) wait_port(PORT_RETRY, line, start, $sformatf("%s: the RETRY of line %h", where, line));

    // REGION CHANGE AND WRITES
    env.set_region(OVERRIDE_REGION, page, page + 48'hfff, IOCB_RTYPE_COHERENT);
    env.wait_cycles(1);
    env.send(device_write);
    env.send(write);
    wait_accepted(write, start);
    accept = accepted(write, start);

    // The home keeps a read of a line that the bridge owns until its
    // write-back by itself (H4), so it can let go of the read here.
    while (first(PORT_GRANT, line, start) == null && waited++ < HOLD) @(negedge env.axi_vif.clk);
    if (retried) env.home.release_credit_grant(line);
    else env.home.release_reads(line);

    wait_bursts(READ_ID, WRITE_ID, 2, start, accept.cycle + HANG_LIMIT - now(), where, done);
    if (!done) begin
      env.fail($sformatf("%s: %0d cycles after the AW of line %h, expected the device read of line %h, the device write of line %h and the write of line %h to have completed, because a write accepted after the AR does not delay it (Interface specification, section Read ordering point and replay). Seen: RLAST of ID %0h %s, %0d of 2 B of ID %0h, READ_DATA of line %h %s, ownership request of line %h %s, its write-back %s, device write of line %h %s (line events%s)",
                         where, HANG_LIMIT, line, line, device_line, line, READ_ID,
                         at(first_of_id(PORT_R_LAST, READ_ID, start)), count_of_id(PORT_B, WRITE_ID, start),
                         WRITE_ID, line, at(first(PORT_READ_DATA, line, start)), line,
                         at(first(PORT_WRITE_REQUEST, line, start)), at(first(PORT_WRITE_BACK, line, start)),
                         device_line, at(first(PORT_DEVICE_WRITE, device_line, start)), timeline(line, start)));
      env.conclude();
    end
    wait_quiet_bounded($sformatf("the end of %s", where));
    check_okay(PORT_R_LAST, READ_ID, start, where);
    check_okay(PORT_B, WRITE_ID, start, where);
  endtask
endclass

// READ BEHIND A YOUNGER WRITE OF ITS LINE
// A read of ID n to line X, then writes of ID n to Y and to X. The home
// answers reads after 30 cycles, grants X at once and grants Y only 400
// cycles later. The R of X must not wait for Y.
class iocb_test_read_behind_younger_own extends iocb_repair_test;
  localparam int Y_GRANT_DELAY = 400;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int ids[4] = '{1, 3, 5, 7};
    begin_test();
    foreach (ids[n]) own_case(ids[n], n % 2, (n >= 2) ? 2 : 0);
    finish_test("read_behind_younger_own");
  endtask

  task own_case(int id, bit partial, int gap);
    int            start = now();
    int            latency;
    int            bound;
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("read_behind_younger_own, ID %0h, partial %0d, gap %0d", id, partial, gap);
    iocb_axi_burst read = line_burst(0, id, read_line, 1);
    iocb_axi_burst held = line_burst(1, id, held_line, 1);
    iocb_axi_burst write = partial ? partial_write(id, read_line) : line_burst(1, id, read_line, 1);

    env.home.grant_line_at(held_line, now() + Y_GRANT_DELAY);
    env.send(read);
    wait_accepted(read, start);
    env.wait_cycles(gap);
    env.send(held);
    env.send(write);
    wait_read(read, start, 2 * Y_GRANT_DELAY, latency);
    wait_quiet_bounded($sformatf("the end of %s", where));

    // Request by cycle 4 of the AR (idle read latency), the home's read
    // latency, one line of beats and the margin of the other read tests.
    bound = REQUEST_BOUND + READ_LATENCY + line_beats() + READ_MARGIN;
    note_latency(latency);
    if (latency > bound)
      env.fail($sformatf("%s: RLAST of line %h came %s cycles after its AR, expected within %0d cycles (the home answers reads after %0d), because a write accepted after the AR does not delay it (Interface specification, section Read ordering point and replay). Ownership request of line %h %s, READ_DATA %s (line events%s)",
                         where, read_line, (latency == NEVER) ? $sformatf("no") : $sformatf("%0d", latency), bound,
                         READ_LATENCY, read_line, at(first(PORT_WRITE_REQUEST, read_line, start)),
                         at(first(PORT_READ_DATA, read_line, start)), timeline(read_line, start)));
    check_final_data(read, start, where);
  endtask
endclass

// WRITE OF A READ BURST'S LAST LINE
// A read burst of six lines of ID n, then writes of ID n to Y and to the
// burst's last line, sent at once. The write of the last line may be
// allocated before that line of the read, which is still being split. The
// home answers reads after 30 cycles, grants the last line at once and
// grants Y only 400 cycles later. The burst's R must not wait for Y.
class iocb_test_read_burst_younger_own extends iocb_repair_test;
  localparam int Y_GRANT_DELAY = 400;
  localparam int BURST_LINES = 6;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int ids[4] = '{2, 4, 6, 1};
    begin_test();
    foreach (ids[n]) burst_case(ids[n], n % 2);
    finish_test("read_burst_younger_own");
  endtask

  task burst_case(int id, bit partial);
    int            start = now();
    int            latency;
    int            bound;
    bit [41:0]     read_line = fresh(BURST_LINES);
    bit [41:0]     last_line = read_line + 42'(BURST_LINES - 1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("read_burst_younger_own, ID %0h, partial %0d", id, partial);
    iocb_axi_burst read = line_burst(0, id, read_line, BURST_LINES);
    iocb_axi_burst held = line_burst(1, id, held_line, 1);
    iocb_axi_burst write = partial ? partial_write(id, last_line) : line_burst(1, id, last_line, 1);

    env.home.grant_line_at(held_line, now() + Y_GRANT_DELAY);
    env.send(read);
    wait_accepted(read, start);
    env.send(held);
    env.send(write);
    wait_read(read, start, 2 * Y_GRANT_DELAY, latency);
    wait_quiet_bounded($sformatf("the end of %s", where));

    // The request of the last line leaves by the idle read latency plus one
    // cycle per earlier line of the split, then the home's read latency and
    // the beats of the whole burst.
    bound = REQUEST_BOUND + BURST_LINES + READ_LATENCY + BURST_LINES * line_beats() + READ_MARGIN;
    note_latency(latency);
    if (latency > bound)
      env.fail($sformatf("%s: RLAST of the burst at line %h came %s cycles after its AR, expected within %0d cycles (the home answers reads after %0d), because a write accepted after the AR does not delay it (Interface specification, section Read ordering point and replay). Ownership request of line %h %s, READ_DATA %s (line events%s)",
                         where, read_line, (latency == NEVER) ? $sformatf("no") : $sformatf("%0d", latency), bound,
                         READ_LATENCY, last_line, at(first(PORT_WRITE_REQUEST, last_line, start)),
                         at(first(PORT_READ_DATA, last_line, start)), timeline(last_line, start)));
    check_final_data(read, start, where);
  endtask
endclass

// OWNERSHIP AFTER THE ANSWER OF AN OLDER READ
// A read of line X waits at the home, then a write of X is accepted. The
// home lets the read go 60 cycles later. The write must not ask for
// ownership before the read's answer. Reads: same and other ID, a watched
// read behind a held write of its ID, CLEAN, INVALIDATE, a device read whose
// page turns coherent, a non-coherent region and a relaxed read.
class iocb_test_own_after_read_answer extends iocb_repair_test;
  localparam int HOLD = 60;
  localparam int NORMAL = 0;
  localparam int WATCHED = 1;
  localparam int CLEAN = 2;
  localparam int INVALIDATE = 3;
  localparam int DEVICE = 4;
  localparam int NONCOHERENT = 5;
  localparam int RELAXED = 6;

  int device_page;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.set_region(DEVICE_REGION, device_base, device_base + 48'hffff, IOCB_RTYPE_DEVICE);
    env.set_region(NONCOHERENT_REGION, noncoherent_base, noncoherent_base + 48'hfff, IOCB_RTYPE_NONCOHERENT);
    begin_test();
    answer_case(NORMAL, 3, 3, 0);
    answer_case(NORMAL, 3, 5, 1);
    answer_case(WATCHED, 1, 6, 0);
    answer_case(CLEAN, 4, 4, 0);
    answer_case(INVALIDATE, 4, 6, 1);
    answer_case(DEVICE, 4, 2, 0);
    answer_case(DEVICE, 4, 4, 1);
    answer_case(NONCOHERENT, 3, 5, 0);
    answer_case(RELAXED, 2, 2, 0);
  endtask

  static function string kind_name(int kind);
    case (kind)
      WATCHED: return "watched read";
      CLEAN: return "CLEAN";
      INVALIDATE: return "INVALIDATE";
      DEVICE: return "device read";
      NONCOHERENT: return "non-coherent read";
      RELAXED: return "relaxed read";
      default: return "read";
    endcase
  endfunction

  task answer_case(int kind, int read_id, int write_id, bit partial);
    int            start = now();
    bit [47:0]     page = device_base + 48'(device_page * 32'h1000);
    bit [41:0]     blocker;
    bit [41:0]     line;
    string         where;
    iocb_axi_burst read;
    iocb_axi_burst write;
    port_event     request;
    port_event     answer;
    port_event     own;

    case (kind)
      DEVICE: begin
        line = page >> 6;
        device_page++;
      end
      NONCOHERENT: line = noncoherent_base >> 6;
      default: line = fresh(1);
    endcase
    where = $sformatf("own_after_read_answer, %s of ID %0h, write of ID %0h, partial %0d", kind_name(kind), read_id,
                      write_id, partial);
    read = line_burst(0, read_id, line, 1);
    write = partial ? partial_write(write_id, line) : line_burst(1, write_id, line, 1);
    if (kind == CLEAN) read.opcode = IOCB_AXOP_CLEAN;
    if (kind == INVALIDATE) read.opcode = IOCB_AXOP_INVALIDATE;
    if (kind == RELAXED) read.relaxed = 1;

    // READ AT THE HOME
    if (kind == WATCHED) begin
      blocker = fresh(1);
      env.home.grant_line_at(blocker, NEVER);
      env.send(line_burst(1, read_id, blocker, 1));
      wait_port(PORT_WRITE_REQUEST, blocker, start, $sformatf("%s: the ownership request of line %h", where, blocker));
    end
    env.home.hold_reads(line);
    env.send(read);
    wait_port(PORT_READ_REQUEST, line, start, $sformatf("%s: the read request of line %h", where, line));
    request = first(PORT_READ_REQUEST, line, start);

    // LATER WRITE
    if (kind == DEVICE) begin
      env.set_region(OVERRIDE_REGION, page, page + 48'hfff, IOCB_RTYPE_COHERENT);
      env.wait_cycles(1);
    end
    env.send(write);
    wait_accepted(write, start);
    env.wait_cycles(HOLD);
    env.home.release_reads(line);
    if (kind == WATCHED) begin
      wait_write_back(line, start);
      release_grant(blocker);
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    answer = answer_to(request);
    own = first(PORT_WRITE_REQUEST, line, start);
    $display("%s: read request %0d, answer %0d, ownership request %0d", where, request.cycle,
             (answer == null) ? -1 : answer.cycle, (own == null) ? -1 : own.cycle);
    if (kind == WATCHED && request.opcode != IOCB_REQ_READ_WATCHED)
      env.fail($sformatf("%s: the read of line %h left with opcode %0d, so the stimulus is wrong", where, line,
                         request.opcode));
    if (answer == null)
      env.fail($sformatf("%s: no answer to the read request of line %h (line events%s)", where, line,
                         timeline(line, start)));
    else if (own == null)
      env.fail($sformatf("%s: the write of line %h never asked for ownership", where, line));
    else if (own.cycle <= answer.cycle)
      env.fail($sformatf("%s: the write of line %h asked for ownership in cycle %0d, expected after the answer to the older %s, which was sent in cycle %0d and answered in cycle %0d, because a write line asks for ownership only once every read of its line allocated before it has its answer (line events%s)",
                         where, line, own.cycle, kind_name(kind), request.cycle, answer.cycle, timeline(line, start)));
    check_okay(PORT_B, write_id, start, where);
  endtask
endclass

// WRITE BESIDE AN ANSWERED READ
// A write of ID 1 to line B is held at the home, so a read of ID 1 to line X
// waits for its ordering point. The home answers the read. A write of X from
// another ID must then ask for ownership and be written back while B is
// still held, because the read that waits only for its ordering point has
// its answer.
class iocb_test_own_not_behind_answered_read extends iocb_repair_test;
  localparam int WINDOW = 200;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int variant = 0; variant < 4; variant++) answered_case((variant < 2) ? 5 : 6, variant % 2);
  endtask

  task answered_case(int write_id, bit partial);
    int            start = now();
    int            waited = 0;
    bit [41:0]     blocker = fresh(1);
    bit [41:0]     line = fresh(1);
    string         where = $sformatf("own_not_behind_answered_read, write of ID %0h, partial %0d", write_id, partial);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    iocb_axi_burst write = partial ? partial_write(write_id, line) : line_burst(1, write_id, line, 1);
    port_event     request;
    port_event     data;
    port_event     accept;

    // ANSWERED READ BEFORE ITS ORDERING POINT
    env.home.grant_line_at(blocker, NEVER);
    env.send(line_burst(1, 1, blocker, 1));
    wait_port(PORT_WRITE_REQUEST, blocker, start, $sformatf("%s: the ownership request of line %h", where, blocker));
    env.send(read);
    wait_port(PORT_READ_DATA, line, start, $sformatf("%s: READ_DATA of line %h", where, line));
    request = first(PORT_READ_REQUEST, line, start);
    data = first(PORT_READ_DATA, line, start);
    if (request.opcode != IOCB_REQ_READ_WATCHED)
      env.fail($sformatf("%s: the read of line %h left with opcode %0d, so the stimulus is wrong", where, line,
                         request.opcode));

    // WRITE OF ANOTHER ID
    env.send(write);
    wait_accepted(write, start);
    accept = accepted(write, start);
    while (first(PORT_WRITE_BACK, line, start) == null && waited++ < WINDOW) @(negedge env.axi_vif.clk);
    if (first(PORT_WRITE_BACK, line, start) == null)
      env.fail($sformatf("%s: expected the ownership request and write-back of line %h while the write of line %h is held, because the older read of line %h had its READ_DATA in cycle %0d and waits only for its ordering point. Seen %0d cycles after the AW in cycle %0d: ownership request %s, GRANT %s, write-back never (line events%s)",
                         where, line, blocker, line, data.cycle, WINDOW, accept.cycle,
                         at(first(PORT_WRITE_REQUEST, line, start)), at(first(PORT_GRANT, line, start)),
                         timeline(line, start)));

    release_grant(blocker);
    wait_quiet_bounded($sformatf("the end of %s", where));
    check_okay(PORT_B, write_id, start, where);
  endtask
endclass

// WATCHED OPCODE AFTER A WAIT FOR A READ-LANE CREDIT
// The home gives one read-lane credit. A write of ID 2 to Y waits for its
// grant, and a read of ID 3 to Z takes the credit, whose return the home
// holds. A read of ID 2 to X then waits for the credit before its ordering
// point. Y is granted 20 cycles later and commits, and the credit comes
// back 60 or 10 cycles after that. X must leave as READ_ONCE. In the resend
// rounds the first READ_WATCHED of X is answered RETRY, and its CREDIT_GRANT
// comes before or after the commit of Y while the credit is held. The
// resend must be READ_ONCE as well.
class iocb_test_watched_after_credit extends iocb_repair_test;
  localparam int GRANT_DELAY = 20;
  localparam int READ_ID = 2;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.rreq_credits = 1;
  endfunction

  virtual task run();
    begin_test();
    for (int round = 0; round < 4; round++) credit_case(round % 2, (round < 2) ? 60 : 10);
    resend_case(1);
    resend_case(0);
  endtask

  function iocb_axi_burst held_write(bit [41:0] line, bit partial);
    env.home.grant_line_at(line, NEVER);
    return partial ? partial_write(READ_ID, line) : line_burst(1, READ_ID, line, 1);
  endfunction

  task commit_held(bit [41:0] line, int after, output port_event back);
    env.wait_cycles(GRANT_DELAY);
    release_grant(line);
    wait_write_back(line, after);
    back = first(PORT_WRITE_BACK, line, after);
  endtask

  function void check_once(port_event request, port_event back, bit [41:0] line, bit [41:0] held_line, string what,
                           string where);
    if (request == null || request.cycle <= back.cycle) begin
      env.fail($sformatf("%s: the %s of line %h left %s, not after the commit of line %h in cycle %0d, so the stimulus is wrong",
                         where, what, line, at(request), held_line, back.cycle));
      return;
    end
    if (request.opcode != IOCB_REQ_READ_ONCE)
      env.fail($sformatf("%s: the %s of line %h left with opcode %0d in cycle %0d, expected READ_ONCE (%0d), because its ordering point was reached with the write-back of line %h in cycle %0d and READ_WATCHED is used only before it (Interface specification, section Reads)",
                         where, what, line, request.opcode, request.cycle, IOCB_REQ_READ_ONCE, held_line, back.cycle));
  endfunction

  task credit_case(bit partial, int credit_delay);
    int            start = now();
    bit [41:0]     held_line = fresh(1);
    bit [41:0]     credit_line = fresh(1);
    bit [41:0]     line = fresh(1);
    string         where = $sformatf("watched_after_credit, partial %0d, credit %0d cycles after the commit", partial,
                                     credit_delay);
    port_event     back;

    env.send(held_write(held_line, partial));
    wait_port(PORT_WRITE_REQUEST, held_line, start, $sformatf("%s: the ownership request of line %h", where,
                                                              held_line));
    take_read_credit(credit_line, start, where);
    env.send(line_burst(0, READ_ID, line, 1));
    wait_port(PORT_AR, line, start, $sformatf("%s: the AR of line %h", where, line));

    commit_held(held_line, start, back);
    env.wait_cycles(credit_delay);
    env.home.release_credits(HOME_CHANNEL_RREQ);
    wait_port(PORT_READ_REQUEST, line, start, $sformatf("%s: the read request of line %h", where, line));
    wait_quiet_bounded($sformatf("the end of %s", where));

    check_once(first(PORT_READ_REQUEST, line, start), back, line, held_line, "read", where);
  endtask

  task resend_case(bit grant_first);
    int             start = now();
    bit [41:0]      held_line = fresh(1);
    bit [41:0]      credit_line = fresh(1);
    bit [41:0]      line = fresh(1);
    string          where = "watched_after_credit, resend, CREDIT_GRANT after the commit";
    port_event      back;
    port_event_list requests;

    if (grant_first) where = "watched_after_credit, resend, CREDIT_GRANT before the commit";
    env.send(held_write(held_line, 0));
    wait_port(PORT_WRITE_REQUEST, held_line, start, $sformatf("%s: the ownership request of line %h", where,
                                                              held_line));
    env.home.retry_next(line);
    env.home.hold_credit_grant(line);
    env.send(line_burst(0, READ_ID, line, 1));
    wait_port(PORT_RETRY, line, start, $sformatf("%s: the RETRY of line %h", where, line));
    take_read_credit(credit_line, start, where);

    if (grant_first) begin
      env.home.release_credit_grant(line);
      wait_port(PORT_CREDIT_GRANT, '0, start, $sformatf("%s: the CREDIT_GRANT", where));
      commit_held(held_line, start, back);
      env.wait_cycles(60);
    end else begin
      commit_held(held_line, start, back);
      env.wait_cycles(GRANT_DELAY);
      env.home.release_credit_grant(line);
      wait_port(PORT_CREDIT_GRANT, '0, start, $sformatf("%s: the CREDIT_GRANT", where));
      env.wait_cycles(40);
    end
    env.home.release_credits(HOME_CHANNEL_RREQ);
    wait_port(PORT_READ_REQUEST, line, start, $sformatf("%s: the resend of line %h", where, line), 2);
    wait_quiet_bounded($sformatf("the end of %s", where));

    requests = find(PORT_READ_REQUEST, line, start);
    if (requests[0].opcode != IOCB_REQ_READ_WATCHED || !requests[0].allow_retry || requests[1].allow_retry)
      env.fail($sformatf("%s: the requests of line %h were opcode %0d allow_retry %0d, then opcode %0d allow_retry %0d, so the stimulus is wrong",
                         where, line, requests[0].opcode, requests[0].allow_retry, requests[1].opcode,
                         requests[1].allow_retry));
    check_once(requests[1], back, line, held_line, "resend", where);
  endtask
endclass
