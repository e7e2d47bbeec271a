// WRITE BEHIND A READ WAITING FOR A TRACKER
// Every read tracker but one holds a read of ID 5 that the home keeps back.
// A two-line read of ID 3 to P and X then takes the last tracker for P, and X
// waits. Writes of ID 3 follow to Y (another page, grant held) and to X. One
// held read is let go, so X gets its tracker. The write of X must ask for
// ownership only after X has its final data, and the read must end within
// the read bound of that tracker, with the line from before the write.
class iocb_test_hold_link_wait extends iocb_younger_test;
  localparam int READ_ID = 3;
  localparam int FILL_ID = 5;
  localparam int SETTLE = 20;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    begin_test();
    for (int partial = 0; partial < 2; partial++)
      for (int gap = 0; gap <= 2; gap += 2) link_case(partial, gap);
    finish_test("hold_link_wait");
  endtask

  function bit [41:0] other_page(bit [41:0] line);
    bit [41:0] candidate = fresh(1);
    while (candidate[41:6] == line[41:6]) candidate = fresh(1);
    return candidate;
  endfunction

  task link_case(bit partial, int gap);
    int             start = now();
    int             latency;
    int             freed;
    int             released;
    int             bound;
    string          where = $sformatf("hold_link_wait, partial %0d, gap %0d", partial, gap);
    bit [41:0]      fill_lines[$];
    bit [41:0]      first_line = fresh(2);
    bit [41:0]      wait_line = first_line + 42'd1;
    bit [41:0]      held_line = other_page(first_line);
    iocb_axi_burst  read = line_burst(0, READ_ID, first_line, 2);
    iocb_axi_burst  held = line_burst(1, READ_ID, held_line, 1);
    iocb_axi_burst  write = partial ? partial_write(READ_ID, wait_line) : line_burst(1, READ_ID, wait_line, 1);
    bit [511:0]     old_data = env.home.line_data(wait_line);
    port_event      fill_last;
    port_event      wait_request;
    port_event      own_request;
    port_event      last;
    port_event_list answers;
    bit [511:0]     mask;

    // FILL READ TRACKERS
    for (int n = 0; n < env.read_trackers - 1; n++) begin
      fill_lines.push_back(fresh(1));
      env.home.hold_reads(fill_lines[n]);
      env.send(line_burst(0, FILL_ID, fill_lines[n], 1));
    end
    foreach (fill_lines[n])
      wait_port(PORT_READ_REQUEST, fill_lines[n], start, $sformatf("%s: the held read of line %h", where,
                                                                   fill_lines[n]));

    // READ OF P AND X
    env.home.grant_line_at(held_line, NEVER);
    env.send(read);
    wait_port(PORT_READ_REQUEST, first_line, start, $sformatf("%s: the read request of line %h", where, first_line));
    env.wait_cycles(SETTLE);
    if (first(PORT_READ_REQUEST, wait_line, start) != null) begin
      env.fail($sformatf("%s: line %h was sent with every read tracker taken, so the stimulus is wrong", where,
                         wait_line));
      return;
    end

    // WRITES OF Y AND X
    env.send(held);
    wait_port(PORT_WRITE_REQUEST, held_line, start, $sformatf("%s: the ownership request of line %h", where,
                                                              held_line));
    env.wait_cycles(gap);
    env.send(write);
    wait_accepted(write, start);
    env.wait_cycles(SETTLE);

    // FREE ONE TRACKER
    env.home.release_reads(fill_lines[0]);
    wait_id(PORT_R_LAST, FILL_ID, start, $sformatf("%s: R of the first held read", where));
    fill_last = first_of_id(PORT_R_LAST, FILL_ID, start);
    freed = fill_last.cycle + 1;

    wait_read(read, start, HOLD, latency);
    released = now();
    release_grant(held_line);
    foreach (fill_lines[n]) env.home.release_reads(fill_lines[n]);
    wait_quiet_bounded($sformatf("the end of %s", where));

    // READ OF X
    last = read_last(read, start);
    bound = REQUEST_BOUND + MEMORY_LATENCY + 2 * line_beats() + READ_MARGIN;
    note_latency((last == null) ? NEVER : last.cycle - freed);
    if (last == null || last.cycle - freed > bound)
      env.fail($sformatf("%s: read of lines %h and %h ended %s cycles after a tracker was freed in cycle %0d, above the bound of %0d (line events%s)",
                         where, first_line, wait_line, (last == null) ? "never" : $sformatf("%0d", last.cycle - freed),
                         freed, bound, timeline(wait_line, start)));

    wait_request = first(PORT_READ_REQUEST, wait_line, start);
    answers = find(PORT_READ_DATA, wait_line, start);
    if (wait_request == null || answers.size() == 0 || last == null) begin
      env.fail($sformatf("%s: line %h has no read request or READ_DATA (line events%s)", where, wait_line,
                         timeline(wait_line, start)));
      return;
    end
    while (answers.size() > 1 && answers[answers.size() - 1].cycle >= last.cycle) void'(answers.pop_back());
    if (wait_request.cycle < freed)
      env.fail($sformatf("%s: line %h was sent in cycle %0d, before a tracker was freed in cycle %0d", where,
                         wait_line, wait_request.cycle, freed));

    // WRITE OF X
    own_request = first(PORT_WRITE_REQUEST, wait_line, start);
    $display("hold_link_wait: partial %0d, gap %0d, tracker freed %0d, X request %0d, X data %0d, X ownership %0d, RLAST %0d",
             partial, gap, freed, wait_request.cycle, answers[answers.size() - 1].cycle,
             (own_request == null) ? -1 : own_request.cycle, last.cycle);
    if (own_request == null)
      env.fail($sformatf("%s: the write of line %h never asked for ownership", where, wait_line));
    else if (own_request.cycle <= answers[answers.size() - 1].cycle)
      env.fail($sformatf("%s: the write of line %h asked for ownership in cycle %0d, the read's final READ_DATA came in cycle %0d (line events%s)",
                         where, wait_line, own_request.cycle, answers[answers.size() - 1].cycle,
                         timeline(wait_line, start)));

    // DATA FROM BEFORE THE WRITE
    if (read.line_data.size() < 2) begin
      env.fail($sformatf("%s: the read returned %0d lines, expected 2", where, read.line_data.size()));
    end else begin
      mask = iocb_ref_model::mask_bits(read.ops[1].mask);
      if (((read.line_data[1] ^ old_data) & mask) != 0)
        env.fail($sformatf("%s: read of line %h returned %h, the line before the write was %h", where, wait_line,
                           read.line_data[1], old_data));
    end
    check_b_after(READ_ID, 2, released, where);
  endtask
endclass

// DEVICE READ ACROSS A REGION CHANGE
// A device read of ID 4 to line X is answered RETRY and its CREDIT_GRANT is
// kept back. X's page is then made coherent by a region of lower number,
// and writes of ID 2 follow to another device page and to X. The device
// read must end, and the write of X must ask for ownership only after the
// device read's READ_DATA, so the read returns the line from before it.
class iocb_test_hold_device_region extends iocb_younger_test;
  localparam int READ_ID = 4;
  localparam int WRITE_ID = 2;
  localparam int DEVICE_REGION = 7;     // above every override, so an override wins

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.set_region(DEVICE_REGION, device_base, device_base + 48'h7fff, IOCB_RTYPE_DEVICE);
    begin_test();
    for (int round = 0; round < 4; round++) region_case(round);
  endtask

  // Round r uses device pages 2r (line X) and 2r + 1.
  task region_case(int round);
    int             start = now();
    int             delay = (round % 2) ? 40 : 0;
    bit             partial = round >= 2;
    bit [47:0]      page = device_base + 48'(round * 32'h2000);
    bit [41:0]      line = page >> 6;
    bit [41:0]      device_line = (page + 48'h1000) >> 6;
    string          where = $sformatf("hold_device_region, round %0d", round);
    iocb_axi_burst  read = line_burst(0, READ_ID, line, 1);
    iocb_axi_burst  device_write = line_burst(1, WRITE_ID, device_line, 1);
    iocb_axi_burst  write = partial ? partial_write(WRITE_ID, line) : line_burst(1, WRITE_ID, line, 1);
    bit [511:0]     old_data = env.home.line_data(line);
    port_event_list requests;
    port_event      data;
    port_event      own_request;
    port_event      sent_device;
    port_event      last;

    // RETRIED DEVICE READ
    env.home.retry_next(line);
    env.home.hold_credit_grant(line);
    env.send(read);
    wait_port(PORT_RETRY, line, start, $sformatf("%s: the RETRY of the device read of line %h", where, line));

    // REGION CHANGE AND WRITES
    env.set_region(round, page, page + 48'hfff, IOCB_RTYPE_COHERENT);
    env.send(device_write);
    env.send(write);
    wait_accepted(write, start);
    env.wait_cycles(delay);
    env.home.release_credit_grant(line);

    wait_id(PORT_R_LAST, READ_ID, start, $sformatf("%s: R of the device read of line %h", where, line));
    wait_quiet_bounded($sformatf("the end of %s", where));

    // DEVICE READ
    requests = find(PORT_READ_REQUEST, line, start);
    data = first(PORT_READ_DATA, line, start);
    last = first_of_id(PORT_R_LAST, READ_ID, start);
    if (requests.size() != 2 || requests[0].opcode != IOCB_REQ_READ_DEVICE || requests[1].opcode != IOCB_REQ_READ_DEVICE)
      env.fail($sformatf("%s: %0d read requests of line %h, expected READ_DEVICE and its resend (line events%s)",
                         where, requests.size(), line, timeline(line, start)));
    if (data == null) begin
      env.fail($sformatf("%s: no READ_DATA of line %h (line events%s)", where, line, timeline(line, start)));
      return;
    end
    if (last.opcode != IOCB_RESP_OKAY)
      env.fail($sformatf("%s: the device read of line %h ended with RRESP %0d", where, line, last.opcode));
    check_before_write(read, old_data, where);

    // WRITE OF X
    own_request = first(PORT_WRITE_REQUEST, line, start);
    sent_device = first(PORT_DEVICE_WRITE, device_line, start);
    $display("hold_device_region: round %0d, RETRY %0d, READ_DATA %0d, X ownership %0d, device write %0d, RLAST %0d",
             round, first(PORT_RETRY, line, start).cycle, data.cycle, (own_request == null) ? -1 : own_request.cycle,
             (sent_device == null) ? -1 : sent_device.cycle, last.cycle);
    if (own_request == null)
      env.fail($sformatf("%s: the coherent write of line %h never asked for ownership", where, line));
    else if (own_request.cycle <= data.cycle)
      env.fail($sformatf("%s: the write of line %h asked for ownership in cycle %0d, the device read's READ_DATA came in cycle %0d (line events%s)",
                         where, line, own_request.cycle, data.cycle, timeline(line, start)));
    if (find(PORT_WRITE_BACK, line, start).size() != 1)
      env.fail($sformatf("%s: line %h written back %0d times, expected once", where, line,
                         find(PORT_WRITE_BACK, line, start).size()));

    // DEVICE WRITE BEHIND THE READ
    if (sent_device == null)
      env.fail($sformatf("%s: the device write of line %h never left", where, device_line));
    else if (sent_device.cycle <= data.cycle)
      env.fail($sformatf("%s: the device write of line %h left in cycle %0d, before the device read completed in cycle %0d",
                         where, device_line, sent_device.cycle, data.cycle));
    if (count_of_id(PORT_B, WRITE_ID, start) != 2)
      env.fail($sformatf("%s: %0d B of ID %0h, expected 2", where, count_of_id(PORT_B, WRITE_ID, start), WRITE_ID));
    foreach (port_log[n])
      if (port_log[n].kind == PORT_B && port_log[n].id == WRITE_ID && port_log[n].cycle >= start
          && port_log[n].opcode != IOCB_RESP_OKAY)
        env.fail($sformatf("%s: B of ID %0h in cycle %0d carried %0d", where, WRITE_ID, port_log[n].cycle,
                           port_log[n].opcode));
  endtask
endclass
