// Each case plans the cycles of two events from port events of earlier
// cases (acceptance lag, grant to write-back), so the distance between them
// follows the bridge when its pipeline changes. An offset that no attempt
// reaches fails the test.
//
// A request that must wait for a commit may leave in the cycle of the
// write-back. The home holds a request for a line that the bridge owns until
// the write-back arrives (H4), so the checks accept that cycle.
class iocb_sweep_test extends iocb_meeting_test;
  localparam int ATTEMPTS = 3;
  localparam int COMPLETION_BOUND = 400;

  bit [47:0] device_base = 48'h0000_3000_0000;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  bit [41:0] line_pool = 42'h0000_0100_0000;
  int        aw_lag = 1;
  int        ar_lag = 1;
  int        commit_delay = 3;          // GRANT to write-back, as measured
  int        reached[int];              // sweep * 1000 + offset

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 6;
    env.cfg.mem_latency_min = 4;
    env.cfg.mem_latency_max = 12;
    env.cfg.atomic_latency_min = 4;
    env.cfg.atomic_latency_max = 10;
    if (!$test$plusargs("WATCHDOG")) env.watchdog_cycles = 400000;
    wait_limit = 3000;
  endfunction

  // Lines that no earlier case touched, with a spare line between groups.
  // A group stays in one 4 KB page, so that a burst over it is legal.
  function bit [41:0] fresh(int count);
    bit [41:0] line;
    if (int'(line_pool[5:0]) + count > 64) line_pool = {line_pool[41:6], 6'h0} + 42'd64;
    line = line_pool;
    line_pool += 42'(count + 1);
    return line;
  endfunction

  function bit [41:0] device_line(int index);
    return (device_base >> 6) + 42'(index % 256);
  endfunction

  // PORT LOG BY ID
  function port_event first_from(port_event_e kind, bit [41:0] line, int id, int after);
    foreach (port_log[n])
      if (port_log[n].kind == kind && port_log[n].line == line && port_log[n].id == id && port_log[n].cycle >= after)
        return port_log[n];
    return null;
  endfunction

  function int count_of_id(port_event_e kind, int id, int after);
    int total = 0;
    foreach (port_log[n]) if (port_log[n].kind == kind && port_log[n].id == id && port_log[n].cycle >= after) total++;
    return total;
  endfunction

  function port_event accepted(iocb_axi_burst burst, int after);
    return first_from(burst.is_write ? PORT_AW : PORT_AR, burst.addr >> 6, burst.id, after);
  endfunction

  task wait_accepted(iocb_axi_burst burst, int after);
    int waited = 0;
    while (accepted(burst, after) == null) begin
      if (waited++ >= wait_limit) give_up($sformatf("the acceptance of %s", burst.describe()));
      @(negedge env.axi_vif.clk);
    end
  endtask

  // Returns 0 when fewer than total events of the ID came within the limit.
  task wait_id_count(port_event_e kind, int id, int after, int total, int limit, output bit seen);
    int waited = 0;
    while (count_of_id(kind, id, after) < total && waited < limit) begin
      waited++;
      @(negedge env.axi_vif.clk);
    end
    seen = count_of_id(kind, id, after) >= total;
  endtask

  // PLANNED ACCEPTANCE
  function int lag_of(iocb_axi_burst burst);
    return burst.is_write ? aw_lag : ar_lag;
  endfunction

  task send_at(iocb_axi_burst burst, int cycle);
    wait_until(cycle - lag_of(burst));
    env.send(burst);
  endtask

  task send_pair(iocb_axi_burst first_burst, int first_cycle, iocb_axi_burst second_burst, int second_cycle);
    if (second_cycle < first_cycle) begin
      send_at(second_burst, second_cycle);
      send_at(first_burst, first_cycle);
    end else begin
      send_at(first_burst, first_cycle);
      send_at(second_burst, second_cycle);
    end
  endtask

  // A lag above three cycles comes from a stall, not from the channel.
  function void note_lag(iocb_axi_burst burst, int planned, port_event accept);
    int lag;
    if (accept == null) return;
    lag = accept.cycle - planned + lag_of(burst);
    if (lag < 1 || lag > 3) return;
    if (burst.is_write) aw_lag = lag;
    else ar_lag = lag;
  endfunction

  function void note_commit_delay(port_event grant, port_event write_back);
    if (grant == null || write_back == null) return;
    if (write_back.cycle - grant.cycle >= 1 && write_back.cycle - grant.cycle <= 12)
      commit_delay = write_back.cycle - grant.cycle;
  endfunction

  function void check_sweep(string what, int sweep, int low, int high);
    for (int offset = low; offset <= high; offset++)
      if (!reached.exists(sweep * 1000 + offset))
        env.fail($sformatf("%s: offset %0d was never reached", what, offset));
  endfunction

  function int last_cycle_of(port_event_e kind, bit [41:0] lines[$], int after);
    int last = -1;
    foreach (lines[n]) begin
      port_event_list found = find(kind, lines[n], after);
      foreach (found[k]) if (found[k].cycle > last) last = found[k].cycle;
    end
    return last;
  endfunction

  function int first_cycle_of(port_event_e kind, bit [41:0] lines[$], int after);
    int earliest = NEVER;
    foreach (lines[n]) begin
      port_event found = first(kind, lines[n], after);
      if (found != null && found.cycle < earliest) earliest = found.cycle;
    end
    return earliest;
  endfunction

  task wait_requests(port_event_e kind, bit [41:0] lines[$], int after, string what);
    foreach (lines[n]) wait_port(kind, lines[n], after, what);
  endtask
endclass

// RETIRE AND ACCEPT
// Write A of stream 1 waits for its grant. The home grants it so that A
// commits from eight cycles before to eight cycles after the acceptance of
// B, which is the next write of stream 1 (another line), a read of ID 1 to
// A's line, or a write of ID 2 to A's line.
class iocb_test_sweep_retire extends iocb_sweep_test;
  localparam int NEXT_WRITE = 0;
  localparam int SAME_ID_READ = 1;
  localparam int OTHER_STREAM = 2;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int kind = NEXT_WRITE; kind <= OTHER_STREAM; kind++) begin
      for (int offset = -8; offset <= 8; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          retire_case(kind, offset, actual);
          if (actual == offset) break;
        end
      end
    end
    check_sweep("retire, next write of the stream", NEXT_WRITE, -8, 8);
    check_sweep("retire, read of the same ID", SAME_ID_READ, -8, 8);
    check_sweep("retire, write of another stream to the line", OTHER_STREAM, -8, 8);
  endtask

  task retire_case(int kind, int offset, output int actual);
    int             start = now();
    int             base;
    bit [41:0]      line = fresh(4);
    bit [41:0]      next_line = line + 2;
    string          where = $sformatf("retire, kind %0d, aimed at %0d", kind, offset);
    iocb_axi_burst  older = line_burst(1, 1, line, 1);
    iocb_axi_burst  younger;
    port_event      grant;
    port_event      accept;
    port_event_list backs;

    case (kind)
      NEXT_WRITE: younger = line_burst(1, 1, next_line, 1);
      SAME_ID_READ: younger = line_burst(0, 1, line, 1);
      default: younger = line_burst(1, 2, line, 1);
    endcase
    env.home.answer_line_at(line, NEVER);
    env.send(older);
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));
    base = now() + commit_delay + 12;
    env.home.answer_line_at(line, base - commit_delay);
    send_at(younger, base + offset);
    wait_quiet_bounded($sformatf("the end of %s", where));

    grant = first(PORT_GRANT, line, start);
    backs = find(PORT_WRITE_BACK, line, start);
    accept = accepted(younger, start);
    actual = NEVER;
    if (grant == null || backs.size() == 0 || accept == null) begin
      env.fail($sformatf("%s: the grant, the write-back or the acceptance is missing", where));
      return;
    end
    note_commit_delay(grant, backs[0]);
    note_lag(younger, base + offset, accept);
    actual = accept.cycle - backs[0].cycle;
    reached[kind * 1000 + actual]++;
    $display("sweep_retire: kind %0d, aimed at %0d, acceptance at the commit %0d", kind, offset, actual);

    case (kind)
      NEXT_WRITE: begin
        port_event next_back = first(PORT_WRITE_BACK, next_line, start);
        check_one_write_back(line, start, where);
        check_one_write_back(next_line, start, where);
        if (next_back != null && next_back.cycle <= backs[0].cycle)
          env.fail($sformatf("%s: younger write of the stream committed in cycle %0d, older in cycle %0d", where,
                             next_back.cycle, backs[0].cycle));
      end
      SAME_ID_READ: begin
        port_event request = first(PORT_READ_REQUEST, line, start);
        check_one_write_back(line, start, where);
        if (request == null || request.cycle < backs[0].cycle)
          env.fail($sformatf("%s: read of line %h sent in cycle %0d, older write of its ID committed in cycle %0d",
                             where, line, (request == null) ? -1 : request.cycle, backs[0].cycle));
      end
      default: begin
        port_event_list requests = find(PORT_WRITE_REQUEST, line, start);
        if (backs.size() != 2 || requests.size() != 2)
          env.fail($sformatf("%s: line %h asked for %0d times and written back %0d times, expected 2 and 2", where,
                             line, requests.size(), backs.size()));
        else if (requests[1].cycle < backs[0].cycle)
          env.fail($sformatf("%s: younger write of line %h asked for ownership in cycle %0d, older committed in cycle %0d",
                             where, line, requests[1].cycle, backs[0].cycle));
      end
    endcase
  endtask
endclass

// READ AND WRITE OF ONE LINE
// A write and a read of one line are accepted in one cycle or up to three
// cycles apart, with the same or another ID, relaxed or not, with or
// without ID-based ordering (the read then has another tag). The write's
// grant is held for a while. A read behind a write of its ID must be sent
// after the write commits and see its bytes. A read ahead of the write must
// complete while the write still waits.
class iocb_test_sweep_read_write extends iocb_sweep_test;
  localparam int GRANT_HOLD = 10;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int variant = 0; variant < 8; variant++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          read_write_case(variant, offset, actual);
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("read_write, same ID %0d, relaxed %0d, ID-based %0d", variant[0], variant[1], variant[2]),
                  variant, -3, 3);
    end
  endtask

  task read_write_case(int variant, int offset, output int actual);
    int            start = now();
    int            base;
    bit            same_id = variant[0];
    bit            relaxed = variant[1];
    bit            ido = variant[2];
    bit [41:0]     line = fresh(1);
    string         where = $sformatf("read_write, same ID %0d, relaxed %0d, ID-based %0d, aimed at %0d", same_id,
                                     relaxed, ido, offset);
    iocb_axi_burst write = line_burst(1, 1, line, 1);
    iocb_axi_burst read = line_burst(0, same_id ? 1 : 2, line, 1);
    port_event     write_accept;
    port_event     read_accept;
    port_event     write_back;
    port_event     request;

    if (offset % 2 != 0) write.fill(50);
    write.relaxed = relaxed;
    write.ido = ido;
    write.tag = 16'h0011;
    read.relaxed = relaxed;
    read.ido = ido;
    read.tag = ido ? 16'h0022 : 16'h0011;

    env.home.grant_line_at(line, NEVER);
    base = now() + 8;
    send_pair(write, base, read, base + offset);
    wait_accepted(write, start);
    wait_accepted(read, start);
    write_accept = accepted(write, start);
    read_accept = accepted(read, start);
    actual = read_accept.cycle - write_accept.cycle;
    note_lag(write, base, write_accept);
    note_lag(read, base + offset, read_accept);

    if (actual < 0) begin
      bit done;
      wait_id_count(PORT_R_LAST, read.id, start, 1, COMPLETION_BOUND, done);
      if (!done)
        env.fail($sformatf("%s: read of line %h, accepted before the write, did not complete while the write waited",
                           where, line));
      env.home.grant_line_at(line, now() + 1);
    end else begin
      env.home.grant_line_at(line, now() + GRANT_HOLD);
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    reached[variant * 1000 + actual]++;
    write_back = first(PORT_WRITE_BACK, line, start);
    request = first(PORT_READ_REQUEST, line, start);
    $display("sweep_read_write: same ID %0d, relaxed %0d, ID-based %0d, aimed at %0d, AR at AW %0d, request at commit %0d",
             same_id, relaxed, ido, offset, actual,
             (request != null && write_back != null) ? request.cycle - write_back.cycle : 0);
    check_one_write_back(line, start, where);
    if (request == null || write_back == null) begin
      env.fail($sformatf("%s: the read request or the write-back is missing", where));
      return;
    end
    if (actual >= 0 && same_id && request.cycle < write_back.cycle)
      env.fail($sformatf("%s: read sent in cycle %0d, older write of its ID to the line committed in cycle %0d", where,
                         request.cycle, write_back.cycle));
    if (actual < 0 && request.cycle >= write_back.cycle)
      env.fail($sformatf("%s: read accepted ahead of the write was sent in cycle %0d, after the write-back in cycle %0d",
                         where, request.cycle, write_back.cycle));
  endtask
endclass

// BARRIER AND DEVICE WRITES AT A STALLED TABLE
// Two-line writes of IDs 1 to 3 take every write tracker, and the home
// holds their grants. A barrier is accepted, then a device write, a device
// read, a write of ID 1, a second device write and a coherent read. The
// grants are let go from three cycles before to eight after the barrier's
// acceptance, all at once or one burst every third cycle.
class iocb_test_sweep_barrier_stall extends iocb_sweep_test;
  int device_index;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.mem_latency_min = 4;
    env.cfg.mem_latency_max = 8;
  endfunction

  virtual task run();
    no_backpressure();
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    start_monitor();
    for (int stagger = 0; stagger <= 3; stagger += 3) begin
      for (int offset = -3; offset <= 8; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          barrier_case(offset, stagger, actual);
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("barrier_stall, grants %0d cycles apart", stagger), stagger, -3, 8);
    end
  endtask

  task barrier_case(int offset, int stagger, output int actual);
    int            start = now();
    int            base;
    int            last_back;
    int            first_grant;
    string         where = $sformatf("barrier_stall, stagger %0d, aimed at %0d", stagger, offset);
    bit [41:0]     fill_lines[$];
    bit [41:0]     barrier_line = fresh(1);
    bit [41:0]     write_line = fresh(1);
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     device_write_line = device_line(device_index);
    bit [41:0]     device_read_line = device_line(device_index + 1);
    bit [41:0]     second_device_line = device_line(device_index + 2);
    iocb_axi_burst barrier = make_burst(1, 4, {barrier_line, 6'h0}, 0, full_size());
    iocb_axi_burst device_write = line_burst(1, 5, device_write_line, 1);
    iocb_axi_burst device_read = line_burst(0, 8, device_read_line, 1);
    iocb_axi_burst write = line_burst(1, 1, write_line, 1);
    iocb_axi_burst second_device = line_burst(1, 6, second_device_line, 1);
    iocb_axi_burst read = line_burst(0, 7, read_line, 1);
    port_event     barrier_accept;
    port_event     barrier_b;
    port_event     write_request;
    port_event     device_message;
    port_event     device_done;
    port_event     device_read_request;
    port_event     device_read_data;
    port_event     second_message;
    port_event     read_request;

    device_index += 3;
    barrier.opcode = IOCB_AXOP_BARRIER;

    // FILL
    for (int n = 0; n < env.write_trackers / 2; n++) begin
      bit [41:0] line = fresh(2);
      fill_lines.push_back(line);
      fill_lines.push_back(line + 1);
      env.home.answer_line_at(line, NEVER);
      env.home.answer_line_at(line + 1, NEVER);
      env.send(line_burst(1, 1 + n % 3, line, 2));
    end
    wait_requests(PORT_WRITE_REQUEST, fill_lines, start, "the ownership requests of the filling writes");

    // BARRIER AND WHAT FOLLOWS
    base = now() + 6;
    foreach (fill_lines[n]) env.home.answer_line_at(fill_lines[n], base + offset + (n / 2) * stagger);
    send_at(barrier, base);
    env.send(device_write);
    env.send(read);
    wait_accepted(device_write, start);
    env.send(device_read);
    wait_accepted(device_read, start);
    env.send(write);
    env.send(second_device);
    wait_quiet_bounded($sformatf("the end of %s", where));

    barrier_accept = accepted(barrier, start);
    note_lag(barrier, base, barrier_accept);
    first_grant = first_cycle_of(PORT_GRANT, fill_lines, start);
    last_back = last_cycle_of(PORT_WRITE_BACK, fill_lines, start);
    actual = NEVER;
    if (barrier_accept == null || first_grant == NEVER || last_back < 0) begin
      env.fail($sformatf("%s: the barrier's acceptance, a grant or a write-back is missing", where));
      return;
    end
    actual = first_grant - barrier_accept.cycle;
    reached[stagger * 1000 + actual]++;

    barrier_b = first_of_id(PORT_B, 4, start);
    write_request = first(PORT_WRITE_REQUEST, write_line, start);
    device_message = first(PORT_DEVICE_WRITE, device_write_line, start);
    device_done = first(PORT_COMPLETION, device_write_line, start);
    device_read_request = first(PORT_READ_REQUEST, device_read_line, start);
    device_read_data = first(PORT_READ_DATA, device_read_line, start);
    second_message = first(PORT_DEVICE_WRITE, second_device_line, start);
    read_request = first(PORT_READ_REQUEST, read_line, start);
    $display("sweep_barrier_stall: stagger %0d, aimed at %0d, first grant at the barrier %0d, last commit %0d, B %0d",
             stagger, offset, actual, last_back - barrier_accept.cycle,
             (barrier_b != null) ? barrier_b.cycle - barrier_accept.cycle : -1);
    if (barrier_b == null || write_request == null || device_message == null || device_done == null
        || device_read_request == null || device_read_data == null || second_message == null || read_request == null) begin
      env.fail($sformatf("%s: a B, request or device message is missing", where));
      return;
    end

    // BARRIER
    if (barrier_b.cycle < last_back)
      env.fail($sformatf("%s: barrier B in cycle %0d, last older write committed in cycle %0d", where, barrier_b.cycle,
                         last_back));
    if (write_request.cycle < last_back)
      env.fail($sformatf("%s: write after the barrier asked for ownership in cycle %0d, last older write committed in cycle %0d",
                         where, write_request.cycle, last_back));
    if (device_message.cycle < last_back || second_message.cycle < last_back)
      env.fail($sformatf("%s: device writes after the barrier sent in cycles %0d and %0d, last older write committed in cycle %0d",
                         where, device_message.cycle, second_message.cycle, last_back));
    if (offset >= 6 && read_request.cycle >= last_back)
      env.fail($sformatf("%s: coherent read after the barrier sent in cycle %0d, only after the barrier completed in cycle %0d",
                         where, read_request.cycle, last_back));

    // DEVICE ORDER
    if (device_read_request.cycle <= device_done.cycle)
      env.fail($sformatf("%s: device read sent in cycle %0d, older device write completed in cycle %0d", where,
                         device_read_request.cycle, device_done.cycle));
    if (second_message.cycle <= device_read_data.cycle)
      env.fail($sformatf("%s: second device write sent in cycle %0d, older device read answered in cycle %0d", where,
                         second_message.cycle, device_read_data.cycle));
  endtask
endclass

// READ FRONTIER AND WRITE LINKS
// On ID 3 a two-line write W1 (grants held) is accepted in cycle 0 and a
// one-line write W2 in cycle 1. Read R1 comes in cycle d and R2 in cycle
// d + 1, d from -3 to 3. One read goes to a line of the writes, and the
// other completes locally (FIXED, a bad WRAP length or unmapped). Reads
// accepted before W1 must complete while W1 waits, and the others must
// follow the writes accepted before them.
class iocb_test_sweep_frontier extends iocb_sweep_test;
  localparam int ID = 3;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int round = 0;
    no_backpressure();
    env.set_region(0, unmapped_base, unmapped_base + 48'h3fff, IOCB_RTYPE_UNMAPPED);
    env.wait_link();
    start_monitor();
    for (int local_first = 0; local_first < 2; local_first++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          frontier_case(round, offset, local_first, actual);
          round++;
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("frontier, local error read %s", local_first ? "first" : "last"), local_first, -3, 3);
    end
  endtask

  function iocb_axi_burst local_read(int id, int kind);
    iocb_axi_burst burst;
    case (kind % 3)
      0: begin
        burst = line_burst(0, id, fresh(1), 1);
        burst.burst = IOCB_BURST_FIXED;
      end
      1: begin
        burst = make_burst(0, id, {fresh(1), 6'h0}, 2, full_size(), IOCB_BURST_WRAP);
      end
      default: begin
        burst = line_burst(0, id, (unmapped_base >> 6) + 42'(kind % 64), 1);
      end
    endcase
    return burst;
  endfunction

  task frontier_case(int round, int offset, bit local_first, output int actual);
    int            start = now();
    int            base;
    int            early_reads = 0;
    bit [41:0]     first_line = fresh(2);
    bit [41:0]     second_line = fresh(1);
    string         where = $sformatf("frontier, local error read %s, aimed at %0d", local_first ? "first" : "last",
                                     offset);
    iocb_axi_burst first_write = line_burst(1, ID, first_line, 2);
    iocb_axi_burst second_write = line_burst(1, ID, second_line, 1);
    iocb_axi_burst first_read;
    iocb_axi_burst second_read;
    iocb_axi_burst order[$];
    int            cycles[$];
    port_event     first_accept;
    port_event     read_accept;
    port_event     back;

    if (local_first) begin
      first_read = local_read(ID, round);
      second_read = line_burst(0, ID, second_line, 1);
    end else begin
      first_read = line_burst(0, ID, first_line + 1, 1);
      second_read = local_read(ID, round);
    end
    env.home.grant_line_at(first_line, NEVER);
    env.home.grant_line_at(first_line + 1, NEVER);

    // PLANNED ORDER
    base = now() + 8;
    order = '{first_write, second_write, first_read, second_read};
    cycles = '{base, base + 1, base + offset, base + offset + 1};
    for (int step = 0; step < 4; step++) begin
      int pick = -1;
      foreach (order[n])
        if (order[n] != null && (pick < 0 || cycles[n] - lag_of(order[n]) < cycles[pick] - lag_of(order[pick])))
          pick = n;
      send_at(order[pick], cycles[pick]);
      order[pick] = null;
    end
    wait_accepted(first_write, start);
    wait_accepted(first_read, start);
    wait_accepted(second_read, start);
    first_accept = accepted(first_write, start);
    read_accept = accepted(first_read, start);
    actual = read_accept.cycle - first_accept.cycle;
    note_lag(first_write, base, first_accept);
    note_lag(first_read, base + offset, read_accept);
    if (read_accept.cycle < first_accept.cycle) early_reads++;
    if (accepted(second_read, start).cycle < first_accept.cycle) early_reads++;

    // READS AHEAD OF W1
    if (early_reads > 0) begin
      bit done;
      wait_id_count(PORT_R_LAST, ID, start, early_reads, COMPLETION_BOUND, done);
      if (!done)
        env.fail($sformatf("%s: %0d reads accepted before the held write did not complete while it waited", where,
                           early_reads));
      back = first(PORT_WRITE_BACK, first_line, start);
      if (back != null) env.fail($sformatf("%s: held write committed in cycle %0d", where, back.cycle));
    end
    env.home.grant_line_at(first_line, now() + 2);
    env.home.grant_line_at(first_line + 1, now() + 3);
    wait_quiet_bounded($sformatf("the end of %s", where));

    reached[int'(local_first) * 1000 + actual]++;
    $display("sweep_frontier: local error read %s, aimed at %0d, R1 at W1 %0d, %0d reads ahead of W1",
             local_first ? "first" : "last", offset, actual, early_reads);
    check_one_write_back(first_line, start, where);
    check_one_write_back(first_line + 1, start, where);
    check_one_write_back(second_line, start, where);

    // A READ BEHIND A WRITE OF ITS LINE
    begin
      iocb_axi_burst normal = local_first ? second_read : first_read;
      iocb_axi_burst write = local_first ? second_write : first_write;
      bit [41:0]     line = local_first ? second_line : first_line + 1;
      port_event     request = first(PORT_READ_REQUEST, line, start);
      port_event     write_back = first(PORT_WRITE_BACK, line, start);
      if (request == null || write_back == null)
        env.fail($sformatf("%s: the read request or the write-back of line %h is missing", where, line));
      else if (accepted(normal, start).cycle >= accepted(write, start).cycle && request.cycle < write_back.cycle)
        env.fail($sformatf("%s: read of line %h sent in cycle %0d, older write of its ID committed in cycle %0d",
                           where, line, request.cycle, write_back.cycle));
    end
  endtask
endclass

// ATOMIC BESIDE A READ BURST
// Two-line reads, held at the home, take all but two read trackers. A
// four-line read burst of ID 1 and an atomic of ID 1 or 2 (to a line of
// the burst or another line) are accepted up to four cycles apart. The held
// reads are let go one or ten cycles after both. The atomic's result comes
// from the reference model, and the burst and the atomic must both complete
// within a bound.
class iocb_test_sweep_atomic_reads extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int round = 0;
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int variant = 0; variant < 4; variant++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          atomic_case(round, variant, offset, actual);
          round++;
          if (actual == offset) break;
        end
      end
      check_sweep($sformatf("atomic_reads, same ID %0d, same line %0d", variant[0], variant[1]), variant, -4, 4);
    end
  endtask

  function iocb_axi_burst pick_atomic(int id, bit [41:0] line, int round);
    iocb_axi_burst atomic;
    case (round % 3)
      0: atomic = atomic_burst(id, {line, 6'(8 * (round % 8))}, IOCB_AXOP_ATOMIC_ADD, 3);
      1: atomic = atomic_burst(id, {line, 6'(4 * (round % 16))}, IOCB_AXOP_ATOMIC_SWAP, 2);
      default: begin
        atomic = atomic_burst(id, {line, 6'(8 * (round % 8))}, IOCB_AXOP_ATOMIC_CAS, 2);
        atomic.cas_match = round % 2;
      end
    endcase
    return atomic;
  endfunction

  task atomic_case(int round, int variant, int offset, output int actual);
    int            start = now();
    int            base;
    int            release_cycle;
    bit            same_id = variant[0];
    bit            same_line = variant[1];
    bit            done;
    bit [41:0]     fill_lines[$];
    bit [41:0]     burst_line = fresh(4);
    bit [41:0]     atomic_line = same_line ? burst_line + 2 : fresh(1);
    int            atomic_id = same_id ? 1 : 2;
    int            late = (round % 2 == 0) ? 1 : 10;
    string         where = $sformatf("atomic_reads, same ID %0d, same line %0d, aimed at %0d", same_id, same_line,
                                     offset);
    iocb_axi_burst reads = line_burst(0, 1, burst_line, 4);
    iocb_axi_burst atomic = pick_atomic(atomic_id, atomic_line, round);
    port_event     reads_accept;
    port_event     atomic_accept;

    // FILL
    for (int n = 0; n < (env.read_trackers - 2) / 2; n++) begin
      bit [41:0] line = fresh(2);
      fill_lines.push_back(line);
      fill_lines.push_back(line + 1);
      env.home.answer_line_at(line, NEVER);
      env.home.answer_line_at(line + 1, NEVER);
      env.send(line_burst(0, 3 + n % 10, line, 2));
    end
    wait_requests(PORT_READ_REQUEST, fill_lines, start, "the requests of the filling reads");

    // MEETING
    base = now() + 6;
    send_pair(reads, base, atomic, base + offset);
    wait_accepted(reads, start);
    wait_accepted(atomic, start);
    reads_accept = accepted(reads, start);
    atomic_accept = accepted(atomic, start);
    note_lag(reads, base, reads_accept);
    note_lag(atomic, base + offset, atomic_accept);
    actual = atomic_accept.cycle - reads_accept.cycle;
    release_cycle = ((reads_accept.cycle > atomic_accept.cycle) ? reads_accept.cycle : atomic_accept.cycle) + late;
    foreach (fill_lines[n]) env.home.answer_line_at(fill_lines[n], release_cycle);

    // NEITHER STARVES
    wait_id_count(PORT_R_LAST, 1, start, same_id ? 2 : 1, COMPLETION_BOUND + release_cycle - now(), done);
    if (!done) env.fail($sformatf("%s: the read burst did not complete within %0d cycles", where, COMPLETION_BOUND));
    if (!same_id) begin
      wait_id_count(PORT_R_LAST, 2, start, 1, COMPLETION_BOUND + release_cycle - now(), done);
      if (!done) env.fail($sformatf("%s: the atomic did not complete within %0d cycles", where, COMPLETION_BOUND));
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    reached[variant * 1000 + actual]++;
    $display("sweep_atomic_reads: same ID %0d, same line %0d, aimed at %0d, AW at AR %0d, release %0d after",
             same_id, same_line, offset, actual, late);
    if (first(PORT_ATOMIC, atomic_line, start) == null || first(PORT_ATOMIC_RESULT, atomic_line, start) == null)
      env.fail($sformatf("%s: the ATOMIC message or its result is missing", where));
  endtask
endclass

// RESET DURING THE SWEEPS
// Cases of the retire, read and atomic sweeps are cut by a reset from four
// cycles before to four after their meeting. An AW, an AR and an APB read
// of ID come in the first cycle after reset, and a clean case follows.
class iocb_test_sweep_reset extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int point = -4; point <= 4; point++) begin
      for (int kind = 0; kind < 4; kind++) begin
        reset_case(kind, point);
        clean_case(kind);
      end
    end
  endtask

  function iocb_axi_burst second_burst(int kind, bit [41:0] line);
    case (kind)
      0: return line_burst(1, 1, line + 2, 1);
      1: return line_burst(0, 1, line, 1);
      2: return line_burst(1, 2, line, 1);
      default: return atomic_burst(1, {line, 6'h0}, IOCB_AXOP_ATOMIC_ADD, 3);
    endcase
  endfunction

  task reset_case(int kind, int point);
    int            start = now();
    int            base;
    bit [41:0]     line = fresh(4);
    iocb_axi_burst older = line_burst(1, 1, line, 1);
    iocb_axi_burst younger = second_burst(kind, line);
    iocb_axi_burst reads = line_burst(0, 1, line + 1, 2);

    env.home.answer_line_at(line, NEVER);
    env.send(older);
    if (kind == 3) env.send(reads);
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));
    base = now() + commit_delay + 10;
    env.home.answer_line_at(line, base - commit_delay);
    if (point - 1 >= -lag_of(younger)) send_at(younger, base);
    wait_until(base + point - 1);
    reset_now($sformatf("reset, kind %0d, %0d cycles from the meeting", kind, point));
  endtask

  // Everything accepted and not answered is abandoned.
  task reset_now(string where);
    string         message;
    bit [31:0]     id_word;
    bit            apb_done = 0;
    iocb_axi_burst first_write = line_burst(1, 5, fresh(1), 1);
    iocb_axi_burst first_read = line_burst(0, 6, fresh(1), 1);

    env.reset_hold_begin();
    env.wait_cycles(2);
    env.master.forget();
    env.scoreboard.forget();
    env.wait_cycles(12);
    if (env.model.resync(message) > 0) env.fail({where, ": ", message});
    env.send(first_write);
    env.send(first_read);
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
    wait_quiet_bounded($sformatf("the first bursts after %s", where));
    wait (apb_done);
    if (first_write.accept_cycle != env.reset_done_cycle + 1 || first_read.accept_cycle != env.reset_done_cycle + 1)
      env.fail($sformatf("%s: AW and AR accepted in cycles %0d and %0d, first cycle after reset is %0d", where,
                         first_write.accept_cycle, first_read.accept_cycle, env.reset_done_cycle + 1));
    if (id_word != IOCB_BLOCK_ID)
      env.fail($sformatf("%s: APB read of ID in the first cycle after reset gave %h", where, id_word));
  endtask

  task clean_case(int kind);
    int             start = now();
    int             base;
    bit [41:0]      line = fresh(4);
    string          where = $sformatf("clean case of kind %0d after a reset", kind);
    iocb_axi_burst  older = line_burst(1, 1, line, 1);
    iocb_axi_burst  younger = second_burst(kind, line);
    port_event      grant;
    port_event_list backs;

    env.home.answer_line_at(line, NEVER);
    env.send(older);
    wait_port(PORT_WRITE_REQUEST, line, start, $sformatf("the ownership request of line %h", line));
    base = now() + commit_delay + 10;
    env.home.answer_line_at(line, base - commit_delay);
    send_at(younger, base);
    wait_quiet_bounded(where);
    grant = first(PORT_GRANT, line, start);
    backs = find(PORT_WRITE_BACK, line, start);
    if (grant == null || backs.size() == 0) begin
      env.fail($sformatf("%s: the grant or the write-back of line %h is missing", where, line));
      return;
    end
    note_commit_delay(grant, backs[0]);
  endtask
endclass

// ERROR LOG FIELDS
// Every error source in turn, then pairs of errors a few cycles apart. The
// log must hold the address, ID and tag of the failing request. Of two
// errors on one path the first is logged, and of two on different paths
// the log holds one of them whole.
class iocb_test_error_fields extends iocb_sweep_test;
  int counts_at_clear[IOCB_ERR_TYPES];

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    wait_limit = 5000;
  endfunction

  // REGISTERS
  task read_register(bit [11:0] offset, output bit [31:0] value);
    bit slverr;
    env.apb.transfer(1'b0, offset, 32'h0, value, slverr);
    if (slverr) env.fail($sformatf("read of offset %h gave PSLVERR", offset));
  endtask

  task write_register(bit [11:0] offset, bit [31:0] value);
    bit [31:0] unused;
    bit        slverr;
    env.apb.transfer(1'b1, offset, value, unused, slverr);
  endtask

  task clear_log();
    env.wait_cycles(8);
    write_register(IOCB_REG_INT_STATUS, 32'h3FF);
    write_register(IOCB_REG_ERR_INFO, 32'h8000_0000);
    foreach (counts_at_clear[kind]) counts_at_clear[kind] = env.model.expected_errors[kind];
  endtask

  task read_log(output bit [3:0] kind, output int id, output bit [47:0] addr, output bit [15:0] tag,
                output bit valid);
    bit [31:0] info;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] tag_word;
    env.wait_cycles(8);
    read_register(IOCB_REG_ERR_INFO, info);
    read_register(IOCB_REG_ERR_ADDR_LO, low);
    read_register(IOCB_REG_ERR_ADDR_HI, high);
    read_register(IOCB_REG_ERR_TAG, tag_word);
    kind = info[3:0];
    id = int'(info[23:8]);
    addr = {high[15:0], low};
    tag = tag_word[15:0];
    valid = info[31];
  endtask

  function string fields(bit [3:0] kind, int id, bit [47:0] addr, bit [15:0] tag);
    return $sformatf("type %0d ID %0h address %h tag %h", kind, id, addr, tag);
  endfunction

  task check_counts(string what);
    bit [31:0] status;
    env.wait_cycles(8);
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++) begin
      bit [31:0] value;
      read_register(IOCB_REG_ERR_COUNT + 12'(4 * kind), value);
      if (value != 32'(env.model.expected_errors[kind]))
        env.fail($sformatf("%s: ERR_COUNT %0d reads %0d, expected %0d", what, kind, value,
                           env.model.expected_errors[kind]));
    end
    read_register(IOCB_REG_INT_STATUS, status);
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      if (status[kind] != (env.model.expected_errors[kind] > counts_at_clear[kind]))
        env.fail($sformatf("%s: INT_STATUS bit %0d is %0d with %0d errors of that type since the clear", what, kind,
                           status[kind], env.model.expected_errors[kind] - counts_at_clear[kind]));
  endtask

  task expect_log(bit [3:0] kind, int id, bit [47:0] addr, bit [15:0] tag, string what);
    bit [3:0]  seen_kind;
    int        seen_id;
    bit [47:0] seen_addr;
    bit [15:0] seen_tag;
    bit        valid;
    read_log(seen_kind, seen_id, seen_addr, seen_tag, valid);
    if (!valid || seen_kind != kind || seen_id != id || seen_addr != addr || seen_tag != tag)
      env.fail($sformatf("%s: log holds %s (valid %0d), expected %s", what,
                         fields(seen_kind, seen_id, seen_addr, seen_tag), valid, fields(kind, id, addr, tag)));
    check_counts(what);
  endtask

  // With one_of set either error may be logged, but whole.
  task expect_first(bit [3:0] kinds[2], int ids[2], bit [47:0] addrs[2], bit [15:0] tags[2], int first_index,
                    bit one_of, string what);
    bit [3:0]  seen_kind;
    int        seen_id;
    bit [47:0] seen_addr;
    bit [15:0] seen_tag;
    bit        valid;
    bit        match[2];
    read_log(seen_kind, seen_id, seen_addr, seen_tag, valid);
    for (int n = 0; n < 2; n++)
      match[n] = valid && seen_kind == kinds[n] && seen_id == ids[n] && seen_addr == addrs[n] && seen_tag == tags[n];
    if (one_of ? !(match[0] || match[1]) : !match[first_index])
      env.fail($sformatf("%s: log holds %s (valid %0d), expected %s%s", what,
                         fields(seen_kind, seen_id, seen_addr, seen_tag), valid,
                         fields(kinds[first_index], ids[first_index], addrs[first_index], tags[first_index]),
                         one_of ? $sformatf(" or %s", fields(kinds[1 - first_index], ids[1 - first_index],
                                                              addrs[1 - first_index], tags[1 - first_index])) : ""));
    check_counts(what);
  endtask

  function iocb_axi_burst with_tag(iocb_axi_burst burst, bit [15:0] tag);
    burst.tag = tag;
    return burst;
  endfunction

  task inject_message(home_message snoop, home_message response);
    home_inject_set set = new();
    set.snoop = snoop;
    set.response = response;
    env.home.inject(set);
    while (env.home.inject_queue.size() > 0) @(posedge env.axi_vif.clk);
    env.model.expected_errors[IOCB_ERR_PROTOCOL]++;
  endtask

  virtual task run();
    no_backpressure();
    env.set_region(0, unmapped_base, unmapped_base + 48'h3fff, IOCB_RTYPE_UNMAPPED);
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    env.wait_link();
    start_monitor();
    single_sources();
    same_path_pairs(0);
    same_path_pairs(1);
    mixed_pairs();
    local_pairs();
  endtask

  // FRONT END, WRITE TRACKER, READ TRACKER, FABRIC PORT
  task single_sources();
    iocb_axi_burst burst;
    bit [41:0]     line;

    clear_log();
    burst = with_tag(make_burst(1, 3, unmapped_base + 48'h128, 0, 2), 16'h1234);
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNMAPPED, 3, burst.addr, 16'h1234, "unmapped write");

    clear_log();
    burst = with_tag(make_burst(0, 4, window(4) + 48'h3a4, 1, 2, IOCB_BURST_FIXED), 16'h4321);
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNSUPPORTED, 4, burst.addr, 16'h4321, "FIXED read");

    clear_log();
    burst = with_tag(make_burst(1, 5, window(5) + 48'h240, 2, 2, IOCB_BURST_WRAP), 16'h5555);
    send_and_wait(burst);
    expect_log(IOCB_ERR_UNSUPPORTED, 5, burst.addr, 16'h5555, "WRAP write of three beats");

    clear_log();
    line = fresh(2);
    env.inject_grant_error(line + 1, IOCB_FAB_NONEXISTENT);
    send_and_wait(with_tag(line_burst(1, 6, line, 2), 16'h0606));
    expect_log(IOCB_ERR_GRANT, 6, {line + 42'd1, 6'h0}, 16'h0606, "grant error on the second line");

    clear_log();
    line = fresh(1);
    burst = with_tag(line_burst(1, 7, line, 1), 16'h0707);
    burst.poison = 1;
    send_and_wait(burst);
    expect_log(IOCB_ERR_POISON_OUT, 7, {line, 6'h0}, 16'h0707, "write poisoned on AW");

    clear_log();
    send_and_wait(with_tag(make_burst(1, 8, {line, 6'h10}, 0, 2), 16'h0808));
    expect_log(IOCB_ERR_POISON_IN, 8, {line, 6'h0}, 16'h0808, "partial write granted poisoned data");

    clear_log();
    line = device_line(5);
    env.inject_completion_error(line, IOCB_FAB_PROTOCOL);
    send_and_wait(with_tag(line_burst(1, 9, line, 1), 16'h0909));
    expect_log(IOCB_ERR_COMPLETION, 9, {line, 6'h0}, 16'h0909, "device write completion error");

    clear_log();
    line = fresh(3);
    env.inject_read_error(line + 2, IOCB_FAB_DATA_ERROR);
    send_and_wait(with_tag(line_burst(0, 10, line, 3), 16'h0A0A));
    expect_log(IOCB_ERR_READ, 10, {line + 42'd2, 6'h0}, 16'h0A0A, "read data error on the third line");

    clear_log();
    line = fresh(1);
    env.inject_read_poison(line);
    send_and_wait(with_tag(line_burst(0, 11, line, 1), 16'h0B0B));
    expect_log(IOCB_ERR_POISON_IN, 11, {line, 6'h0}, 16'h0B0B, "poisoned read data");

    clear_log();
    line = fresh(1);
    env.inject_completion_error(line, IOCB_FAB_NONEXISTENT);
    burst = with_tag(line_burst(0, 12, line, 1), 16'h0C0C);
    burst.opcode = IOCB_AXOP_CLEAN;
    send_and_wait(burst);
    expect_log(IOCB_ERR_READ, 12, {line, 6'h0}, 16'h0C0C, "CLEAN completion error");

    clear_log();
    line = fresh(1);
    env.inject_atomic_error(line, IOCB_FAB_DATA_ERROR);
    send_and_wait(with_tag(atomic_burst(13, {line, 6'h18}, IOCB_AXOP_ATOMIC_ADD, 3), 16'h0D0D));
    expect_log(IOCB_ERR_READ, 13, {line, 6'h0}, 16'h0D0D, "atomic result error");

    // TIMEOUTS
    write_register(IOCB_REG_TIMEOUT, 1);
    clear_log();
    line = fresh(1);
    env.home.answer_line_at(line, NEVER);
    env.send(with_tag(line_burst(1, 14, line, 1), 16'h0E0E));
    env.wait_cycles(4 * 256);
    env.model.expected_errors[IOCB_ERR_WRITE_TIMEOUT]++;
    expect_log(IOCB_ERR_WRITE_TIMEOUT, 14, {line, 6'h0}, 16'h0E0E, "write timeout");
    env.home.answer_line_at(line, now() + 1);
    wait_quiet_bounded("the write after its timeout");

    clear_log();
    line = fresh(1);
    env.home.answer_line_at(line, NEVER);
    env.model.read_timeout[line] = 1;
    env.send(with_tag(line_burst(0, 15, line, 1), 16'h0F0F));
    env.wait_cycles(4 * 256);
    env.model.expected_errors[IOCB_ERR_READ_TIMEOUT]++;
    expect_log(IOCB_ERR_READ_TIMEOUT, 15, {line, 6'h0}, 16'h0F0F, "read timeout");
    env.home.answer_line_at(line, now() + 1);
    wait_quiet_bounded("the read after its timeout");
    env.wait_cycles(50);
    env.model.read_timeout.delete(line);
    write_register(IOCB_REG_TIMEOUT, 64);

    // PROTOCOL
    clear_log();
    line = 42'h0123_4567;
    begin
      home_message snoop = new();
      snoop.opcode = 4'hC;
      snoop.line = line;
      snoop.home = env.cfg.home_of(line);
      inject_message(snoop, null);
    end
    expect_log(IOCB_ERR_PROTOCOL, 0, {line, 6'h0}, 16'h0, "undefined snoop opcode");

    clear_log();
    begin
      home_message grant = new();
      grant.opcode = IOCB_RSP_GRANT;
      grant.txn = 9'h101;
      grant.home = 0;
      inject_message(null, grant);
    end
    expect_log(IOCB_ERR_PROTOCOL, 0, 48'h0, 16'h0, "GRANT to a read tracker");
  endtask

  // Two read data errors, or two grant errors, d cycles apart on one path.
  task same_path_pairs(bit grants);
    for (int offset = 1; offset <= 4; offset++) begin
      for (int swap = 0; swap < 2; swap++) begin
        int            start = now();
        int            base;
        int            first_index;
        bit [41:0]     lines[2];
        bit [3:0]      kinds[2];
        int            ids[2] = '{6 + swap, 8 + swap};
        bit [47:0]     addrs[2];
        bit [15:0]     tags[2] = '{16'hA000 + 16'(offset), 16'hB000 + 16'(offset)};
        port_event     answers[2];
        string         what = $sformatf("two %s errors %0d cycles apart", grants ? string'("grant") : string'("read data"),
                                        offset);

        if (swap) what = {what, ", second first"};
        clear_log();
        for (int n = 0; n < 2; n++) begin
          lines[n] = fresh(1);
          kinds[n] = grants ? IOCB_ERR_GRANT : IOCB_ERR_READ;
          addrs[n] = {lines[n], 6'h0};
          env.home.answer_line_at(lines[n], NEVER);
          if (grants) env.inject_grant_error(lines[n], IOCB_FAB_DATA_ERROR);
          else env.inject_read_error(lines[n], IOCB_FAB_NONEXISTENT);
          env.send(with_tag(line_burst(grants, ids[n], lines[n], 1), tags[n]));
        end
        for (int n = 0; n < 2; n++)
          wait_port(grants ? PORT_WRITE_REQUEST : PORT_READ_REQUEST, lines[n], start, {"the requests of ", what});
        base = now() + 16;
        env.home.answer_line_at(lines[swap], base);
        env.home.answer_line_at(lines[1 - swap], base + offset);
        wait_quiet_bounded(what);
        for (int n = 0; n < 2; n++) answers[n] = first(grants ? PORT_GRANT : PORT_READ_DATA, lines[n], start);
        if (answers[0] == null || answers[1] == null) begin
          env.fail($sformatf("%s: an answer is missing", what));
          continue;
        end
        if (answers[0].cycle == answers[1].cycle) begin
          env.fail($sformatf("%s: both answers came in cycle %0d", what, answers[0].cycle));
          continue;
        end
        first_index = (answers[0].cycle < answers[1].cycle) ? 0 : 1;
        $display("error_fields: %s, answers %0d cycles apart", what, answers[1 - first_index].cycle - answers[first_index].cycle);
        expect_first(kinds, ids, addrs, tags, first_index, 0, what);
      end
    end
  endtask

  // A grant error and a read data error from two cycles apart to two.
  task mixed_pairs();
    for (int offset = -2; offset <= 2; offset++) begin
      int            start = now();
      int            base;
      bit [41:0]     lines[2];
      bit [3:0]      kinds[2] = '{IOCB_ERR_GRANT, IOCB_ERR_READ};
      int            ids[2] = '{4, 5};
      bit [47:0]     addrs[2];
      bit [15:0]     tags[2] = '{16'hC000 + 16'(offset + 2), 16'hD000 + 16'(offset + 2)};
      port_event     grant;
      port_event     data;
      string         what = $sformatf("grant error and read data error, read %0d cycles after", offset);

      clear_log();
      for (int n = 0; n < 2; n++) begin
        lines[n] = fresh(1);
        addrs[n] = {lines[n], 6'h0};
        env.home.answer_line_at(lines[n], NEVER);
      end
      env.inject_grant_error(lines[0], IOCB_FAB_PROTOCOL);
      env.inject_read_error(lines[1], IOCB_FAB_DATA_ERROR);
      env.send(with_tag(line_burst(1, ids[0], lines[0], 1), tags[0]));
      env.send(with_tag(line_burst(0, ids[1], lines[1], 1), tags[1]));
      wait_port(PORT_WRITE_REQUEST, lines[0], start, {"the request of ", what});
      wait_port(PORT_READ_REQUEST, lines[1], start, {"the request of ", what});
      base = now() + 16;
      env.home.answer_line_at(lines[0], base);
      env.home.answer_line_at(lines[1], base + offset);
      wait_quiet_bounded(what);
      grant = first(PORT_GRANT, lines[0], start);
      data = first(PORT_READ_DATA, lines[1], start);
      if (grant != null && data != null)
        $display("error_fields: %s, read data at the grant %0d", what, data.cycle - grant.cycle);
      expect_first(kinds, ids, addrs, tags, 0, 1, what);
    end
  endtask

  // Local errors on AW and AR from two cycles apart to two. In one cycle the
  // AW error is logged.
  task local_pairs();
    for (int offset = -2; offset <= 2; offset++) begin
      for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
        int            start = now();
        int            base;
        int            actual;
        bit [3:0]      kinds[2] = '{IOCB_ERR_UNSUPPORTED, IOCB_ERR_UNMAPPED};
        int            ids[2] = '{2, 3};
        bit [47:0]     addrs[2];
        bit [15:0]     tags[2] = '{16'hE000 + 16'(offset + 2), 16'hF000 + 16'(offset + 2)};
        iocb_axi_burst write = with_tag(make_burst(1, ids[0], {fresh(1), 6'h08}, 1, 2, IOCB_BURST_FIXED), tags[0]);
        iocb_axi_burst read = with_tag(make_burst(0, ids[1], unmapped_base + 48'(64 * (offset + 2)) + 48'h4, 0, 2),
                                     tags[1]);
        port_event     write_accept;
        port_event     read_accept;
        string         what = $sformatf("AW and AR local errors, AR aimed %0d cycles after", offset);

        clear_log();
        addrs[0] = write.addr;
        addrs[1] = read.addr;
        base = now() + 4;
        send_pair(write, base, read, base + offset);
        wait_quiet_bounded(what);
        write_accept = accepted(write, start);
        read_accept = accepted(read, start);
        if (write_accept == null || read_accept == null) begin
          env.fail($sformatf("%s: an acceptance is missing", what));
          break;
        end
        note_lag(write, base, write_accept);
        note_lag(read, base + offset, read_accept);
        actual = read_accept.cycle - write_accept.cycle;
        reached[actual]++;
        $display("error_fields: %s, AR at AW %0d", what, actual);
        expect_first(kinds, ids, addrs, tags, (actual >= 0) ? 0 : 1, 0, what);
        if (actual == offset) break;
      end
    end
    check_sweep("error_fields, AW and AR local errors", 0, -2, 2);
  endtask
endclass

// STREAM LISTS WITH MIXED ID-BASED ORDERING
// Four ordered writes of ID 0 to four lines: W1 tag 1 with ID-based
// ordering, W2 tag 2 without, W3 tag 3 with, W4 tag 3 without. The home
// grants W3 and W4 after about 90 cycles and W1 and W2 after about 150.
// W4 waits on the ID list, so it must commit after W1, W2 and W3, and a CPU
// that sees W4 must see the other three. W3 waits only on its tag and may
// pass W1 and W2.
class iocb_test_order_ido_lists extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int round = 0; round < 4; round++) ido_case(round);
  endtask

  task ido_case(int round);
    int            start = now();
    bit [41:0]     lines[4];
    bit [15:0]     tags[4] = '{16'h0001, 16'h0002, 16'h0003, 16'h0003};
    bit            ido[4] = '{1, 0, 1, 0};
    int            grants[4] = '{150, 150, 90, 90};
    string         where = $sformatf("ido_lists, round %0d", round);
    iocb_axi_burst writes[4];
    port_event     backs[4];

    for (int n = 0; n < 4; n++) begin
      lines[n] = fresh(1);
      env.home.answer_line_at(lines[n], start + grants[n] + int'($urandom_range(4, 0)));
      writes[n] = line_burst(1, 0, lines[n], 1);
      if (round % 2 == 1) writes[n].fill(70);
      writes[n].tag = tags[n];
      writes[n].ido = ido[n];
      env.send(writes[n]);
    end
    wait_write_back(lines[3], start);

    // OBSERVER
    for (int n = 0; n < 3; n++) begin
      bit [511:0] seen;
      bit [511:0] expected;
      bit         poison;
      env.cpu[0].read_line(lines[n], seen);
      env.model.version(lines[n], env.model.versions(lines[n]), expected, poison);
      if (seen != expected)
        env.fail($sformatf("%s: a CPU saw W4 but not W%0d on line %h", where, n + 1, lines[n]));
    end
    wait_quiet_bounded($sformatf("the end of %s", where));

    for (int n = 0; n < 4; n++) begin
      backs[n] = first(PORT_WRITE_BACK, lines[n], start);
      if (backs[n] == null) begin
        env.fail($sformatf("%s: W%0d was never written back", where, n + 1));
        return;
      end
    end
    $display("order_ido_lists: round %0d, write-backs of W1 to W4 in cycles %0d %0d %0d %0d", round,
             backs[0].cycle - start, backs[1].cycle - start, backs[2].cycle - start, backs[3].cycle - start);
    for (int n = 0; n < 3; n++)
      if (backs[3].cycle <= backs[n].cycle)
        env.fail($sformatf("%s: W4 committed in cycle %0d, W%0d in cycle %0d", where, backs[3].cycle, n + 1,
                           backs[n].cycle));
    if (backs[1].cycle <= backs[0].cycle)
      env.fail($sformatf("%s: W2 committed in cycle %0d, W1 in cycle %0d", where, backs[1].cycle, backs[0].cycle));
  endtask
endclass

// BARRIER FIRST AND AFTER IDLE
// A barrier is the first write after reset, and again after a further
// reset. Then a barrier comes after 2,000 idle cycles since the last write
// retired. Each barrier must complete and the writes behind it must flow.
class iocb_test_barrier_first_idle extends iocb_sweep_test;
  localparam int BARRIER_BOUND = 200;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    barrier_case("first write after reset");
    env.wait_link();
    start_monitor();
    env.reset_bridge(8);
    barrier_case("first write after a second reset");
    env.wait_cycles(2000);
    barrier_case("after 2,000 idle cycles");
    env.wait_cycles(2000);
    barrier_case("again after 2,000 idle cycles");
  endtask

  task barrier_case(string where);
    bit [41:0]     line = fresh(3);
    iocb_axi_burst barrier = make_burst(1, 2, {line, 6'h0}, 0, full_size());
    int            waited = 0;

    barrier.opcode = IOCB_AXOP_BARRIER;
    env.send(barrier);
    env.send(line_burst(1, 1, line + 1, 1));
    env.send(line_burst(1, 3, line + 2, 1));
    env.send(line_burst(0, 4, line + 1, 1));
    while (!barrier.done && waited < BARRIER_BOUND + 1000) begin
      waited++;
      @(posedge env.axi_vif.clk);
    end
    if (!barrier.done) env.fail($sformatf("barrier, %s: no B", where));
    wait_quiet_bounded($sformatf("the writes behind the barrier, %s", where));
    $display("barrier_first_idle: barrier, %s, answered after %0d cycles", where, waited);
  endtask
endclass

// BARRIER AND READ OF ONE LINE
// A barrier of ID 2 and a read of ID 3 to the same line are accepted in one
// cycle, and no write follows for 300 cycles. The read must complete on its
// own. Then a write of the line comes. One round has an older write of the
// line still waiting for its grant when the two arrive.
class iocb_test_barrier_read_line extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int round = 0; round < 6; round++) read_case(round);
  endtask

  task read_case(int round);
    int            start = now();
    int            base;
    bit            older_write = round % 2;
    bit            done;
    bit [41:0]     line = fresh(1);
    string         where = $sformatf("barrier_read_line, round %0d", round);
    iocb_axi_burst barrier = make_burst(1, 2, {line, 6'h0}, 0, full_size());
    iocb_axi_burst read = line_burst(0, 3, line, 1);
    port_event     barrier_accept;
    port_event     read_accept;

    barrier.opcode = IOCB_AXOP_BARRIER;
    if (older_write) begin
      env.home.grant_line_at(line, now() + 40);
      env.send(line_burst(1, 5, line, 1));
      wait_port(PORT_WRITE_REQUEST, line, start, "the ownership request of the older write");
    end
    base = now() + 4;
    send_pair(barrier, base, read, base);
    wait_accepted(barrier, start);
    wait_accepted(read, start);
    barrier_accept = accepted(barrier, start);
    read_accept = accepted(read, start);
    note_lag(barrier, base, barrier_accept);
    note_lag(read, base, read_accept);
    if (barrier_accept.cycle != read_accept.cycle)
      $display("barrier_read_line: round %0d, barrier and read accepted %0d cycles apart", round,
               read_accept.cycle - barrier_accept.cycle);
    wait_id_count(PORT_R_LAST, 3, start, 1, 300, done);
    if (!done) env.fail($sformatf("%s: the read did not complete within 300 cycles with no later write", where));
    env.wait_cycles(20);
    env.send(line_burst(1, 4, line, 1));
    wait_quiet_bounded($sformatf("the end of %s", where));
  endtask
endclass

// WRITE THEN READ OF ANOTHER ID
// A write of ID 0 and a read of ID 1 to one line, the read accepted zero to
// four cycles after the write, with the write's grant held ten cycles. Which
// data the read returns is free, since it depends on which line was
// allocated first, so the scoreboard checks it against the allowed
// versions and the read must complete.
class iocb_test_write_read_other_id extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = 0; offset <= 4; offset++) begin
        for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
          int actual;
          other_id_case(offset, pass == 1, actual);
          if (actual == offset) break;
        end
      end
    end
    check_sweep("write_read_other_id", 0, 0, 4);
  endtask

  task other_id_case(int offset, bit partial, output int actual);
    int            start = now();
    int            base;
    bit            done;
    bit [41:0]     line = fresh(1);
    string         where = $sformatf("write_read_other_id, aimed at %0d", offset);
    iocb_axi_burst write = line_burst(1, 0, line, 1);
    iocb_axi_burst read = line_burst(0, 1, line, 1);
    port_event     write_accept;
    port_event     read_accept;

    if (partial) write.fill(60);
    env.home.grant_line_at(line, NEVER);
    base = now() + 8;
    send_pair(write, base, read, base + offset);
    wait_accepted(write, start);
    wait_accepted(read, start);
    write_accept = accepted(write, start);
    read_accept = accepted(read, start);
    note_lag(write, base, write_accept);
    note_lag(read, base + offset, read_accept);
    actual = read_accept.cycle - write_accept.cycle;
    env.home.grant_line_at(line, now() + 10);
    wait_id_count(PORT_R_LAST, 1, start, 1, COMPLETION_BOUND, done);
    if (!done) env.fail($sformatf("%s: the read did not complete", where));
    wait_quiet_bounded($sformatf("the end of %s", where));
    reached[actual]++;
    check_one_write_back(line, start, where);
    $display("write_read_other_id: aimed at %0d, AR at AW %0d", offset, actual);
  endtask
endclass

// READ AHEAD OF A GRANTED YOUNGER WRITE
// A read of ID 3 to line X, then a write of ID 3 to line Y whose grant is
// held and a write of ID 3 to line X. The home answers ownership in two
// cycles and reads in sixty, so the write of X is granted while the read
// of X is outstanding, and the home then holds the read (H4). Both writes
// were accepted after the read, so the read must complete while the grant
// of Y is held.
class iocb_test_read_younger_grant extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.own_latency_min = 2;
    env.cfg.own_latency_max = 2;
    env.cfg.mem_latency_min = 60;
    env.cfg.mem_latency_max = 60;
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int gap = 0; gap <= 4; gap++) younger_case(gap);
  endtask

  task younger_case(int gap);
    int            start = now();
    bit            done;
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("read_younger_grant, writes %0d cycles after the read", gap);
    iocb_axi_burst read = line_burst(0, 3, read_line, 1);

    env.home.grant_line_at(held_line, NEVER);
    env.send(read);
    wait_accepted(read, start);
    env.wait_cycles(gap);
    env.send(line_burst(1, 3, held_line, 1));
    env.send(line_burst(1, 3, read_line, 1));
    wait_id_count(PORT_R_LAST, 3, start, 1, COMPLETION_BOUND, done);
    if (!done)
      env.fail($sformatf("%s: the read waited for the held write accepted after it", where));
    env.home.grant_line_at(held_line, now() + 1);
    wait_quiet_bounded($sformatf("the end of %s", where));
  endtask
endclass

// CHAINED RETIRE AND A NEW WRITE OF THE LINE
// Writes A (line 1) and B (line 2) of ID 1 are granted, A late, so B
// commits through the chain in the cycle after A. Write C of ID 1 to line 2
// is accepted from six cycles before to six cycles after A's commit. B
// leaves the lists while A's leave registers are still in use, and C is
// linked behind B or behind what B leaves. C must commit after B, and ask
// for line 2 only after B's commit.
class iocb_test_sweep_leave_link extends iocb_sweep_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    for (int offset = -6; offset <= 6; offset++) begin
      for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
        int actual;
        leave_case(offset, actual);
        if (actual == offset) break;
      end
    end
    check_sweep("leave_link", 0, -6, 6);
  endtask

  task leave_case(int offset, output int actual);
    int             start = now();
    int             base;
    bit [41:0]      first_line = fresh(3);
    bit [41:0]      second_line = first_line + 2;
    string          where = $sformatf("leave_link, aimed at %0d", offset);
    iocb_axi_burst  first_write = line_burst(1, 1, first_line, 1);
    iocb_axi_burst  second_write = line_burst(1, 1, second_line, 1);
    iocb_axi_burst  third_write = line_burst(1, 1, second_line, 1);
    port_event      grant;
    port_event      first_back;
    port_event      accept;
    port_event_list accepts;
    port_event_list second_backs;
    port_event_list requests;

    env.home.answer_line_at(first_line, NEVER);
    env.send(first_write);
    env.send(second_write);
    wait_port(PORT_WRITE_REQUEST, first_line, start, $sformatf("the ownership request of line %h", first_line));
    wait_port(PORT_GRANT, second_line, start, $sformatf("the grant of line %h", second_line));
    base = now() + commit_delay + 12;
    env.home.answer_line_at(first_line, base - commit_delay);
    send_at(third_write, base + offset);
    wait_quiet_bounded($sformatf("the end of %s", where));

    grant = first(PORT_GRANT, first_line, start);
    first_back = first(PORT_WRITE_BACK, first_line, start);
    second_backs = find(PORT_WRITE_BACK, second_line, start);
    requests = find(PORT_WRITE_REQUEST, second_line, start);
    accepts = find(PORT_AW, second_line, start);
    accept = (accepts.size() == 2) ? accepts[1] : null;
    actual = NEVER;
    if (first_back == null || accept == null) begin
      env.fail($sformatf("%s: the first write-back or the acceptance of the third write is missing", where));
      return;
    end
    note_commit_delay(grant, first_back);
    note_lag(third_write, base + offset, accept);
    actual = accept.cycle - first_back.cycle;
    reached[actual]++;
    $display("leave_link: aimed at %0d, acceptance at the first commit %0d", offset, actual);

    check_one_write_back(first_line, start, where);
    if (second_backs.size() != 2 || requests.size() != 2) begin
      env.fail($sformatf("%s: line %h asked for %0d times and written back %0d times, expected 2 and 2", where,
                         second_line, requests.size(), second_backs.size()));
      return;
    end
    if (second_backs[0].cycle <= first_back.cycle)
      env.fail($sformatf("%s: second write committed in cycle %0d, first in cycle %0d", where,
                         second_backs[0].cycle, first_back.cycle));
    if (requests[1].cycle < second_backs[0].cycle)
      env.fail($sformatf("%s: third write asked for line %h in cycle %0d, second committed in cycle %0d", where,
                         second_line, requests[1].cycle, second_backs[0].cycle));
  endtask
endclass

// ERROR LINES AND THE READ ORDERING POINT
// A read of ID 3 meets a write whose grant the home holds. Its first line
// gets DATA_ERROR, NONEXISTENT or PROTOCOL on READ_DATA (also as a device
// read), poison under CTRL.POISON_SLVERR, or an error code on the
// COMPLETION of a CLEAN or an INVALIDATE. A second line, in half of the
// cases, is clean. The write is older and on the read's list (ID list, the
// same line, or the ID-and-tag list), or it is not on the read's list at all
// (relaxed read, another tag under ID-based ordering, another ID). No R beat
// of an ordered read may be valid before the write-back, and a read of the
// write's line, a maintenance request and a device read may not be sent
// before it. An unordered read must end while the write still waits.
class iocb_test_read_error_order extends iocb_sweep_test;
  localparam int HOLD = 40;
  localparam int READ_ID = 3;

  int watch_id = -1;
  int first_r_valid;
  int device_index;
  int ordered_cases;
  int unordered_cases;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task r_monitor();
    forever begin
      @(negedge env.axi_vif.clk);
      if (watch_id >= 0 && env.axi_vif.rvalid && int'(env.axi_vif.rid) == watch_id && first_r_valid < 0)
        first_r_valid = now();
    end
  endtask

  static function string error_name(int error);
    case (error)
      0: return "DATA_ERROR";
      1: return "NONEXISTENT";
      2: return "PROTOCOL";
      3: return "poison under POISON_SLVERR";
      4: return "CLEAN with a COMPLETION error";
      5: return "INVALIDATE with a COMPLETION error";
      default: return "device read with an error code";
    endcase
  endfunction

  static function string relation_name(int relation, int variant);
    case (relation)
      0: return "write of the ID to another line";
      1: return "write of the ID to the line";
      2: return "write of the ID and tag to another line";
      default: case (variant)
        0: return "relaxed read";
        1: return "write of the ID on another tag";
        default: return "write of another ID";
      endcase
    endcase
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    start_monitor();
    env.scoreboard.order_all_lines = 1;
    env.set_region(1, device_base, device_base + 48'h3fff, IOCB_RTYPE_DEVICE);
    fork
      r_monitor();
    join_none

    for (int pass = 0; pass < 2; pass++) begin
      for (int error = 0; error < 7; error++) begin
        if (error == 3) env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b1);
        for (int relation = 0; relation < 4; relation++)
          for (int variant = 0; variant < 2; variant++) begin
            // A write to a device line is a device write, which holds no grant.
            if (error == 6 && relation == 1) continue;
            if (pass == 1) random_backpressure();
            error_case(error, relation, (relation == 3) ? (variant + pass + error) % 3 : variant, 1 + variant);
            no_backpressure();
          end
        if (error == 3) env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b0);
      end
    end
    watch_id = -1;
    $display("read_error_order: %0d ordered and %0d unordered reads with an error line", ordered_cases,
             unordered_cases);
  endtask

  task error_case(int error, int relation, int variant, int lines);
    int            start = now();
    bit [41:0]     group = fresh(3);
    bit            device = (error == 6);
    bit [41:0]     line = device ? device_line(device_index) : group + 1;
    bit [41:0]     write_line = (relation == 1) ? line : group;
    bit [1:0]      code = 2'(1 + (error + relation + variant) % 3);
    bit            maintenance = (error == 4 || error == 5);
    iocb_axi_burst write;
    iocb_axi_burst read;
    port_event     write_back;
    port_event     request;
    string         where;

    // INJECTION
    case (error)
      0, 1, 2: env.inject_read_error(line, 2'(error + 1));
      3: env.inject_read_poison(line);
      4, 5: env.inject_completion_error(line, code);
      default: begin
        env.inject_read_error(line, code);
        device_index += 3;
      end
    endcase

    // STREAMS
    write = line_burst(1, (relation == 3 && variant == 2) ? 5 : READ_ID, write_line, 1);
    read = line_burst(0, READ_ID, line, lines);
    if (maintenance) read.opcode = (error == 4) ? IOCB_AXOP_CLEAN : IOCB_AXOP_INVALIDATE;
    write.tag = 16'h0002;
    read.tag = 16'h0002;
    case (relation)
      0: begin
        write.ido = 1;
        write.tag = 16'h0001;
      end
      2: read.ido = 1;
      3: begin
        read.relaxed = (variant == 0);
        read.ido = (variant == 1);
        write.tag = 16'h0001;
      end
      default: ;
    endcase
    where = $sformatf("%s, %s, %0d lines", error_name(error), relation_name(relation, variant), lines);

    // WRITE WAITS FOR ITS GRANT
    env.home.grant_line_at(write_line, NEVER);
    env.send(write);
    wait_port(PORT_WRITE_REQUEST, write_line, start, $sformatf("%s: the ownership request", where));
    first_r_valid = -1;
    watch_id = READ_ID;
    env.send(read);
    wait_accepted(read, start);

    if (relation == 3) begin
      bit done;
      wait_id_count(PORT_R_LAST, READ_ID, start, 1, COMPLETION_BOUND, done);
      if (!done)
        env.fail($sformatf("%s: the read, which is not ordered after the write, did not end while the write waited",
                           where));
      env.home.grant_line_at(write_line, now() + 1);
      wait_quiet_bounded($sformatf("the end of %s", where));
      unordered_cases++;
      return;
    end

    // ORDERED READ
    if (relation != 1 && !maintenance && !device)
      wait_port(PORT_READ_DATA, line, start, $sformatf("%s: the READ_DATA of the error line", where));
    env.wait_cycles(HOLD);
    if (first_r_valid >= 0)
      env.fail($sformatf("%s: RVALID in cycle %0d while the older write of line %h waits for its grant", where,
                         first_r_valid, write_line));
    request = first(PORT_READ_REQUEST, line, start);
    if ((relation == 1 || maintenance || device) && request != null)
      env.fail($sformatf("%s: line %h requested in cycle %0d while the older write waits for its grant", where, line,
                         request.cycle));
    env.home.grant_line_at(write_line, now() + 1);
    wait_quiet_bounded($sformatf("the end of %s", where));

    write_back = first(PORT_WRITE_BACK, write_line, start);
    request = first(PORT_READ_REQUEST, line, start);
    check_one_write_back(write_line, start, where);
    if (write_back == null || request == null) begin
      env.fail($sformatf("%s: the write-back or the read request is missing", where));
      return;
    end
    if (first_r_valid < write_back.cycle)
      env.fail($sformatf("%s: RVALID in cycle %0d, the older write committed in cycle %0d", where, first_r_valid,
                         write_back.cycle));
    if ((relation == 1 || maintenance || device) && request.cycle < write_back.cycle)
      env.fail($sformatf("%s: line %h requested in cycle %0d, the older write committed in cycle %0d", where, line,
                         request.cycle, write_back.cycle));
    ordered_cases++;
  endtask
endclass
