class iocb_traffic;
  int write_percent = 50;
  int narrow_percent = 20;
  int wrap_percent = 15;
  int partial_percent = 30;             // bursts with random strobes
  int unaligned_percent = 50;
  int max_lines = 4;
  int relaxed_percent = 10;
  int ido_percent = 20;
  int tags = 4;
  int poison_percent = 0;
  int barrier_percent = 0;
  int nosnoop_percent = 20;
  int w_lead_percent = 30;
  int atomic_percent = 0;               // of writes, legal far atomics
endclass

class iocb_test;
  iocb_env     env;
  iocb_traffic traffic;
  bit [47:0]   window_base = 48'h0000_1000_0000;
  int          window_pages = 4;
  bit          stop_traffic;
  bit          thief_done;
  bit [41:0]   recent_lines[$];         // first lines of recent bursts, for the CPU thief

  function new(iocb_env env);
    this.env = env;
    traffic = new();
  endfunction

  // Home settings go here, before the environment builds.
  virtual function void configure();
  endfunction

  virtual task run();
  endtask

  static function bit chance(int percent);
    return iocb_axi_master::chance(percent);
  endfunction

  function int full_size();
    return $clog2(env.bus_bytes);
  endfunction

  function int ids();
    return (env.id_width >= 4) ? 16 : (1 << env.id_width);
  endfunction

  // Address window of a stream, so that streams touch disjoint lines.
  function bit [47:0] window(int id);
    return window_base + 48'(id * window_pages * 4096);
  endfunction

  // BURSTS
  function iocb_axi_burst make_burst(bit is_write, int id, bit [47:0] addr, int len, int size,
                                     int kind = IOCB_BURST_INCR);
    iocb_axi_burst burst = new(is_write, env.bus_bytes);
    burst.id = id;
    burst.addr = addr;
    burst.len = len;
    burst.size = size;
    burst.burst = kind;
    if (is_write) burst.fill(100);
    return burst;
  endfunction

  // Full-bus INCR burst of whole lines.
  function iocb_axi_burst line_burst(bit is_write, int id, bit [41:0] line, int lines);
    int beats = lines * 64 / env.bus_bytes;
    return make_burst(is_write, id, {line, 6'h0}, beats - 1, full_size());
  endfunction

  function iocb_axi_burst random_burst(bit is_write, int id, bit [47:0] base, int pages);
    iocb_axi_burst burst = new(is_write, env.bus_bytes);
    int size_bytes;
    bit [47:0] start;
    bit [47:0] page_end;
    int room;
    int beats;

    burst.id = id;
    burst.size = chance(traffic.narrow_percent) ? int'($urandom_range(full_size(), 0)) : full_size();
    size_bytes = 1 << burst.size;
    start = base + 48'($urandom_range(pages * 4096 - 1, 0));
    if (chance(traffic.wrap_percent)) begin
      int lengths[4] = '{1, 3, 7, 15};
      burst.burst = IOCB_BURST_WRAP;
      burst.len = lengths[$urandom_range(3, 0)];
      burst.addr = start & ~48'(size_bytes - 1);
    end else begin
      burst.burst = IOCB_BURST_INCR;
      if (!chance(traffic.unaligned_percent)) start &= ~48'(size_bytes - 1);
      burst.addr = start;
      page_end = {start[47:12], 12'h0} + 4096;
      room = int'((page_end - (start & ~48'(size_bytes - 1))) / size_bytes);
      beats = traffic.max_lines * 64 / size_bytes;
      if (beats > room) beats = room;
      if (beats > 256) beats = 256;
      burst.len = int'($urandom_range(beats - 1, 0));
    end

    burst.tag = 16'($urandom_range(traffic.tags - 1, 0));
    burst.relaxed = chance(traffic.relaxed_percent);
    burst.ido = chance(traffic.ido_percent);
    burst.nosnoop = chance(traffic.nosnoop_percent);
    // The knob draws nothing when it is off, so other tests keep their traffic.
    if (is_write && traffic.atomic_percent > 0 && chance(traffic.atomic_percent)) begin
      iocb_axi_burst atomic = random_atomic(id, base, pages);
      atomic.tag = burst.tag;
      atomic.relaxed = burst.relaxed;
      atomic.ido = burst.ido;
      atomic.nosnoop = burst.nosnoop;
      atomic.poison = chance(traffic.poison_percent);
      return atomic;
    end
    if (is_write) begin
      burst.poison = chance(traffic.poison_percent);
      if (chance(traffic.barrier_percent)) burst.opcode = IOCB_AXOP_BARRIER;
      burst.w_lead = chance(traffic.w_lead_percent);
      burst.fill(chance(traffic.partial_percent) ? int'($urandom_range(100, 0)) : 100);
    end
    return burst;
  endfunction

  // ATOMICS
  function iocb_axi_burst atomic_burst(int id, bit [47:0] addr, bit [3:0] opcode, int size);
    iocb_axi_burst burst = make_burst(1, id, addr, 0, size);
    burst.opcode = opcode;
    burst.fill(int'($urandom_range(100, 0)));
    return burst;
  endfunction

  // Largest AWSIZE of a compare-and-swap on this bus.
  function int cas_size_max();
    int size = $clog2(env.bus_bytes / 2);
    return (size > 4) ? 4 : size;
  endfunction

  // A legal atomic at a random aligned address of the window. Half of the
  // compare-and-swaps get the old value as compare value.
  function iocb_axi_burst random_atomic(int id, bit [47:0] base, int pages);
    bit [3:0] opcode = 4'(IOCB_AXOP_ATOMIC_ADD + $urandom_range(2, 0));
    int size = (opcode == IOCB_AXOP_ATOMIC_CAS) ? int'($urandom_range(cas_size_max(), 2))
                                                 : int'($urandom_range(3, 2));
    int bytes = (opcode == IOCB_AXOP_ATOMIC_CAS) ? 2 << size : 1 << size;
    bit [47:0] addr = (base + 48'($urandom_range(pages * 4096 - 1, 0))) & ~48'(bytes - 1);
    iocb_axi_burst burst = atomic_burst(id, addr, opcode, size);
    if (opcode == IOCB_AXOP_ATOMIC_CAS && chance(50)) burst.cas_match = 1;
    return burst;
  endfunction

  // BACKPRESSURE
  function void random_backpressure();
    env.master.aw_percent = 30 + int'($urandom_range(70, 0));
    env.master.w_percent = 30 + int'($urandom_range(70, 0));
    env.master.ar_percent = 30 + int'($urandom_range(70, 0));
    env.master.b_ready_percent = 20 + int'($urandom_range(80, 0));
    env.master.r_ready_percent = 20 + int'($urandom_range(80, 0));
  endfunction

  function void no_backpressure();
    env.master.aw_percent = 100;
    env.master.w_percent = 100;
    env.master.ar_percent = 100;
    env.master.b_ready_percent = 100;
    env.master.r_ready_percent = 100;
  endfunction

  // Random traffic with each ID in its own window.
  task random_traffic(int bursts, int queue_limit = 6);
    for (int n = 0; n < bursts && !stop_traffic; n++) begin
      int id = int'($urandom_range(ids() - 1, 0));
      bit is_write = chance(traffic.write_percent);
      while (env.master.queued() >= queue_limit) @(posedge env.axi_vif.clk);
      if (stop_traffic) break;
      if (n % 50 == 0) random_backpressure();
      begin
        iocb_axi_burst burst = random_burst(is_write, id, window(id), window_pages);
        recent_lines.push_back(burst.addr >> 6);
        if (recent_lines.size() > 16) void'(recent_lines.pop_front());
        env.send(burst);
      end
    end
  endtask

  // A CPU takes lines that the bridge is using and gives them back
  // unchanged, so that snoops meet writes and watched reads.
  task cpu_thief(int cpu);
    while (!thief_done) begin
      if (recent_lines.size() > 0)
        env.cpu[cpu].steal_line(recent_lines[$urandom_range(recent_lines.size() - 1, 0)]);
      env.wait_cycles(int'($urandom_range(60, 10)));
    end
  endtask

  task send_and_wait(iocb_axi_burst burst);
    env.send(burst);
    env.wait_quiet();
  endtask

  function void measured(string name, real value, string unit);
    $display("MEASURED %s %0.1f %s", name, value, unit);
  endfunction
endclass
