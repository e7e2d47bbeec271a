import "DPI-C" function void exit(int status);

class iocb_env;
  virtual iocb_axi_if    axi_vif;
  virtual iocb_apb_if    apb_vif;
  virtual iocb_fabric_if fabric_vif;

  // BUILD
  int data_width;
  int id_width;
  int write_trackers;
  int read_trackers;
  int bus_bytes;
  string build_name;

  home_config     cfg;
  home_model      home;
  cpu_cache       cpu[2];
  iocb_ref_model  model;
  iocb_scoreboard scoreboard;
  iocb_axi_master master;
  iocb_apb_driver apb;

  int    cycle;
  int    watchdog_cycles;
  bit    reset_hold = 1;
  bit    in_reset = 1;
  int    reset_done_cycle;
  bit    started;
  int    snoop_limit = 24;
  string test_name;
  bit    trace;
  bit    check_reset_outputs;           // fail on an output of the Reset section high while rst_n is low
  int    reset_low_cycles;              // consecutive cycles with rst_n low, up to this one
  int    reset_cycles_checked;

  // Fabric observations
  int released_snoops;
  int write_retries;
  int read_retries;
  int rreq_count;
  int rreq_last_cycle = -1;
  int link_up_cycle = -1;
  bit [41:0] snoop_line[int];           // home * 256 + snoop ID
  int        snoop_cycle[int];

  function new(virtual iocb_axi_if axi_vif, virtual iocb_apb_if apb_vif,
               virtual iocb_fabric_if fabric_vif, int data_width, int id_width,
               int write_trackers, int read_trackers);
    this.axi_vif = axi_vif;
    this.apb_vif = apb_vif;
    this.fabric_vif = fabric_vif;
    this.data_width = data_width;
    this.id_width = id_width;
    this.write_trackers = write_trackers;
    this.read_trackers = read_trackers;
    bus_bytes = data_width / 8;
    if (data_width == 512 && write_trackers == 128) build_name = "full";
    else if (data_width == 128 && write_trackers == 16) build_name = "mid";
    else if (data_width == 64 && write_trackers == 8) build_name = "small";
    else build_name = $sformatf("%0d_bit", data_width);

    // The full build simulates about a tenth as fast as the small one.
    watchdog_cycles = (data_width >= 512) ? 40000 : 100000;
    cfg = new();
  endfunction

  // Tests change the home configuration before this.
  function void build();
    home = new(fabric_vif, cfg);
    foreach (cpu[n]) cpu[n] = new(home, n);
    model = new(home, bus_bytes, id_width);
    scoreboard = new(model);
    master = new(axi_vif, scoreboard, bus_bytes);
    apb = new(apb_vif);
  endfunction

  function void fail(string message);
    scoreboard.error(message);
  endfunction

  // CYCLE
  function void tick();
    cycle++;
    if (!started) return;
    if (!axi_vif.rst_n) begin
      in_reset = 1;
    end else if (in_reset) begin
      in_reset = 0;
      reset_done_cycle = cycle;
    end
    reset_low_cycles = axi_vif.rst_n ? 0 : reset_low_cycles + 1;
    if (check_reset_outputs && !axi_vif.rst_n) reset_outputs_low();
    if (trace) trace_fabric();

    // Changes to memory are taken before B and R of the same cycle, so that
    // a response in the cycle of its commit is not mistaken for an early one.
    model.cycle = cycle;
    model.take_cpu_events();
    while (model.problems.size() > 0) fail($sformatf("cycle %0d: %s", cycle, model.problems.pop_front()));

    if (fabric_vif.m_fab_link_req && fabric_vif.m_fab_link_ack && link_up_cycle < 0)
      link_up_cycle = cycle;
    if (fabric_vif.m_fab_rreq_valid) begin
      rreq_count++;
      rreq_last_cycle = cycle;
    end
    if (fabric_vif.m_fab_dat_valid && !fabric_vif.m_fab_dat_comp &&
        fabric_vif.m_fab_dat_opcode inside {IOCB_DAT_WB_FULL, IOCB_DAT_WB_PARTIAL}) begin
      string message = model.commit_seen(fabric_vif.m_fab_dat_addr, fabric_vif.m_fab_dat_opcode,
                                         fabric_vif.m_fab_dat_mask, fabric_vif.m_fab_dat_data,
                                         fabric_vif.m_fab_dat_poison);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.m_fab_dat_valid && fabric_vif.m_fab_dat_comp) begin
      string message = model.device_issue_seen(1, fabric_vif.m_fab_dat_addr, fabric_vif.m_fab_dat_mask,
                                               fabric_vif.m_fab_dat_txn, 1);
      if (message == "")
        message = model.device_write_seen(fabric_vif.m_fab_dat_addr, fabric_vif.m_fab_dat_opcode,
                                          fabric_vif.m_fab_dat_mask, fabric_vif.m_fab_dat_data,
                                          fabric_vif.m_fab_dat_poison, fabric_vif.m_fab_dat_txn);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.m_fab_wreq_valid) begin
      string message = model.ownership_request_seen(fabric_vif.m_fab_wreq_addr);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.m_fab_rreq_valid && fabric_vif.m_fab_rreq_opcode inside {IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE}) begin
      string message = model.maintenance_seen(fabric_vif.m_fab_rreq_addr, fabric_vif.m_fab_rreq_opcode,
                                              fabric_vif.m_fab_rreq_allow_retry);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.m_fab_rreq_valid && fabric_vif.m_fab_rreq_opcode == IOCB_REQ_READ_DEVICE) begin
      string message = model.device_issue_seen(0, fabric_vif.m_fab_rreq_addr, fabric_vif.m_fab_rreq_mask,
                                               fabric_vif.m_fab_rreq_txn, fabric_vif.m_fab_rreq_allow_retry);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.s_fab_dat_valid && fabric_vif.s_fab_dat_opcode == IOCB_DAT_READ_DATA)
      model.device_answer_seen(fabric_vif.s_fab_dat_txn);
    if (fabric_vif.s_fab_rsp_valid && fabric_vif.s_fab_rsp_opcode == IOCB_RSP_COMPLETION
        && !fabric_vif.s_fab_rsp_txn[IOCB_TXN_READ_BIT])
      model.device_completed(fabric_vif.s_fab_rsp_txn);
    if (fabric_vif.s_fab_rsp_valid)
      model.inbound_seen(1, fabric_vif.s_fab_rsp_opcode, fabric_vif.s_fab_rsp_txn, fabric_vif.s_fab_rsp_error, 0);
    if (fabric_vif.s_fab_dat_valid)
      model.inbound_seen(0, fabric_vif.s_fab_dat_opcode, fabric_vif.s_fab_dat_txn, fabric_vif.s_fab_dat_error,
                         fabric_vif.s_fab_dat_poison);
    if (fabric_vif.m_fab_dat_valid && fabric_vif.m_fab_dat_opcode == IOCB_DAT_ATOMIC) begin
      string message = model.atomic_seen(fabric_vif.m_fab_dat_addr, fabric_vif.m_fab_dat_atomic,
                                         fabric_vif.m_fab_dat_mask, fabric_vif.m_fab_dat_data,
                                         fabric_vif.m_fab_dat_poison, fabric_vif.m_fab_dat_comp,
                                         fabric_vif.m_fab_dat_txn);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    if (fabric_vif.m_fab_link_req && fabric_vif.m_fab_link_ack && fabric_vif.s_fab_dat_valid
        && fabric_vif.s_fab_dat_opcode == IOCB_DAT_ATOMIC_RESULT) begin
      string message = model.atomic_result_seen(fabric_vif.s_fab_dat_txn, fabric_vif.s_fab_dat_data,
                                                fabric_vif.s_fab_dat_error, fabric_vif.s_fab_dat_poison);
      if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
    end
    master.tick(cycle);

    if (fabric_vif.s_fab_snp_valid) begin
      int key = int'(fabric_vif.s_fab_snp_home) * 256 + int'(fabric_vif.s_fab_snp_id);
      snoop_line[key] = fabric_vif.s_fab_snp_addr;
      snoop_cycle[key] = cycle;
    end
    if (fabric_vif.m_fab_rsp_valid && fabric_vif.m_fab_rsp_opcode == IOCB_RSP_SNOOP_RELEASED) begin
      int key = int'(fabric_vif.m_fab_rsp_home) * 256 + int'(fabric_vif.m_fab_rsp_snoop_id);
      released_snoops++;
      if (snoop_line.exists(key)) begin
        string message = model.release_problem(snoop_line[key], snoop_cycle[key]);
        if (message != "") fail($sformatf("cycle %0d: %s", cycle, message));
      end
    end
    if (fabric_vif.s_fab_rsp_valid && fabric_vif.s_fab_rsp_opcode == IOCB_RSP_RETRY) begin
      if (fabric_vif.s_fab_rsp_txn[IOCB_TXN_READ_BIT]) read_retries++;
      else write_retries++;
    end

    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
      conclude();
    end
  endfunction

  function void trace_fabric();
    if (fabric_vif.m_fab_rreq_valid)
      $display("%0d rreq op %0d txn %h addr %h retry %0d", cycle, fabric_vif.m_fab_rreq_opcode,
               fabric_vif.m_fab_rreq_txn, fabric_vif.m_fab_rreq_addr, fabric_vif.m_fab_rreq_allow_retry);
    if (fabric_vif.m_fab_wreq_valid)
      $display("%0d wreq op %0d txn %h addr %h retry %0d", cycle, fabric_vif.m_fab_wreq_opcode,
               fabric_vif.m_fab_wreq_txn, fabric_vif.m_fab_wreq_addr, fabric_vif.m_fab_wreq_allow_retry);
    if (fabric_vif.m_fab_dat_valid)
      $display("%0d dat op %0d txn %h addr %h mask %h poison %0d comp %0d", cycle, fabric_vif.m_fab_dat_opcode,
               fabric_vif.m_fab_dat_txn, fabric_vif.m_fab_dat_addr, fabric_vif.m_fab_dat_mask,
               fabric_vif.m_fab_dat_poison, fabric_vif.m_fab_dat_comp);
    if (fabric_vif.m_fab_rsp_valid)
      $display("%0d rsp op %0d txn %h snoop %h", cycle, fabric_vif.m_fab_rsp_opcode, fabric_vif.m_fab_rsp_txn,
               fabric_vif.m_fab_rsp_snoop_id);
    if (fabric_vif.s_fab_snp_valid)
      $display("%0d snoop in op %0d id %h addr %h", cycle, fabric_vif.s_fab_snp_opcode, fabric_vif.s_fab_snp_id,
               fabric_vif.s_fab_snp_addr);
    if (fabric_vif.s_fab_rsp_valid)
      $display("%0d rsp in op %0d txn %h class %0d error %0d", cycle, fabric_vif.s_fab_rsp_opcode,
               fabric_vif.s_fab_rsp_txn, fabric_vif.s_fab_rsp_class, fabric_vif.s_fab_rsp_error);
    if (fabric_vif.s_fab_dat_valid)
      $display("%0d dat in op %0d txn %h error %0d poison %0d", cycle, fabric_vif.s_fab_dat_opcode,
               fabric_vif.s_fab_dat_txn, fabric_vif.s_fab_dat_error, fabric_vif.s_fab_dat_poison);
    if (axi_vif.awvalid && axi_vif.awready)
      $display("%0d AW id %h addr %h len %0d size %0d burst %0d user %h", cycle, axi_vif.awid, axi_vif.awaddr,
               axi_vif.awlen, axi_vif.awsize, axi_vif.awburst, axi_vif.awuser);
    if (axi_vif.arvalid && axi_vif.arready)
      $display("%0d AR id %h addr %h len %0d size %0d burst %0d user %h", cycle, axi_vif.arid, axi_vif.araddr,
               axi_vif.arlen, axi_vif.arsize, axi_vif.arburst, axi_vif.aruser);
    if (axi_vif.bvalid && axi_vif.bready) $display("%0d B id %h resp %0d", cycle, axi_vif.bid, axi_vif.bresp);
    if (axi_vif.rvalid && axi_vif.rready) $display("%0d R id %h resp %0d last %0d", cycle, axi_vif.rid, axi_vif.rresp, axi_vif.rlast);
  endfunction

  // RESET
  // The reset request changes at the falling edge, so the testbench top
  // samples it at the next rising edge without a race.
  task reset_hold_begin();
    @(negedge axi_vif.clk);
    reset_hold = 1;
    link_up_cycle = -1;
  endtask

  task reset_hold_end();
    @(negedge axi_vif.clk);
    reset_hold = 0;
  endtask

  task wait_reset_release();
    @(posedge axi_vif.clk iff axi_vif.rst_n);
  endtask

  // Abandon everything in flight, as the bridge does.
  task reset_bridge(int cycles);
    reset_hold_begin();
    repeat (2) @(posedge axi_vif.clk);
    master.forget();
    scoreboard.forget();
    repeat (cycles) @(posedge axi_vif.clk);
    reset_hold_end();
    wait_reset_release();
  endtask

  // Exactly the given number of cycles with rst_n low.
  task reset_pulse(int cycles);
    reset_hold_begin();
    @(posedge axi_vif.clk);
    master.forget();
    scoreboard.forget();
    repeat (cycles - 1) @(posedge axi_vif.clk);
    reset_hold_end();
    wait_reset_release();
  endtask

  function void reset_outputs_low();
    string high = "";
    reset_cycles_checked++;
    if (axi_vif.awready) high = {high, " s_axi_awready"};
    if (axi_vif.wready) high = {high, " s_axi_wready"};
    if (axi_vif.arready) high = {high, " s_axi_arready"};
    if (axi_vif.bvalid) high = {high, " s_axi_bvalid"};
    if (axi_vif.rvalid) high = {high, " s_axi_rvalid"};
    if (apb_vif.pready) high = {high, " s_apb_pready"};
    if (fabric_vif.m_fab_link_req) high = {high, " m_fab_link_req"};
    if (fabric_vif.m_fab_rreq_valid) high = {high, " m_fab_rreq_valid"};
    if (fabric_vif.m_fab_wreq_valid) high = {high, " m_fab_wreq_valid"};
    if (fabric_vif.m_fab_dat_valid) high = {high, " m_fab_dat_valid"};
    if (fabric_vif.m_fab_rsp_valid) high = {high, " m_fab_rsp_valid"};
    if (fabric_vif.s_fab_snp_credit) high = {high, " s_fab_snp_credit"};
    if (fabric_vif.s_fab_rsp_credit) high = {high, " s_fab_rsp_credit"};
    if (fabric_vif.s_fab_dat_credit) high = {high, " s_fab_dat_credit"};
    if (apb_vif.irq) high = {high, " irq"};
    if (high != "")
      fail($sformatf("cycle %0d, cycle %0d of rst_n low:%s high, expected low in every cycle with rst_n low (Interface specification, Reset)",
                     cycle, reset_low_cycles, high));
  endfunction

  task start();
    master.drive_idle();
    apb.drive_idle();
    home.run();
    started = 1;
    reset_bridge(4 + int'($urandom_range(16, 0)));
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge axi_vif.clk);
  endtask

  task wait_link();
    while (link_up_cycle < 0) @(posedge axi_vif.clk);
  endtask

  function bit quiet();
    return master.idle() && scoreboard.outstanding() == 0;
  endfunction

  task wait_quiet();
    while (!quiet()) @(posedge axi_vif.clk);
  endtask

  // TRAFFIC
  function void send(iocb_axi_burst burst);
    model.touch_burst(burst);
    master.push(burst);
  endfunction

  // REGISTERS
  task set_region(int n, bit [47:0] base, bit [47:0] limit, bit [1:0] kind);
    bit [11:0] offset = IOCB_REG_REGION + 12'(IOCB_REGION_STRIDE * n);
    apb.write(offset + IOCB_REGION_BASE_HI, 32'(base[47:32]));
    apb.write(offset + IOCB_REGION_LIMIT_LO, {limit[31:12], 12'h0});
    apb.write(offset + IOCB_REGION_LIMIT_HI, 32'(limit[47:32]));
    apb.write(offset + IOCB_REGION_BASE_LO, {base[31:12], 9'h0, 1'b1, kind});
    model.region[n].enable = 1;
    model.region[n].kind = kind;
    model.region[n].base_page = base[47:12];
    model.region[n].limit_page = limit[47:12];
    wait_cycles(2);
  endtask

  task set_ctrl(bit [1:0] default_type, bit poison_slverr);
    apb.write(IOCB_REG_CTRL, {29'h0, poison_slverr, default_type});
    model.default_type = default_type;
    model.poison_slverr = poison_slverr;
    wait_cycles(2);
  endtask

  // ERROR INJECTION
  function void inject_grant_error(bit [41:0] line, bit [1:0] code);
    cfg.set_grant_error(line, code);
    model.grant_error[line] = code;
  endfunction

  function void inject_read_error(bit [41:0] line, bit [1:0] code);
    cfg.set_read_error(line, code);
    model.read_error[line] = code;
  endfunction

  function void inject_completion_error(bit [41:0] line, bit [1:0] code);
    cfg.set_completion_error(line, code);
    model.completion_error[line] = code;
  endfunction

  function void inject_read_poison(bit [41:0] line);
    cfg.set_read_poison(line);
    model.read_poison[line] = 1;
  endfunction

  // The reference model reads atomic injections from the home configuration.
  function void inject_atomic_error(bit [41:0] line, bit [1:0] code);
    cfg.set_atomic_error(line, code);
  endfunction

  function void inject_atomic_poison(bit [41:0] line);
    cfg.set_atomic_poison(line);
  endfunction

  // The test makes the home answer atomics of the line after TIMEOUT.
  function void expect_atomic_timeout(bit [41:0] line);
    model.atomic_timeout[line] = 1;
  endfunction

  // END OF TEST
  task drain(int limit);
    int waited = 0;
    while (!quiet() && waited < limit) begin
      @(posedge axi_vif.clk);
      waited++;
    end
    if (!quiet()) begin
      fail($sformatf("traffic did not drain within %0d cycles (%0d bursts queued, %0d answers missing)",
                     limit, master.queued(), scoreboard.outstanding()));
    end
    wait_acknowledgements(200);
  endtask

  // GRANT_ACK has no time bound and needs an unreserved response credit, so
  // with few credits the acknowledgements of every write tracker can still
  // be leaving when AXI goes quiet. The window restarts while they arrive.
  task wait_acknowledgements(int window);
    int idle = 0;
    int left = home.unacknowledged();
    while (idle < window) begin
      @(posedge axi_vif.clk);
      idle = (home.unacknowledged() < left) ? 0 : idle + 1;
      left = home.unacknowledged();
    end
  endtask

  function void final_checks();
    string message;
    home.flush_cpu_lines();
    scoreboard.report_leftovers();
    if (home.snoop_latency_max > snoop_limit)
      fail($sformatf("a snoop took %0d cycles to answer, above %0d", home.snoop_latency_max, snoop_limit));
    if (!home.check_end())
      fail(home.errors > 0 ? $sformatf("home model: %s", home.first_error) : "home model reports unfinished fabric work");
    if (model.uncommitted.size() > 0)
      fail($sformatf("%0d writes never committed, first to line %h", model.uncommitted.size(),
                     model.uncommitted[0].line));
    if (model.check_image(message) > 0) fail(message);
  endfunction

  // Leave with a failing status right after the verdict line, so that no
  // simulator message follows it.
  function void conclude();
    home.report();
    $display("%s: %0d writes, %0d reads, %0d B, %0d R bursts, %0d snoops (slowest %0d cycles), %0d cycles",
             test_name, scoreboard.writes_accepted, scoreboard.reads_accepted, scoreboard.b_count,
             scoreboard.r_bursts, home.snoop_count, home.snoop_latency_max, cycle);
    if (scoreboard.errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %s", scoreboard.first_error);
      exit(1);
    end
  endfunction
endclass
