class home_model;
  virtual iocb_fabric_if vif;
  home_config            cfg;

  localparam int SNOOP_ANSWER_LIMIT = 24;
  localparam int BRIDGE_IN_CREDITS = 16;
  localparam int CREDIT_MAX = 255;
  localparam int ERRORS_SHOWN = 20;

  // RESULTS
  int unsigned snoop_latency_max;
  int unsigned snoop_count;
  int          errors;
  string       first_error;

  // COUNTERS
  int read_requests;
  int write_requests;
  int grants;
  int retries;
  int credit_grants;
  int write_backs;
  int device_writes;
  int atomics;
  int releases;
  int snoops_sent;
  int link_ups;
  int reverse_batches;
  int reserved_data_messages;
  int write_txns_peak;
  int read_txns_peak;
  int reserved_run;                     // write-backs on reserved credits since the last data credit came back
  int reserved_run_max;
  int share_releases;
  int dirty_grants;                     // OWN_NODATA grants after a dirty CPU copy was collected
  int dirty_releases;
  int acks_after_write_back;
  int answers_before_write_back;        // SNOOP_INVALID from the owner ahead of its write-back
  int shares_to_sharer;                 // SNP_SHARE answered for a line the bridge did not own
  int cpu_writes;
  int atomics_behind_cpu;               // atomics that found a CPU operation on their line

  int now;

  // MEMORY
  bit [511:0] memory[bit [41:0]];
  bit         memory_poison[bit [41:0]];

  // DIRECTORY
  home_line     lines[bit [41:0]];
  home_line     marked_lines[$];
  home_line     busy_lines[$];
  bit [41:0]    requested_lines[$];     // lines of the latest new requests, for CPU tests
  cpu_operation cpu_incoming[$];
  cpu_event     cpu_events[$];          // taken by the reference model every cycle

  // TRANSACTIONS
  home_txn     txns[int];
  home_txn     stale_grants[int][$];    // granted txns reused before their write-back arrived
  home_grant   pending_acks[int][$];
  int          grant_serial;
  home_request due_list[int][$];
  home_request write_waiting[16][$];
  home_request reverse_batch[$];
  home_request reverse_release[$];
  home_message reverse_last;
  int          last_write_arrival;
  home_request retried[16][2][$];
  home_request awaiting[16][2][$];
  int          early_grants[16][2];
  int          credit_grant_due[int][$];  // home * 2 + class

  // SNOOPS
  home_line snoops_out[int];            // home * 256 + snoop ID
  home_line write_backs_owed[$];
  bit [7:0] next_snoop_id[16];
  bit       snoop_late[int];
  int       snoop_open;                 // snoop credits given minus snoop responses (N)

  // CHANNELS TO THE BRIDGE
  home_message snp_queue[16][$];
  home_message rsp_queue[16][$];
  home_message dat_queue[16][$];

  // LINK
  bit ack_reg;                          // ack driven in the cycle being sampled
  bit ack_next;
  bit link_up;
  bit was_up;
  int activate_at = -1;
  int drop_until = -1;
  bit drop_wait_reset;

  // CREDITS
  int snp_credits;                      // given by the bridge, not yet used
  int rsp_in_credits;
  int dat_in_credits;
  int bridge_hand[4];                   // given to the bridge, not yet used
  int owed[4];
  int credit_due[4][int];
  bit pulse_driven[4];
  bit message_seen[4];
  int credit_stall_until[4];
  int send_stall_until[3];              // snoop, response, data

  // INJECTED MESSAGES
  home_inject_set inject_queue[$];
  int             injected_sets;

  bit trace;

  // TEST CONTROLS
  bit          log_enable;
  home_event   log[$];
  bit          grant_held[bit [41:0]];       // ownership requests of the line wait
  bit          read_held[bit [41:0]];        // read lane requests of the line wait
  bit          read_data_held[bit [41:0]];   // READ_DATA of the line stalls its data channel
  bit          write_back_held[bit [41:0]];  // write-backs of the line are applied late
  home_request late_data[$];                 // data messages taken behind a held write-back
  bit          credit_held[4];               // credit returns of the channel wait
  int          grants_by_line[bit [41:0]];
  bit          retry_next_request[bit [41:0]];  // the next first request of the line gets RETRY
  bit          credit_grant_held[bit [41:0]];   // the CREDIT_GRANT for a retry of the line waits
  int          held_credit_grants[bit [41:0]];  // home * 2 + class of a held CREDIT_GRANT
  int          answer_at[bit [41:0]];           // answers of the line wait until this cycle
  int          grant_at[bit [41:0]];            // ownership answers of the line wait until this cycle
  bit [41:0]   snoops_due[int][$];              // SNP_INVALIDATE of each line, by cycle
  int          resend_latency = -1;             // answer delay of a resend, -1 for the normal latency
  int          retry_next_lane[2];              // first requests of each lane still to be retried

  // FILL HOLD
  int          fill_hold_lane = -1;             // lane whose answers wait, -1 for none
  int          fill_hold_target;                // open transactions of the lane that end the hold
  int          fill_hold_until;

  function new(virtual iocb_fabric_if vif, home_config cfg);
    this.vif = vif;
    this.cfg = cfg;
    trace = $test$plusargs("HOME_TRACE");
  endfunction

  // ERRORS
  function void error(string message);
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= ERRORS_SHOWN) $display("ERROR home model, cycle %0d: %s", now, message);
  endfunction

  // MEMORY
  static function bit [7:0] initial_byte(bit [47:0] addr);
    bit [7:0] value = 8'hA5;
    for (int slice = 0; slice < 48; slice += 8) value = (value * 8'd37) ^ addr[slice+:8];
    return value;
  endfunction

  function bit [511:0] line_data(bit [41:0] line);
    bit [511:0] value;
    if (memory.exists(line)) return memory[line];
    for (int offset = 0; offset < 64; offset++) value[8*offset+:8] = initial_byte({line, 6'(offset)});
    return value;
  endfunction

  function bit line_poison(bit [41:0] line);
    return memory_poison.exists(line) && memory_poison[line];
  endfunction

  function void write_bytes(bit [41:0] line, bit [511:0] data, bit [63:0] mask, bit poison);
    bit [511:0] value = line_data(line);
    drop_cpu_copies(line);
    for (int offset = 0; offset < 64; offset++)
      if (mask[offset]) value[8*offset+:8] = data[8*offset+:8];
    memory[line] = value;
    memory_poison[line] = poison;
  endfunction

  function void mem_write(bit [47:0] addr, byte data);
    bit [511:0] value = line_data(addr[47:6]);
    drop_cpu_copies(addr[47:6]);
    value[8*addr[5:0]+:8] = data;
    memory[addr[47:6]] = value;
  endfunction

  function byte mem_read(bit [47:0] addr);
    bit [511:0] value = line_data(addr[47:6]);
    return value[8*addr[5:0]+:8];
  endfunction

  // Clean CPU copies go whenever the line changes or leaves the home unique.
  function void drop_cpu_copies(bit [41:0] line);
    if (lines.exists(line)) lines[line].cpu_copy = '0;
  endfunction

  // DIRECTORY
  function home_line get_line(bit [41:0] line);
    if (!lines.exists(line)) begin
      home_line entry = new();
      entry.line = line;
      lines[line] = entry;
    end
    return lines[line];
  endfunction

  function void mark(home_line entry);
    if (entry.marked) return;
    entry.marked = 1;
    marked_lines.push_back(entry);
  endfunction

  function int latency(bit write_lane);
    if (write_lane) return home_config::pick(cfg.own_latency_min, cfg.own_latency_max);
    return home_config::pick(cfg.mem_latency_min, cfg.mem_latency_max);
  endfunction

  function bit chance(int percent);
    return percent > 0 && int'($urandom_range(99, 0)) < percent;
  endfunction

  // MAIN LOOP
  task run();
    drive_idle();
    fork
      forever begin
        @(posedge vif.clk);
        step();
      end
    join_none
  endtask

  function void drive_idle();
    vif.m_fab_link_ack <= 1'b0;
    vif.m_fab_rreq_credit <= 1'b0;
    vif.m_fab_wreq_credit <= 1'b0;
    vif.m_fab_dat_credit <= 1'b0;
    vif.m_fab_rsp_credit <= 1'b0;
    vif.s_fab_snp_valid <= 1'b0;
    vif.s_fab_rsp_valid <= 1'b0;
    vif.s_fab_dat_valid <= 1'b0;
    vif.s_fab_snp_opcode <= '0;
    vif.s_fab_snp_id <= '0;
    vif.s_fab_snp_home <= '0;
    vif.s_fab_snp_addr <= '0;
    vif.s_fab_rsp_opcode <= '0;
    vif.s_fab_rsp_txn <= '0;
    vif.s_fab_rsp_home <= '0;
    vif.s_fab_rsp_class <= '0;
    vif.s_fab_rsp_error <= '0;
    vif.s_fab_dat_opcode <= '0;
    vif.s_fab_dat_txn <= '0;
    vif.s_fab_dat_home <= '0;
    vif.s_fab_dat_error <= '0;
    vif.s_fab_dat_poison <= '0;
    vif.s_fab_dat_data <= '0;
  endfunction

  function void step();
    now++;
    foreach (message_seen[channel]) message_seen[channel] = 0;
    sample_link();
    if (link_up) begin
      take_credits();
      take_data();
      take_response();
      take_request(0);
      take_request(1);
      check_credit_reserve();
    end else if (vif.rst_n) begin
      check_quiet();
    end
    foreach (pulse_driven[channel]) if (link_up && pulse_driven[channel]) bridge_hand[channel]++;

    check_snoop_timeouts();
    start_credit_grants();
    start_due_requests();
    take_cpu_operations();
    advance_cpu_operations();
    release_reverse_grants();
    update_fill_hold();
    release_timed_answers();
    answer_marked_lines();
    send_due_snoops();
    if (cfg.track_occupancy) count_open_txns();
    drive();
  endfunction

  // An open write transaction holds its write tracker, so a peak equal to
  // the tracker count shows that every tracker was in use at once.
  function void count_open_txns();
    int writes = 0;
    int reads = 0;
    foreach (txns[txn]) begin
      if (txn >= (1 << IOCB_TXN_READ_BIT)) reads++;
      else writes++;
    end
    if (writes > write_txns_peak) write_txns_peak = writes;
    if (reads > read_txns_peak) read_txns_peak = reads;
  endfunction

  // LINK
  function void sample_link();
    bit req = vif.m_fab_link_req;

    link_up = req && ack_reg;
    if (trace && link_up != was_up) $display("%0d home: link up %0d", now - 1, link_up);
    if (trace && link_up && (vif.s_fab_snp_credit || vif.s_fab_rsp_credit || vif.s_fab_dat_credit))
      $display("%0d home: bridge credits snoop %0d response %0d data %0d", now - 1, vif.s_fab_snp_credit,
               vif.s_fab_rsp_credit, vif.s_fab_dat_credit);
    if (was_up && !link_up) drop_link();
    if (link_up && !was_up) link_ups++;
    was_up = link_up;

    if (drop_until >= 0) begin
      if (!req) drop_wait_reset = 0;
      if (now >= drop_until && !drop_wait_reset) drop_until = -1;
    end
    if (drop_until >= 0 || !req) begin
      ack_next = 0;
      activate_at = -1;
    end else if (ack_reg) begin
      ack_next = 1;
    end else begin
      if (activate_at < 0) activate_at = now + home_config::pick(cfg.link_delay_min, cfg.link_delay_max) - 1;
      ack_next = now >= activate_at;
    end

    if (ack_next && !ack_reg) begin
      int start = now + home_config::pick(0, 2);
      foreach (owed[channel]) begin
        owed[channel] = 0;
        credit_due[channel].delete();
      end
      credit_due[HOME_CHANNEL_RREQ][start] += cfg.rreq_credits;
      credit_due[HOME_CHANNEL_WREQ][start] += cfg.wreq_credits;
      credit_due[HOME_CHANNEL_DAT][start] += cfg.dat_credits;
      credit_due[HOME_CHANNEL_RSP][start] += cfg.rsp_credits;
    end
  endfunction

  function void link_drop(int cycles);
    drop_until = now + cycles;
    drop_wait_reset = 1;
  endfunction

  // The bridge holds nothing after a drop. Data messages already taken
  // were applied on arrival, and their answers are dropped with the rest.
  function void drop_link();
    foreach (txns[txn])
      if (txns[txn].request.is_data && txns[txn].request.opcode == IOCB_DAT_ATOMIC) execute_atomic(txns[txn].request);
    foreach (lines[line]) begin
      home_line entry = lines[line];
      if (entry.owner == OWNER_BRIDGE) entry.owner = OWNER_NONE;
      entry.sharer = 0;
      entry.ack_pending = 0;
      entry.grant_sent = 0;
      entry.write_back_due = -1;
      entry.snoop_queued = 0;
      entry.snoop_sent = 0;
      entry.waiting.delete();
      if (entry.active != null && entry.active.phase inside {CPU_SNOOPING, CPU_WAIT_WRITE_BACK})
        entry.active.phase = CPU_OWNED;
    end
    txns.delete();
    stale_grants.delete();
    inject_queue.delete();
    pending_acks.delete();
    due_list.delete();
    reverse_batch.delete();
    reverse_release.delete();
    reverse_last = null;
    credit_grant_due.delete();
    snoops_out.delete();
    snoop_late.delete();
    write_backs_owed.delete();
    for (int home = 0; home < 16; home++) begin
      write_waiting[home].delete();
      snp_queue[home].delete();
      rsp_queue[home].delete();
      dat_queue[home].delete();
      for (int lane = 0; lane < 2; lane++) begin
        retried[home][lane].delete();
        awaiting[home][lane].delete();
        early_grants[home][lane] = 0;
      end
    end
    snp_credits = 0;
    rsp_in_credits = 0;
    dat_in_credits = 0;
    snoop_open = 0;
    foreach (bridge_hand[channel]) begin
      bridge_hand[channel] = 0;
      owed[channel] = 0;
      credit_due[channel].delete();
      pulse_driven[channel] = 0;
    end
  endfunction

  function void check_quiet();
    if (vif.m_fab_rreq_valid || vif.m_fab_wreq_valid || vif.m_fab_dat_valid || vif.m_fab_rsp_valid)
      error("the bridge sent a message while the link was down");
    if (vif.s_fab_snp_credit || vif.s_fab_rsp_credit || vif.s_fab_dat_credit)
      error("the bridge returned a credit while the link was down");
  endfunction

  // CREDITS
  function void take_credits();
    if (vif.s_fab_snp_credit) begin
      snp_credits++;
      snoop_open++;
    end
    if (vif.s_fab_rsp_credit) begin
      rsp_in_credits++;
      if (rsp_in_credits > BRIDGE_IN_CREDITS)
        error($sformatf("the bridge has %0d response credits out, more than %0d", rsp_in_credits,
                        BRIDGE_IN_CREDITS));
    end
    if (vif.s_fab_dat_credit) begin
      dat_in_credits++;
      if (dat_in_credits > BRIDGE_IN_CREDITS)
        error($sformatf("the bridge has %0d data credits out, more than %0d", dat_in_credits,
                        BRIDGE_IN_CREDITS));
    end
  endfunction

  function void consume(home_channel_e channel, string what);
    int due;
    message_seen[channel] = 1;
    if (bridge_hand[channel] < 1) error($sformatf("%s sent without a credit", what));
    else bridge_hand[channel]--;
    if (channel == HOME_CHANNEL_DAT && cfg.data_credit_delay_max > 0)
      due = now + home_config::pick(cfg.data_credit_delay_min, cfg.data_credit_delay_max);
    else
      due = now + home_config::pick(cfg.credit_return_delay_min, cfg.credit_return_delay_max);
    credit_due[channel][due] = credit_due[channel].exists(due) ? credit_due[channel][due] + 1 : 1;
  endfunction

  // Credits pulsed by the home in the cycle being sampled count as in hand
  // here, and messages of that cycle do not, to stay on the lenient side of
  // the bridge's own counting.
  function int hand_lenient(home_channel_e channel);
    return bridge_hand[channel] + int'(message_seen[channel]) + int'(pulse_driven[channel]);
  endfunction

  function void check_credit_reserve();
    int held = 0;
    if (!vif.s_fab_snp_credit) return;
    foreach (snoops_out[key]) if (snoops_out[key].snoop_sent && snoops_out[key].write_back_since_snoop) held++;
    if (snoop_open > cfg.snoop_depth)
      error($sformatf("snoop credit given with %0d snoops open, more than SNOOP_DEPTH %0d", snoop_open,
                      cfg.snoop_depth));
    if (snoop_open > hand_lenient(HOME_CHANNEL_RSP))
      error($sformatf("snoop credit given with %0d snoops open and %0d response credits in hand",
                      snoop_open, hand_lenient(HOME_CHANNEL_RSP)));
    if (snoop_open - held > hand_lenient(HOME_CHANNEL_DAT))
      error($sformatf("snoop credit given with %0d snoops open (%0d held write-backs gone) and %0d data credits in hand",
                      snoop_open, held, hand_lenient(HOME_CHANNEL_DAT)));
  endfunction

  function void check_home(bit [41:0] line, int home, string what);
    if (home >= cfg.homes || home != cfg.home_of(line))
      error($sformatf("%s for line %h goes to home %0d, the home table gives %0d", what, line, home,
                      cfg.home_of(line)));
  endfunction

  // DATA FROM THE BRIDGE
  function void take_data();
    home_request request;
    if (!vif.m_fab_dat_valid) return;

    request = new();
    request.is_data = 1;
    request.opcode = vif.m_fab_dat_opcode;
    request.txn = vif.m_fab_dat_txn;
    request.home = vif.m_fab_dat_home;
    request.line = vif.m_fab_dat_addr;
    request.mask = vif.m_fab_dat_mask;
    request.data = vif.m_fab_dat_data;
    request.poison = vif.m_fab_dat_poison;
    request.comp = vif.m_fab_dat_comp;
    request.atomic = vif.m_fab_dat_atomic;
    request.arrival = now;

    if (bridge_hand[HOME_CHANNEL_DAT] <= cfg.snoop_depth) begin
      // A held snoop may be answered before its write-back leaves.
      bit parked = request.opcode inside {IOCB_DAT_WB_FULL, IOCB_DAT_WB_PARTIAL} && !request.comp
          && lines.exists(request.line)
          && (lines[request.line].snoop_sent || lines[request.line].write_back_due >= 0);
      if (!parked)
        error($sformatf("data message (opcode %0d, line %h) took one of the %0d reserved data credits",
                        request.opcode, request.line, cfg.snoop_depth));
      else begin
        reserved_data_messages++;
        reserved_run++;
        if (reserved_run > reserved_run_max) reserved_run_max = reserved_run;
      end
    end
    consume(HOME_CHANNEL_DAT, $sformatf("data message (opcode %0d, line %h)", request.opcode, request.line));
    check_home(request.line, request.home, "data message");
    note(HOME_LOG_DAT_IN, request.opcode, request.txn, request.line, 0, request.data);

    // The channel stays in order, so everything behind a held write-back waits too.
    if (late_data.size() > 0 || (write_back_held.exists(request.line) && !request.comp
        && request.opcode inside {IOCB_DAT_WB_FULL, IOCB_DAT_WB_PARTIAL})) begin
      late_data.push_back(request);
      return;
    end
    apply_data(request);
  endfunction

  function void apply_data(home_request request);
    case (request.opcode)
      IOCB_DAT_WB_FULL, IOCB_DAT_WB_PARTIAL: begin
        if (request.atomic != 0)
          error($sformatf("write-back of line %h carries atomic opcode %0d", request.line, request.atomic));
        if (request.comp) take_device_write(request);
        else take_write_back(request);
      end
      IOCB_DAT_ATOMIC: take_atomic(request);
      default: error($sformatf("data message with undefined opcode %0d", request.opcode));
    endcase
  endfunction

  function void take_write_back(home_request request);
    home_txn  record;
    home_line entry = get_line(request.line);
    bit [63:0] mask = (request.opcode == IOCB_DAT_WB_FULL) ? '1 : request.mask;

    int stale = -1;

    if (stale_grants.exists(int'(request.txn)))
      foreach (stale_grants[int'(request.txn)][index])
        if (stale < 0 && stale_grants[int'(request.txn)][index].target.line == request.line) stale = index;
    if (stale < 0 && (request.txn[IOCB_TXN_READ_BIT] || !txns.exists(int'(request.txn))
                   || txns[int'(request.txn)].state != TXN_GRANTED)) begin
      error($sformatf("write-back of line %h on txn %h, which holds no grant", request.line, request.txn));
      write_bytes(request.line, request.data, mask, request.poison);
      return;
    end

    record = (stale >= 0) ? stale_grants[int'(request.txn)][stale] : txns[int'(request.txn)];
    if (!record.grant_sent)
      error($sformatf("write-back of line %h on txn %h before its grant was sent", request.line, request.txn));
    else if (now < record.grant_cycle + 2)
      error($sformatf("write-back of line %h on txn %h in the cycle its grant arrived", request.line, request.txn));
    if (pending_acks.exists(int'(request.txn))) acks_after_write_back++;
    if (record.target.line != request.line) begin
      error($sformatf("write-back of line %h on txn %h, which owns line %h", request.line, request.txn,
                      record.target.line));
      return;
    end
    if (record.request.home != request.home)
      error($sformatf("write-back of line %h goes to home %0d, its grant came from home %0d", request.line,
                      request.home, record.request.home));
    if (record.request.opcode == IOCB_REQ_OWN_NODATA && request.opcode != IOCB_DAT_WB_FULL)
      error($sformatf("write-back of line %h after OWN_NODATA is not WB_FULL", request.line));
    if (record.request.opcode == IOCB_REQ_OWN_DATA && request.opcode != IOCB_DAT_WB_PARTIAL)
      error($sformatf("write-back of line %h after OWN_DATA is not WB_PARTIAL", request.line));

    write_bytes(request.line, request.data, mask, request.poison);
    write_backs++;
    entry.write_backs++;
    entry.write_back_due = -1;
    entry.collected = 0;
    entry.owner = OWNER_NONE;
    entry.sharer = 0;
    entry.grant_sent = 0;
    if (entry.snoop_sent) entry.write_back_since_snoop = 1;
    if (entry.active != null && entry.active.phase == CPU_WAIT_WRITE_BACK) entry.active.phase = CPU_OWNED;
    if (stale < 0) begin
      txns.delete(int'(request.txn));
    end else begin
      stale_grants[int'(request.txn)].delete(stale);
      if (stale_grants[int'(request.txn)].size() == 0) stale_grants.delete(int'(request.txn));
    end
    mark(entry);
  endfunction

  // A granted txn that is reused is kept aside after the error, so that its
  // late write-back still finds its line and the run goes on to show later
  // faults.
  function bit txn_free(home_request request, string what);
    int key = int'(request.txn);
    if (!txns.exists(key)) return 1;
    error($sformatf("%s on txn %h, which is still outstanding", what, request.txn));
    if (txns[key].state != TXN_GRANTED) return 0;
    stale_grants[key].push_back(txns[key]);
    txns.delete(key);
    return 1;
  endfunction

  function void start_data_answer(home_request request);
    home_txn record = new();
    record.state = TXN_DATA;
    record.request = request;
    txns[int'(request.txn)] = record;
    request.due = now + latency(0);
    due_list[request.due].push_back(request);
  endfunction

  function void take_device_write(home_request request);
    bit [63:0] mask = (request.opcode == IOCB_DAT_WB_FULL) ? '1 : request.mask;
    if (request.txn[IOCB_TXN_READ_BIT])
      error($sformatf("device write of line %h on read txn %h", request.line, request.txn));
    if (!txn_free(request, "device write")) return;
    write_bytes(request.line, request.data, mask, request.poison);
    device_writes++;
    request.result_error = cfg.completion_error.exists(request.line) ? cfg.completion_error[request.line] : 0;
    start_data_answer(request);
  endfunction

  // An atomic waits for its latency and then, like a request, for every
  // CPU operation on the line to finish, so no CPU holds the line while the
  // home changes it.
  function void take_atomic(home_request request);
    int offset;
    int size;

    if (!request.txn[IOCB_TXN_READ_BIT])
      error($sformatf("ATOMIC to line %h on write txn %h", request.line, request.txn));
    if (!txn_free(request, "ATOMIC")) return;
    if (lines.exists(request.line) && lines[request.line].owner == OWNER_BRIDGE)
      error($sformatf("ATOMIC to line %h, which the bridge owns", request.line));

    atomic_operand(request, offset, size);
    if (offset < 0 || request.mask != ((64'(1) << size) - 1) << offset || offset % size != 0
        || !(request.atomic inside {IOCB_AXOP_ATOMIC_ADD, IOCB_AXOP_ATOMIC_SWAP, IOCB_AXOP_ATOMIC_CAS})
        || (request.atomic == IOCB_AXOP_ATOMIC_CAS && !(size inside {8, 16, 32}))
        || (request.atomic != IOCB_AXOP_ATOMIC_CAS && !(size inside {4, 8}))) begin
      error($sformatf("ATOMIC %0d to line %h with mask %h, which is not a legal operand", request.atomic,
                      request.line, request.mask));
      return;
    end

    begin
      home_txn record = new();
      record.state = TXN_DATA;
      record.request = request;
      txns[int'(request.txn)] = record;
    end
    request.due = now + home_config::pick(cfg.atomic_latency_min, cfg.atomic_latency_max);
    due_list[request.due].push_back(request);
    atomics++;
  endfunction

  // First byte and byte count of the mask.
  static function void atomic_operand(home_request request, output int offset, output int size);
    offset = -1;
    size = 0;
    for (int index = 0; index < 64; index++) begin
      if (request.mask[index]) begin
        if (offset < 0) offset = index;
        size++;
      end
    end
  endfunction

  // Read error and read poison injected on a line apply to atomics as well.
  function bit [1:0] atomic_error(bit [41:0] line);
    if (cfg.atomic_error.exists(line)) return cfg.atomic_error[line];
    if (cfg.read_error.exists(line)) return cfg.read_error[line];
    return IOCB_FAB_OK;
  endfunction

  function bit atomic_poison(bit [41:0] line);
    return cfg.atomic_poison.exists(line) || cfg.read_poison.exists(line);
  endfunction

  // A result with an error code leaves memory as it was.
  function void execute_atomic(home_request request);
    int         offset;
    int         size;
    int         operand;
    bit [511:0] value;
    bit [127:0] old_value;
    bit [127:0] operand_value;
    bit [127:0] swap_value;
    bit [127:0] new_value;
    bit         write;
    home_line   entry;

    if (request.executed) return;
    request.executed = 1;
    entry = get_line(request.line);
    entry.atomics++;
    atomic_operand(request, offset, size);
    operand = (request.atomic == IOCB_AXOP_ATOMIC_CAS) ? size / 2 : size;

    value = line_data(request.line);
    old_value = '0;
    operand_value = '0;
    swap_value = '0;
    for (int index = 0; index < operand; index++) begin
      old_value[8*index+:8] = value[8*(offset+index)+:8];
      operand_value[8*index+:8] = request.data[8*(offset+index)+:8];
      swap_value[8*index+:8] = request.data[8*(offset+operand+index)+:8];
    end
    write = 1;
    case (request.atomic)
      IOCB_AXOP_ATOMIC_ADD: new_value = old_value + operand_value;
      IOCB_AXOP_ATOMIC_SWAP: new_value = operand_value;
      default: begin
        new_value = swap_value;
        write = old_value == operand_value;
      end
    endcase

    request.result = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    for (int index = 0; index < operand; index++) request.result[8*(offset+index)+:8] = old_value[8*index+:8];
    request.result_poison = line_poison(request.line) || atomic_poison(request.line);
    request.result_error = atomic_error(request.line);
    entry.cpu_copy = '0;
    if (request.result_error != 0) return;
    if (write)
      for (int index = 0; index < operand; index++) value[8*(offset+index)+:8] = new_value[8*index+:8];
    memory[request.line] = value;
    if (request.poison) memory_poison[request.line] = 1;
  endfunction

  // RESPONSES FROM THE BRIDGE
  function void take_response();
    bit [3:0] opcode;
    bit [8:0] txn;
    int       home;
    if (!vif.m_fab_rsp_valid) return;

    opcode = vif.m_fab_rsp_opcode;
    txn = vif.m_fab_rsp_txn;
    home = vif.m_fab_rsp_home;
    if (opcode == IOCB_RSP_GRANT_ACK && bridge_hand[HOME_CHANNEL_RSP] <= cfg.snoop_depth)
      error($sformatf("GRANT_ACK on txn %h took one of the %0d reserved response credits", txn, cfg.snoop_depth));
    consume(HOME_CHANNEL_RSP, $sformatf("response (opcode %0d)", opcode));
    note(HOME_LOG_RSP_IN, opcode, (opcode == IOCB_RSP_GRANT_ACK) ? txn : 9'(vif.m_fab_rsp_snoop_id), 0, 0, '0);

    case (opcode)
      IOCB_RSP_GRANT_ACK: take_grant_ack(txn, home);
      IOCB_RSP_SNOOP_INVALID, IOCB_RSP_SNOOP_RELEASED: take_snoop_response(opcode, vif.m_fab_rsp_snoop_id, home);
      default: error($sformatf("response with undefined opcode %0d", opcode));
    endcase
  endfunction

  function void take_grant_ack(bit [8:0] txn, int home);
    int found = -1;
    int key = int'(txn);
    if (pending_acks.exists(key)) begin
      for (int index = 0; index < pending_acks[key].size(); index++) begin
        if (pending_acks[key][index].home == home) begin
          found = index;
          break;
        end
      end
    end
    if (found < 0) begin
      error($sformatf("GRANT_ACK on txn %h to home %0d without a grant", txn, home));
      return;
    end
    begin
      home_grant grant = pending_acks[int'(txn)][found];
      pending_acks[int'(txn)].delete(found);
      if (pending_acks[int'(txn)].size() == 0) pending_acks.delete(int'(txn));
      if (grant.target.owner == OWNER_BRIDGE && grant.target.grant_serial == grant.serial) begin
        grant.target.ack_pending = 0;
        mark(grant.target);
      end
    end
  endfunction

  function void take_snoop_response(bit [3:0] opcode, bit [7:0] snoop_id, int home);
    int       key = home * 256 + int'(snoop_id);
    home_line entry;
    int       answer_latency;

    if (!snoops_out.exists(key) || !snoops_out[key].snoop_sent) begin
      error($sformatf("snoop response with snoop ID %h and home %0d matches no snoop sent", snoop_id, home));
      return;
    end
    entry = snoops_out[key];
    snoops_out.delete(key);
    snoop_open--;
    snoop_count++;
    answer_latency = now - 1 - entry.snoop_cycle;
    if (answer_latency > snoop_latency_max) snoop_latency_max = answer_latency;
    if (answer_latency > SNOOP_ANSWER_LIMIT && !snoop_late.exists(key))
      error($sformatf("snoop of line %h answered after %0d cycles, more than %0d", entry.line, answer_latency,
                      SNOOP_ANSWER_LIMIT));
    snoop_late.delete(key);
    entry.snoop_sent = 0;
    entry.snoop_queued = 0;

    // A SNP_SHARE of a line the bridge did not own marks no read there, so
    // the sharer listing must stay for the next SNP_INVALIDATE.
    if (entry.snoop_opcode == IOCB_SNP_SHARE && !entry.snoop_to_owner) begin
      shares_to_sharer++;
      if (opcode != IOCB_RSP_SNOOP_INVALID)
        error($sformatf("SNP_SHARE of line %h, which the bridge did not own, answered with opcode %0d", entry.line,
                        opcode));
    end else begin
      entry.sharer = 0;
    end

    // An owner that answers invalid has committed, so its write-back is
    // due within the answer bound of the snoop.
    if (opcode == IOCB_RSP_SNOOP_INVALID && entry.owner == OWNER_BRIDGE && !entry.write_back_since_snoop) begin
      entry.write_back_due = entry.snoop_cycle + SNOOP_ANSWER_LIMIT;
      write_backs_owed.push_back(entry);
      answers_before_write_back++;
    end

    if (opcode == IOCB_RSP_SNOOP_RELEASED) begin
      if (entry.owner != OWNER_BRIDGE) begin
        error($sformatf("SNOOP_RELEASED for line %h, which the bridge does not own", entry.line));
      end else begin
        releases++;
        if (entry.snoop_opcode == IOCB_SNP_SHARE) share_releases++;
        if (entry.dirty_grant) dirty_releases++;
        entry.owner = OWNER_NONE;
        entry.grant_sent = 0;
        if (txns.exists(int'(entry.owner_txn))) txns.delete(int'(entry.owner_txn));
      end
    end
    if (entry.active != null && entry.active.phase == CPU_SNOOPING)
      entry.active.phase = (entry.owner == OWNER_BRIDGE) ? CPU_WAIT_WRITE_BACK : CPU_OWNED;
    mark(entry);
  endfunction

  // REQUESTS FROM THE BRIDGE
  function void take_request(bit write_lane);
    home_request request;
    string       what;

    if (write_lane ? !vif.m_fab_wreq_valid : !vif.m_fab_rreq_valid) return;
    request = new();
    request.write_lane = write_lane;
    request.arrival = now;
    if (write_lane) begin
      request.opcode = vif.m_fab_wreq_opcode;
      request.txn = vif.m_fab_wreq_txn;
      request.home = vif.m_fab_wreq_home;
      request.line = vif.m_fab_wreq_addr;
      request.attr = vif.m_fab_wreq_attr;
      request.mask = '1;
      request.allow_retry = vif.m_fab_wreq_allow_retry;
      write_requests++;
    end else begin
      request.opcode = vif.m_fab_rreq_opcode;
      request.txn = vif.m_fab_rreq_txn;
      request.home = vif.m_fab_rreq_home;
      request.line = vif.m_fab_rreq_addr;
      request.attr = vif.m_fab_rreq_attr;
      request.mask = vif.m_fab_rreq_mask;
      request.allow_retry = vif.m_fab_rreq_allow_retry;
      read_requests++;
    end
    what = $sformatf("request (opcode %0d, txn %h, line %h)", request.opcode, request.txn, request.line);
    what = write_lane ? {"write lane ", what} : {"read lane ", what};
    consume(write_lane ? HOME_CHANNEL_WREQ : HOME_CHANNEL_RREQ, what);
    note(write_lane ? HOME_LOG_WREQ : HOME_LOG_RREQ, request.opcode, request.txn, request.line, request.allow_retry,
         '0);

    // FIELD CHECKS
    if (write_lane ? !(request.opcode inside {IOCB_REQ_OWN_NODATA, IOCB_REQ_OWN_DATA})
                   : !(request.opcode inside {[IOCB_REQ_READ_WATCHED:IOCB_REQ_INVALIDATE]})) begin
      error($sformatf("%s has an opcode not defined for its lane", what));
      return;
    end
    if (request.txn[IOCB_TXN_READ_BIT] == write_lane) error($sformatf("%s uses a txn of the wrong tracker kind", what));
    check_home(request.line, request.home, what);
    if (request.attr[IOCB_ATTR_DEVICE_BIT] != (request.opcode == IOCB_REQ_READ_DEVICE))
      error($sformatf("%s has attributes %b", what, request.attr));
    if (request.attr[IOCB_ATTR_DEVICE_BIT] && request.attr[IOCB_ATTR_NONCOHERENT_BIT])
      error($sformatf("%s is both device and non-coherent", what));

    // RESEND OR NEW REQUEST
    if (!request.allow_retry) begin
      if (!take_resend(request, what)) return;
    end else begin
      home_txn record;
      if (!txn_free(request, what)) return;
      record = new();
      record.state = TXN_WAITING;
      record.request = request;
      txns[int'(request.txn)] = record;
    end
    if (write_lane) write_waiting[request.home].push_back(request);
    if (request.allow_retry) begin
      requested_lines.push_back(request.line);
      if (requested_lines.size() > 32) void'(requested_lines.pop_front());
    end

    // SCHEDULE
    if (request.allow_retry && (chance(cfg.retry_percent) || retry_next_request.exists(request.line)
                                || retry_next_lane[write_lane] > 0)) begin
      if (!retry_next_request.exists(request.line) && retry_next_lane[write_lane] > 0) retry_next_lane[write_lane]--;
      retry_next_request.delete(request.line);
      request.retry = 1;
      request.due = now + home_config::pick(1, 3);
      due_list[request.due].push_back(request);
    end else if (!request.allow_retry && resend_latency >= 0) begin
      request.due = now + resend_latency;
      due_list[request.due].push_back(request);
    end else if (write_lane && cfg.reverse_grants > 0) begin
      request.due = now + latency(1) + cfg.line_delay(request.line);
      reverse_batch.push_back(request);
      last_write_arrival = now;
    end else begin
      request.due = now + latency(write_lane) + cfg.line_delay(request.line);
      due_list[request.due].push_back(request);
    end
  endfunction

  // Credit grants go to the oldest retried request of their home and lane,
  // but the bridge may send the granted resends of one lane in any order.
  function bit take_resend(home_request request, string what);
    home_request expected;
    home_txn     record;
    int          lane = int'(request.write_lane);
    int          found = -1;

    foreach (awaiting[request.home][lane][index]) begin
      if (awaiting[request.home][lane][index].txn == request.txn) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      if (retried[request.home][lane].size() > 0)
        error($sformatf("%s resent with allow_retry low, but the credit grants went to older retried requests (oldest waiting txn %h)",
                        what, retried[request.home][lane][0].txn));
      else
        error($sformatf("%s has allow_retry low without a credit grant", what));
      return 0;
    end

    expected = awaiting[request.home][lane][found];
    awaiting[request.home][lane].delete(found);
    if (request.line != expected.line || request.attr != expected.attr || request.mask != expected.mask
        || !(request.opcode == expected.opcode
             || (expected.opcode == IOCB_REQ_READ_WATCHED && request.opcode == IOCB_REQ_READ_ONCE)))
      error($sformatf("%s resent with fields other than those of its retried request (line %h opcode %0d)", what,
                      expected.line, expected.opcode));
    if (!txns.exists(int'(request.txn)) || txns[int'(request.txn)].state != TXN_RETRIED) begin
      error($sformatf("%s resent, but its txn was not retried", what));
      return 0;
    end
    record = txns[int'(request.txn)];
    record.state = TXN_WAITING;
    record.request = request;
    return 1;
  endfunction

  // ANSWERS
  function void start_due_requests();
    if (!due_list.exists(now)) return;
    foreach (due_list[now][index]) begin
      home_request request = due_list[now][index];
      if (answer_at.exists(request.line) && answer_at[request.line] > now) begin
        due_list[now + 1].push_back(request);
        continue;
      end
      if (request.is_data && request.opcode != IOCB_DAT_ATOMIC) send_data_answer(request);
      else if (request.is_data) begin
        home_line entry = get_line(request.line);
        if (entry.active != null || entry.owner != OWNER_NONE) atomics_behind_cpu++;
        entry.waiting.push_back(request);
        mark(entry);
      end else if (request.retry || retry_oldest(request)) send_retry(request);
      else begin
        home_line entry = get_line(request.line);
        entry.waiting.push_back(request);
        mark(entry);
      end
    end
    due_list.delete(now);
  endfunction

  function bit retry_oldest(home_request request);
    return cfg.retry_oldest_write && request.write_lane && request.allow_retry
        && write_waiting[request.home].size() > 1 && write_waiting[request.home][0] == request;
  endfunction

  function void forget_waiting_write(home_request request);
    if (!request.write_lane) return;
    foreach (write_waiting[request.home][index]) begin
      if (write_waiting[request.home][index] == request) begin
        write_waiting[request.home].delete(index);
        return;
      end
    end
  endfunction

  function void send_retry(home_request request);
    home_message message = new();
    forget_waiting_write(request);
    txns[int'(request.txn)].state = TXN_RETRIED;
    message.opcode = IOCB_RSP_RETRY;
    message.txn = request.txn;
    message.home = request.home;
    message.request = request;
    request.early_grant = chance(cfg.early_grant_percent);
    if (request.early_grant) begin
      home_message grant = new();
      grant.opcode = IOCB_RSP_CREDIT_GRANT;
      grant.home = request.home;
      grant.lane_class = request.write_lane;
      rsp_queue[request.home].push_back(grant);
    end
    rsp_queue[request.home].push_back(message);
    retries++;
  endfunction

  function void start_credit_grants();
    if (!credit_grant_due.exists(now)) return;
    foreach (credit_grant_due[now][index]) begin
      home_message message = new();
      message.opcode = IOCB_RSP_CREDIT_GRANT;
      message.home = credit_grant_due[now][index] / 2;
      message.lane_class = credit_grant_due[now][index] % 2;
      rsp_queue[message.home].push_back(message);
    end
    credit_grant_due.delete(now);
  endfunction

  function void send_data_answer(home_request request);
    home_message message = new();
    message.txn = request.txn;
    message.home = request.home;
    message.request = request;
    message.error = request.result_error;
    if (request.opcode == IOCB_DAT_ATOMIC) begin
      message.opcode = IOCB_DAT_ATOMIC_RESULT;
      message.data = request.result;
      message.poison = request.result_poison;
      dat_queue[request.home].push_back(message);
    end else begin
      message.opcode = IOCB_RSP_COMPLETION;
      rsp_queue[request.home].push_back(message);
    end
  endfunction

  // A dirty CPU copy is collected before the line is answered, so memory
  // is current even for OWN_NODATA, which carries no data.
  function bit ready_to_answer(home_line entry);
    if (entry.active == null && entry.owner == OWNER_CPU && entry.dirty) collect(entry);
    return entry.active == null && entry.owner == OWNER_NONE;
  endfunction

  function void collect(home_line entry);
    memory[entry.line] = entry.cpu_data;
    memory_poison[entry.line] = entry.cpu_poison;
    entry.dirty = 0;
    entry.collected = 1;
    entry.owner = OWNER_NONE;
  endfunction

  // CPUs write back every modified line, as at the end of a test.
  function void flush_cpu_lines();
    foreach (lines[line])
      if (lines[line].dirty && lines[line].active == null) collect(lines[line]);
  endfunction

  function int line_changes(bit [41:0] line);
    return lines.exists(line) ? lines[line].write_backs + lines[line].atomics + lines[line].cpu_writes : 0;
  endfunction

  function void answer_marked_lines();
    while (marked_lines.size() > 0) begin
      home_line entry = marked_lines.pop_front();
      entry.marked = 0;
      for (int index = 0; index < entry.waiting.size() && ready_to_answer(entry); ) begin
        home_request request = entry.waiting[index];
        if (answer_held(request)) begin
          index++;
          continue;
        end
        if (request.is_data && entry.snoop_queued) break;
        if (request.is_data && entry.sharer && chance(cfg.atomic_snoop_percent)) begin
          send_snoop(entry, IOCB_SNP_INVALIDATE);
          break;
        end
        void'(answer(entry, request));
        entry.waiting.delete(index);
      end
    end
  endfunction

  function home_message answer(home_line entry, home_request request);
    home_message message = new();
    message.txn = request.txn;
    message.home = request.home;
    message.request = request;
    if (request.is_data) begin
      execute_atomic(request);
      send_data_answer(request);
      return message;
    end
    forget_waiting_write(request);

    case (request.opcode)
      IOCB_REQ_READ_WATCHED, IOCB_REQ_READ_ONCE, IOCB_REQ_READ_DEVICE: begin
        message.opcode = IOCB_DAT_READ_DATA;
        message.data = line_data(request.line);
        message.poison = line_poison(request.line) || cfg.read_poison.exists(request.line);
        message.error = cfg.read_error.exists(request.line) ? cfg.read_error[request.line] : 0;
        if (request.opcode == IOCB_REQ_READ_WATCHED) entry.sharer = 1;
        dat_queue[request.home].push_back(message);
      end
      IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE: begin
        message.opcode = IOCB_RSP_COMPLETION;
        message.error = cfg.completion_error.exists(request.line) ? cfg.completion_error[request.line] : 0;
        if (request.opcode == IOCB_REQ_INVALIDATE) begin
          entry.sharer = 0;
          entry.cpu_copy = '0;
        end
        rsp_queue[request.home].push_back(message);
      end
      default: begin
        home_grant grant = new();
        grant.target = entry;
        grant.home = request.home;
        grant.serial = ++grant_serial;
        grant.txn = request.txn;
        message.grant = grant;
        message.error = cfg.grant_error.exists(request.line) ? cfg.grant_error[request.line] : 0;
        entry.owner = OWNER_BRIDGE;
        entry.owner_txn = request.txn;
        entry.cpu_copy = '0;
        entry.dirty_grant = entry.collected && request.opcode == IOCB_REQ_OWN_NODATA;
        if (entry.dirty_grant) dirty_grants++;
        entry.collected = 0;
        entry.grant_serial = grant.serial;
        entry.grant_sent = 0;
        entry.ack_pending = 1;
        entry.sharer = 0;
        txns[int'(request.txn)].state = TXN_GRANTED;
        txns[int'(request.txn)].target = entry;
        grants++;
        grants_by_line[request.line] = grants_by_line.exists(request.line) ? grants_by_line[request.line] + 1 : 1;
        if (request.opcode == IOCB_REQ_OWN_DATA) begin
          message.opcode = IOCB_DAT_GRANT_DATA;
          message.data = line_data(request.line);
          message.poison = line_poison(request.line);
          dat_queue[request.home].push_back(message);
        end else begin
          message.opcode = IOCB_RSP_GRANT;
          rsp_queue[request.home].push_back(message);
        end
      end
    endcase
    return message;
  endfunction

  // A data message that answers nothing the bridge waits for. The bridge
  // must log it as a protocol error and drop it.
  function void send_stray_data(bit [3:0] opcode, bit [8:0] txn, bit [41:0] line);
    home_message message = new();
    message.opcode = opcode;
    message.txn = txn;
    message.home = cfg.home_of(line);
    message.line = line;
    message.data = {16{$urandom}};
    message.stray = 1;
    dat_queue[message.home].push_back(message);
  endfunction

  // REVERSE GRANTS
  function void release_reverse_grants();
    home_request request;
    home_line    entry;

    if (cfg.reverse_grants <= 0 && reverse_batch.size() == 0 && reverse_release.size() == 0) return;
    if (reverse_batch.size() > 0 && (cfg.reverse_grants <= 0 || reverse_batch.size() >= cfg.reverse_grants
                                     || now - last_write_arrival >= cfg.reverse_flush_cycles)) begin
      while (reverse_batch.size() > 0) reverse_release.push_back(reverse_batch.pop_back());
      reverse_batches++;
    end

    if (reverse_release.size() == 0) return;
    if (reverse_last != null && !reverse_last.sent) return;
    request = reverse_release[0];
    if (now < request.due) return;
    entry = get_line(request.line);
    if (!ready_to_answer(entry)) return;
    void'(reverse_release.pop_front());
    if (retry_oldest(request)) begin
      send_retry(request);
      reverse_last = null;
    end else begin
      reverse_last = answer(entry, request);
    end
  endfunction

  // CPU OPERATIONS
  function cpu_operation cpu_submit(cpu_operation_e kind, int cpu, bit [41:0] line, bit [511:0] data,
                                    bit [63:0] mask = '1, bit keep_dirty = 0);
    cpu_operation operation = new();
    operation.kind = kind;
    operation.cpu = cpu;
    operation.line = line;
    operation.data = data;
    operation.mask = mask;
    operation.keep_dirty = keep_dirty;
    operation.due = now + home_config::pick(cfg.cpu_latency_min, cfg.cpu_latency_max);
    cpu_incoming.push_back(operation);
    return operation;
  endfunction

  function void take_cpu_operations();
    for (int index = 0; index < cpu_incoming.size(); ) begin
      cpu_operation operation = cpu_incoming[index];
      if (operation.due > now) begin
        index++;
        continue;
      end
      cpu_incoming.delete(index);
      begin
        home_line entry = get_line(operation.line);
        entry.cpu_queue.push_back(operation);
        if (entry.active == null) begin
          entry.active = entry.cpu_queue.pop_front();
          busy_lines.push_back(entry);
        end
      end
    end
  endfunction

  function void advance_cpu_operations();
    for (int index = 0; index < busy_lines.size(); ) begin
      home_line entry = busy_lines[index];
      if (advance_cpu(entry)) begin
        entry.active.done = 1;
        entry.active = null;
        mark(entry);
        if (entry.cpu_queue.size() > 0) begin
          entry.active = entry.cpu_queue.pop_front();
          index++;
        end else begin
          busy_lines.delete(index);
        end
      end else begin
        index++;
      end
    end
  endfunction

  // Returns 1 when the operation has finished.
  function bit advance_cpu(home_line entry);
    cpu_operation operation = entry.active;

    if (operation.phase == CPU_START) begin
      if (entry.snoop_queued) return 0;
      if (entry.owner == OWNER_CPU && entry.dirty) collect(entry);
      if (entry.owner == OWNER_BRIDGE) begin
        if (!entry.grant_sent || entry.ack_pending) return 0;
        send_snoop(entry, (operation.kind == CPU_READ && chance(cfg.share_snoop_percent)) ? IOCB_SNP_SHARE
                                                                                       : IOCB_SNP_INVALIDATE);
        operation.phase = CPU_SNOOPING;
        return 0;
      end
      if (entry.sharer && operation.kind != CPU_READ) begin
        send_snoop(entry, IOCB_SNP_INVALIDATE);
        operation.phase = CPU_SNOOPING;
        return 0;
      end
      operation.phase = CPU_OWNED;
    end

    case (operation.phase)
      CPU_OWNED: begin
        case (operation.kind)
          CPU_READ: begin
            operation.data = line_data(entry.line);
            note_cpu_event(CPU_EVENT_READ, operation, entry, operation.data);
            if (operation.keep_copy) entry.cpu_copy[operation.cpu] = 1'b1;
            return 1;
          end
          CPU_STEAL: begin
            entry.owner = OWNER_CPU;
            entry.cpu_copy = '0;
            operation.hold_until = now + home_config::pick(cfg.steal_hold_min, cfg.steal_hold_max);
          end
          default: cpu_write(entry, operation);
        endcase
        operation.phase = CPU_HOLD;
        return 0;
      end
      CPU_HOLD: begin
        if (now < operation.hold_until) return 0;
        if (!entry.dirty) entry.owner = OWNER_NONE;
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // A write merges its bytes into the current line. A line kept dirty stays
  // with the CPU until the home collects it.
  function void cpu_write(home_line entry, cpu_operation operation);
    bit [511:0] prior = line_data(entry.line);
    bit [511:0] value = prior;
    bit         poison = (operation.mask != '1) && line_poison(entry.line);

    for (int offset = 0; offset < 64; offset++)
      if (operation.mask[offset]) value[8*offset+:8] = operation.data[8*offset+:8];
    note_cpu_event(CPU_EVENT_WRITE, operation, entry, value, prior);
    entry.owner = OWNER_CPU;
    entry.cpu_copy = '0;
    entry.cpu_writes++;
    cpu_writes++;
    if (operation.keep_dirty) begin
      entry.dirty = 1;
      entry.cpu_data = value;
      entry.cpu_poison = poison;
    end else begin
      write_bytes(entry.line, value, '1, poison);
    end
    operation.hold_until = now + home_config::pick(1, 3);
  endfunction

  function void note_cpu_event(cpu_event_e kind, cpu_operation operation, home_line entry, bit [511:0] data,
                               bit [511:0] prior = '0);
    cpu_event event_record = new();
    event_record.kind = kind;
    event_record.cpu = operation.cpu;
    event_record.line = entry.line;
    event_record.prior = (kind == CPU_EVENT_READ) ? data : prior;
    event_record.data = data;
    event_record.mask = operation.mask;
    event_record.write_backs = entry.write_backs;
    event_record.atomics = entry.atomics;
    event_record.cpu_writes = entry.cpu_writes;
    cpu_events.push_back(event_record);
  endfunction

  function void send_snoop(home_line entry, bit [3:0] opcode);
    home_message message = new();
    int          home = cfg.home_of(entry.line);
    int          key;

    for (int attempt = 0; attempt < 256; attempt++) begin
      key = home * 256 + int'(next_snoop_id[home]);
      next_snoop_id[home]++;
      if (!snoops_out.exists(key)) break;
    end
    message.opcode = opcode;
    message.home = home;
    message.line = entry.line;
    message.snoop_id = 8'(key % 256);
    message.target = entry;
    if (opcode == IOCB_SNP_SHARE && entry.owner != OWNER_BRIDGE)
      error($sformatf("home model sends SNP_SHARE for line %h, which it does not record as owned by the bridge",
                      entry.line));
    entry.snoop_queued = 1;
    entry.snoop_opcode = opcode;
    entry.snoop_to_owner = entry.owner == OWNER_BRIDGE;
    entry.snoop_id = message.snoop_id;
    entry.snoop_home = home;
    snoops_out[key] = entry;
    snp_queue[home].push_back(message);
  endfunction

  function void check_snoop_timeouts();
    for (int index = 0; index < write_backs_owed.size(); ) begin
      home_line entry = write_backs_owed[index];
      if (entry.write_back_due >= 0 && now - 1 > entry.write_back_due) begin
        error($sformatf("SNOOP_INVALID for line %h came from its owner, and no write-back followed within %0d cycles of the snoop",
                        entry.line, SNOOP_ANSWER_LIMIT));
        entry.write_back_due = -1;
      end
      if (entry.write_back_due < 0) write_backs_owed.delete(index);
      else index++;
    end
    foreach (snoops_out[key]) begin
      home_line entry = snoops_out[key];
      if (entry.snoop_sent && !snoop_late.exists(key) && now - 1 - entry.snoop_cycle >= SNOOP_ANSWER_LIMIT) begin
        snoop_late[key] = 1;
        error($sformatf("snoop of line %h (ID %h, home %0d) not answered within %0d cycles", entry.line,
                        entry.snoop_id, entry.snoop_home, SNOOP_ANSWER_LIMIT));
      end
    end
  endfunction

  // DRIVE
  function home_message pick_message(ref home_message channel_queue[16][$]);
    int start = int'($urandom_range(cfg.homes - 1, 0));
    for (int offset = 0; offset < cfg.homes; offset++) begin
      int home = (start + offset) % cfg.homes;
      if (channel_queue[home].size() > 0 && !stalled(channel_queue[home][0])) return channel_queue[home].pop_front();
    end
    return null;
  endfunction

  function void drive();
    bit          up = ack_next && vif.m_fab_link_req;
    home_message message;

    ack_reg = ack_next;
    vif.m_fab_link_ack <= ack_next;

    // CREDIT RETURNS
    foreach (owed[channel]) begin
      if (credit_due[channel].exists(now)) begin
        owed[channel] += credit_due[channel][now];
        credit_due[channel].delete(now);
      end
      if (now >= credit_stall_until[channel] && chance(cfg.credit_stall_percent))
        credit_stall_until[channel] = now + home_config::pick(cfg.credit_stall_min, cfg.credit_stall_max);
      pulse_driven[channel] = up && owed[channel] > 0
          && bridge_hand[channel] < CREDIT_MAX && now >= credit_stall_until[channel]
          && !credit_held[channel];
      if (pulse_driven[channel]) owed[channel]--;
    end
    if (pulse_driven[HOME_CHANNEL_DAT]) reserved_run = 0;
    if (trace && (pulse_driven[0] || pulse_driven[1] || pulse_driven[2] || pulse_driven[3]))
      $display("%0d home: credits read lane %0d write lane %0d data %0d response %0d", now, pulse_driven[0],
               pulse_driven[1], pulse_driven[2], pulse_driven[3]);
    vif.m_fab_rreq_credit <= pulse_driven[HOME_CHANNEL_RREQ];
    vif.m_fab_wreq_credit <= pulse_driven[HOME_CHANNEL_WREQ];
    vif.m_fab_dat_credit <= pulse_driven[HOME_CHANNEL_DAT];
    vif.m_fab_rsp_credit <= pulse_driven[HOME_CHANNEL_RSP];

    foreach (send_stall_until[channel])
      if (now >= send_stall_until[channel] && chance(cfg.send_stall_percent))
        send_stall_until[channel] = now + home_config::pick(cfg.send_stall_min, cfg.send_stall_max);

    if (up && inject_ready()) begin
      drive_injected();
      return;
    end

    // SNOOP
    message = (up && snp_credits > 0 && now >= send_stall_until[0]) ? pick_message(snp_queue) : null;
    vif.s_fab_snp_valid <= message != null;
    if (message != null) begin
      snp_credits--;
      snoops_sent++;
      message.sent = 1;
      message.target.snoop_sent = 1;
      message.target.snoop_cycle = now;
      message.target.write_back_since_snoop = 0;
      vif.s_fab_snp_opcode <= message.opcode;
      vif.s_fab_snp_id <= message.snoop_id;
      vif.s_fab_snp_home <= 4'(message.home);
      vif.s_fab_snp_addr <= message.line;
      note(HOME_LOG_SNP_OUT, message.opcode, 9'(message.snoop_id), message.line, 0, '0);
    end

    // RESPONSE
    message = (up && rsp_in_credits > 0 && now >= send_stall_until[1]) ? pick_message(rsp_queue) : null;
    vif.s_fab_rsp_valid <= message != null;
    if (message != null) begin
      rsp_in_credits--;
      sent(message, 1);
      vif.s_fab_rsp_opcode <= message.opcode;
      vif.s_fab_rsp_txn <= (message.opcode == IOCB_RSP_CREDIT_GRANT) ? 9'($urandom) : message.txn;
      vif.s_fab_rsp_home <= 4'(message.home);
      vif.s_fab_rsp_class <= (message.opcode == IOCB_RSP_CREDIT_GRANT) ? message.lane_class : 1'($urandom);
      vif.s_fab_rsp_error <= (message.opcode inside {IOCB_RSP_RETRY, IOCB_RSP_CREDIT_GRANT}) ? 2'($urandom)
                                                                                            : message.error;
      note(HOME_LOG_RSP_OUT, message.opcode, message.txn, (message.request != null) ? message.request.line : '0, 0,
           '0);
    end

    // DATA
    message = (up && dat_in_credits > 0 && now >= send_stall_until[2]) ? pick_message(dat_queue) : null;
    vif.s_fab_dat_valid <= message != null;
    if (message != null) begin
      dat_in_credits--;
      sent(message, 0);
      vif.s_fab_dat_opcode <= message.opcode;
      vif.s_fab_dat_txn <= message.txn;
      vif.s_fab_dat_home <= 4'(message.home);
      vif.s_fab_dat_error <= message.error;
      vif.s_fab_dat_poison <= message.poison;
      vif.s_fab_dat_data <= message.data;
      note(HOME_LOG_DAT_OUT, message.opcode, message.txn, (message.request != null) ? message.request.line : '0, 0,
           message.data);
    end
  endfunction

  // INJECTION
  // Each set leaves in the first cycle with a credit on each of its
  // channels, ahead of the normal queues, and sets leave in queue order.
  // Responses and data skip the bookkeeping of answers, because the bridge
  // must drop them. A snoop is recorded so that its answer is expected.
  function void inject(home_inject_set set);
    inject_queue.push_back(set);
  endfunction

  function bit inject_ready();
    home_inject_set set;
    if (inject_queue.size() == 0) return 0;
    set = inject_queue[0];
    return (set.snoop == null || snp_credits > 0) && (set.response == null || rsp_in_credits > 0)
        && (set.data == null || dat_in_credits > 0);
  endfunction

  function void drive_injected();
    home_inject_set set = inject_queue.pop_front();
    vif.s_fab_snp_valid <= set.snoop != null;
    vif.s_fab_rsp_valid <= set.response != null;
    vif.s_fab_dat_valid <= set.data != null;
    if (set.snoop != null) begin
      home_line entry = get_line(set.snoop.line);
      int       home = set.snoop.home;
      int       key;
      for (int attempt = 0; attempt < 256; attempt++) begin
        key = home * 256 + int'(next_snoop_id[home]);
        next_snoop_id[home]++;
        if (!snoops_out.exists(key)) break;
      end
      entry.snoop_id = 8'(key % 256);
      entry.snoop_home = home;
      entry.snoop_opcode = set.snoop.opcode;
      entry.snoop_to_owner = entry.owner == OWNER_BRIDGE;
      entry.snoop_queued = 1;
      entry.snoop_sent = 1;
      entry.snoop_cycle = now;
      entry.write_back_since_snoop = 0;
      snoops_out[key] = entry;
      snp_credits--;
      snoops_sent++;
      vif.s_fab_snp_opcode <= set.snoop.opcode;
      vif.s_fab_snp_id <= entry.snoop_id;
      vif.s_fab_snp_home <= 4'(home);
      vif.s_fab_snp_addr <= set.snoop.line;
    end
    if (set.response != null) begin
      rsp_in_credits--;
      vif.s_fab_rsp_opcode <= set.response.opcode;
      vif.s_fab_rsp_txn <= set.response.txn;
      vif.s_fab_rsp_home <= 4'(set.response.home);
      vif.s_fab_rsp_class <= set.response.lane_class;
      vif.s_fab_rsp_error <= set.response.error;
    end
    if (set.data != null) begin
      dat_in_credits--;
      vif.s_fab_dat_opcode <= set.data.opcode;
      vif.s_fab_dat_txn <= set.data.txn;
      vif.s_fab_dat_home <= 4'(set.data.home);
      vif.s_fab_dat_error <= set.data.error;
      vif.s_fab_dat_poison <= set.data.poison;
      vif.s_fab_dat_data <= set.data.data;
    end
    injected_sets++;
  endfunction

  // Bookkeeping of an answer in the cycle it leaves. Opcodes of the
  // response and data channels overlap, so the channel is passed along.
  function void sent(home_message message, bit response);
    message.sent = 1;
    if (message.stray) return;
    if (response) case (message.opcode)
      IOCB_RSP_RETRY: begin
        int lane = int'(message.request.write_lane);
        if (early_grants[message.home][lane] > 0) begin
          early_grants[message.home][lane]--;
          awaiting[message.home][lane].push_back(message.request);
        end else begin
          retried[message.home][lane].push_back(message.request);
        end
        if (message.request.early_grant) return;
        if (credit_grant_held.exists(message.request.line))
          held_credit_grants[message.request.line] = message.home * 2 + lane;
        else
          credit_grant_due[now + home_config::pick(cfg.credit_grant_delay_min, cfg.credit_grant_delay_max)]
              .push_back(message.home * 2 + lane);
        return;
      end
      IOCB_RSP_CREDIT_GRANT: begin
        credit_grants++;
        if (retried[message.home][message.lane_class].size() == 0)
          early_grants[message.home][message.lane_class]++;
        else
          awaiting[message.home][message.lane_class].push_back(
              retried[message.home][message.lane_class].pop_front());
        return;
      end
      default: ;
    endcase
    if (message.grant != null) begin
      home_line entry = message.grant.target;
      if (entry.grant_serial == message.grant.serial) entry.grant_sent = 1;
      if (txns.exists(int'(message.txn))) begin
        txns[int'(message.txn)].grant_sent = 1;
        txns[int'(message.txn)].grant_cycle = now;
      end
      pending_acks[int'(message.txn)].push_back(message.grant);
      mark(entry);
    end else if (txns.exists(int'(message.txn))) begin
      txns.delete(int'(message.txn));
    end
  endfunction

  // TEST CONTROLS
  function void note(home_log_e kind, bit [3:0] opcode, bit [8:0] txn, bit [41:0] line, bit allow_retry,
                     bit [511:0] data);
    home_event event_entry;
    if (!log_enable) return;
    event_entry = new();
    event_entry.cycle = now;
    event_entry.kind = kind;
    event_entry.opcode = opcode;
    event_entry.txn = txn;
    event_entry.line = line;
    event_entry.allow_retry = allow_retry;
    event_entry.data = data;
    log.push_back(event_entry);
  endfunction

  function bit answer_held(home_request request);
    if (fill_hold_lane == int'(request.write_lane) && !request.is_data) return 1;
    if (answer_at.exists(request.line) && (now < answer_at[request.line] || lines[request.line].snoop_queued))
      return 1;
    if (request.write_lane && grant_at.exists(request.line) && now < grant_at[request.line]) return 1;
    return request.write_lane ? grant_held.exists(request.line) : read_held.exists(request.line);
  endfunction

  // TIMED ANSWERS AND SNOOPS
  // A timed line keeps its answers until the given cycle. A grant of the
  // line also waits while a snoop of it is out, as H5 requires.
  function void answer_line_at(bit [41:0] line, int cycle);
    answer_at[line] = cycle;
  endfunction

  function void release_timed_answers();
    foreach (answer_at[line])
      if (now >= answer_at[line] && lines.exists(line) && lines[line].waiting.size() > 0) mark(lines[line]);
    foreach (grant_at[line])
      if (now >= grant_at[line] && lines.exists(line) && lines[line].waiting.size() > 0) mark(lines[line]);
  endfunction

  // Only the ownership requests of the line wait, so reads of it go on.
  function void grant_line_at(bit [41:0] line, int cycle);
    grant_at[line] = cycle;
  endfunction

  // A due snoop waits while H3 forbids it, that is while the bridge owns the
  // line and its GRANT_ACK has not arrived, and while another snoop of the
  // line is out.
  function void snoop_line_at(bit [41:0] line, int cycle);
    snoops_due[cycle].push_back(line);
  endfunction

  function void send_due_snoops();
    bit [41:0] later[$];
    if (!snoops_due.exists(now)) return;
    foreach (snoops_due[now][index]) begin
      home_line entry = get_line(snoops_due[now][index]);
      if (entry.snoop_queued || (entry.owner == OWNER_BRIDGE && (!entry.grant_sent || entry.ack_pending)))
        later.push_back(entry.line);
      else
        send_snoop(entry, IOCB_SNP_INVALIDATE);
    end
    snoops_due.delete(now);
    foreach (later[index]) snoops_due[now + 1].push_back(later[index]);
  endfunction

  // FILL HOLD
  // Answers of one lane wait until the lane has the given number of open
  // transactions, or until the hold runs out.
  function void start_fill_hold(int lane, int target, int cycles);
    end_fill_hold();
    fill_hold_lane = lane;
    fill_hold_target = target;
    fill_hold_until = now + cycles;
  endfunction

  function void end_fill_hold();
    if (fill_hold_lane < 0) return;
    fill_hold_lane = -1;
    foreach (lines[line]) if (lines[line].waiting.size() > 0) mark(lines[line]);
  endfunction

  function void update_fill_hold();
    int open = 0;
    if (fill_hold_lane < 0) return;
    foreach (txns[txn]) if (txns[txn].request != null && txns[txn].request.write_lane == fill_hold_lane
                            && !txns[txn].request.is_data) open++;
    if (open >= fill_hold_target || now >= fill_hold_until) end_fill_hold();
  endfunction

  // READ_DATA is the only data-channel answer to a read lane request.
  function bit stalled(home_message message);
    return message.request != null && !message.request.write_lane && !message.request.is_data
        && message.opcode == IOCB_DAT_READ_DATA && read_data_held.exists(message.request.line);
  endfunction

  function void hold_grants(bit [41:0] line);
    grant_held[line] = 1;
  endfunction

  function void release_grants(bit [41:0] line);
    grant_held.delete(line);
    mark(get_line(line));
  endfunction

  function void hold_reads(bit [41:0] line);
    read_held[line] = 1;
  endfunction

  function void release_reads(bit [41:0] line);
    read_held.delete(line);
    mark(get_line(line));
  endfunction

  function void hold_read_data(bit [41:0] line);
    read_data_held[line] = 1;
  endfunction

  function void release_read_data(bit [41:0] line);
    read_data_held.delete(line);
  endfunction

  function void hold_write_backs(bit [41:0] line);
    write_back_held[line] = 1;
  endfunction

  function void release_write_backs(bit [41:0] line);
    write_back_held.delete(line);
    while (late_data.size() > 0) begin
      home_request request = late_data[0];
      if (write_back_held.exists(request.line) && !request.comp
          && request.opcode inside {IOCB_DAT_WB_FULL, IOCB_DAT_WB_PARTIAL}) break;
      void'(late_data.pop_front());
      apply_data(request);
    end
  endfunction

  function void retry_next(bit [41:0] line);
    retry_next_request[line] = 1;
  endfunction

  function void hold_credit_grant(bit [41:0] line);
    credit_grant_held[line] = 1;
  endfunction

  function void release_credit_grant(bit [41:0] line);
    credit_grant_held.delete(line);
    if (!held_credit_grants.exists(line)) return;
    credit_grant_due[now + 1].push_back(held_credit_grants[line]);
    held_credit_grants.delete(line);
  endfunction

  function void hold_credits(home_channel_e channel);
    credit_held[channel] = 1;
  endfunction

  function void release_credits(home_channel_e channel);
    credit_held[channel] = 0;
  endfunction

  // END OF TEST
  function int unacknowledged();
    int count = 0;
    foreach (pending_acks[txn]) count += pending_acks[txn].size();
    return count;
  endfunction

  function bit check_end();
    bit ok = errors == 0;
    int shown = 0;

    if (errors > 0) $display("home model: %0d errors, first: %s", errors, first_error);
    foreach (txns[txn]) begin
      ok = 0;
      if (shown++ < 8)
        $display("home model: txn %h (line %h, opcode %0d) still open in state %s", txn,
                 txns[txn].request.line, txns[txn].request.opcode, txns[txn].state.name());
    end
    foreach (stale_grants[txn]) begin
      ok = 0;
      if (shown++ < 8)
        $display("home model: reused txn %h never wrote back line %h", txn, stale_grants[txn][0].target.line);
    end
    foreach (pending_acks[txn]) begin
      ok = 0;
      if (shown++ < 16) $display("home model: grant on txn %h never acknowledged", txn);
    end
    foreach (lines[line]) begin
      if (lines[line].owner == OWNER_BRIDGE || lines[line].active != null || lines[line].waiting.size() > 0) begin
        ok = 0;
        if (shown++ < 24)
          $display("home model: line %h left with owner %s, %0d requests waiting, CPU operation %0d",
                   line, lines[line].owner.name(), lines[line].waiting.size(), lines[line].active != null);
      end
    end
    if (held_credit_grants.size() > 0) begin
      ok = 0;
      $display("home model: %0d credit grants held back and never sent", held_credit_grants.size());
    end
    if (late_data.size() > 0) begin
      ok = 0;
      $display("home model: %0d data messages from the bridge held back and never applied", late_data.size());
    end
    if (inject_queue.size() > 0) begin
      ok = 0;
      $display("home model: %0d injected message sets never sent", inject_queue.size());
    end
    if (snoops_out.size() > 0 || due_list.size() > 0 || reverse_batch.size() > 0 || reverse_release.size() > 0
        || cpu_incoming.size() > 0 || credit_grant_due.size() > 0 || snoops_due.size() > 0) begin
      ok = 0;
      $display("home model: %0d snoops, %0d answer slots, %0d reverse grants, %0d CPU operations, %0d credit grants, %0d timed snoops pending",
               snoops_out.size(), due_list.size(), reverse_batch.size() + reverse_release.size(),
               cpu_incoming.size(), credit_grant_due.size(), snoops_due.size());
    end
    for (int home = 0; home < 16; home++) begin
      if (snp_queue[home].size() + rsp_queue[home].size() + dat_queue[home].size() > 0) begin
        ok = 0;
        $display("home model: home %0d still has %0d snoops, %0d responses and %0d data messages to send", home,
                 snp_queue[home].size(), rsp_queue[home].size(), dat_queue[home].size());
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (retried[home][lane].size() + awaiting[home][lane].size() > 0) begin
          ok = 0;
          $display("home model: home %0d lane %0d has %0d retried requests not resent", home, lane,
                   retried[home][lane].size() + awaiting[home][lane].size());
        end
      end
    end
    return ok;
  endfunction

  function void report();
    $display("home model: %0d read and %0d write requests, %0d grants, %0d retries, %0d credit grants",
             read_requests, write_requests, grants, retries, credit_grants);
    $display("home model: %0d write-backs, %0d device writes, %0d atomics (%0d behind a CPU), %0d snoops (slowest %0d cycles), %0d releases",
             write_backs, device_writes, atomics, atomics_behind_cpu, snoop_count, snoop_latency_max, releases);
    $display("home model: %0d link ups, %0d reverse batches, %0d write-backs on reserved credits (%0d at most between data credits), %0d errors",
             link_ups, reverse_batches, reserved_data_messages, reserved_run_max, errors);
    $display("home model: %0d CPU writes, %0d grants after a dirty copy, %0d releases after SNP_SHARE, %0d of dirty grants, %0d acknowledgements after the write-back",
             cpu_writes, dirty_grants, share_releases, dirty_releases, acks_after_write_back);
    $display("home model: %0d owner answers ahead of their write-back, %0d SNP_SHARE answered by a sharer only",
             answers_before_write_back, shares_to_sharer);
    $display("home model: bridge holds %0d read lane, %0d write lane, %0d data and %0d response credits",
             bridge_hand[HOME_CHANNEL_RREQ], bridge_hand[HOME_CHANNEL_WREQ], bridge_hand[HOME_CHANNEL_DAT],
             bridge_hand[HOME_CHANNEL_RSP]);
    $display("home model: home holds %0d snoop, %0d response and %0d data credits, %0d grants unacknowledged",
             snp_credits, rsp_in_credits, dat_in_credits, pending_acks.size());
  endfunction
endclass
