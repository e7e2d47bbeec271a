class iocb_test_smoke extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  // A larger +LINES repeats the pair on further lines, one at a time.
  virtual task run();
    int lines = 1;
    void'($value$plusargs("LINES=%d", lines));
    for (int n = 0; n < lines; n++) begin
      bit [41:0] line = (window(0) >> 6) + 42'(n);
      send_and_wait(line_burst(1, 0, line, 1));
      send_and_wait(line_burst(0, 0, line, 1));
    end
  endtask
endclass

class iocb_test_random extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int bursts = (env.data_width >= 512) ? 150 : 500;
    void'($value$plusargs("BURSTS=%d", bursts));
    traffic.poison_percent = 3;
    traffic.barrier_percent = 3;
    fork
      cpu_thief(0);
    join_none
    random_traffic(bursts);
    env.wait_quiet();
    thief_done = 1;
    env.wait_cycles(100);
  endtask
endclass

// Writes and reads of every stream share one window, so reads race with
// writes of other IDs and the checker accepts any allowed version.
class iocb_test_random_shared extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int bursts = 500;
    void'($value$plusargs("BURSTS=%d", bursts));
    traffic.max_lines = 2;
    for (int n = 0; n < bursts; n++) begin
      int id = int'($urandom_range(ids() - 1, 0));
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (n % 50 == 0) random_backpressure();
      env.send(random_burst(chance(50), id, window_base, 1));
    end
  endtask
endclass

class iocb_test_errors_local extends iocb_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;

  function new(iocb_env env);
    super.new(env);
  endfunction

  function iocb_axi_burst refused_burst(int id, bit is_write, int kind);
    iocb_axi_burst burst = random_burst(is_write, id, window(id), window_pages);
    case (kind)
      0: burst.burst = IOCB_BURST_FIXED;
      1: begin
        burst.burst = IOCB_BURST_WRAP;
        burst.addr &= ~48'(burst.size_bytes() - 1);
        burst.len = 2 + 4 * int'($urandom_range(2, 0));
      end
      2: begin
        burst.burst = IOCB_BURST_INCR;
        burst.size = full_size();
        burst.addr = {burst.addr[47:12], 12'hFC0};
        burst.len = 128 / env.bus_bytes;
      end
      3: begin
        burst.size = full_size() + 1;
        burst.burst = IOCB_BURST_INCR;
        burst.addr &= ~48'hFFF;
        burst.len = 0;
      end
      4: burst.opcode = 4'(7 + $urandom_range(8, 0));
      default: burst.opcode = is_write ? IOCB_AXOP_CLEAN : IOCB_AXOP_BARRIER;
    endcase
    if (is_write) burst.fill(100);
    return burst;
  endfunction

  virtual task run();
    env.set_region(0, unmapped_base, unmapped_base + 48'h1fff, IOCB_RTYPE_UNMAPPED);
    for (int n = 0; n < 300; n++) begin
      int id = int'($urandom_range(ids() - 1, 0));
      bit is_write = chance(50);
      int pick = int'($urandom_range(9, 0));
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (n % 50 == 0) random_backpressure();
      if (pick < 4) env.send(random_burst(is_write, id, window(id), window_pages));
      else if (pick < 6) env.send(random_burst(is_write, id, unmapped_base, 2));
      else env.send(refused_burst(id, is_write, int'($urandom_range(5, 0))));
    end
  endtask
endclass

// Fabric error codes and poison injected by the home, poison from AW, and
// the same lines again once CTRL.POISON_SLVERR is set.
class iocb_test_errors_fabric extends iocb_test;
  bit [41:0] lines[$];

  function new(iocb_env env);
    super.new(env);
  endfunction

  task pass(bit poison_slverr);
    env.set_ctrl(IOCB_RTYPE_COHERENT, poison_slverr);
    foreach (lines[n]) begin
      int id = n % ids();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(line_burst(0, id, lines[n], 1));
      if (n % 3 == 0) env.send(random_burst(0, id, {lines[n], 6'h0}, 1));
    end
    env.wait_quiet();
  endtask

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    random_backpressure();

    // INJECTION
    for (int n = 0; n < 48; n++) begin
      bit [41:0] line = base + 42'(n * 3);
      lines.push_back(line);
      case (n % 6)
        0: env.inject_grant_error(line, 2'(1 + n % 3));
        1: env.inject_read_error(line, 2'(1 + (n / 6) % 3));
        2: env.inject_read_poison(line);
        default: ;
      endcase
    end

    // WRITES
    foreach (lines[n]) begin
      iocb_axi_burst burst;
      int id = n % ids();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      burst = (n % 2 == 0) ? line_burst(1, id, lines[n], 1)
                           : random_burst(1, id, {lines[n], 6'h0}, 1);
      if (burst.addr[47:6] != lines[n]) burst = line_burst(1, id, lines[n], 1);
      burst.poison = (n % 6 == 3);
      env.send(burst);
    end
    env.wait_quiet();

    // PARTIAL WRITES OVER POISONED LINES
    foreach (lines[n]) begin
      if (n % 6 == 0 || n % 6 == 3) begin
        iocb_axi_burst burst = make_burst(1, 0, {lines[n], 6'h8}, 0, 2);
        env.send(burst);
      end
    end
    env.wait_quiet();

    pass(0);
    pass(1);
  endtask
endclass

// Reset in the middle of random traffic, then an AW, an AR and an APB read
// in the first cycle after reset.
class iocb_test_reset extends iocb_test;
  function new(iocb_env env);
    super.new(env);
  endfunction

  virtual task run();
    iocb_axi_burst first_write;
    iocb_axi_burst first_read;
    string message;
    bit [31:0] id_word;
    bit apb_done;

    for (int round = 0; round < 3; round++) begin
      stop_traffic = 0;
      fork
        random_traffic(100000);
      join_none
      env.wait_cycles(300 + int'($urandom_range(1500, 0)));
      stop_traffic = 1;

      // Anything accepted but not answered is abandoned with the reset.
      env.reset_hold_begin();
      env.wait_cycles(2);
      env.master.forget();
      env.scoreboard.forget();
      env.wait_cycles(20 + int'($urandom_range(20, 0)));
      if (env.model.resync(message) > 0) env.fail(message);

      no_backpressure();
      first_write = line_burst(1, 1, window(1) >> 6, 1);
      first_read = line_burst(0, 2, window(2) >> 6, 1);
      env.send(first_write);
      env.send(first_read);
      apb_done = 0;
      fork
        begin
          bit [31:0] value;
          bit slverr;
          env.wait_reset_release();
          env.apb.transfer(1'b0, IOCB_REG_ID, 32'h0, value, slverr, 1'b1);
          id_word = value;
          apb_done = 1;
        end
      join_none
      env.reset_hold_end();
      env.wait_quiet();
      wait (apb_done);
      if (first_write.accept_cycle != env.reset_done_cycle + 1)
        env.fail($sformatf("AW after reset accepted in cycle %0d, first cycle after reset is %0d",
                           first_write.accept_cycle, env.reset_done_cycle + 1));
      if (first_read.accept_cycle != env.reset_done_cycle + 1)
        env.fail($sformatf("AR after reset accepted in cycle %0d, first cycle after reset is %0d",
                           first_read.accept_cycle, env.reset_done_cycle + 1));
      if (id_word != IOCB_BLOCK_ID)
        env.fail($sformatf("APB read of ID in the first cycle after reset gave %h", id_word));
    end
    stop_traffic = 0;
    random_traffic(100);
  endtask
endclass
