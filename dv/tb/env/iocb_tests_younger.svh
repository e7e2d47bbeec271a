class iocb_younger_test extends iocb_sweep_test;
  // Reads take exactly MEMORY_LATENCY and grants OWN_LATENCY, so a later
  // write of a read's line is granted while the read is still at the home,
  // and a hold of the read there (H4) shows in its latency.
  localparam int MEMORY_LATENCY = 60;
  localparam int OWN_LATENCY = 2;
  localparam int REQUEST_BOUND = 4;     // idle AR handshake to the read request
  localparam int READ_MARGIN = 24;
  localparam int WRITE_MARGIN = 40;
  localparam int HOLD = 300;            // grant hold of the blocking write

  int latency_worst;
  int latency_count;
  int latency_total;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    env.cfg.own_latency_min = OWN_LATENCY;
    env.cfg.own_latency_max = OWN_LATENCY;
    env.cfg.mem_latency_min = MEMORY_LATENCY;
    env.cfg.mem_latency_max = MEMORY_LATENCY;
  endfunction

  function int line_beats();
    return 64 / env.bus_bytes;
  endfunction

  // AR handshake to RLAST of a one-line read that nothing may delay.
  function int read_bound();
    return REQUEST_BOUND + MEMORY_LATENCY + line_beats() + READ_MARGIN;
  endfunction

  // START AND END
  task begin_test();
    env.home.log_enable = 1;
    no_backpressure();
    env.wait_link();
    start_monitor();
    lone_read();
  endtask

  task lone_read();
    int            start = now();
    iocb_axi_burst read = line_burst(0, 3, fresh(1), 1);
    int            latency;

    env.send(read);
    wait_read(read, start, 2 * read_bound(), latency);
    wait_quiet_bounded("the lone read");
    measured("lone read latency", real'(latency), "cycles");
    if (latency > read_bound())
      env.fail($sformatf("a lone read took %0d cycles, above the bound of %0d", latency, read_bound()));
  endtask

  function void finish_test(string name);
    if (latency_count > 0) begin
      measured({name, " read latency mean"}, real'(latency_total) / real'(latency_count), "cycles");
      measured({name, " read latency worst"}, real'(latency_worst), "cycles");
    end
  endfunction

  // READ TIMING
  function port_event read_accept(iocb_axi_burst read, int start);
    return accepted(read, start);
  endfunction

  // RLAST of the read's ID after its AR, which holds while the ID has one
  // read in flight.
  function port_event read_last(iocb_axi_burst read, int start);
    port_event accept = read_accept(read, start);
    if (accept == null) return null;
    return first_of_id(PORT_R_LAST, read.id, accept.cycle);
  endfunction

  task wait_read(iocb_axi_burst read, int start, int limit, output int latency);
    int waited = 0;
    wait_accepted(read, start);
    while (read_last(read, start) == null && waited < limit) begin
      waited++;
      @(negedge env.axi_vif.clk);
    end
    latency = (read_last(read, start) == null) ? NEVER : read_last(read, start).cycle - read_accept(read, start).cycle;
  endtask

  function int latency_of(iocb_axi_burst read, int start);
    port_event accept = read_accept(read, start);
    port_event last = read_last(read, start);
    if (accept == null || last == null) return NEVER;
    return last.cycle - accept.cycle;
  endfunction

  function void note_latency(int latency);
    if (latency == NEVER) return;
    latency_count++;
    latency_total += latency;
    if (latency > latency_worst) latency_worst = latency;
  endfunction

  // Port events of the line after start, for failure messages.
  function string timeline(bit [41:0] line, int start);
    string text = "";
    foreach (port_log[n]) begin
      port_event entry = port_log[n];
      if (entry.cycle < start || entry.line != line) continue;
      if (!(entry.kind inside {PORT_AR, PORT_AW, PORT_READ_REQUEST, PORT_READ_DATA, PORT_COMPLETION,
                               PORT_WRITE_REQUEST, PORT_GRANT, PORT_WRITE_BACK, PORT_SNOOP,
                               PORT_SNOOP_ANSWER})) continue;
      text = {text, $sformatf(" %s@%0d", entry.kind.name(), entry.cycle)};
    end
    return text;
  endfunction

  // A read that the later writes must not delay.
  function void check_read(iocb_axi_burst read, int start, int bound, string where);
    int latency = latency_of(read, start);
    note_latency(latency);
    if (latency > bound)
      env.fail($sformatf("%s: read of line %h took %s cycles, above the bound of %0d (line events%s)", where,
                         read.addr >> 6, (latency == NEVER) ? "over a thousand" : $sformatf("%0d", latency), bound,
                         timeline(read.addr >> 6, start)));
    check_final_data(read, start, where);
  endfunction

  // The R data of a one-line read must be the last READ_DATA that the home
  // sent for the line before the R beats, because the new data of a replay
  // replaces the old.
  function void check_final_data(iocb_axi_burst read, int start, string where);
    bit [41:0]      line = read.addr >> 6;
    home_event_list answers = events(HOME_LOG_DAT_OUT, line, IOCB_DAT_READ_DATA);
    port_event      last = read_last(read, start);
    bit [511:0]     final_data;
    bit             found = 0;

    if (last == null || read.line_data.size() == 0 || read.opcode != IOCB_AXOP_NORMAL) return;
    foreach (answers[n]) begin
      if (answers[n].cycle < start || answers[n].cycle >= last.cycle) continue;
      final_data = answers[n].data;
      found = 1;
    end
    if (!found) begin
      env.fail($sformatf("%s: no READ_DATA of line %h came before its R beats", where, line));
      return;
    end
    if (((read.line_data[0] ^ final_data) & iocb_ref_model::mask_bits(read.ops[0].mask)) != 0)
      env.fail($sformatf("%s: read of line %h returned %h, the last READ_DATA carried %h", where, line,
                         read.line_data[0], final_data));
  endfunction

  // A write behind a read of its line asks for ownership only after the
  // read has its final data, so the read must not see the write's bytes.
  function void check_before_write(iocb_axi_burst read, bit [511:0] expected, string where);
    if (read.line_data.size() == 0 || read.opcode != IOCB_AXOP_NORMAL) return;
    if (((read.line_data[0] ^ expected) & iocb_ref_model::mask_bits(read.ops[0].mask)) != 0)
      env.fail($sformatf("%s: read of line %h returned %h, the line before the later writes was %h", where,
                         read.addr >> 6, read.line_data[0], expected));
  endfunction

  // A write that waits behind a read holds no grant, so a snoop of the line
  // misses.
  function void check_snoop_misses(bit [41:0] line, int start, string where);
    port_event_list answers = find(PORT_SNOOP_ANSWER, line, start);
    foreach (answers[n])
      if (answers[n].opcode != IOCB_RSP_SNOOP_INVALID)
        env.fail($sformatf("%s: snoop of line %h answered %s in cycle %0d (line events%s)", where, line,
                           answer_name(answers[n].opcode), answers[n].cycle, timeline(line, start)));
  endfunction

  // B of every write of the ID after the release, each within the write margin
  // of the one before.
  function void check_b_after(int id, int total, int released, string where);
    int seen = 0;
    int bound = released + WRITE_MARGIN;
    foreach (port_log[n]) begin
      if (port_log[n].kind != PORT_B || port_log[n].id != id || port_log[n].cycle < released) continue;
      seen++;
      if (port_log[n].cycle > bound)
        env.fail($sformatf("%s: B %0d of ID %0h in cycle %0d, %0d cycles after the release in cycle %0d", where, seen,
                           id, port_log[n].cycle, port_log[n].cycle - released, released));
      bound = port_log[n].cycle + WRITE_MARGIN;
    end
    if (seen != total)
      env.fail($sformatf("%s: %0d B of ID %0h after the release, expected %0d", where, seen, id, total));
  endfunction

  // A read of another ID may wait at the home until the write-back of its
  // line, and then needs one line of beats and the margin.
  function int bound_after_write_back(iocb_axi_burst read, int start);
    port_event accept = read_accept(read, start);
    port_event back = first(PORT_WRITE_BACK, read.addr >> 6, start);
    int        bound = read_bound();
    if (accept != null && back != null && back.cycle - accept.cycle + line_beats() + READ_MARGIN > bound)
      bound = back.cycle - accept.cycle + line_beats() + READ_MARGIN;
    return bound;
  endfunction

  function void release_grant(bit [41:0] line);
    env.home.grant_line_at(line, now() + 1);
  endfunction
endclass

// READ, THEN WRITES OF ITS ID
// A read of ID 3 to line X, then writes of ID 3 to line Y (grant held) and
// to X, zero to two cycles later. Variants: both full, Y partial, X partial,
// three writes of X, X no-snoop, X relaxed, and the read a CLEAN or an
// INVALIDATE.
class iocb_test_younger_same_id extends iocb_younger_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int variant = 0; variant < 8; variant++)
      for (int gap = 0; gap <= 2; gap++) same_id_case(variant, gap);
    finish_test("younger_same_id");
  endtask

  task same_id_case(int variant, int gap);
    int            start = now();
    int            released;
    int            latency;
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("younger_same_id, variant %0d, gap %0d", variant, gap);
    iocb_axi_burst read = line_burst(0, 3, read_line, 1);
    iocb_axi_burst held = (variant == 1) ? partial_write(3, held_line) : line_burst(1, 3, held_line, 1);
    iocb_axi_burst writes[$];
    bit [511:0]    old_data = env.home.line_data(read_line);

    case (variant)
      2: writes.push_back(partial_write(3, read_line));
      3: begin
        writes.push_back(line_burst(1, 3, read_line, 1));
        writes.push_back(partial_write(3, read_line));
        writes.push_back(line_burst(1, 3, read_line, 1));
      end
      4: begin
        writes.push_back(line_burst(1, 3, read_line, 1));
        writes[0].nosnoop = 1;
      end
      5: begin
        writes.push_back(line_burst(1, 3, read_line, 1));
        writes[0].relaxed = 1;
      end
      default: writes.push_back(line_burst(1, 3, read_line, 1));
    endcase
    if (variant == 6) read.opcode = IOCB_AXOP_CLEAN;
    if (variant == 7) read.opcode = IOCB_AXOP_INVALIDATE;

    env.home.grant_line_at(held_line, NEVER);
    env.send(read);
    wait_accepted(read, start);
    env.wait_cycles(gap);
    env.send(held);
    foreach (writes[n]) env.send(writes[n]);

    wait_read(read, start, HOLD, latency);
    released = now();
    release_grant(held_line);
    wait_quiet_bounded($sformatf("the end of %s", where));

    check_read(read, start, read_bound(), where);
    check_before_write(read, old_data, where);
    check_b_after(3, 1 + writes.size(), released, where);
  endtask
endclass

// READ, THEN WRITES OF ANOTHER STREAM
// As above with the writes from ID 5, or from ID 3 with ID-based ordering
// and another tag. A write of another ID may take ownership while the read
// is outstanding, so that read may wait for its write-back (H4) and is
// bounded from it, with the data left to the scoreboard. A write of the
// read's ID on another tag is held to the same-ID checks.
class iocb_test_younger_other_stream extends iocb_younger_test;
  localparam int OTHER_ID = 0;
  localparam int OTHER_TAG = 1;
  localparam int BOTH_TAGGED = 2;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int variant = OTHER_ID; variant <= BOTH_TAGGED; variant++)
      for (int gap = 0; gap <= 2; gap++)
        for (int partial = 0; partial < 2; partial++) other_case(variant, gap, partial);
    finish_test("younger_other_stream");
  endtask

  function void set_stream(iocb_axi_burst burst, int variant);
    if (variant == OTHER_ID) return;
    burst.ido = 1;
    burst.tag = 16'h2;
  endfunction

  task other_case(int variant, int gap, bit partial);
    int            start = now();
    int            released;
    int            latency;
    int            write_id = (variant == OTHER_ID) ? 5 : 3;
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("younger_other_stream, variant %0d, gap %0d, partial %0d", variant, gap, partial);
    iocb_axi_burst read = line_burst(0, 3, read_line, 1);
    iocb_axi_burst held = line_burst(1, write_id, held_line, 1);
    iocb_axi_burst write = partial ? partial_write(write_id, read_line) : line_burst(1, write_id, read_line, 1);
    bit [511:0]    old_data = env.home.line_data(read_line);

    read.tag = 16'h1;
    if (variant == BOTH_TAGGED) read.ido = 1;
    set_stream(held, variant);
    set_stream(write, variant);

    env.home.grant_line_at(held_line, NEVER);
    env.send(read);
    wait_accepted(read, start);
    env.wait_cycles(gap);
    env.send(held);
    env.send(write);

    wait_read(read, start, HOLD, latency);
    released = now();
    release_grant(held_line);
    wait_quiet_bounded($sformatf("the end of %s", where));

    if (variant == OTHER_ID) begin
      int bound = bound_after_write_back(read, start);
      $display("younger_other_stream: gap %0d, partial %0d, read of another ID took %0d cycles, bound %0d", gap,
               partial, latency_of(read, start), bound);
      check_read(read, start, bound, where);
    end else begin
      check_read(read, start, read_bound(), where);
      check_before_write(read, old_data, where);
    end
    check_b_after(write_id, 2, released, where);
  endtask
endclass

// REPLAY WHILE A YOUNGER WRITE WAITS
// Write Z of ID 3 is held, so a read of ID 3 to line X stays before its
// ordering point. Writes of ID 3 to Y (held) and X follow the read. A CPU
// write of X after the read's first data or X's grant marks the read. Z is
// let go, and the replay must come back within the read bound of Z's
// commit, with the CPU's bytes.
class iocb_test_younger_replay extends iocb_younger_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int delay = 0; delay <= 10; delay += 10)
      for (int gap = 0; gap <= 2; gap += 2) replay_case(delay, gap);
    finish_test("younger_replay");
  endtask

  task replay_case(int delay, int gap);
    int             start = now();
    int             released;
    int             latency;
    int             waited = 0;
    bit [41:0]      order_line = fresh(1);
    bit [41:0]      read_line = fresh(1);
    bit [41:0]      held_line = fresh(1);
    string          where = $sformatf("younger_replay, CPU write %0d cycles late, gap %0d", delay, gap);
    iocb_axi_burst  older = line_burst(1, 3, order_line, 1);
    iocb_axi_burst  read = line_burst(0, 3, read_line, 1);
    iocb_axi_burst  held = line_burst(1, 3, held_line, 1);
    iocb_axi_burst  write = line_burst(1, 3, read_line, 1);
    bit [511:0]     cpu_data;
    port_event      back;
    port_event      last;
    port_event_list requests;

    env.home.grant_line_at(order_line, NEVER);
    env.home.grant_line_at(held_line, NEVER);
    env.send(older);
    wait_port(PORT_WRITE_REQUEST, order_line, start, $sformatf("%s: the ownership request of line %h", where,
                                                               order_line));
    env.send(read);
    wait_accepted(read, start);
    env.wait_cycles(gap);
    env.send(held);
    env.send(write);

    // CPU WRITE BEFORE THE ORDERING POINT
    while (first(PORT_READ_DATA, read_line, start) == null && first(PORT_GRANT, read_line, start) == null) begin
      if (waited++ >= wait_limit) give_up($sformatf("%s: the first data or the grant of line %h", where, read_line));
      @(negedge env.axi_vif.clk);
    end
    env.wait_cycles(delay);
    cpu_data = random_line();
    env.cpu[0].write_line(read_line, cpu_data);
    if (find(PORT_SNOOP, read_line, start).size() == 0)
      env.fail($sformatf("%s: the CPU write of line %h sent the bridge no snoop", where, read_line));
    env.wait_cycles(4);

    // ORDERING POINT
    release_grant(order_line);
    wait_write_back(order_line, start);
    back = first(PORT_WRITE_BACK, order_line, start);
    wait_read(read, start, HOLD, latency);
    released = now();
    release_grant(held_line);
    wait_quiet_bounded($sformatf("the end of %s", where));

    last = read_last(read, start);
    note_latency(latency_of(read, start));
    if (last == null || last.cycle - back.cycle > read_bound())
      env.fail($sformatf("%s: read of line %h ended %s cycles after its ordering point in cycle %0d, above the bound of %0d (line events%s)",
                         where, read_line, (last == null) ? "never" : $sformatf("%0d", last.cycle - back.cycle),
                         back.cycle, read_bound(), timeline(read_line, start)));
    check_final_data(read, start, where);
    check_before_write(read, cpu_data, where);
    check_snoop_misses(read_line, start, where);

    requests = find(PORT_READ_REQUEST, read_line, start);
    if (requests.size() < 2 || requests[0].opcode != IOCB_REQ_READ_WATCHED)
      env.fail($sformatf("%s: %0d read requests of line %h, expected READ_WATCHED and its replay", where,
                         requests.size(), read_line));
    else if (requests.size() > 2 || requests[1].opcode != IOCB_REQ_READ_ONCE || requests[1].cycle < back.cycle)
      env.fail($sformatf("%s: replay of line %h has opcode %0d in cycle %0d with %0d requests, ordering point in cycle %0d",
                         where, read_line, requests[1].opcode, requests[1].cycle, requests.size(), back.cycle));
    check_b_after(3, 2, released, where);
  endtask
endclass

// SNOOP AT THE READ'S DATA
// As in the replay case, with an SNP_INVALIDATE from the home placed from
// three cycles before to three cycles after the read's first READ_DATA. The
// read was sent before the snoop, so it is marked in every case and must
// replay once at its ordering point, within the read bound of it.
class iocb_test_younger_data_edge extends iocb_younger_test;
  int answer_delay = MEMORY_LATENCY + 1;  // read request to READ_DATA, as measured

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int offset = -3; offset <= 3; offset++) begin
      for (int attempt = 0; attempt < ATTEMPTS; attempt++) begin
        int actual;
        edge_case(offset, actual);
        if (actual == offset) break;
      end
    end
    check_sweep("younger_data_edge, snoop from the first READ_DATA", 0, -3, 3);
    finish_test("younger_data_edge");
  endtask

  task edge_case(int offset, output int actual);
    int             start = now();
    int             released;
    int             latency;
    bit [41:0]      order_line = fresh(1);
    bit [41:0]      read_line = fresh(1);
    bit [41:0]      held_line = fresh(1);
    string          where = $sformatf("younger_data_edge, snoop aimed %0d cycles from the read data", offset);
    iocb_axi_burst  older = line_burst(1, 3, order_line, 1);
    iocb_axi_burst  read = line_burst(0, 3, read_line, 1);
    iocb_axi_burst  write = line_burst(1, 3, read_line, 1);
    bit [511:0]     old_data = env.home.line_data(read_line);
    port_event      request;
    port_event      data;
    port_event      snoop;
    port_event      back;
    port_event      last;
    port_event_list requests;

    env.home.grant_line_at(order_line, NEVER);
    env.home.grant_line_at(held_line, NEVER);
    env.send(older);
    wait_port(PORT_WRITE_REQUEST, order_line, start, $sformatf("%s: the ownership request of line %h", where,
                                                               order_line));
    env.send(read);
    wait_port(PORT_READ_REQUEST, read_line, start, $sformatf("%s: the read request of line %h", where, read_line));
    request = first(PORT_READ_REQUEST, read_line, start);
    env.send(line_burst(1, 3, held_line, 1));
    env.send(write);
    env.home.snoop_line_at(read_line, request.cycle + answer_delay + offset);
    wait_port(PORT_SNOOP, read_line, start, $sformatf("%s: the snoop of line %h", where, read_line));
    env.wait_cycles(10);

    // ORDERING POINT
    release_grant(order_line);
    wait_write_back(order_line, start);
    back = first(PORT_WRITE_BACK, order_line, start);
    wait_read(read, start, HOLD, latency);
    released = now();
    release_grant(held_line);
    wait_quiet_bounded($sformatf("the end of %s", where));

    data = first(PORT_READ_DATA, read_line, start);
    snoop = first(PORT_SNOOP, read_line, start);
    actual = (data == null) ? NEVER : snoop.cycle - data.cycle;
    if (actual != NEVER) reached[actual]++;
    if (data != null && data.cycle < back.cycle && data.cycle - request.cycle <= MEMORY_LATENCY + 8)
      answer_delay = data.cycle - request.cycle;
    $display("younger_data_edge: aimed at %0d, snoop at %0d from the first READ_DATA", offset, actual);

    last = read_last(read, start);
    note_latency(latency_of(read, start));
    if (last == null || last.cycle - back.cycle > read_bound())
      env.fail($sformatf("%s: read of line %h ended %s cycles after its ordering point in cycle %0d, above the bound of %0d (line events%s)",
                         where, read_line, (last == null) ? "never" : $sformatf("%0d", last.cycle - back.cycle),
                         back.cycle, read_bound(), timeline(read_line, start)));
    check_final_data(read, start, where);
    check_before_write(read, old_data, where);
    check_snoop_misses(read_line, start, where);

    requests = find(PORT_READ_REQUEST, read_line, start);
    if (requests.size() != 2 || requests[0].opcode != IOCB_REQ_READ_WATCHED || requests[1].opcode != IOCB_REQ_READ_ONCE
        || requests[1].cycle < back.cycle)
      env.fail($sformatf("%s: %0d read requests of line %h, expected READ_WATCHED and one READ_ONCE from cycle %0d (line events%s)",
                         where, requests.size(), read_line, back.cycle, timeline(read_line, start)));
    check_b_after(3, 2, released, where);
  endtask
endclass

// READS OF ONE LINE, THEN A WRITE
// Four reads of line X (IDs 3, 4, 3 and 5), then a write of X from ID 3 or
// ID 7 once all four requests have left. In two variants reads of X from ID
// 6 keep coming every 16 cycles after the write. Older reads of the write's
// ID must return the line from before the write. Reads of other IDs may
// wait for the write-back (H4). The write's B must come within the write
// margin of the last READ_DATA of the older reads.
class iocb_test_younger_many_reads extends iocb_younger_test;
  localparam int LATER_READS = 30;
  localparam int LATER_SPACING = 16;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int variant = 0; variant < 4; variant++) many_case(variant);
    finish_test("younger_many_reads");
  endtask

  task many_case(int variant);
    int             start = now();
    int             reads_ids[4] = '{3, 4, 3, 5};
    int             write_id = (variant >= 2) ? 7 : 3;
    bit             later = variant % 2;
    bit [41:0]      line = fresh(1);
    string          where = $sformatf("younger_many_reads, variant %0d", variant);
    iocb_axi_burst  reads[$];
    iocb_axi_burst  write = (variant >= 2) ? partial_write(write_id, line) : line_burst(1, write_id, line, 1);
    port_event_list accepts;
    port_event_list requests;
    port_event      b;
    int             data_done = -1;
    int             id_seen[int];
    bit [511:0]     old_data = env.home.line_data(line);

    foreach (reads_ids[n]) begin
      reads.push_back(line_burst(0, reads_ids[n], line, 1));
      env.send(reads[n]);
    end
    wait_port(PORT_READ_REQUEST, line, start, $sformatf("%s: the read requests of line %h", where, line), reads.size());
    env.send(write);
    if (later)
      fork
        for (int n = 0; n < LATER_READS; n++) begin
          env.wait_cycles(LATER_SPACING);
          env.send(line_burst(0, 6, line, 1));
        end
      join_none
    wait_id(PORT_B, write_id, start, $sformatf("%s: B of the write of line %h", where, line));
    b = first_of_id(PORT_B, write_id, start);
    if (later) env.wait_cycles(LATER_READS * LATER_SPACING);
    wait_quiet_bounded($sformatf("the end of %s", where));

    // OLDER READS
    accepts = find(PORT_AR, line, start);
    foreach (reads[n]) begin
      port_event last = null;
      int        count = 0;
      int        bound = read_bound() + n * line_beats();
      id_seen[reads_ids[n]] = id_seen.exists(reads_ids[n]) ? id_seen[reads_ids[n]] + 1 : 1;
      foreach (port_log[k]) begin
        if (port_log[k].kind != PORT_R_LAST || port_log[k].id != reads_ids[n] || port_log[k].cycle < start) continue;
        count++;
        if (count == id_seen[reads_ids[n]]) begin
          last = port_log[k];
          break;
        end
      end
      if (last == null) begin
        env.fail($sformatf("%s: read %0d of line %h never ended", where, n, line));
        continue;
      end
      note_latency(last.cycle - accepts[n].cycle);
      if (reads_ids[n] == write_id) begin
        check_before_write(reads[n], old_data, $sformatf("%s, read %0d", where, n));
      end else begin
        port_event back = first(PORT_WRITE_BACK, line, start);
        if (back != null && back.cycle - accepts[n].cycle + (n + 1) * line_beats() + READ_MARGIN > bound)
          bound = back.cycle - accepts[n].cycle + (n + 1) * line_beats() + READ_MARGIN;
      end
      if (last.cycle - accepts[n].cycle > bound)
        env.fail($sformatf("%s: read %0d (ID %0h) of line %h took %0d cycles, above the bound of %0d (line events%s)",
                           where, n, reads_ids[n], line, last.cycle - accepts[n].cycle, bound, timeline(line, start)));
    end

    // WRITE BEHIND THEM
    requests = find(PORT_READ_REQUEST, line, start);
    for (int n = 0; n < reads.size() && n < requests.size(); n++) begin
      foreach (port_log[k]) begin
        if (port_log[k].kind != PORT_READ_DATA || port_log[k].txn != requests[n].txn
            || port_log[k].cycle <= requests[n].cycle) continue;
        if (port_log[k].cycle > data_done) data_done = port_log[k].cycle;
        break;
      end
    end
    if (data_done < 0) env.fail($sformatf("%s: no READ_DATA of the older reads of line %h", where, line));
    else if (b.cycle > data_done + OWN_LATENCY + WRITE_MARGIN)
      env.fail($sformatf("%s: B of the write of line %h in cycle %0d, the older reads had their data in cycle %0d (line events%s)",
                         where, line, b.cycle, data_done, timeline(line, start)));
  endtask
endclass

// WRITES OF OTHER LINES BESIDE READS OF ONE LINE
// A stream of full-line writes of ID 6 is measured twice. In the first
// run four reads of line P wait at the home and a write of ID 7 to line Q
// waits for its grant. In the second the reads are of X and the write of ID
// 7 is to X too. The stream's W rate and B latency must not change.
//
// B latency is taken from the stream's first AW handshake. Taken from each
// write's own AW it would grow with every free write tracker, because AW is
// then accepted earlier, and the write of X may or may not hold one.
class iocb_test_younger_write_rate extends iocb_younger_test;
  localparam int STREAM = 32;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    real rate[2];
    real mean[2];
    int  worst[2];
    int  single[2];

    begin_test();
    for (int round = 0; round < 2; round++) begin
      rate_case(0, rate[0], mean[0], worst[0], single[0]);
      rate_case(1, rate[1], mean[1], worst[1], single[1]);
      measured($sformatf("single write B latency, round %0d, alone", round), real'(single[0]), "cycles");
      measured($sformatf("single write B latency, round %0d, beside reads of the line", round), real'(single[1]),
               "cycles");
      if (single[1] > single[0] + 2)
        env.fail($sformatf("round %0d: a single write took %0d cycles from AW to B beside reads of the line, %0d beside other reads",
                           round, single[1], single[0]));
      measured($sformatf("write rate, round %0d, alone", round), 100.0 * rate[0], "% of W");
      measured($sformatf("write rate, round %0d, beside reads of the line", round), 100.0 * rate[1], "% of W");
      measured($sformatf("stream B latency mean, round %0d, alone", round), mean[0], "cycles");
      measured($sformatf("stream B latency mean, round %0d, beside reads of the line", round), mean[1], "cycles");
      if (rate[1] < 0.95 * rate[0])
        env.fail($sformatf("round %0d: the stream used %0.3f of W beside reads of the line, %0.3f beside other reads",
                           round, rate[1], rate[0]));
      if (mean[1] > mean[0] + 2.0 || worst[1] > worst[0] + 4)
        env.fail($sformatf("round %0d: stream B latency mean %0.1f worst %0d beside reads of the line, %0.1f and %0d beside other reads",
                           round, mean[1], worst[1], mean[0], worst[0]));
    end
  endtask

  task rate_case(bit shared, output real rate, output real mean, output int worst, output int single);
    int             start = now();
    bit [41:0]      read_line = fresh(1);
    bit [41:0]      write_line = shared ? read_line : fresh(1);
    bit [41:0]      stream_line = fresh(STREAM);
    string          where = $sformatf("younger_write_rate, shared %0d", shared);
    port_event_list accepts;
    port_event_list answers;
    int             total = 0;
    int             waited = 0;

    env.home.hold_reads(read_line);
    if (!shared) env.home.grant_line_at(write_line, NEVER);
    for (int n = 0; n < 4; n++) env.send(line_burst(0, n, read_line, 1));
    wait_port(PORT_READ_REQUEST, read_line, start, $sformatf("%s: the read requests", where), 4);
    env.send(line_burst(1, 7, write_line, 1));
    env.wait_cycles(20);

    // SINGLE WRITE
    start = now();
    env.send(line_burst(1, 6, fresh(1), 1));
    wait_id(PORT_B, 6, start, $sformatf("%s: B of the single write", where));
    single = first_of_id(PORT_B, 6, start).cycle - first_of_id(PORT_AW, 6, start).cycle;

    // STREAM
    env.master.w_beats = 0;
    env.master.w_first_cycle = -1;
    start = now();
    for (int n = 0; n < STREAM; n++) env.send(line_burst(1, 6, stream_line + 42'(n), 1));
    while (count_of_id(PORT_B, 6, start) < STREAM) begin
      if (waited++ >= wait_limit) give_up($sformatf("%s: B of the stream", where));
      @(negedge env.axi_vif.clk);
    end
    rate = real'(env.master.w_beats) / real'(env.master.w_last_cycle - env.master.w_first_cycle + 1);

    worst = 0;
    foreach (port_log[n]) begin
      if (port_log[n].cycle < start || port_log[n].id != 6) continue;
      if (port_log[n].kind == PORT_AW) accepts.push_back(port_log[n]);
      if (port_log[n].kind == PORT_B) answers.push_back(port_log[n]);
    end
    for (int n = 0; n < STREAM; n++) begin
      int latency = answers[n].cycle - accepts[0].cycle;
      total += latency;
      if (latency > worst) worst = latency;
    end
    mean = real'(total) / real'(STREAM);

    env.home.release_reads(read_line);
    if (!shared) release_grant(write_line);
    wait_quiet_bounded($sformatf("the end of %s", where));
  endtask
endclass

// RESET WHILE THE WRITE WAITS
// A read of ID 3 to line X waits at the home, and writes of ID 3 to Y (grant
// held) and X follow it. The bridge is reset 2, 10 or 40 cycles after X's
// AW. An AW and an AR of X, or one of them, come in the first cycle after
// reset and must be taken there, and both must complete within their
// bounds from link up.
class iocb_test_younger_reset extends iocb_younger_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int points[3] = '{2, 10, 40};
    begin_test();
    foreach (points[n])
      for (int first_access = 0; first_access < 3; first_access++) reset_case(points[n], first_access);
    finish_test("younger_reset");
  endtask

  task reset_case(int point, int first_access);
    int            start = now();
    bit [41:0]     read_line = fresh(1);
    bit [41:0]     held_line = fresh(1);
    string         where = $sformatf("younger_reset, %0d cycles after the AW, first access %0d", point, first_access);
    iocb_axi_burst read = line_burst(0, 3, read_line, 1);
    iocb_axi_burst write = line_burst(1, 3, read_line, 1);

    env.home.hold_reads(read_line);
    env.home.grant_line_at(held_line, NEVER);
    env.send(read);
    wait_accepted(read, start);
    env.send(line_burst(1, 3, held_line, 1));
    env.send(write);
    wait_accepted(write, start);
    env.wait_cycles(point);
    reset_now(read_line, held_line, first_access, where);
  endtask

  task reset_now(bit [41:0] read_line, bit [41:0] held_line, int first_access, string where);
    string         message;
    int            start;
    int            link_up;
    iocb_axi_burst first_write = line_burst(1, 3, read_line, 1);
    iocb_axi_burst first_read = line_burst(0, 3, read_line, 1);

    env.reset_hold_begin();
    env.wait_cycles(2);
    env.master.forget();
    env.scoreboard.forget();
    env.wait_cycles(12);
    if (env.model.resync(message) > 0) env.fail({where, ": ", message});
    env.home.release_reads(read_line);
    env.home.grant_line_at(held_line, 0);
    start = now();
    if (first_access != 1) env.send(first_write);
    if (first_access != 2) env.send(first_read);
    env.reset_hold_end();
    env.wait_link();
    link_up = now();
    wait_quiet_bounded($sformatf("the first bursts after %s", where));

    if (first_access != 1 && first_write.accept_cycle != env.reset_done_cycle + 1)
      env.fail($sformatf("%s: AW accepted in cycle %0d, the first cycle after reset is %0d", where,
                         first_write.accept_cycle, env.reset_done_cycle + 1));
    if (first_access != 2 && first_read.accept_cycle != env.reset_done_cycle + 1)
      env.fail($sformatf("%s: AR accepted in cycle %0d, the first cycle after reset is %0d", where,
                         first_read.accept_cycle, env.reset_done_cycle + 1));
    if (first_access != 1) begin
      port_event b = first_of_id(PORT_B, 3, start);
      if (b == null || b.cycle > link_up + REQUEST_BOUND + OWN_LATENCY + WRITE_MARGIN)
        env.fail($sformatf("%s: B of the first write in cycle %0d, link up in cycle %0d (line events%s)", where,
                           (b == null) ? -1 : b.cycle, link_up, timeline(read_line, start)));
    end
    if (first_access != 2) begin
      port_event last = first_of_id(PORT_R_LAST, 3, start);
      int        bound = read_bound() + ((first_access == 0) ? OWN_LATENCY + WRITE_MARGIN : 0);
      note_latency((last == null) ? NEVER : last.cycle - link_up);
      if (last == null || last.cycle - link_up > bound)
        env.fail($sformatf("%s: R of the first read in cycle %0d, link up in cycle %0d, bound %0d (line events%s)",
                           where, (last == null) ? -1 : last.cycle, link_up, bound, timeline(read_line, start)));
    end
  endtask
endclass
