// Bring-up of far atomics at the top level. The reference model does not
// predict atomics yet, so the master reports to a detached scoreboard and
// this test checks B and R itself, against the home model's memory.
class iocb_atomic_case;
  iocb_axi_burst burst;
  bit [1:0]      resp;                  // expected on B and R
  bit            poison;                // expected on RUSER, B stays OKAY
  bit            data_valid = 1;        // R data and the home's line are checked
  int            operand_bytes;
  bit [127:0]    old_value;
  bit [127:0]    new_value;
  bit            writes;                // the home changes the line
  bit [41:0]     line;
  int            offset;
endclass

class iocb_atomic_response;
  int         cycle;
  bit [1:0]   resp;
  bit [511:0] data;
  bit         last;
  bit         user;
endclass

class iocb_test_atomic_rtl_smoke extends iocb_test;
  iocb_scoreboard      detached;
  iocb_atomic_response b_seen[int][$];
  iocb_atomic_response r_seen[int][$];
  int                  responses;

  function new(iocb_env env);
    super.new(env);
  endfunction

  task monitor();
    forever begin
      @(posedge env.axi_vif.clk);
      if (env.axi_vif.bvalid && env.axi_vif.bready) begin
        iocb_atomic_response seen = new();
        seen.cycle = env.cycle;
        seen.resp = env.axi_vif.bresp;
        b_seen[int'(env.axi_vif.bid)].push_back(seen);
        responses++;
      end
      if (env.axi_vif.rvalid && env.axi_vif.rready) begin
        iocb_atomic_response seen = new();
        seen.cycle = env.cycle;
        seen.resp = env.axi_vif.rresp;
        seen.data = 512'(env.axi_vif.rdata);
        seen.last = env.axi_vif.rlast;
        seen.user = env.axi_vif.ruser;
        r_seen[int'(env.axi_vif.rid)].push_back(seen);
        responses++;
      end
    end
  endtask

  // EXPECTATIONS
  // Old and new values are worked out here from the home's memory before the
  // atomic is sent, with nothing else in flight to the line.
  function iocb_atomic_case make_case(int id, bit [41:0] line, int offset, bit [3:0] opcode, int size,
                                     bit compare_hits);
    iocb_atomic_case item = new();
    bit [511:0] memory = env.home.line_data(line);
    bit [127:0] operand = {$urandom, $urandom, $urandom, $urandom};
    bit [127:0] swap = {$urandom, $urandom, $urandom, $urandom};
    int bytes = 1 << size;
    int lane = offset % env.bus_bytes;

    item.line = line;
    item.offset = offset;
    item.operand_bytes = bytes;
    item.resp = IOCB_RESP_OKAY;
    item.burst = make_burst(1, id, {line, 6'(offset)}, 0, size);
    item.burst.opcode = opcode;
    item.burst.wstrb[0] = '0;

    item.old_value = '0;
    for (int index = 0; index < bytes; index++) item.old_value[8*index+:8] = memory[8*(offset+index)+:8];
    if (opcode == IOCB_AXOP_ATOMIC_CAS && compare_hits) operand = item.old_value;
    for (int index = bytes; index < 16; index++) begin
      operand[8*index+:8] = 8'h0;
      swap[8*index+:8] = 8'h0;
    end
    for (int index = 0; index < bytes; index++) begin
      item.burst.wdata[0][8*(lane+index)+:8] = operand[8*index+:8];
      if (opcode == IOCB_AXOP_ATOMIC_CAS) item.burst.wdata[0][8*(lane+bytes+index)+:8] = swap[8*index+:8];
    end

    item.writes = 1;
    case (opcode)
      IOCB_AXOP_ATOMIC_ADD: item.new_value = item.old_value + operand;
      IOCB_AXOP_ATOMIC_SWAP: item.new_value = operand;
      default: begin
        item.writes = item.old_value == operand;
        item.new_value = item.writes ? swap : item.old_value;
      end
    endcase
    for (int index = bytes; index < 16; index++) item.new_value[8*index+:8] = 8'h0;
    return item;
  endfunction

  function iocb_atomic_case broken_case(int id, bit [41:0] line, int offset, int size, bit [1:0] resp,
                                       int len = 0);
    iocb_atomic_case item = new();
    item.line = line;
    item.offset = offset;
    item.operand_bytes = 1 << size;
    item.resp = resp;
    item.writes = 0;
    item.burst = make_burst(1, id, {line, 6'(offset)}, len, size);
    item.burst.opcode = IOCB_AXOP_ATOMIC_ADD;
    return item;
  endfunction

  // CHECKS
  function void check(iocb_atomic_case item);
    iocb_atomic_response b;
    iocb_atomic_response r;
    int id = item.burst.id;
    int lane = item.offset % env.bus_bytes;

    if (!b_seen.exists(id) || b_seen[id].size() == 0) begin
      env.fail($sformatf("no B for atomic %s", item.burst.describe()));
      return;
    end
    if (!r_seen.exists(id) || r_seen[id].size() == 0) begin
      env.fail($sformatf("no R beat for atomic %s", item.burst.describe()));
      return;
    end
    b = b_seen[id].pop_front();
    r = r_seen[id].pop_front();
    if (b.resp != item.resp)
      env.fail($sformatf("B resp %0d for atomic %s, expected %0d", b.resp, item.burst.describe(), item.resp));
    if (r.resp != item.resp)
      env.fail($sformatf("R resp %0d for atomic %s, expected %0d", r.resp, item.burst.describe(), item.resp));
    if (!r.last) env.fail($sformatf("R beat of atomic %s without RLAST", item.burst.describe()));
    if (r.user != item.poison)
      env.fail($sformatf("R beat of atomic %s has RUSER %0d", item.burst.describe(), r.user));
    if (r.cycle <= b.cycle)
      env.fail($sformatf("R beat of atomic %s in cycle %0d, B handshake in cycle %0d", item.burst.describe(),
                         r.cycle, b.cycle));
    for (int index = 0; index < item.operand_bytes && item.data_valid; index++) begin
      bit [7:0] expected = (item.resp == IOCB_RESP_OKAY) ? item.old_value[8*index+:8] : 8'h0;
      if (r.data[8*(lane+index)+:8] != expected) begin
        env.fail($sformatf("R byte %0d of atomic %s is %h, expected %h", index, item.burst.describe(),
                           r.data[8*(lane+index)+:8], expected));
        break;
      end
    end
    if (item.resp == IOCB_RESP_OKAY && item.data_valid) begin
      bit [511:0] memory = env.home.line_data(item.line);
      for (int index = 0; index < item.operand_bytes; index++) begin
        if (memory[8*(item.offset+index)+:8] != item.new_value[8*index+:8]) begin
          env.fail($sformatf("home byte %0d after atomic %s is %h, expected %h", index, item.burst.describe(),
                             memory[8*(item.offset+index)+:8], item.new_value[8*index+:8]));
          break;
        end
      end
    end
  endfunction

  task run_cases(iocb_atomic_case items[$]);
    int wanted = responses + 2 * items.size();
    int limit = env.cycle + 5000;
    foreach (items[n]) begin
      env.master.push(items[n].burst);
    end
    while (responses < wanted && env.cycle < limit) @(posedge env.axi_vif.clk);
    env.wait_cycles(20);
    foreach (items[n]) check(items[n]);
  endtask

  virtual task run();
    bit [41:0] base = window(0) >> 6;
    int        max_size = full_size();
    int        line_count = 0;
    iocb_atomic_case items[$];

    // The detached scoreboard would call every atomic a refused burst. It
    // starts past its print limit, so it reports nothing.
    detached = new(env.model);
    detached.errors = 100;
    env.master.scoreboard = detached;
    no_backpressure();
    env.wait_link();
    fork
      monitor();
    join_none

    // One at a time, every opcode at every legal size
    for (int n = 0; n < 3; n++) begin
      bit [3:0] opcode = (n == 0) ? IOCB_AXOP_ATOMIC_ADD : (n == 1) ? IOCB_AXOP_ATOMIC_SWAP :
          IOCB_AXOP_ATOMIC_CAS;
      for (int size = 2; size <= 4; size++) begin
        int span = (opcode == IOCB_AXOP_ATOMIC_CAS) ? size + 1 : size;
        if (size == 4 && opcode != IOCB_AXOP_ATOMIC_CAS) continue;
        if (span > max_size) continue;
        for (int hit = 0; hit < 2; hit++) begin
          int offset = (1 << span) * int'($urandom_range(64 / (1 << span) - 1, 0));
          items.delete();
          items.push_back(make_case(n, base + 42'(line_count), offset, opcode, size, hit == 1));
          run_cases(items);
          line_count++;
        end
      end
    end

    // Atomics of several IDs in flight together
    items.delete();
    for (int id = 0; id < 4 && id < ids(); id++) begin
      bit [3:0] opcode = (id % 2 == 0) ? IOCB_AXOP_ATOMIC_ADD : IOCB_AXOP_ATOMIC_SWAP;
      items.push_back(make_case(id, base + 42'(line_count), 8 * id, opcode, 3, 0));
      line_count++;
    end
    run_cases(items);

    // Error and poison on ATOMIC_RESULT
    items.delete();
    items.push_back(make_case(1, base + 42'(line_count), 16, IOCB_AXOP_ATOMIC_ADD, 3, 0));
    env.cfg.set_read_error(base + 42'(line_count), IOCB_FAB_DATA_ERROR);
    items[0].resp = IOCB_RESP_SLVERR;
    items[0].data_valid = 0;
    line_count++;
    items.push_back(make_case(2, base + 42'(line_count), 0, IOCB_AXOP_ATOMIC_SWAP, 2, 0));
    env.cfg.set_read_poison(base + 42'(line_count));
    items[1].poison = 1;
    line_count++;
    run_cases(items);

    // Broken form and unmapped region
    items.delete();
    items.push_back(broken_case(1, base + 42'(line_count), 2, 2, IOCB_RESP_SLVERR));
    run_cases(items);
    items.delete();
    items.push_back(broken_case(3, base + 42'(line_count), 0, 2, IOCB_RESP_SLVERR, 3));
    run_cases(items);
    items.delete();
    items.push_back(broken_case(2, base + 42'(line_count), 8, 3, IOCB_RESP_DECERR));
    env.set_ctrl(IOCB_RTYPE_UNMAPPED, 0);
    env.wait_cycles(4);
    run_cases(items);
    env.set_ctrl(IOCB_RTYPE_COHERENT, 0);
    $display("atomic bring-up: %0d B and R handshakes checked", responses);
  endtask
endclass
