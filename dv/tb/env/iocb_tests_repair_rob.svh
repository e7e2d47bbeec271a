// B AFTER THE LAST W BEAT
// Bursts that complete locally (unmapped INCR, FIXED, refused and unmapped
// atomics), a barrier and a tracked burst are written with W offered in about
// one cycle of seven, first one at a time, then queued together on IDs 1 and
// 2 (the second time with BREADY in 40% of cycles), and last with their W
// beats offered before the AW. Every B must be valid only after the handshake
// of its burst's last W beat, stay stable until BREADY and carry the response
// of the oldest open write of its ID.
class iocb_b_record;
  iocb_axi_burst burst;
  int            w_end;                 // W handshakes up to its last beat
endclass

class iocb_test_b_after_last_w extends iocb_directed_test;
  localparam int UNMAPPED_REGION = 0;
  localparam int SLOW_W_PERCENT = 15;
  localparam int AW_HOLD = 24;          // cycles of W on offer before its AW
  localparam int UNMAPPED_INCR = 0;
  localparam int FIXED_BURST = 1;
  localparam int BARRIER = 2;
  localparam int ATOMIC_LONG = 3;
  localparam int ATOMIC_NARROW = 4;
  localparam int ATOMIC_UNMAPPED = 5;
  localparam int TRACKED = 6;
  localparam int KINDS = 7;

  bit [47:0]    unmapped_page = 48'h0000_2000_0000;
  bit [1:0]     expected_resp[int];     // by burst serial
  string        kind_name[int];
  int           placed;                 // 16-line slots used by tracked and FIXED bursts
  int           sent;
  bit           check_b_timing = 1;
  bit           check_w_order;

  // Port monitor
  iocb_b_record open_writes[int][$];    // by ID, in AW order
  int           aw_beats;
  int           w_cycles[$];
  int           b_first = -1;
  int           b_id;
  bit [1:0]     b_resp;
  int           b_checked;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.watchdog_cycles = 30000;
  endfunction

  virtual task run();
    iocb_axi_burst queued[$];

    no_backpressure();
    env.wait_link();
    env.set_region(UNMAPPED_REGION, unmapped_page, unmapped_page + 48'hfff, IOCB_RTYPE_UNMAPPED);
    fork watch_ports(); join_none

    // ONE AT A TIME
    env.master.w_percent = SLOW_W_PERCENT;
    for (int kind = 0; kind < KINDS; kind++) begin
      env.send(kind_burst(kind, 1));
      wait_quiet_bounded($sformatf("the end of the %s burst", kind_text(kind)));
    end

    // QUEUED ON TWO IDS
    for (int round = 0; round < 2; round++) begin
      env.master.b_ready_percent = round ? 40 : 100;
      for (int kind = 0; kind < KINDS; kind++) begin
        int order = round ? KINDS - 1 - kind : kind;
        queued.push_back(kind_burst(order, 1));
        if (kind % 2 == 0) queued.push_back(kind_burst((order + 3) % KINDS, 2));
      end
      foreach (queued[n]) env.send(queued[n]);
      queued.delete();
      wait_quiet_bounded("the end of the queued bursts");
    end
    env.master.b_ready_percent = 100;

    w_before_aw();
    env.wait_cycles(20);
    if (b_checked != sent) env.fail($sformatf("%0d B checked for %0d bursts", b_checked, sent));
  endtask

  // The AW is held back while its W beats are on offer.
  task w_before_aw();
    env.master.w_percent = 100;
    for (int kind = 0; kind < KINDS; kind++) begin
      iocb_axi_burst burst = kind_burst(kind, 3);
      int            taken = w_cycles.size();
      burst.w_lead = 1;
      env.master.aw_percent = 0;
      env.send(burst);
      env.wait_cycles(AW_HOLD);
      if (check_w_order && w_cycles.size() > taken + 2)
        env.fail($sformatf("cycle %0d: %0d W beats of the %s burst %s taken from cycle %0d with no AW valid, expected at most two before its AW is accepted (Interface specification, Writes, and Where requests meet, W data before AW)",
                           w_cycles[$], w_cycles.size() - taken, kind_text(kind), burst.describe(), w_cycles[taken]));
      env.master.aw_percent = 100;
      wait_quiet_bounded($sformatf("the end of the %s burst with W before AW", kind_text(kind)));
    end
  endtask

  // BURSTS
  function bit [41:0] next_slot();
    bit [41:0] line = test_line(3 + placed / 16, 16 * (placed % 16));
    placed++;
    return line;
  endfunction

  static function string kind_text(int kind);
    case (kind)
      UNMAPPED_INCR: return "unmapped INCR";
      FIXED_BURST: return "FIXED";
      BARRIER: return "barrier";
      ATOMIC_LONG: return "four-beat atomic";
      ATOMIC_NARROW: return "two-byte atomic";
      ATOMIC_UNMAPPED: return "unmapped atomic";
      TRACKED: return "tracked INCR";
      default: return "unknown";
    endcase
  endfunction

  function iocb_axi_burst kind_burst(int kind, int id);
    iocb_axi_burst burst;
    bit [1:0]      resp;
    case (kind)
      UNMAPPED_INCR: begin
        burst = make_burst(1, id, unmapped_page, 15, full_size());
        resp = IOCB_RESP_DECERR;
      end
      FIXED_BURST: begin
        burst = make_burst(1, id, {next_slot(), 6'h0}, 7, full_size(), IOCB_BURST_FIXED);
        resp = IOCB_RESP_SLVERR;
      end
      BARRIER: begin
        burst = make_burst(1, id, {next_slot(), 6'h0}, 7, full_size());
        burst.opcode = IOCB_AXOP_BARRIER;
        resp = IOCB_RESP_OKAY;
      end
      ATOMIC_LONG: begin
        burst = make_burst(1, id, {next_slot(), 6'h0}, 3, 3);
        burst.opcode = IOCB_AXOP_ATOMIC_ADD;
        resp = IOCB_RESP_SLVERR;
      end
      ATOMIC_NARROW: begin
        burst = atomic_burst(id, {next_slot(), 6'h0}, IOCB_AXOP_ATOMIC_SWAP, 1);
        resp = IOCB_RESP_SLVERR;
      end
      ATOMIC_UNMAPPED: begin
        burst = atomic_burst(id, unmapped_page + 48'h80, IOCB_AXOP_ATOMIC_ADD, 3);
        resp = IOCB_RESP_DECERR;
      end
      default: begin
        burst = make_burst(1, id, {next_slot(), 6'h0}, 15, full_size());
        resp = IOCB_RESP_OKAY;
      end
    endcase
    expected_resp[burst.serial] = resp;
    kind_name[burst.serial] = kind_text(kind);
    sent++;
    return burst;
  endfunction

  // PORT MONITOR
  task watch_ports();
    forever begin
      @(negedge env.axi_vif.clk);
      if (env.axi_vif.rst_n) sample_ports();
    end
  endtask

  function void sample_ports();
    virtual iocb_axi_if axi = env.axi_vif;

    if (axi.awvalid && axi.awready) begin
      iocb_b_record record = new();
      record.burst = env.master.aw_queue[0];
      aw_beats += record.burst.len + 1;
      record.w_end = aw_beats;
      open_writes[record.burst.id].push_back(record);
    end

    if (axi.wvalid && axi.wready) w_cycles.push_back(env.cycle);

    if (axi.bvalid && b_first < 0) begin
      b_first = env.cycle;
      b_id = int'(axi.bid);
      b_resp = axi.bresp;
      check_b();
    end else if (axi.bvalid && (int'(axi.bid) != b_id || axi.bresp != b_resp)) begin
      env.fail($sformatf("cycle %0d: B changed from ID %0h BRESP %0d to ID %0h BRESP %0d while BVALID was high without BREADY (AMBA AXI)",
                         env.cycle, b_id, b_resp, axi.bid, axi.bresp));
    end
    if (axi.bvalid && axi.bready) begin
      b_first = -1;
      if (open_writes.exists(b_id) && open_writes[b_id].size() > 0) void'(open_writes[b_id].pop_front());
    end
  endfunction

  function void check_b();
    iocb_b_record  record;
    iocb_axi_burst burst;
    int            beats;
    int            taken;
    string         what;

    if (!open_writes.exists(b_id) || open_writes[b_id].size() == 0) begin
      env.fail($sformatf("cycle %0d: B of ID %0h with no write of that ID accepted", env.cycle, b_id));
      return;
    end
    record = open_writes[b_id][0];
    burst = record.burst;
    beats = burst.len + 1;
    taken = w_cycles.size() - (record.w_end - beats);
    if (taken < 0) taken = 0;
    what = $sformatf("B of the %s burst %s", kind_name[burst.serial], burst.describe());
    b_checked++;
    if (!check_b_timing) return;

    if (taken < beats)
      env.fail($sformatf("cycle %0d: %s is valid with %0d of its %0d W beats taken, expected BVALID only after the handshake of its last W beat (AMBA AXI, and Interface specification, Accepted bursts)",
                         env.cycle, what, taken, beats));
    else if (w_cycles[record.w_end - 1] >= env.cycle)
      env.fail($sformatf("cycle %0d: %s is valid in the cycle of its last W handshake, expected BVALID from the cycle after it",
                         env.cycle, what));
    if (b_resp != expected_resp[burst.serial])
      env.fail($sformatf("cycle %0d: %s has BRESP %0d, expected %0d for the oldest open write of the ID (Interface specification, Responses)",
                         env.cycle, what, b_resp, expected_resp[burst.serial]));
  endfunction
endclass

// W BEFORE AW
// Each kind of burst offers its W beats while its AW is held back for 24
// cycles. No W beat may be taken before the AW is accepted.
class iocb_test_w_before_aw extends iocb_test_b_after_last_w;
  function new(iocb_env env);
    super.new(env);
    check_b_timing = 0;
    check_w_order = 1;
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    env.set_region(UNMAPPED_REGION, unmapped_page, unmapped_page + 48'hfff, IOCB_RTYPE_UNMAPPED);
    fork watch_ports(); join_none
    w_before_aw();
  endtask
endclass

// POISON_SLVERR CHOSEN ONCE PER LINE
// A poisoned line is read with R always ready while CTRL.POISON_SLVERR is
// flipped with its access phase k cycles before the line's first R beat is
// first valid. Single-beat reads aim k from -5 to 9 and must reach 0 to 6,
// and reads of eight 8-byte beats aim k from -5 to 2 and must reach -3 to 0.
// A line whose first beat is valid from the second cycle after the access
// phase (k of 2 or more) must use the new value. Other lines may use either,
// but every beat of a line takes the setting of its first beat. A poisoned
// line also waits behind a poisoned burst of its ID whose beat is held on R
// while CTRL flips, and RREADY rises 50 cycles later. Lines with an error
// code and poison must return the mapped response with RUSER 0 under either
// setting.
class iocb_r_track;
  iocb_axi_burst burst;
  int            beat;
  bit [1:0]      line_resp;
  bit            line_user;
  int            line_first;
endclass

class iocb_test_poison_slverr_timing extends iocb_directed_test;
  localparam int READ_ID = 2;
  localparam int MEMORY_LATENCY = 30;
  localparam int STALL = 50;            // cycles of RREADY low after the flip
  localparam int SINGLE = 0;
  localparam int EIGHT_BEATS = 1;
  localparam int K_LOW = -5;
  localparam int K_HIGH = 9;

  int          latency[2];              // AR handshake to first RVALID, by shape
  int          lines_used;
  bit          poisoned[bit [41:0]];
  bit [1:0]    error_code[bit [41:0]];
  int          k_seen[2][int];

  // Port monitor
  int          ctrl_cycle[$];           // access phases of CTRL writes
  bit          ctrl_value[$];
  int          ar_cycle[int];           // by burst serial
  iocb_r_track tracks[int][$];          // by ID, in AR order
  bit          r_open;
  int          r_first;
  int          r_id;
  bit [1:0]    r_resp;
  bit          r_user;
  bit          r_last;
  bit [511:0]  r_data;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.mem_latency_min = MEMORY_LATENCY;
    env.cfg.mem_latency_max = MEMORY_LATENCY;
    env.watchdog_cycles = 40000;
  endfunction

  virtual task run();
    int offset;

    no_backpressure();
    env.home.log_enable = 1;
    env.wait_link();
    fork watch_ports(); join_none

    // CALIBRATION
    for (int shape = 0; shape < 2; shape++) timed_case(shape, 0, 0, 0, latency[shape]);

    // FLIP BEFORE AND AFTER THE FIRST BEAT
    for (int k = K_LOW; k <= K_HIGH; k++)
      for (int old_value = 0; old_value < 2; old_value++) timed_case(SINGLE, old_value, 1, k, offset);
    for (int k = K_LOW; k <= 2; k++)
      for (int old_value = 0; old_value < 2; old_value++) timed_case(EIGHT_BEATS, old_value, 1, k, offset);
    for (int k = 0; k <= 6; k++)
      if (!k_seen[SINGLE].exists(k))
        env.fail($sformatf("no single-beat line had its first beat valid %0d cycles after the CTRL access phase", k));
    for (int k = -3; k <= 0; k++)
      if (!k_seen[EIGHT_BEATS].exists(k))
        env.fail($sformatf("no eight-beat line had its first beat valid %0d cycles after the CTRL access phase", k));

    // FLIP WHILE R IS HELD
    for (int old_value = 0; old_value < 2; old_value++) stalled_case(old_value);

    // ERROR CODE AND POISON
    for (int setting = 0; setting < 2; setting++) begin
      error_case(setting, IOCB_FAB_DATA_ERROR);
      error_case(setting, IOCB_FAB_NONEXISTENT);
    end
    env.set_ctrl(IOCB_RTYPE_COHERENT, 1'b0);
  endtask

  // CASES
  function bit [41:0] next_line();
    bit [41:0] line = test_line(4 + lines_used / 256, lines_used % 256);
    lines_used++;
    return line;
  endfunction

  task wait_ar(iocb_axi_burst burst);
    int waited = 0;
    while (!ar_cycle.exists(burst.serial)) begin
      if (waited++ >= wait_limit) give_up($sformatf("the AR of %s", burst.describe()));
      @(negedge env.axi_vif.clk);
    end
  endtask

  task flip_ctrl(bit value);
    env.apb.write(IOCB_REG_CTRL, {29'h0, value, IOCB_RTYPE_COHERENT});
  endtask

  // The APB write is started at the falling edge two cycles ahead of its
  // access phase. The offset returned is from the AR handshake to the first
  // RVALID, or from the CTRL access phase to it after a flip.
  task timed_case(int shape, bit old_value, bit flip, int k, output int offset);
    bit [41:0]     line = next_line();
    iocb_axi_burst read = (shape == SINGLE) ? make_burst(0, READ_ID, {line, 6'h0}, 0, full_size())
                                            : make_burst(0, READ_ID, {line, 6'h0}, 7, 3);
    int            access;

    env.set_ctrl(IOCB_RTYPE_COHERENT, old_value);
    env.inject_read_poison(line);
    poisoned[line] = 1;
    env.send(read);
    wait_ar(read);
    if (flip) begin
      access = ar_cycle[read.serial] + latency[shape] - k;
      if (env.cycle > access - 2)
        env.fail($sformatf("CTRL access phase for k = %0d would be in cycle %0d, already passed", k, access));
      while (env.cycle < access - 2) @(negedge env.axi_vif.clk);
      flip_ctrl(!old_value);
    end
    wait_r(read);
    wait_quiet_bounded($sformatf("the end of the read of line %h", line));
    if (!flip) begin
      offset = first_valid(line) - ar_cycle[read.serial];
      return;
    end
    offset = first_valid(line) - ctrl_cycle[$];
    k_seen[shape][offset] = 1;
  endtask

  task stalled_case(bit old_value);
    bit [41:0]     held_line = next_line();
    bit [41:0]     line = next_line();
    iocb_axi_burst held = make_burst(0, READ_ID, {held_line, 6'h0}, 0, full_size());
    iocb_axi_burst read = line_burst(0, READ_ID, line, 1);
    int            flipped;
    int            waited = 0;

    env.set_ctrl(IOCB_RTYPE_COHERENT, old_value);
    env.inject_read_poison(held_line);
    env.inject_read_poison(line);
    poisoned[held_line] = 1;
    poisoned[line] = 1;
    env.master.r_stopped = 1;
    env.send(held);
    env.send(read);
    wait_event(HOME_LOG_DAT_OUT, line, 1, $sformatf("the READ_DATA of line %h", line));
    while (!r_open) begin
      if (waited++ >= wait_limit) give_up("RVALID of the held burst");
      @(negedge env.axi_vif.clk);
    end
    env.wait_cycles(20);

    flipped = env.cycle;
    flip_ctrl(!old_value);
    env.wait_cycles(STALL);
    env.master.r_stopped = 0;
    wait_r(read);
    wait_quiet_bounded($sformatf("the end of the read of line %h", line));
    if (first_valid(held_line) >= flipped)
      env.fail($sformatf("line %h was first valid on R in cycle %0d, after the CTRL write began, so the stimulus is wrong",
                         held_line, first_valid(held_line)));
  endtask

  task error_case(bit setting, bit [1:0] code);
    bit [41:0] line = next_line();
    env.set_ctrl(IOCB_RTYPE_COHERENT, setting);
    env.inject_read_error(line, code);
    env.inject_read_poison(line);
    error_code[line] = code;
    env.send(line_burst(0, READ_ID, line, 1));
    wait_quiet_bounded($sformatf("the end of the read of line %h", line));
  endtask

  // PORT MONITOR
  int first_cycle[bit [41:0]];

  function int first_valid(bit [41:0] line);
    return first_cycle.exists(line) ? first_cycle[line] : -1;
  endfunction

  task watch_ports();
    forever begin
      @(negedge env.axi_vif.clk);
      if (env.axi_vif.rst_n) sample_ports();
    end
  endtask

  function void sample_ports();
    virtual iocb_axi_if axi = env.axi_vif;
    virtual iocb_apb_if apb = env.apb_vif;

    if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == IOCB_REG_CTRL) begin
      ctrl_cycle.push_back(env.cycle);
      ctrl_value.push_back(apb.pwdata[2]);
    end

    if (axi.arvalid && axi.arready) begin
      iocb_r_track track = new();
      track.burst = env.master.ar_queue[0];
      ar_cycle[track.burst.serial] = env.cycle;
      tracks[track.burst.id].push_back(track);
    end

    if (axi.rvalid && !r_open) begin
      r_open = 1;
      r_first = env.cycle;
      r_id = int'(axi.rid);
      r_resp = axi.rresp;
      r_user = axi.ruser;
      r_last = axi.rlast;
      r_data = axi.rdata;
      new_beat();
    end else if (axi.rvalid && (int'(axi.rid) != r_id || axi.rresp != r_resp || axi.ruser != r_user
                                || axi.rlast != r_last || axi.rdata != r_data)) begin
      env.fail($sformatf("cycle %0d: R beat of ID %0h valid since cycle %0d changed from RRESP %0d RUSER %0d to RRESP %0d RUSER %0d (or its ID, data or RLAST) while RREADY was low",
                         env.cycle, r_id, r_first, r_resp, r_user, axi.rresp, axi.ruser));
    end
    if (axi.rvalid && axi.rready) begin
      r_open = 0;
      if (tracks.exists(r_id) && tracks[r_id].size() > 0) begin
        iocb_r_track track = tracks[r_id][0];
        track.beat++;
        if (track.beat > track.burst.len) void'(tracks[r_id].pop_front());
      end
    end
  endfunction

  function void new_beat();
    iocb_r_track   track;
    iocb_axi_burst burst;
    bit [41:0]     line;

    if (!tracks.exists(r_id) || tracks[r_id].size() == 0) return;
    track = tracks[r_id][0];
    burst = track.burst;
    line = burst.beat_address(track.beat) >> 6;
    if (track.beat == 0 || line != (burst.beat_address(track.beat - 1) >> 6)) begin
      track.line_first = env.cycle;
      track.line_resp = r_resp;
      track.line_user = r_user;
      first_cycle[line] = env.cycle;
      first_beat(line);
    end else if (r_resp != track.line_resp || r_user != track.line_user) begin
      env.fail($sformatf("cycle %0d: beat %0d of line %h has RRESP %0d RUSER %0d, its first beat (valid in cycle %0d) RRESP %0d RUSER %0d, expected one setting for every beat of a line (Interface specification, AxUSER and RUSER)%s",
                         env.cycle, track.beat, line, r_resp, r_user, track.line_first, track.line_resp,
                         track.line_user, ctrl_note()));
    end
  endfunction

  function void first_beat(bit [41:0] line);
    bit settled = 0;
    bit other = 0;
    bit seen;

    if (error_code.exists(line)) begin
      bit [1:0] expected = iocb_ref_model::fabric_response(error_code[line]);
      if (r_resp != expected || r_user != 0)
        env.fail($sformatf("cycle %0d: line %h with error code %0d and poison has RRESP %0d RUSER %0d, expected %0d and RUSER 0 with CTRL.POISON_SLVERR %0d (Interface specification, Errors)",
                           env.cycle, line, error_code[line], r_resp, r_user, expected, env.model.poison_slverr));
      return;
    end
    if (!poisoned.exists(line)) return;

    // Settled value and the writes that the line may still see either way
    foreach (ctrl_cycle[n]) begin
      if (ctrl_cycle[n] <= env.cycle - 2) settled = ctrl_value[n];
      else if (ctrl_value[n] != settled) other = 1;
    end
    if (r_resp == IOCB_RESP_OKAY && r_user == 1) seen = 0;
    else if (r_resp == IOCB_RESP_SLVERR && r_user == 0) seen = 1;
    else begin
      env.fail($sformatf("cycle %0d: poisoned line %h has RRESP %0d RUSER %0d, expected OKAY with RUSER 1 or SLVERR with RUSER 0",
                         env.cycle, line, r_resp, r_user));
      return;
    end
    if (seen != settled && !other)
      env.fail($sformatf("cycle %0d: poisoned line %h has its first R beat valid with RRESP %0d RUSER %0d, which is CTRL.POISON_SLVERR %0d, expected %0d because the line's first beat is valid from the second cycle after the CTRL access phase (Interface specification, Registers)%s",
                         env.cycle, line, r_resp, r_user, seen, settled, ctrl_note()));
    env.model.poison_slverr = (seen == settled || other) ? seen : settled;
  endfunction

  function string ctrl_note();
    if (ctrl_cycle.size() == 0) return "";
    return $sformatf(", last CTRL access phase in cycle %0d writing POISON_SLVERR %0d", ctrl_cycle[$],
                     ctrl_value[$]);
  endfunction
endclass

// IRQ LOW IN RESET
// From power-up and through every later reset, every output named by the
// Reset section must be low in each cycle with rst_n low, the first one
// included. With INT_MASK 0x3FF an AW to an unmapped page raises irq, and
// rst_n is then held low for 1 to 3 cycles, 0 to 2 cycles after irq rose.
class iocb_test_irq_in_reset extends iocb_directed_test;
  localparam int UNMAPPED_REGION = 0;
  localparam int IRQ_WAIT = 40;

  bit [47:0] unmapped_page = 48'h0000_2000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.check_reset_outputs = 1;
    env.watchdog_cycles = 20000;
  endfunction

  virtual task run();
    no_backpressure();
    env.wait_link();
    if (env.reset_cycles_checked == 0) env.fail("no cycle of the power-up reset was checked");
    for (int cycles = 1; cycles <= 3; cycles++)
      for (int delay = 0; delay <= 2; delay++) irq_case(cycles, delay);
  endtask

  task irq_case(int cycles, int delay);
    int    checked;
    int    waited = 0;
    string where = $sformatf("rst_n low %0d cycles, %0d cycles after irq rose", cycles, delay);

    env.set_region(UNMAPPED_REGION, unmapped_page, unmapped_page + 48'hfff, IOCB_RTYPE_UNMAPPED);
    env.apb.write(IOCB_REG_INT_MASK, 32'h3FF);
    env.send(make_burst(1, 1, unmapped_page, 0, full_size()));
    wait_quiet_bounded($sformatf("B of the unmapped write, %s", where));
    while (!env.apb_vif.irq) begin
      if (waited++ >= IRQ_WAIT) give_up($sformatf("irq after the UNMAPPED error, %s", where));
      @(posedge env.axi_vif.clk);
    end
    env.wait_cycles(delay);
    if (!env.apb_vif.irq) env.fail($sformatf("%s: irq fell before reset", where));

    checked = env.reset_cycles_checked;
    env.reset_pulse(cycles);
    if (env.reset_cycles_checked - checked != cycles)
      env.fail($sformatf("%s: %0d cycles with rst_n low checked", where, env.reset_cycles_checked - checked));
    foreach (env.model.region[n]) env.model.region[n].enable = 0;

    env.wait_cycles(4);
    if (env.apb_vif.irq) env.fail($sformatf("%s: irq high after reset with INT_STATUS and INT_MASK cleared", where));
    env.wait_link();
  endtask
endclass
