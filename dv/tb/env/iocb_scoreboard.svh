class iocb_read_expect;
  iocb_axi_burst burst;
  bit [1:0]      local_resp;
  int            lowest[$];             // per line operation
  int            order_point = -1;
  bit            order_checked;
  int            beat;
  int            op;
  int            op_first_cycle;
  bit [511:0]    op_data;
  bit [63:0]     op_seen;
  bit [1:0]      op_resp;
  bit            op_user;
endclass

class iocb_write_expect;
  iocb_axi_burst burst;
  bit [1:0]      resp;
endclass

class iocb_scoreboard;
  iocb_ref_model model;
  int            errors;
  string         first_error;

  iocb_write_expect b_expect[int][$];
  iocb_read_expect  r_expect[int][$];
  int               r_burst_id = -1;    // ID of the R burst in progress
  int               b_cycle[int];       // B handshake of each atomic, by serial
  bit               order_all_lines;    // lines with an error response wait for the ordering point too

  // Counts for the tests
  int writes_accepted;
  int reads_accepted;
  int b_count;
  int r_bursts;
  int r_poisoned_lines;
  int r_error_lines;
  int r_exact_lines;
  int atomics_accepted;
  int atomic_r_beats;
  int atomic_poisoned;
  int atomic_errors;

  function new(iocb_ref_model model);
    this.model = model;
  endfunction

  function void error(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= 10) $display("ERROR: %s", message);
  endfunction

  function int outstanding();
    int count = 0;
    foreach (b_expect[id]) count += b_expect[id].size();
    foreach (r_expect[id]) count += r_expect[id].size();
    return count;
  endfunction

  function void forget();
    b_expect.delete();
    r_expect.delete();
    b_cycle.delete();
    r_burst_id = -1;
  endfunction

  // ACCEPTANCE
  function void write_accepted(iocb_axi_burst burst, int cycle);
    iocb_write_expect expect_b = new();
    expect_b.burst = burst;
    expect_b.resp = model.write_accepted(burst, cycle);
    b_expect[burst.id].push_back(expect_b);
    writes_accepted++;

    // An atomic takes its R slot when its AW is accepted.
    if (burst.is_atomic()) begin
      iocb_read_expect expect_r = new();
      expect_r.burst = burst;
      expect_r.local_resp = model.local_result(burst);
      r_expect[burst.id].push_back(expect_r);
      atomics_accepted++;
    end
  endfunction

  function void read_accepted(iocb_axi_burst burst, int cycle);
    iocb_read_expect expect_r = new();
    burst.accept_order = model.order_counter++;
    burst.accept_cycle = cycle;
    burst.split();
    expect_r.burst = burst;
    expect_r.local_resp = model.local_result(burst);
    model.count_local_error(expect_r.local_resp);
    model.read_accepted(burst, expect_r.local_resp);
    foreach (burst.ops[n]) expect_r.lowest.push_back(model.lowest_version(burst, burst.ops[n].line));
    r_expect[burst.id].push_back(expect_r);
    reads_accepted++;
  endfunction

  // WRITE RESPONSE
  function void b_seen(int id, bit [1:0] resp, int cycle);
    iocb_write_expect expect_b;
    b_count++;
    if (!b_expect.exists(id) || b_expect[id].size() == 0) begin
      error($sformatf("cycle %0d: B id %0h resp %0d with no write outstanding on that ID", cycle, id, resp));
      return;
    end
    expect_b = b_expect[id].pop_front();
    model.b_done[expect_b.burst.serial] = 1;
    expect_b.burst.done = 1;
    begin
      string message = model.b_check(expect_b.burst);
      if (message != "") error($sformatf("cycle %0d: %s", cycle, message));
    end
    if (resp != expect_b.resp)
      error($sformatf("cycle %0d: B resp %0d for %s, expected %0d", cycle, resp,
                      expect_b.burst.describe(), expect_b.resp));
    if (expect_b.burst.is_atomic()) b_cycle[expect_b.burst.serial] = cycle;
    if (!model.refused(expect_b.burst)) begin
      string problem = model.b_problem(expect_b.burst);
      if (problem != "") error($sformatf("cycle %0d: %s", cycle, problem));
    end
  endfunction

  // READ DATA
  function void r_seen(int id, bit [511:0] data, bit [1:0] resp, bit last, bit user, int cycle,
                       int valid_cycle = -1);
    iocb_read_expect expect_r;
    iocb_axi_burst   burst;
    iocb_line_op     op;
    int              low;
    int              high;

    if (r_burst_id >= 0 && id != r_burst_id) begin
      error($sformatf("cycle %0d: R id %0h interleaves the burst of id %0h", cycle, id, r_burst_id));
    end
    if (!r_expect.exists(id) || r_expect[id].size() == 0) begin
      error($sformatf("cycle %0d: R id %0h with no read outstanding on that ID", cycle, id));
      return;
    end
    expect_r = r_expect[id][0];
    burst = expect_r.burst;
    if (burst.is_write) begin
      atomic_r_seen(expect_r, data, resp, last, user, cycle, valid_cycle);
      void'(r_expect[id].pop_front());
      r_burst_id = -1;
      r_bursts++;
      return;
    end
    op = burst.ops[expect_r.op];
    if (expect_r.beat == op.first_beat) begin
      expect_r.op_first_cycle = cycle;
      expect_r.op_seen = '0;
      expect_r.op_resp = resp;
      expect_r.op_user = user;
      if (data_line(expect_r, op.line) || (order_all_lines && expect_r.local_resp == IOCB_RESP_OKAY))
        check_order_point(expect_r, op.line, cycle);
    end else if (resp != expect_r.op_resp || user != expect_r.op_user) begin
      error($sformatf("cycle %0d: beat %0d of %s has resp %0d ruser %0d, other beats of its line %0d %0d",
                      cycle, expect_r.beat, burst.describe(), resp, user, expect_r.op_resp, expect_r.op_user));
    end

    burst.beat_lanes(expect_r.beat, low, high);
    for (int lane = low; lane <= high; lane++) begin
      bit [5:0] offset = burst.lane_address(expect_r.beat, lane) % 64;
      expect_r.op_seen[offset] = 1;
      expect_r.op_data[8*offset+:8] = data[8*lane+:8];
    end

    if (last != (expect_r.beat == burst.len))
      error($sformatf("cycle %0d: RLAST %0d on beat %0d of %s", cycle, last, expect_r.beat, burst.describe()));

    if (expect_r.beat == op.first_beat + op.beats - 1) begin
      check_line(expect_r, cycle);
      burst.line_data.push_back(expect_r.op_data);
      expect_r.op++;
    end

    r_burst_id = id;
    if (expect_r.beat == burst.len) begin
      void'(r_expect[id].pop_front());
      burst.done = 1;
      r_burst_id = -1;
      r_bursts++;
    end else begin
      expect_r.beat++;
    end
  endfunction

  // The single R beat of an atomic carries the old value in the lanes of
  // the S bytes at the address and leaves after the B handshake.
  function void atomic_r_seen(iocb_read_expect expect_r, bit [511:0] data, bit [1:0] resp, bit last, bit user,
                              int cycle, int valid_cycle);
    iocb_axi_burst    burst = expect_r.burst;
    iocb_write_record record;
    string            where = $sformatf("cycle %0d: R of atomic %s", cycle, burst.describe());
    bit [1:0]         expected_resp = expect_r.local_resp;
    bit               expected_user = 0;
    bit [127:0]       expected_value = '0;
    bit               check_data = 1;
    int               lane = int'(burst.addr % burst.bus_bytes);

    atomic_r_beats++;
    if (!last) error($sformatf("%s: RLAST low on its only beat", where));
    if (!b_cycle.exists(burst.serial))
      error($sformatf("%s: R beat before the B handshake", where));
    else if (valid_cycle >= 0 && valid_cycle <= b_cycle[burst.serial])
      error($sformatf("%s: RVALID from cycle %0d, B handshake in cycle %0d", where, valid_cycle,
                      b_cycle[burst.serial]));

    if (expect_r.local_resp == IOCB_RESP_OKAY) begin
      record = model.atomic_records[burst.serial];
      expected_value = record.old_value;
      if (record.times_out) begin
        expected_resp = IOCB_RESP_SLVERR;
        expected_value = '0;
      end else if (record.fabric_error != IOCB_FAB_OK) begin
        expected_resp = iocb_ref_model::fabric_response(record.fabric_error);
        check_data = 0;
        atomic_errors++;
      end else if (record.old_poison) begin
        expected_resp = model.poison_slverr ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY;
        expected_user = !model.poison_slverr;
        check_data = !model.poison_slverr;
        atomic_poisoned++;
      end
    end

    if (resp != expected_resp || user != expected_user)
      error($sformatf("%s: resp %0d ruser %0d, expected %0d and %0d", where, resp, user, expected_resp,
                      expected_user));
    if (!check_data) return;
    for (int index = 0; index < burst.size_bytes(); index++) begin
      bit [7:0] seen = data[8*((lane+index)%burst.bus_bytes)+:8];
      if (seen != expected_value[8*index+:8]) begin
        bit [127:0] value = '0;
        for (int offset = 0; offset < burst.size_bytes(); offset++)
          value[8*offset+:8] = data[8*((lane+offset)%burst.bus_bytes)+:8];
        error($sformatf("%s: old value %h, expected %h", where, value, expected_value));
        return;
      end
    end
  endfunction

  function void check_line(iocb_read_expect expect_r, int cycle);
    iocb_axi_burst burst = expect_r.burst;
    iocb_line_op   op = burst.ops[expect_r.op];
    bit [41:0]     line = op.line;
    int            lowest = expect_r.lowest[expect_r.op];
    int            highest;
    bit            injected_poison;
    string         where;

    where = $sformatf("cycle %0d: line %h of %s", cycle, line, burst.describe());

    // LOCAL ERRORS
    if (expect_r.local_resp != IOCB_RESP_OKAY) begin
      if (expect_r.op_resp != expect_r.local_resp || expect_r.op_user != 0)
        error($sformatf("%s: resp %0d ruser %0d, expected %0d and 0", where, expect_r.op_resp,
                        expect_r.op_user, expect_r.local_resp));
      else if ((expect_r.op_data & iocb_ref_model::mask_bits(op.mask)) != 0)
        error($sformatf("%s: local error beats carry nonzero data", where));
      return;
    end

    // READ TIMEOUT OF ONE BURST
    if (model.read_timeout_burst.exists(burst.serial) && model.read_timeout_burst[burst.serial].exists(line)) begin
      if (expect_r.op_resp != IOCB_RESP_SLVERR || expect_r.op_user != 0)
        error($sformatf("%s: resp %0d ruser %0d, expected SLVERR and 0 for a read timeout", where,
                        expect_r.op_resp, expect_r.op_user));
      else if ((expect_r.op_data & iocb_ref_model::mask_bits(op.mask)) != 0)
        error($sformatf("%s: timed out line carries nonzero data", where));
      return;
    end

    // MAINTENANCE AND TIMEOUTS
    if (burst.opcode inside {IOCB_AXOP_CLEAN, IOCB_AXOP_INVALIDATE} || model.read_timeout.exists(line)) begin
      bit [1:0] expected = IOCB_RESP_SLVERR;
      if (!model.read_timeout.exists(line))
        expected = model.completion_error.exists(line) ? iocb_ref_model::fabric_response(model.completion_error[line])
                                                       : IOCB_RESP_OKAY;
      if (expect_r.op_resp != expected || expect_r.op_user != 0)
        error($sformatf("%s: resp %0d ruser %0d, expected %0d and 0", where, expect_r.op_resp, expect_r.op_user,
                        expected));
      else if ((expect_r.op_data & iocb_ref_model::mask_bits(op.mask)) != 0)
        error($sformatf("%s: beats carry nonzero data", where));
      return;
    end

    // FABRIC ERRORS
    if (model.read_error.exists(line) && model.read_error[line] != IOCB_FAB_OK) begin
      bit [1:0] expected = iocb_ref_model::fabric_response(model.read_error[line]);
      r_error_lines++;
      if (expect_r.op_resp != expected || expect_r.op_user != 0)
        error($sformatf("%s: resp %0d ruser %0d, expected %0d and 0 for a read data error", where,
                        expect_r.op_resp, expect_r.op_user, expected));
      return;
    end

    // ORDERING POINT
    check_order_point(expect_r, line, cycle);
    if (expect_r.order_point >= 0) begin
      int ordered = model.ordered_version(line, expect_r.order_point);
      if (ordered > lowest) lowest = ordered;
    end

    // DATA OF AN ALLOWED VERSION
    highest = model.highest_version(line, expect_r.op_first_cycle);
    if (highest < lowest) highest = lowest;
    injected_poison = model.read_poison.exists(line);
    for (int k = highest; k >= lowest; k--) begin
      bit [511:0] value;
      bit         poison;
      bit [1:0]   expected_resp;
      bit         expected_user;
      model.version(line, k, value, poison);
      poison |= injected_poison;
      expected_resp = (poison && model.poison_slverr) ? IOCB_RESP_SLVERR : IOCB_RESP_OKAY;
      expected_user = poison && !model.poison_slverr;
      if (expect_r.op_resp != expected_resp || expect_r.op_user != expected_user) continue;
      if (expected_resp == IOCB_RESP_OKAY && ((value ^ expect_r.op_data) & iocb_ref_model::mask_bits(op.mask)) != 0)
        continue;
      if (poison) r_poisoned_lines++;
      if (highest == lowest) r_exact_lines++;
      return;
    end
    begin
      bit [511:0] value;
      bit poison;
      model.version(line, highest, value, poison);
      error($sformatf("%s: resp %0d ruser %0d data %h matches no version %0d to %0d (newest %h)",
                      where, expect_r.op_resp, expect_r.op_user, expect_r.op_data & iocb_ref_model::mask_bits(op.mask),
                      lowest, highest, value & iocb_ref_model::mask_bits(op.mask)));
    end
  endfunction

  // Lines whose data is checked against the line history. The others carry
  // an error response and zero or meaningless data.
  function bit data_line(iocb_read_expect expect_r, bit [41:0] line);
    iocb_axi_burst burst = expect_r.burst;
    if (expect_r.local_resp != IOCB_RESP_OKAY) return 0;
    if (model.read_timeout_burst.exists(burst.serial) && model.read_timeout_burst[burst.serial].exists(line)) return 0;
    if (burst.opcode inside {IOCB_AXOP_CLEAN, IOCB_AXOP_INVALIDATE} || model.read_timeout.exists(line)) return 0;
    return !(model.read_error.exists(line) && model.read_error[line] != IOCB_FAB_OK);
  endfunction

  // The ordering point is taken at the first beat of the burst's first data
  // line, because no beat of a line may leave before it.
  function void check_order_point(iocb_read_expect expect_r, bit [41:0] line, int cycle);
    string problem;
    if (expect_r.order_checked) return;
    expect_r.order_checked = 1;
    expect_r.order_point = model.order_point(expect_r.burst, problem);
    if (problem != "")
      error($sformatf("cycle %0d: line %h of %s: R data before its ordering point, %s", cycle, line,
                      expect_r.burst.describe(), problem));
  endfunction

  // A directed test may know that a line of an accepted read must see a
  // later write, for example one committed before the read's ordering point.
  function void require_version(iocb_axi_burst burst, int op, int version);
    if (!r_expect.exists(burst.id)) return;
    foreach (r_expect[burst.id][n]) begin
      if (r_expect[burst.id][n].burst == burst) begin
        if (r_expect[burst.id][n].lowest[op] < version) r_expect[burst.id][n].lowest[op] = version;
        return;
      end
    end
  endfunction

  function void report_leftovers();
    foreach (b_expect[id])
      if (b_expect[id].size() > 0)
        error($sformatf("%0d writes of id %0h never answered on B, first %s", b_expect[id].size(), id,
                        b_expect[id][0].burst.describe()));
    foreach (r_expect[id])
      if (r_expect[id].size() > 0)
        error($sformatf("%0d reads of id %0h never completed on R, first %s", r_expect[id].size(), id,
                        r_expect[id][0].burst.describe()));
  endfunction
endclass
