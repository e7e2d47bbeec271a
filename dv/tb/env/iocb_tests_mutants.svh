// Error counters, INT_STATUS and the log after a known set of errors. Clean
// traffic through a programmed coherent region comes first and must leave
// every register at zero.
class iocb_test_error_registers extends iocb_test;
  bit [47:0] unmapped_base = 48'h0000_2000_0000;
  bit [47:0] mapped_base = 48'h0000_3000_0000;
  int expected_counts[IOCB_ERR_TYPES];

  function new(iocb_env env);
    super.new(env);
  endfunction

  task check_register(bit [11:0] offset, bit [31:0] expected, string name);
    bit [31:0] value;
    env.apb.read(offset, value);
    if (value != expected) env.fail($sformatf("%s reads %h, expected %h", name, value, expected));
  endtask

  task check_counts();
    for (int kind = 0; kind < IOCB_ERR_TYPES; kind++)
      check_register(IOCB_REG_ERR_COUNT + 12'(4 * kind), 32'(expected_counts[kind]),
                     $sformatf("ERR_COUNT %0d", kind));
  endtask

  task check_log(int kind, int id, bit [47:0] addr, bit [15:0] tag);
    check_register(IOCB_REG_ERR_INFO, {1'b1, 7'h0, 16'(id), 4'h0, 4'(kind)}, "ERR_INFO");
    check_register(IOCB_REG_ERR_ADDR_LO, addr[31:0], "ERR_ADDR_LO");
    check_register(IOCB_REG_ERR_ADDR_HI, 32'(addr[47:32]), "ERR_ADDR_HI");
    check_register(IOCB_REG_ERR_TAG, 32'(tag), "ERR_TAG");
  endtask

  task settle();
    env.wait_quiet();
    env.wait_cycles(8);
  endtask

  task clear_all();
    bit [31:0] info;
    env.apb.write(IOCB_REG_INT_STATUS, 32'((1 << IOCB_ERR_TYPES) - 1));
    env.apb.write(IOCB_REG_ERR_INFO, 32'h8000_0000);
    check_register(IOCB_REG_INT_STATUS, 32'h0, "INT_STATUS after clear");
    env.apb.read(IOCB_REG_ERR_INFO, info);
    if (info[31]) env.fail("ERR_INFO still valid after clear");
  endtask

  virtual task run();
    iocb_axi_burst burst;
    bit [41:0] poison_line = window(5) >> 6;
    bit [41:0] grant_line = (window(6) >> 6) + 42'd3;

    // CLEAN TRAFFIC
    env.set_region(1, mapped_base, mapped_base + 48'h3fff, IOCB_RTYPE_COHERENT);
    for (int n = 0; n < 40; n++) begin
      int id = n % ids();
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      env.send(random_burst(n % 2 == 0, id, (n % 4 < 2) ? mapped_base : window(id), 4));
    end
    settle();
    check_counts();
    check_register(IOCB_REG_INT_STATUS, 32'h0, "INT_STATUS after clean traffic");
    check_register(IOCB_REG_ERR_INFO, 32'h0, "ERR_INFO after clean traffic");

    // FIRST LOCAL ERROR
    env.set_region(0, unmapped_base, unmapped_base + 48'h1fff, IOCB_RTYPE_UNMAPPED);
    burst = make_burst(1, 3, unmapped_base + 48'h140, 0, full_size());
    burst.tag = 16'h5a3;
    env.send(burst);
    settle();
    expected_counts[IOCB_ERR_UNMAPPED]++;
    check_counts();
    check_register(IOCB_REG_INT_STATUS, 32'h1 << IOCB_ERR_UNMAPPED, "INT_STATUS after one error");
    check_log(IOCB_ERR_UNMAPPED, 3, unmapped_base + 48'h140, 16'h5a3);

    // MORE LOCAL ERRORS
    // The log keeps the first error while further ones are only counted.
    for (int n = 0; n < 24; n++) begin
      int id = n % ids();
      bit is_write = n % 3 != 0;
      while (env.master.queued() >= 6) @(posedge env.axi_vif.clk);
      if (n % 2 == 0) begin
        env.send(random_burst(is_write, id, unmapped_base, 2));
        expected_counts[IOCB_ERR_UNMAPPED]++;
      end else begin
        env.send(make_burst(is_write, id, window(id), 1, full_size(), IOCB_BURST_FIXED));
        expected_counts[IOCB_ERR_UNSUPPORTED]++;
      end
    end
    settle();
    check_counts();
    check_register(IOCB_REG_INT_STATUS, (32'h1 << IOCB_ERR_UNMAPPED) | (32'h1 << IOCB_ERR_UNSUPPORTED),
                   "INT_STATUS after local errors");
    check_log(IOCB_ERR_UNMAPPED, 3, unmapped_base + 48'h140, 16'h5a3);
    clear_all();

    // FABRIC ERRORS
    env.inject_read_poison(poison_line);
    burst = line_burst(0, 5, poison_line, 1);
    burst.tag = 16'h21;
    env.send(burst);
    settle();
    expected_counts[IOCB_ERR_POISON_IN]++;
    check_counts();
    check_register(IOCB_REG_INT_STATUS, 32'h1 << IOCB_ERR_POISON_IN, "INT_STATUS after read poison");
    check_log(IOCB_ERR_POISON_IN, 5, {poison_line, 6'h0}, 16'h21);
    clear_all();

    env.inject_grant_error(grant_line, IOCB_FAB_DATA_ERROR);
    burst = line_burst(1, 6, grant_line, 1);
    burst.tag = 16'h7;
    env.send(burst);
    settle();
    expected_counts[IOCB_ERR_GRANT]++;
    check_counts();
    check_register(IOCB_REG_INT_STATUS, 32'h1 << IOCB_ERR_GRANT, "INT_STATUS after grant error");
    check_log(IOCB_ERR_GRANT, 6, {grant_line, 6'h0}, 16'h7);
    clear_all();
  endtask
endclass
