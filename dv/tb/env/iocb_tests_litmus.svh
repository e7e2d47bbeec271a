class iocb_order_test extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  // Place a 64-bit token at a byte offset of a one-line burst.
  function void put_token(iocb_axi_burst burst, int offset, bit [63:0] token);
    for (int beat = 0; beat <= burst.len; beat++) begin
      int low;
      int high;
      burst.beat_lanes(beat, low, high);
      for (int lane = low; lane <= high; lane++) begin
        int byte_offset = int'(burst.lane_address(beat, lane) % 64);
        if (byte_offset >= offset && byte_offset < offset + 8) begin
          burst.wdata[beat][8*lane+:8] = token[8*(byte_offset-offset)+:8];
          burst.wstrb[beat][lane] = 1'b1;
        end
      end
    end
  endfunction

  task wait_accepted(iocb_axi_burst burst);
    while (burst.accept_cycle == 0) @(posedge env.axi_vif.clk);
  endtask

  task wait_done(iocb_axi_burst burst);
    while (!burst.done) @(posedge env.axi_vif.clk);
  endtask

  // Granted to the bridge and acknowledged, so the home may snoop it.
  function bit bridge_holds(bit [41:0] line);
    return env.home.lines.exists(line) && env.home.lines[line].owner == OWNER_BRIDGE
        && env.home.lines[line].grant_sent && !env.home.lines[line].ack_pending;
  endfunction

  task wait_bridge_holds(bit [41:0] line, int limit, output bit held);
    for (int waited = 0; waited < limit; waited++) begin
      held = bridge_holds(line);
      if (held) return;
      @(posedge env.axi_vif.clk);
    end
    held = bridge_holds(line);
  endtask

  // Random home count and table, the same in the home model and the bridge.
  function void random_homes();
    int count = int'($urandom_range(4, 1));
    env.cfg.set_homes(count);
    foreach (env.cfg.home_table[index]) env.cfg.set_home_entry(index, int'($urandom_range(count - 1, 0)));
  endfunction

  task program_homes();
    bit [31:0] words[2];
    foreach (env.cfg.home_table[index]) words[index/8][4*(index%8)+:4] = 4'(env.cfg.home_table[index]);
    env.apb.write(IOCB_REG_HOME_TABLE_LO, words[0]);
    env.apb.write(IOCB_REG_HOME_TABLE_HI, words[1]);
    env.wait_cycles(2);
  endtask

  function void random_latencies();
    env.cfg.own_latency_min = int'($urandom_range(40, 2));
    env.cfg.own_latency_max = env.cfg.own_latency_min + int'($urandom_range(120, 0));
    env.cfg.mem_latency_min = int'($urandom_range(40, 2));
    env.cfg.mem_latency_max = env.cfg.mem_latency_min + int'($urandom_range(80, 0));
    env.cfg.cpu_latency_min = int'($urandom_range(6, 1));
    env.cfg.cpu_latency_max = env.cfg.cpu_latency_min + int'($urandom_range(10, 0));
  endfunction
endclass

// Store buffering across the bridge and a CPU. A stream writes X and then
// reads Y, while a CPU writes Y and then reads X. Old Y at the stream
// together with old X at the CPU means the read passed the older write,
// which only a relaxed read may do.
class iocb_test_litmus extends iocb_order_test;
  localparam int TOKEN_OFFSET = 0;

  bit share_release;                    // a CPU read releases the stream's younger write of Y first
  int relaxed_percent = 30;
  int lanes;
  int rounds;
  int outcomes[2][2][2];                // relaxed, Y new at the stream, X new at the CPU
  int lanes_done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    random_homes();
    random_latencies();
    if (share_release) begin
      env.cfg.share_snoop_percent = 100;
      relaxed_percent = 20;
    end
  endfunction

  task cpu_side(int lane, bit [41:0] x_line, bit [41:0] y_line, bit [63:0] x_token, bit [63:0] y_token,
                output bit x_new);
    cpu_cache   cpu = env.cpu[lane % 2];
    bit [511:0] data;
    bit [511:0] token_data = '0;
    bit         held;

    env.wait_cycles(int'($urandom_range(60, 0)));
    // An ordered stream's younger write of Y may take Y only after the read
    // of Y has passed its ordering point, so in half of the rounds the CPU
    // waits only briefly for it and may still find X old.
    if (share_release) begin
      wait_bridge_holds(y_line, chance(50) ? 600 : int'($urandom_range(100, 0)), held);
      env.wait_cycles(int'($urandom_range(6, 0)));
      cpu.read_line(y_line, data);
    end

    token_data[8*TOKEN_OFFSET+:64] = y_token;
    cpu.write_line(y_line, token_data, 64'hFF << TOKEN_OFFSET, chance(30));
    env.wait_cycles(int'($urandom_range(20, 0)));
    cpu.read_line(x_line, data);
    x_new = data[8*TOKEN_OFFSET+:64] == x_token;
  endtask

  task stream_side(int lane, bit [41:0] x_line, bit [41:0] y_line, bit [63:0] x_token, bit [63:0] own_token,
                   bit relaxed, output iocb_axi_burst read);
    bit [15:0]     tag = 16'($urandom_range(3, 0));
    iocb_axi_burst write = line_burst(1, lane, x_line, 1);
    iocb_axi_burst own_write;

    if (chance(25)) write.fill(80);
    put_token(write, TOKEN_OFFSET, x_token);
    write.tag = tag;
    write.ido = chance(30);
    read = line_burst(0, lane, y_line, 1);
    read.tag = tag;
    read.ido = chance(30);
    read.relaxed = relaxed;

    env.send(write);
    wait_accepted(write);
    env.wait_cycles(int'($urandom_range(30, 0)));
    env.send(read);
    if (share_release) begin
      own_write = line_burst(1, lane, y_line, 1);
      put_token(own_write, TOKEN_OFFSET, own_token);
      own_write.tag = tag;
      wait_accepted(read);
      env.send(own_write);
      wait_done(own_write);
    end
    wait_done(write);
    wait_done(read);
  endtask

  task round(int lane, int number);
    bit [41:0]     base = window(lane) >> 6;
    bit [41:0]     x_line = base + 42'($urandom_range(window_pages * 64 - 1, 0));
    bit [41:0]     y_line = base + 42'($urandom_range(window_pages * 64 - 1, 0));
    bit [63:0]     x_token = {8'(lane), 24'(number), 32'h0000_0A0A};
    bit [63:0]     y_token = {8'(lane), 24'(number), 32'h0000_0B0B};
    bit [63:0]     own_token = {8'(lane), 24'(number), 32'h0000_0C0C};
    bit            relaxed = chance(relaxed_percent);
    bit            x_new;
    bit            y_new;
    bit [63:0]     y_seen;
    iocb_axi_burst read;

    while (y_line == x_line) y_line = base + 42'($urandom_range(window_pages * 64 - 1, 0));
    if (chance(50)) env.cfg.slow_lines[x_line] = int'($urandom_range(150, 20));
    if (lane == 0) random_latencies();

    fork
      cpu_side(lane, x_line, y_line, x_token, y_token, x_new);
      stream_side(lane, x_line, y_line, x_token, own_token, relaxed, read);
    join
    env.cfg.slow_lines.delete(x_line);

    y_seen = read.line_data[0][8*TOKEN_OFFSET+:64];
    y_new = y_seen == y_token || (share_release && y_seen == own_token);
    outcomes[relaxed][y_new][x_new]++;
    if (!relaxed && !y_new && !x_new) begin
      env.fail($sformatf("litmus lane %0d round %0d: the read of line %h (%s) returned old data %h although cpu%0d wrote it before reading old data at line %h, written by the older write",
                         lane, number, y_line, read.describe(), y_seen, lane % 2, x_line));
    end
  endtask

  task lane_rounds(int lane);
    for (int number = 0; number < rounds; number++) round(lane, number);
    lanes_done++;
  endtask

  virtual task run();
    int relaxed_rounds;
    int strict_rounds;

    lanes = (env.write_trackers >= 128) ? 8 : (env.write_trackers >= 16) ? 6 : 4;
    rounds = (env.write_trackers >= 128) ? 25 : 120;
    void'($value$plusargs("ROUNDS=%d", rounds));
    program_homes();
    env.master.aw_percent = 100;
    env.master.ar_percent = 100;
    env.master.w_percent = 50 + int'($urandom_range(50, 0));
    env.master.b_ready_percent = 50 + int'($urandom_range(50, 0));
    env.master.r_ready_percent = 50 + int'($urandom_range(50, 0));

    for (int lane = 0; lane < lanes; lane++) begin
      automatic int this_lane = lane;
      fork
        lane_rounds(this_lane);
      join_none
    end
    while (lanes_done < lanes) @(posedge env.axi_vif.clk);

    // SUMMARY
    for (int x = 0; x < 2; x++) begin
      for (int y = 0; y < 2; y++) begin
        relaxed_rounds += outcomes[1][y][x];
        strict_rounds += outcomes[0][y][x];
      end
    end
    $display("litmus: %0d ordered rounds (old Y with old X %0d, new Y with old X %0d, old Y with new X %0d, both new %0d)",
             strict_rounds, outcomes[0][0][0], outcomes[0][1][0], outcomes[0][0][1], outcomes[0][1][1]);
    $display("litmus: %0d relaxed rounds, of which %0d returned old Y with old X, which relaxed ordering allows",
             relaxed_rounds, outcomes[1][0][0]);
    $display("litmus: %0d homes, %0d releases after SNP_SHARE", env.cfg.homes, env.home.share_releases);
    if (outcomes[0][1][0] == 0)
      env.fail("no ordered round had the CPU read old X after its write of Y, so the forbidden outcome was never possible");
    if (share_release && env.home.share_releases == 0)
      env.fail("no SNP_SHARE released the stream's write of Y");
  endtask
endclass

class iocb_test_litmus_share extends iocb_test_litmus;
  function new(iocb_env env);
    super.new(env);
    share_release = 1;
  endfunction
endclass

// Ordered token streams with observers, while both CPUs write the other
// bytes of the same lines, often leaving them dirty, and steal them. A
// directed phase has the bridge take a dirty line with OWN_NODATA and then
// release it to a CPU, whose read must see the dirty bytes.
class iocb_test_order_cpu_writers extends iocb_order_test;
  localparam int TOKEN_OFFSET = 8;
  localparam int STREAMS = 3;
  localparam int WRITES_PER_STREAM = 100;
  localparam int LINES_PER_STREAM = 12;
  localparam int DIRTY_ROUNDS = 24;

  ordered_write  lists[STREAMS][$];
  iocb_axi_burst bursts[STREAMS][$];
  bit            done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 80;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 60;
  endfunction

  function iocb_axi_burst token_write(int stream, bit [41:0] line, bit [63:0] token);
    iocb_axi_burst burst = line_burst(1, (stream == 0) ? 0 : 1, line, 1);
    burst.fill(chance(25) ? 70 : 100);
    put_token(burst, TOKEN_OFFSET, token);
    burst.ido = (stream != 0);
    burst.tag = 16'(stream);
    return burst;
  endfunction

  // Random bytes of a line outside the token.
  function bit [63:0] cpu_mask();
    bit [63:0] mask = {$urandom, $urandom};
    mask[TOKEN_OFFSET+:8] = 8'h0;
    return mask;
  endfunction

  task cpu_writer(int cpu);
    while (!done) begin
      int        stream = int'($urandom_range(STREAMS - 1, 0));
      bit [41:0] line = (window(stream) >> 6) + 42'($urandom_range(LINES_PER_STREAM - 1, 0));
      case ($urandom_range(3, 0))
        0: env.cpu[cpu].steal_line(line);
        default:
          env.cpu[cpu].write_line(line, {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                         $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                         $urandom, $urandom}, cpu_mask(), chance(50));
      endcase
      env.wait_cycles(int'($urandom_range(12, 1)));
    end
  endtask

  task stream_reads();
    while (!done) begin
      int stream = int'($urandom_range(STREAMS - 1, 0));
      bit [41:0] line = (window(stream) >> 6) + 42'($urandom_range(LINES_PER_STREAM - 1, 0));
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, 2 + int'($urandom_range(1, 0)), line, 1));
      env.wait_cycles(int'($urandom_range(40, 5)));
    end
  endtask

  task shared_phase();
    random_backpressure();
    for (int stream = 0; stream < STREAMS; stream++) begin
      bit [41:0] base = window(stream) >> 6;
      for (int n = 0; n < WRITES_PER_STREAM; n++) begin
        ordered_write entry;
        entry.line = base + 42'($urandom_range(LINES_PER_STREAM - 1, 0));
        entry.token = {$urandom(), $urandom()};
        lists[stream].push_back(entry);
        bursts[stream].push_back(token_write(stream, entry.line, entry.token));
      end
    end

    fork
      cpu_writer(0);
      cpu_writer(1);
      stream_reads();
    join_none
    fork
      env.cpu[0].observe(lists[0], TOKEN_OFFSET, 120);
      env.cpu[1].observe(lists[1], TOKEN_OFFSET, 120);
      env.cpu[1].observe(lists[2], TOKEN_OFFSET, 120);
      begin
        for (int n = 0; n < WRITES_PER_STREAM; n++) begin
          for (int stream = 0; stream < STREAMS; stream++) begin
            while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
            env.send(bursts[stream][n]);
          end
        end

        // The readers keep the bridge busy, so wait for these writes alone.
        for (int stream = 0; stream < STREAMS; stream++)
          foreach (bursts[stream][n]) wait_done(bursts[stream][n]);
      end
    join
    done = 1;
    env.wait_cycles(50);
  endtask

  // The older write is slow, so the full write of the dirty line is granted
  // first and must release it to the thief.
  task dirty_phase();
    bit [41:0] base = window(4) >> 6;
    no_backpressure();
    for (int number = 0; number < DIRTY_ROUNDS; number++) begin
      bit [41:0]     older_line = base + 42'(2 * number);
      bit [41:0]     dirty_line = older_line + 1;
      iocb_axi_burst older = line_burst(1, 4, older_line, 1);
      iocb_axi_burst full = line_burst(1, 4, dirty_line, 1);
      bit [511:0]    data;
      bit            held;

      env.cpu[0].write_line(dirty_line, {16{$urandom}}, cpu_mask(), 1);
      env.cfg.slow_lines[older_line] = 200;
      env.send(older);
      env.send(full);
      wait_bridge_holds(dirty_line, 400, held);
      if (held) begin
        env.cpu[1].steal_line(dirty_line);
        env.cpu[1].read_line(dirty_line, data);
      end
      wait_done(older);
      wait_done(full);
      env.cfg.slow_lines.delete(older_line);
    end
  endtask

  virtual task run();
    shared_phase();
    dirty_phase();
    env.wait_quiet();
    $display("order_cpu_writers: %0d and %0d ordered pairs, %0d CPU writes, %0d releases of a dirty OWN_NODATA grant",
             env.cpu[0].ordered_pairs, env.cpu[1].ordered_pairs, env.home.cpu_writes, env.home.dirty_releases);
    if (env.cpu[0].ordered_pairs + env.cpu[1].ordered_pairs == 0)
      env.fail("no observation saw a newer write of a stream");
    if (env.home.dirty_releases == 0) env.fail("the bridge never released a line granted over a dirty CPU copy");
  endtask
endclass

// Every write tracker holds a granted stream head while the home keeps back
// data credits, and CPUs steal all of them at once. Each snoop is held, and
// its write-back must go out on a reserved credit within the answer bound.
class iocb_test_order_held_snoops extends iocb_order_test;
  localparam int FILLER_ID = 15;

  int rounds = 12;
  int steals_done;

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.dat_credits = env.cfg.snoop_depth + 1;
    env.cfg.data_credit_delay_min = 150;
    env.cfg.data_credit_delay_max = 300;
    env.cfg.own_latency_min = 10;
    env.cfg.own_latency_max = 40;
    env.cfg.cpu_latency_min = 2;
    env.cfg.cpu_latency_max = 4;
  endfunction

  task wait_credits_back();
    int waited = 0;
    while ((env.home.bridge_hand[HOME_CHANNEL_DAT] < env.cfg.dat_credits
            || env.home.snp_credits < env.cfg.snoop_depth) && waited < 2000) begin
      @(posedge env.axi_vif.clk);
      waited++;
    end
  endtask

  virtual task run();
    int        count = (env.write_trackers < env.cfg.snoop_depth) ? env.write_trackers : env.cfg.snoop_depth;
    bit [41:0] base = window(0) >> 6;
    void'($value$plusargs("ROUNDS=%d", rounds));
    no_backpressure();
    env.wait_link();

    for (int number = 0; number < rounds; number++) begin
      bit [41:0]     lines[$];
      iocb_axi_burst writes[$];
      iocb_axi_burst filler = line_burst(1, FILLER_ID, base + 42'(64 * number + 63), 1);
      int            held_count = 0;

      // The filler takes the one unreserved data credit, which comes back late.
      wait_credits_back();
      env.send(filler);
      wait_done(filler);

      for (int n = 0; n < count; n++) begin
        lines.push_back(base + 42'(64 * number + 4 * n));
        writes.push_back(line_burst(1, n, lines[n], 1));
        env.send(writes[n]);
      end
      foreach (lines[n]) begin
        bit held;
        wait_bridge_holds(lines[n], 400, held);
        held_count += held;
      end
      if (held_count < count)
        env.fail($sformatf("round %0d: only %0d of %0d writes were granted and still uncommitted", number,
                           held_count, count));

      steals_done = 0;
      foreach (lines[n]) begin
        automatic bit [41:0] line = lines[n];
        automatic int cpu = n % 2;
        fork
          begin
            env.cpu[cpu].steal_line(line);
            steals_done++;
          end
        join_none
      end
      while (steals_done < count) @(posedge env.axi_vif.clk);
      foreach (writes[n]) wait_done(writes[n]);
    end

    $display("order_held_snoops: %0d write-backs on reserved credits, at most %0d between data credit returns, slowest snoop %0d cycles",
             env.home.reserved_data_messages, env.home.reserved_run_max, env.home.snoop_latency_max);
    if (env.home.reserved_run_max < count)
      env.fail($sformatf("at most %0d held write-backs went out on reserved credits between data credit returns, expected %0d",
                         env.home.reserved_run_max, count));
  endtask
endclass

// A read waits behind a slow write of its stream while a younger write of
// another ID to the read's line commits. The bridge gets no snoop for that
// line, so only the mark by its own commit makes the read replay and return
// the new data.
class iocb_test_order_own_commit extends iocb_order_test;
  localparam int TOKEN_OFFSET = 0;

  int lanes;
  int rounds = 80;
  int lanes_done;
  int own_first;                        // rounds where the younger write committed before the older one

  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.own_latency_min = 5;
    env.cfg.own_latency_max = 30;
    env.cfg.mem_latency_min = 5;
    env.cfg.mem_latency_max = 40;
  endfunction

  function int commit_cycle(iocb_axi_burst burst, bit [41:0] line);
    foreach (env.model.history[line][k])
      if (env.model.history[line][k].serial == burst.serial) return env.model.history[line][k].commit_cycle;
    return -1;
  endfunction

  task round(int lane, int number);
    bit [41:0]     base = window(lane) >> 6;
    bit [41:0]     older_line = base + 42'(2 * (number % 128));
    bit [41:0]     read_line = older_line + 1;
    bit [63:0]     token = {8'(lane), 24'(number), 32'h0000_0D0D};
    iocb_axi_burst older = line_burst(1, 2 * lane, older_line, 1);
    iocb_axi_burst read = line_burst(0, 2 * lane, read_line, 1);
    iocb_axi_burst younger = line_burst(1, 2 * lane + 1, read_line, 1);
    bit [63:0]     seen;

    put_token(younger, TOKEN_OFFSET, token);
    read.ido = chance(30);
    older.ido = read.ido;
    env.cfg.slow_lines[older_line] = int'($urandom_range(200, 60));

    env.send(older);
    wait_accepted(older);
    env.send(read);
    wait_accepted(read);
    env.wait_cycles(int'($urandom_range(20, 0)));
    env.send(younger);
    wait_done(older);
    wait_done(read);
    wait_done(younger);
    env.cfg.slow_lines.delete(older_line);

    seen = read.line_data[0][8*TOKEN_OFFSET+:64];
    if (commit_cycle(younger, read_line) < commit_cycle(older, older_line)) begin
      own_first++;
      if (seen != token)
        env.fail($sformatf("lane %0d round %0d: the read of line %h returned %h, but the write of line %h by ID %0h committed before the older write of line %h that the read is ordered after",
                           lane, number, read_line, seen, read_line, 2 * lane + 1, older_line));
    end
  endtask

  task lane_rounds(int lane);
    for (int number = 0; number < rounds; number++) round(lane, number);
    lanes_done++;
  endtask

  virtual task run();
    lanes = (env.write_trackers >= 16) ? 6 : 3;
    void'($value$plusargs("ROUNDS=%d", rounds));
    random_backpressure();
    env.master.aw_percent = 100;
    env.master.ar_percent = 100;
    for (int lane = 0; lane < lanes; lane++) begin
      automatic int this_lane = lane;
      fork
        lane_rounds(this_lane);
      join_none
    end
    while (lanes_done < lanes) @(posedge env.axi_vif.clk);

    $display("order_own_commit: %0d of %0d rounds had the younger write commit first, %0d read requests for %0d reads",
             own_first, lanes * rounds, env.home.read_requests, lanes * rounds);
    if (own_first == 0) env.fail("the younger write never committed before the older write");
  endtask
endclass
