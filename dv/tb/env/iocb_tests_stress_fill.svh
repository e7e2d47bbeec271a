// The stress test with fill phases that carry barriers, narrow and WRAP bursts and B and R backpressure.
class iocb_test_stress_fill_mixed extends iocb_test_stress;
  localparam int FILL_NARROW_PERCENT = 25;
  localparam int FILL_WRAP_PERCENT = 20;
  localparam int FILL_BARRIER_PERCENT = 50;

  typedef enum int {
    SEEN_WRITES_FULL,
    SEEN_READS_FULL,
    SEEN_BARRIER,
    SEEN_NARROW_WRITE,
    SEEN_WRAP_WRITE,
    SEEN_B_STALL,
    SEEN_NARROW_READ,
    SEEN_WRAP_READ,
    SEEN_R_STALLED_READ,
    SEEN_KINDS
  } seen_e;

  int            fill_lines;            // write lines of the phase since its last barrier
  iocb_axi_burst barriers_sent[$];
  iocb_axi_burst reads_sent[$];
  bit [1:0]      write_kind[int];       // narrow and WRAP bits of a write, by serial
  bit            r_stalled[int];        // reads whose R was held back, by serial
  int            seen[SEEN_KINDS];
  int            r_stall_while_full;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    super.configure();
    if (!$test$plusargs("BURSTS=")) bursts = 400;
  endfunction

  // PHASES
  // After the first fill phases, two of three phases fill a lane.
  virtual function int traffic_mix();
    if (phases <= 3) return super.traffic_mix();
    return $urandom_range(2, 0);
  endfunction

  // A fill phase keeps narrow and WRAP bursts and gets random B and R ready,
  // with stops.
  virtual function void new_phase();
    super.new_phase();
    if (!writes_paused && !reads_paused) return;
    fill_lines = 0;
    traffic.narrow_percent = FILL_NARROW_PERCENT;
    traffic.wrap_percent = FILL_WRAP_PERCENT;
    env.master.b_ready_percent = 20 + int'($urandom_range(80, 0));
    env.master.r_ready_percent = 20 + int'($urandom_range(80, 0));
  endfunction

  virtual function bit stops_allowed();
    return 1;
  endfunction

  // FILL BURSTS
  // First line of a run of lines from the ID's cursor, aligned to the given
  // count of lines and within one page.
  function bit [41:0] claim_lines(int id, int count, int align);
    int line = fill_cursor.exists(id) ? fill_cursor[id] : 0;
    if (line % align != 0) line += align - line % align;
    if (line % 64 + count > 64) line += 64 - line % 64;
    if (line + count > window_pages * 64) line = 0;
    fill_cursor[id] = line + count;
    return (window(id) >> 6) + 42'(line);
  endfunction

  function void dress(iocb_axi_burst burst);
    burst.tag = 16'($urandom_range(traffic.tags - 1, 0));
    burst.relaxed = chance(traffic.relaxed_percent);
    burst.ido = chance(traffic.ido_percent);
    burst.nosnoop = chance(traffic.nosnoop_percent);
    burst.poison = chance(traffic.poison_percent);
    burst.fill(chance(traffic.partial_percent) ? int'($urandom_range(100, 0)) : 100);
  endfunction

  // Beats of one size from anywhere in the first of its lines.
  function iocb_axi_burst narrow_fill_burst(int id);
    int            size = int'($urandom_range(full_size() - 1, 0));
    int            size_bytes = 1 << size;
    int            lines = int'($urandom_range(traffic.max_lines, 1));
    bit [41:0]     first = claim_lines(id, lines, 1);
    bit [47:0]     start;
    int            beats;
    iocb_axi_burst burst;
    start = {first, 6'h0} + 48'($urandom_range(63, 0));
    if (chance(50)) start &= ~48'(size_bytes - 1);
    beats = int'(({first, 6'h0} + 48'(lines * 64) - (start & ~48'(size_bytes - 1))) / size_bytes);
    if (beats > 256) beats = 256;
    burst = make_burst(1, id, start, int'($urandom_range(beats - 1, (beats - 1) / 2)), size);
    dress(burst);
    return burst;
  endfunction

  // A wrap container within one line starts anywhere in it, and a larger one
  // starts on a line, so that each line is visited once.
  function iocb_axi_burst wrap_fill_burst(int id);
    int            lengths[4] = '{1, 3, 7, 15};
    int            size = int'($urandom_range(full_size(), 0));
    int            len = lengths[$urandom_range(3, 0)];
    int            container = (1 << size) * (len + 1);
    int            lines = (container + 63) / 64;
    bit [41:0]     first = claim_lines(id, lines, lines);
    bit [47:0]     start;
    iocb_axi_burst burst;
    if (container <= 64) start = {first, 6'h0} + 48'(container * $urandom_range(64 / container - 1, 0))
                                 + 48'((1 << size) * $urandom_range(len, 0));
    else start = {first, 6'h0} + 48'(64 * $urandom_range(lines - 1, 0));
    burst = make_burst(1, id, start, len, size, IOCB_BURST_WRAP);
    dress(burst);
    return burst;
  endfunction

  // A barrier comes only after a tracker's worth of lines, because the
  // lines behind it may hold trackers without asking until the older ones
  // have committed, and the home answers nothing until every tracker asks.
  function iocb_axi_burst barrier_burst(int id);
    iocb_axi_burst burst = make_burst(1, id, window(id), int'($urandom_range(3, 0)), full_size());
    burst.opcode = IOCB_AXOP_BARRIER;
    burst.tag = 16'($urandom_range(traffic.tags - 1, 0));
    return burst;
  endfunction

  virtual function iocb_axi_burst fill_burst(int id);
    iocb_axi_burst burst;
    if (fill_lines >= env.write_trackers && chance(FILL_BARRIER_PERCENT)) begin
      fill_lines = 0;
      return barrier_burst(id);
    end
    if (chance(traffic.narrow_percent)) burst = narrow_fill_burst(id);
    else if (chance(traffic.wrap_percent)) burst = wrap_fill_burst(id);
    else burst = super.fill_burst(id);
    burst.split();
    fill_lines += burst.ops.size();
    return burst;
  endfunction

  // IN FLIGHT
  virtual function void remember(iocb_axi_burst burst);
    bit [1:0] kind = {burst.burst == IOCB_BURST_WRAP, burst.size < full_size()};
    super.remember(burst);
    if (!burst.is_write) reads_sent.push_back(burst);
    else if (burst.opcode == IOCB_AXOP_BARRIER) barriers_sent.push_back(burst);
    else if (kind != 0) write_kind[burst.serial] = kind;
  endfunction

  // A burst is in flight from its acceptance to its B or its last R beat.
  static function bit in_flight(iocb_axi_burst burst);
    return burst.accept_cycle > 0 && !burst.done;
  endfunction

  function void drop_done();
    foreach (barriers_sent[n]) if (barriers_sent[n].done) begin
      barriers_sent.delete(n);
      break;
    end
    for (int n = reads_sent.size() - 1; n >= 0; n--) begin
      if (reads_sent[n].done) begin
        r_stalled.delete(reads_sent[n].serial);
        reads_sent.delete(n);
      end
    end
  endfunction

  // Counts of open transactions at the home, which hold one tracker each.
  function void count_open(output int writes, output int reads);
    writes = 0;
    reads = 0;
    foreach (env.home.txns[txn]) begin
      if (txn >= (1 << IOCB_TXN_READ_BIT)) reads++;
      else writes++;
    end
  endfunction

  // The write that owns an open ownership request is the oldest open write
  // of its line, because writes to one line ask in order of acceptance.
  function void sample_write_full();
    bit [1:0] kinds = 0;
    seen[SEEN_WRITES_FULL]++;
    foreach (barriers_sent[n]) if (in_flight(barriers_sent[n])) begin
      seen[SEEN_BARRIER]++;
      break;
    end
    if (env.axi_vif.bvalid && !env.axi_vif.bready) seen[SEEN_B_STALL]++;
    foreach (env.home.txns[txn]) begin
      iocb_write_record record;
      if (txn >= (1 << IOCB_TXN_READ_BIT) || env.home.txns[txn].request == null) continue;
      record = env.model.oldest_open(env.home.txns[txn].request.line);
      if (record != null && write_kind.exists(record.serial)) kinds |= write_kind[record.serial];
    end
    if (kinds[0]) seen[SEEN_NARROW_WRITE]++;
    if (kinds[1]) seen[SEEN_WRAP_WRITE]++;
  endfunction

  // Two reads of one line may both be open, so a line counts for a kind only
  // when every read in flight that touches it is of that kind.
  function void sample_read_full();
    int       touching[bit [41:0]];
    int       narrow[bit [41:0]];
    int       wrap[bit [41:0]];
    bit       stalled = 0;
    bit [1:0] kinds = 0;
    seen[SEEN_READS_FULL]++;
    foreach (reads_sent[n]) begin
      iocb_axi_burst burst = reads_sent[n];
      bit            counted[bit [41:0]];
      if (!in_flight(burst)) continue;
      if (r_stalled.exists(burst.serial)) stalled = 1;
      foreach (burst.ops[k]) begin
        bit [41:0] line = burst.ops[k].line;
        if (counted.exists(line)) continue;
        counted[line] = 1;
        touching[line]++;
        if (burst.size < full_size()) narrow[line]++;
        if (burst.burst == IOCB_BURST_WRAP) wrap[line]++;
      end
    end
    if (stalled) seen[SEEN_R_STALLED_READ]++;
    foreach (env.home.txns[txn]) begin
      bit [41:0] line;
      if (txn < (1 << IOCB_TXN_READ_BIT) || env.home.txns[txn].request == null) continue;
      line = env.home.txns[txn].request.line;
      if (!touching.exists(line)) continue;
      if (narrow.exists(line) && narrow[line] == touching[line]) kinds[0] = 1;
      if (wrap.exists(line) && wrap[line] == touching[line]) kinds[1] = 1;
    end
    if (kinds[0]) seen[SEEN_NARROW_READ]++;
    if (kinds[1]) seen[SEEN_WRAP_READ]++;
    if (env.axi_vif.rvalid && !env.axi_vif.rready) r_stall_while_full++;
  endfunction

  // Signals are read before the edge's own updates, as the master does.
  task watch_fill();
    forever begin
      int writes;
      int reads;
      @(posedge env.axi_vif.clk);
      if (env.in_reset) continue;
      if (env.axi_vif.rvalid && !env.axi_vif.rready) begin
        int id = int'(env.axi_vif.rid);
        if (env.scoreboard.r_expect.exists(id) && env.scoreboard.r_expect[id].size() > 0)
          r_stalled[env.scoreboard.r_expect[id][0].burst.serial] = 1;
      end
      drop_done();
      count_open(writes, reads);
      if (writes >= env.write_trackers) sample_write_full();
      if (reads >= env.read_trackers) sample_read_full();
    end
  endtask

  // CHECKS
  function void check_fill();
    string names[SEEN_KINDS] = '{"write_trackers_full", "read_trackers_full", "barrier", "narrow_write",
                                 "wrap_write", "b_stall", "narrow_read", "wrap_read", "r_stalled_read"};
    $display("stress_fill_mixed: cycles with every write or read tracker open at the home, and of those the cycles with each kind in flight");
    foreach (seen[kind]) measured($sformatf("fill_%s_%s", names[kind], env.build_name), real'(seen[kind]), "cycles");
    $display("stress_fill_mixed: %0d cycles with R held back while every read tracker was open", r_stall_while_full);
    foreach (seen[kind])
      if (seen[kind] == 0) env.fail($sformatf("no cycle with every tracker of its lane open and %s", names[kind]));
  endfunction

  virtual task run();
    fork
      watch_fill();
    join_none
    super.run();
    check_fill();
  endtask
endclass
