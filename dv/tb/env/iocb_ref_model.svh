class iocb_write_record;
  bit [41:0]  line;
  int         id;
  bit [15:0]  tag;
  bit         ido;
  bit         relaxed;
  bit         committed;
  int         commit_cycle;             // write-back, or for a CPU write the cycle it was seen
  bit         cpu;                      // a CPU write placed among the bridge's commits
  bit         device;
  int         serial;
  longint     order;
  int         line_order;               // line operations in order, also within a burst
  int         accept_cycle;
  bit [63:0]  mask;
  bit [511:0] data;
  bit         poison;                   // line is poisoned after this write
  bit         aw_poison;
  bit         sent;                     // device write handed to the home

  // Far atomics
  bit [3:0]   atomic;                   // AxUSER opcode, zero for a write
  iocb_axi_burst burst;
  bit [127:0] old_value;
  bit         old_poison;               // ATOMIC_RESULT carries poison
  bit [1:0]   fabric_error;             // error code of ATOMIC_RESULT
  int         sent_cycle;
  bit [8:0]   txn;
  bit         times_out;                // the home answers after the bridge gives up
endclass

class iocb_device_access;
  bit        is_write;
  bit [41:0] line;
  bit [63:0] mask;
endclass

class iocb_region;
  bit        enable;
  bit [1:0]  kind;
  bit [35:0] base_page;
  bit [35:0] limit_page;
endclass

class iocb_ref_model;
  home_model  home;
  int         bus_bytes;
  int         id_width;

  // MEMORY IMAGE
  bit [511:0]      base[bit [41:0]];
  bit              base_poison[bit [41:0]];
  iocb_write_record history[bit [41:0]][$];
  bit              b_done[int];

  // CONFIGURATION MIRROR
  iocb_region region[16];
  bit [1:0]   default_type;
  bit         poison_slverr;
  bit [1:0]   grant_error[bit [41:0]];
  bit [1:0]   read_error[bit [41:0]];
  bit         read_poison[bit [41:0]];
  bit         read_timeout_burst[int][bit [41:0]];  // burst serial and line of a read that must time out
  bit [1:0]   completion_error[bit [41:0]];
  bit         read_timeout[bit [41:0]];  // reads of the line time out

  // DEVICE ORDER
  iocb_device_access device_queue[$];   // in order of acceptance
  iocb_write_record  device_txn[int];
  int                device_open[int];  // device lines not completed, by burst serial
  bit                device_busy;
  bit [8:0]          device_busy_txn;
  int                device_accesses;

  // ERROR COUNTS
  int         expected_errors[IOCB_ERR_TYPES];
  bit         atomic_timeout[bit [41:0]];
  int         timeout_cycles;           // two tick periods, the earliest timeout

  longint     order_counter;
  int         line_counter;
  iocb_write_record uncommitted[$];     // in order of acceptance
  iocb_write_record id_writes[int][$];  // per AXI ID, in order of acceptance
  longint     barriers[$];
  int         commits;
  iocb_write_record atomic_records[int];   // by burst serial
  iocb_write_record atomics_sent[int];     // by transaction ID
  int         stray_results[int];          // ATOMIC_RESULT sent by a test to provoke an error
  int         atomics_done;
  int         atomics_moved;            // old value changed by a CPU write after acceptance
  int         device_ordered_reads;     // reads whose ordering point followed a device write
  iocb_axi_burst maintenance_pending[bit [41:0]][$];  // CLEAN and INVALIDATE lines not yet requested
  int         maintenance_checked;
  int         maintenance_behind_writes;  // requests with an older write on their list or line
  int         maintenance_closest = -1;   // fewest cycles from the last such commit to the request
  int         cycle;                    // kept by the environment
  string      problems[$];              // found between environment cycles, reported by it
  int         change_offset[bit [41:0]];  // line changes at the home before the last reset

  function new(home_model home, int bus_bytes, int id_width);
    this.home = home;
    this.bus_bytes = bus_bytes;
    this.id_width = id_width;
    foreach (region[n]) region[n] = new();
  endfunction

  // First touch of a line takes its contents from the home. CPU writes that
  // the home made in this cycle are placed first, because home memory
  // already holds them.
  function void touch(bit [41:0] line);
    bit [511:0] value;
    take_cpu_events();
    if (base.exists(line)) return;
    for (int offset = 0; offset < 64; offset++)
      value[8*offset+:8] = home.mem_read({line, 6'(offset)});
    base[line] = value;
    base_poison[line] = 0;
  endfunction

  function void touch_burst(iocb_axi_burst burst);
    for (int beat = 0; beat <= burst.len; beat++) touch(burst.beat_address(beat) >> 6);
  endfunction

  // Store a preloaded line in the home and the image alike.
  function void preload(bit [41:0] line, bit [511:0] value);
    for (int offset = 0; offset < 64; offset++)
      home.mem_write({line, 6'(offset)}, value[8*offset+:8]);
    base[line] = value;
    base_poison[line] = 0;
    history.delete(line);
    change_offset[line] = home.line_changes(line);
  endfunction

  // ADDRESS MAP
  function bit [1:0] decode(bit [47:0] addr);
    bit [35:0] page = addr[47:12];
    foreach (region[n]) begin
      if (region[n].enable && page >= region[n].base_page && page <= region[n].limit_page)
        return region[n].kind;
    end
    return default_type;
  endfunction

  function bit refused(iocb_axi_burst burst);
    if (burst.burst == IOCB_BURST_FIXED || burst.burst == 3) return 1;
    if (burst.crosses_page()) return 1;
    if (burst.burst == IOCB_BURST_WRAP && !burst.wrap_length_legal()) return 1;
    if (burst.size_bytes() > bus_bytes) return 1;
    if (burst.is_atomic()) return !burst.atomic_form_ok() || decode(burst.addr) == IOCB_RTYPE_DEVICE;
    if (burst.is_write) return !(burst.opcode inside {IOCB_AXOP_NORMAL, IOCB_AXOP_BARRIER});
    if (burst.opcode inside {IOCB_AXOP_CLEAN, IOCB_AXOP_INVALIDATE}) return decode(burst.addr) == IOCB_RTYPE_DEVICE;
    return burst.opcode != IOCB_AXOP_NORMAL;
  endfunction

  // Local result of a burst: OKAY when it goes to the fabric.
  function bit [1:0] local_result(iocb_axi_burst burst);
    if (refused(burst)) return IOCB_RESP_SLVERR;
    if (burst.is_write && burst.opcode == IOCB_AXOP_BARRIER) return IOCB_RESP_OKAY;
    if (decode(burst.addr) == IOCB_RTYPE_UNMAPPED) return IOCB_RESP_DECERR;
    return IOCB_RESP_OKAY;
  endfunction

  static function bit [1:0] fabric_response(bit [1:0] code);
    case (code)
      IOCB_FAB_OK: return IOCB_RESP_OKAY;
      IOCB_FAB_NONEXISTENT: return IOCB_RESP_DECERR;
      default: return IOCB_RESP_SLVERR;
    endcase
  endfunction

  static function bit [1:0] worse(bit [1:0] a, bit [1:0] b);
    if (a == IOCB_RESP_DECERR || b == IOCB_RESP_DECERR) return IOCB_RESP_DECERR;
    if (a == IOCB_RESP_SLVERR || b == IOCB_RESP_SLVERR) return IOCB_RESP_SLVERR;
    return IOCB_RESP_OKAY;
  endfunction

  function bit last_poison(bit [41:0] line);
    bit [511:0] value;
    bit         poison;
    version(line, versions(line), value, poison);
    return poison;
  endfunction

  // WRITES
  function bit [1:0] write_accepted(iocb_axi_burst burst, int cycle);
    bit [1:0] result;
    bit       device;
    burst.accept_order = order_counter++;
    burst.accept_cycle = cycle;
    burst.split();
    result = local_result(burst);
    count_local_error(result);
    if (result == IOCB_RESP_OKAY && burst.opcode == IOCB_AXOP_BARRIER) barriers.push_back(burst.accept_order);
    if (result != IOCB_RESP_OKAY || burst.opcode == IOCB_AXOP_BARRIER) return result;
    device = decode(burst.addr) == IOCB_RTYPE_DEVICE;
    if (burst.is_atomic()) return atomic_accepted(burst, cycle);
    foreach (burst.ops[n]) begin
      iocb_line_op op = burst.ops[n];
      iocb_write_record record = new();
      bit grant_poison;
      touch(op.line);
      record.line = op.line;
      record.device = decode(burst.addr) == IOCB_RTYPE_DEVICE;
      record.id = burst.id;
      record.tag = burst.tag;
      record.ido = burst.ido;
      record.relaxed = burst.relaxed;
      record.serial = burst.serial;
      record.order = burst.accept_order;
      record.line_order = line_counter++;
      record.accept_cycle = cycle;
      record.mask = op.mask;
      record.data = op.data;
      record.aw_poison = burst.poison;
      if (device) begin
        iocb_device_access access = new();
        record.device = 1;
        record.poison = burst.poison;
        if (completion_error.exists(op.line))
          result = worse(result, fabric_response(completion_error[op.line]));
        access.is_write = 1;
        access.line = op.line;
        access.mask = op.mask;
        device_queue.push_back(access);
        device_open[burst.serial]++;
      end else begin
        grant_poison = (op.mask != '1) && last_poison(op.line);
        record.poison = burst.poison || grant_poison;
        if (grant_error.exists(op.line) && grant_error[op.line] != IOCB_FAB_OK) begin
          record.poison = 1;
          result = worse(result, fabric_response(grant_error[op.line]));
        end
        if (grant_poison) result = worse(result, IOCB_RESP_SLVERR);
      end
      history[op.line].push_back(record);
      uncommitted.push_back(record);
      id_writes[burst.id].push_back(record);
    end
    return result;
  endfunction

  // DEVICE ACCESSES
  function void read_accepted(iocb_axi_burst burst, bit [1:0] local_resp);
    if (local_resp == IOCB_RESP_OKAY && burst.opcode inside {IOCB_AXOP_CLEAN, IOCB_AXOP_INVALIDATE})
      foreach (burst.ops[n]) maintenance_pending[burst.ops[n].line].push_back(burst);
    if (local_resp != IOCB_RESP_OKAY || burst.opcode != IOCB_AXOP_NORMAL) return;
    if (decode(burst.addr) != IOCB_RTYPE_DEVICE) return;
    foreach (burst.ops[n]) begin
      iocb_device_access access = new();
      access.line = burst.ops[n].line;
      access.mask = burst.ops[n].mask;
      device_queue.push_back(access);
    end
  endfunction

  // A new device request must be the oldest device access not yet issued,
  // with none outstanding. A resend after a credit grant is not new.
  function string device_issue_seen(bit is_write, bit [41:0] line, bit [63:0] mask, bit [8:0] txn,
                                    bit allow_retry);
    iocb_device_access expected;
    if (!allow_retry) return "";
    if (device_busy)
      return $sformatf("device %s of line %h issued while txn %h is outstanding", is_write ? "write" : "read",
                       line, device_busy_txn);
    if (device_queue.size() == 0)
      return $sformatf("device %s of line %h with no device access accepted", is_write ? "write" : "read", line);
    expected = device_queue.pop_front();
    device_busy = 1;
    device_busy_txn = txn;
    device_accesses++;
    if (expected.is_write != is_write || expected.line != line)
      return $sformatf("device %s of line %h issued, the oldest device access is a %s of line %h",
                       is_write ? "write" : "read", line, expected.is_write ? "write" : "read", expected.line);
    if (!is_write && mask != expected.mask)
      return $sformatf("READ_DEVICE of line %h has mask %h, expected %h", line, mask, expected.mask);
    return "";
  endfunction

  function void device_answer_seen(bit [8:0] txn);
    if (device_busy && txn == device_busy_txn) device_busy = 0;
  endfunction

  // The device write of a line is its oldest write not yet sent. It counts
  // as committed when its COMPLETION arrives.
  function string device_write_seen(bit [41:0] line, bit [3:0] opcode, bit [63:0] mask, bit [511:0] data,
                                    bit poison, bit [8:0] txn);
    iocb_write_record record;
    bit [511:0] bits;
    if (history.exists(line)) begin
      foreach (history[line][k]) begin
        if (!history[line][k].committed && !history[line][k].sent) begin
          record = history[line][k];
          break;
        end
      end
    end
    if (record == null || !record.device) return $sformatf("device write of line %h with no device write accepted", line);
    record.sent = 1;
    device_txn[int'(txn)] = record;
    if (opcode != ((record.mask == '1) ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL))
      return $sformatf("device write of line %h has opcode %0d for mask %h", line, opcode, record.mask);
    if (opcode == IOCB_DAT_WB_PARTIAL && mask != record.mask)
      return $sformatf("device write of line %h has mask %h, expected %h", line, mask, record.mask);
    if (poison != record.poison)
      return $sformatf("device write of line %h has poison %0d, expected %0d", line, poison, record.poison);
    bits = mask_bits(record.mask);
    if (((data ^ record.data) & bits) != 0 || (data & ~bits) != 0)
      return $sformatf("device write of line %h carries %h, expected %h with zero outside mask %h", line, data,
                       record.data & bits, record.mask);
    return order_check(record, line);
  endfunction

  function void device_completed(bit [8:0] txn);
    iocb_write_record record;
    if (!device_txn.exists(int'(txn))) return;
    record = device_txn[int'(txn)];
    device_txn.delete(int'(txn));
    record.committed = 1;
    record.commit_cycle = cycle;
    commits++;
    foreach (uncommitted[n]) begin
      if (uncommitted[n] == record) begin
        uncommitted.delete(n);
        break;
      end
    end
    if (device_open.exists(record.serial)) device_open[record.serial]--;
    device_answer_seen(txn);
  endfunction

  // The oldest open write of a line is the one that may ask for it.
  function string ownership_request_seen(bit [41:0] line);
    iocb_write_record record;
    if (!history.exists(line)) return $sformatf("ownership request for line %h with no write accepted", line);
    foreach (history[line][k]) begin
      if (!history[line][k].committed) begin
        record = history[line][k];
        break;
      end
    end
    if (record == null) return $sformatf("ownership request for line %h with every write committed", line);
    foreach (barriers[n])
      if (barriers[n] < record.order && uncommitted.size() > 0 && uncommitted[0].order < barriers[n])
        return $sformatf("ownership request for line %h past a barrier with line %h still uncommitted ahead of it",
                         line, uncommitted[0].line);
    return "";
  endfunction

  function string b_check(iocb_axi_burst burst);
    if (burst.is_write && burst.opcode == IOCB_AXOP_BARRIER && uncommitted.size() > 0
        && uncommitted[0].order < burst.accept_order)
      return $sformatf("B of barrier %s with the write to line %h ahead of it uncommitted", burst.describe(),
                       uncommitted[0].line);
    if (device_open.exists(burst.serial) && device_open[burst.serial] > 0)
      return $sformatf("B of %s before the COMPLETION of %0d of its device lines", burst.describe(),
                       device_open[burst.serial]);
    device_open.delete(burst.serial);
    return "";
  endfunction

  // MAINTENANCE ORDER
  // A CLEAN or INVALIDATE is sent at its ordering point, so in the cycle of
  // its first request every older write on its list, and every older write
  // of its ID to its line, has committed in that cycle or before. A device
  // write counts from the cycle after its COMPLETION. When several bursts
  // of one line wait, the request is taken by the oldest one that it suits.
  function string maintenance_seen(bit [41:0] line, bit [3:0] opcode, bit allow_retry);
    string first_problem = "";
    if (!allow_retry) return "";
    if (!maintenance_pending.exists(line) || maintenance_pending[line].size() == 0)
      return $sformatf("%s of line %h with no CLEAN or INVALIDATE burst waiting for it",
                       (opcode == IOCB_REQ_CLEAN) ? "CLEAN" : "INVALIDATE", line);
    foreach (maintenance_pending[line][n]) begin
      iocb_axi_burst burst = maintenance_pending[line][n];
      int    last_commit = -1;
      string problem = "";
      if (opcode != ((burst.opcode == IOCB_AXOP_CLEAN) ? IOCB_REQ_CLEAN : IOCB_REQ_INVALIDATE)) continue;
      if (id_writes.exists(burst.id)) begin
        foreach (id_writes[burst.id][k]) begin
          iocb_write_record older = id_writes[burst.id][k];
          if (older.order > burst.accept_order) break;
          if (!(older.line == line || (!burst.relaxed && on_list(older, burst.id, burst.ido, burst.tag)))) continue;
          if (older.device ? !older.committed || older.commit_cycle >= cycle : !settled(older)) begin
            problem = $sformatf("line %h of %s requested while the older %s of id %0h tag %0h to line %h is uncommitted",
                                line, burst.describe(), older.device ? "device write" : "write", older.id, older.tag,
                                older.line);
            break;
          end
          if (settle_cycle(older) > last_commit) last_commit = settle_cycle(older);
        end
      end
      if (problem != "") begin
        if (first_problem == "") first_problem = problem;
        continue;
      end
      maintenance_pending[line].delete(n);
      maintenance_checked++;
      if (last_commit >= 0) begin
        maintenance_behind_writes++;
        if (maintenance_closest < 0 || cycle - last_commit < maintenance_closest)
          maintenance_closest = cycle - last_commit;
      end
      return "";
    end
    if (first_problem != "") return first_problem;
    return $sformatf("%s of line %h, whose waiting bursts ask for the other opcode",
                     (opcode == IOCB_REQ_CLEAN) ? "CLEAN" : "INVALIDATE", line);
  endfunction

  // ERRORS
  // Every error event is counted, several in one cycle included.
  function void count_error(int kind);
    if (expected_errors[kind] < 16'hFFFF) expected_errors[kind]++;
  endfunction

  function void count_local_error(bit [1:0] result);
    if (result == IOCB_RESP_DECERR) count_error(IOCB_ERR_UNMAPPED);
    else if (result == IOCB_RESP_SLVERR) count_error(IOCB_ERR_UNSUPPORTED);
  endfunction

  // Inbound answers with an error code or poison, counted on arrival. The
  // READ_DATA that a replay replaces counts too. Messages that the bridge
  // drops as protocol errors are counted by the test that sends them.
  function void inbound_seen(bit response, bit [3:0] opcode, bit [8:0] txn, bit [1:0] error, bit poison);
    if (response) begin
      if (error == IOCB_FAB_OK) return;
      if (opcode == IOCB_RSP_GRANT) count_error(IOCB_ERR_GRANT);
      else if (opcode == IOCB_RSP_COMPLETION)
        count_error(txn[IOCB_TXN_READ_BIT] ? IOCB_ERR_READ : IOCB_ERR_COMPLETION);
      return;
    end
    if (!(opcode inside {IOCB_DAT_READ_DATA, IOCB_DAT_GRANT_DATA, IOCB_DAT_ATOMIC_RESULT})) return;
    if (error != IOCB_FAB_OK) count_error(opcode == IOCB_DAT_GRANT_DATA ? IOCB_ERR_GRANT : IOCB_ERR_READ);
    if (poison) count_error(IOCB_ERR_POISON_IN);
  endfunction

  // ATOMICS
  // The old value is taken at the atomic's commit (see apply_atomic). Here
  // it is only estimated from the writes accepted so far, so that a
  // compare-and-swap marked cas_match gets a compare value before its W beat
  // leaves. A CPU write to the line before the home performs the atomic
  // turns such a compare-and-swap into a miss.
  function bit [1:0] atomic_accepted(iocb_axi_burst burst, int cycle);
    iocb_write_record record = new();
    bit [41:0]  line = burst.addr[47:6];
    int         offset = int'(burst.addr[5:0]);
    bit [511:0] value;
    bit         poison;

    touch(line);
    version(line, versions(line), value, poison);
    for (int index = 0; index < burst.size_bytes(); index++)
      record.old_value[8*index+:8] = value[8*(offset+index)+:8];
    if (burst.opcode == IOCB_AXOP_ATOMIC_CAS && burst.cas_match) burst.set_atomic_operand(0, record.old_value);

    record.line = line;
    record.id = burst.id;
    record.tag = burst.tag;
    record.ido = burst.ido;
    record.relaxed = burst.relaxed;
    record.serial = burst.serial;
    record.order = burst.accept_order;
    record.accept_cycle = cycle;
    record.line_order = line_counter++;
    record.atomic = burst.opcode;
    record.burst = burst;
    record.fabric_error = home.atomic_error(line);
    record.old_poison = poison || home.atomic_poison(line);
    record.times_out = atomic_timeout.exists(line);

    history[line].push_back(record);
    uncommitted.push_back(record);
    id_writes[burst.id].push_back(record);
    atomic_records[burst.serial] = record;
    if (record.times_out) return IOCB_RESP_SLVERR;
    return (record.fabric_error == IOCB_FAB_OK) ? IOCB_RESP_OKAY : fabric_response(record.fabric_error);
  endfunction

  // A timed-out atomic counts as committed from its timeout, which comes
  // two to three tick periods after it was sent.
  function bit settled(iocb_write_record record);
    return record.committed || (record.times_out && record.sent && cycle >= record.sent_cycle + timeout_cycles);
  endfunction

  // A timed-out atomic counts from its earliest timeout. Its late result
  // is taken as its commit for reads, because the home may perform it only
  // then.
  function int settle_cycle(iocb_write_record record);
    if (record.times_out && record.sent) return record.sent_cycle + timeout_cycles;
    return record.commit_cycle;
  endfunction

  function iocb_write_record first_open();
    foreach (uncommitted[n]) if (!settled(uncommitted[n])) return uncommitted[n];
    return null;
  endfunction

  function string atomic_seen(bit [41:0] line, bit [3:0] opcode, bit [63:0] mask, bit [511:0] data, bit poison,
                              bit comp, bit [8:0] txn);
    iocb_write_record record;
    iocb_axi_burst burst;
    string order;

    if (!txn[IOCB_TXN_READ_BIT]) return $sformatf("ATOMIC to line %h on write txn %h", line, txn);
    if (atomics_sent.exists(int'(txn))) return $sformatf("ATOMIC to line %h reuses txn %h of an unanswered atomic", line, txn);
    record = oldest_open(line);
    if (record == null || record.atomic == 0)
      return $sformatf("ATOMIC to line %h, whose oldest uncommitted access is not an atomic", line);
    if (record.sent)
      return $sformatf("ATOMIC to line %h before the result of the older atomic on txn %h", line, record.txn);
    burst = record.burst;
    record.sent = 1;
    record.sent_cycle = cycle;
    record.txn = txn;
    atomics_sent[int'(txn)] = record;
    if (burst.poison) count_error(IOCB_ERR_POISON_OUT);

    if (opcode != record.atomic)
      return $sformatf("ATOMIC to line %h has opcode %0d, expected %0d for %s", line, opcode, record.atomic,
                       burst.describe());
    if (mask != burst.atomic_mask())
      return $sformatf("ATOMIC to line %h has mask %h, expected %h", line, mask, burst.atomic_mask());
    if (poison != burst.poison)
      return $sformatf("ATOMIC to line %h has poison %0d, expected %0d", line, poison, burst.poison);
    if (comp) return $sformatf("ATOMIC to line %h has comp set", line);
    if ((data & ~mask_bits(mask)) != 0)
      return $sformatf("ATOMIC to line %h carries nonzero bytes outside its mask: %h", line, data & ~mask_bits(mask));
    for (int index = 0; index < burst.atomic_bytes(); index++) begin
      int offset = int'(burst.addr[5:0]) + index;
      bit [7:0] expected = burst.atomic_operand(index / burst.size_bytes()) >> (8 * (index % burst.size_bytes()));
      if (data[8*offset+:8] != expected)
        return $sformatf("ATOMIC to line %h carries %h in byte %0d, expected %h", line, data[8*offset+:8], offset,
                         expected);
    end

    order = order_check(record, line);
    if (order != "") return order;
    return "";
  endfunction

  // The atomic commits when its result arrives. The result is compared with
  // the model as well, to catch a disagreement between the two models.
  function string atomic_result_seen(bit [8:0] txn, bit [511:0] data, bit [1:0] error, bit poison);
    iocb_write_record record;
    if (stray_results.exists(int'(txn)) && stray_results[int'(txn)] > 0) begin
      stray_results[int'(txn)]--;
      return "";
    end
    if (!atomics_sent.exists(int'(txn))) return $sformatf("ATOMIC_RESULT on txn %h with no atomic outstanding", txn);
    record = atomics_sent[int'(txn)];
    atomics_sent.delete(int'(txn));
    take_cpu_events();
    atomic_old_value(record);
    record.committed = 1;
    record.commit_cycle = cycle;
    atomics_done++;
    foreach (uncommitted[n]) begin
      if (uncommitted[n] == record) begin
        uncommitted.delete(n);
        break;
      end
    end

    if (error != record.fabric_error || (error == IOCB_FAB_OK && poison != record.old_poison))
      return $sformatf("home answered the atomic to line %h with error %0d poison %0d, the model expects %0d and %0d",
                       record.line, error, poison, record.fabric_error, record.old_poison);
    for (int index = 0; index < record.burst.size_bytes(); index++) begin
      int offset = int'(record.burst.addr[5:0]) + index;
      if (error == IOCB_FAB_OK && data[8*offset+:8] != record.old_value[8*index+:8])
        return $sformatf("home answered the atomic to line %h with old byte %h at offset %0d, the model expects %h",
                         record.line, data[8*offset+:8], offset, record.old_value[8*index+:8]);
    end
    return "";
  endfunction

  // The old value comes from the version that the atomic follows in the
  // line's history, with the CPU writes that the home performed before it.
  function void atomic_old_value(iocb_write_record record);
    bit [511:0] value;
    bit         poison;
    foreach (history[record.line][k]) begin
      if (history[record.line][k] == record) begin
        bit [127:0] estimate = record.old_value;
        version(record.line, k, value, poison);

        // Read the old poison before apply_atomic, which adds the AW poison.
        record.old_poison = poison || home.atomic_poison(record.line);
        apply_atomic(record, value, poison, record.old_value);
        if (record.old_value != estimate) atomics_moved++;
        return;
      end
    end
  endfunction

  function iocb_write_record oldest_open(bit [41:0] line);
    if (!history.exists(line)) return null;
    foreach (history[line][k]) if (!settled(history[line][k])) return history[line][k];
    return null;
  endfunction

  // COMMITS
  // A write-back with comp 0 commits the oldest uncommitted write of its
  // line, because writes to one line commit in order of acceptance.
  function string commit_seen(bit [41:0] line, bit [3:0] opcode, bit [63:0] mask, bit [511:0] data,
                              bit poison);
    iocb_write_record record;
    int index = -1;
    bit [511:0] expected;
    bit expected_poison;
    bit [511:0] checked;

    if (history.exists(line)) begin
      foreach (history[line][k]) begin
        if (!settled(history[line][k])) begin
          index = k;
          break;
        end
      end
    end
    if (index < 0) return $sformatf("write-back of line %h with no uncommitted write", line);
    record = history[line][index];
    if (record.atomic != 0)
      return $sformatf("write-back of line %h before the older atomic to it has committed", line);
    record.committed = 1;
    record.commit_cycle = cycle;
    commits++;
    if (record.aw_poison) count_error(IOCB_ERR_POISON_OUT);
    foreach (uncommitted[n]) begin
      if (uncommitted[n] == record) begin
        uncommitted.delete(n);
        break;
      end
    end

    // CONTENTS
    if (opcode != ((record.mask == '1) ? IOCB_DAT_WB_FULL : IOCB_DAT_WB_PARTIAL))
      return $sformatf("write-back of line %h has opcode %0d for mask %h", line, opcode, record.mask);
    if (opcode == IOCB_DAT_WB_PARTIAL && mask != record.mask)
      return $sformatf("WB_PARTIAL of line %h has mask %h, expected %h", line, mask, record.mask);
    if (poison != record.poison)
      return $sformatf("write-back of line %h has poison %0d, expected %0d", line, poison, record.poison);
    version(line, index + 1, expected, expected_poison);
    checked = (grant_error.exists(line) || opcode == IOCB_DAT_WB_FULL) ? mask_bits(record.mask) : '1;
    if (((data ^ expected) & checked) != 0)
      return $sformatf("write-back of line %h carries %h, expected %h", line, data & checked, expected & checked);

    return order_check(record, line);
  endfunction

  // A write or atomic leaves only behind every older write or atomic of its
  // stream, and never past a barrier with older ones still open. The lines
  // of one burst are ordered among themselves in split order, so the check
  // compares line order rather than acceptance order.
  function string order_check(iocb_write_record record, bit [41:0] line);
    string kind = (record.atomic != 0) ? "atomic" : "write";
    if (!record.relaxed) begin
      foreach (uncommitted[n]) begin
        iocb_write_record older = uncommitted[n];
        if (older.line_order >= record.line_order) break;
        if (settled(older)) continue;
        if (on_list(older, record.id, record.ido, record.tag))
          return $sformatf("%s of id %0h tag %0h to line %h went before an older %s of its %s to line %h",
                           kind, record.id, record.tag, line, (older.atomic != 0) ? "atomic" : "write",
                           (older.serial == record.serial) ? "burst" : "stream", older.line);
      end
    end
    if (behind_open_barrier(record.order))
      return $sformatf("%s to line %h went past a barrier with line %h still uncommitted ahead of it", kind, line,
                       first_open().line);
    return "";
  endfunction

  // A barrier accepted before the given order still waits for an older write.
  function bit behind_open_barrier(longint order);
    iocb_write_record first = first_open();
    foreach (barriers[n])
      if (barriers[n] < order && first != null && first.order < barriers[n]) return 1;
    return 0;
  endfunction

  // ORDERING POINTS
  // Does an older write on the list of a request without or with ID-based
  // ordering stand before it?
  static function bit on_list(iocb_write_record older, int id, bit ido, bit [15:0] tag);
    return older.id == id && (!ido || older.tag == tag);
  endfunction

  // Cycle of the last commit among the writes that a read is ordered after,
  // or -1 with the reason when one of them has not committed. A device write
  // commits when its COMPLETION arrives, which the bridge can act on only in
  // the next cycle, so R data in the cycle of the COMPLETION is early.
  function int order_point(iocb_axi_burst burst, output string problem);
    int point = burst.accept_cycle;
    bit behind_device;
    problem = "";
    if (burst.relaxed || !id_writes.exists(burst.id)) return point;
    foreach (id_writes[burst.id][n]) begin
      iocb_write_record older = id_writes[burst.id][n];
      if (older.order > burst.accept_order) break;
      if (!on_list(older, burst.id, burst.ido, burst.tag)) continue;
      if (older.device) begin
        if (!older.committed || older.commit_cycle >= cycle) begin
          problem = $sformatf("older device write of its stream to line %h has not completed", older.line);
          return -1;
        end
        if (!behind_device) device_ordered_reads++;
        behind_device = 1;
      end
      if (!settled(older)) begin
        problem = $sformatf("older %s of its stream to line %h has not committed", (older.atomic != 0) ? "atomic" : "write",
                            older.line);
        return -1;
      end
      if (settle_cycle(older) > point) point = settle_cycle(older);
    end
    return point;
  endfunction

  // Lowest version of a line that a read may return once its ordering point
  // has passed. Every change to the line before that point marks a watched
  // read, a commit of the bridge's own younger write included, so it must be
  // seen. CPU writes are seen a cycle late here and get two cycles of slack.
  function int ordered_version(bit [41:0] line, int point);
    int lowest = 0;
    if (!history.exists(line)) return 0;
    foreach (history[line][k]) begin
      iocb_write_record record = history[line][k];
      if (record.cpu ? record.commit_cycle < point - 2 : record.committed && record.commit_cycle < point)
        lowest = k + 1;
    end
    return lowest;
  endfunction

  // B of a write burst, or of a barrier, before the writes it waits for
  // have committed.
  function string b_problem(iocb_axi_burst burst);
    foreach (uncommitted[n]) begin
      iocb_write_record record = uncommitted[n];
      if (record.device || settled(record)) continue;
      if (record.serial == burst.serial)
        return $sformatf("B of %s before its %s to line %h committed", burst.describe(),
                         (record.atomic != 0) ? "atomic" : "write", record.line);
      if (burst.opcode == IOCB_AXOP_BARRIER && record.order < burst.accept_order)
        return $sformatf("B of barrier %s before the older %s to line %h committed", burst.describe(),
                         (record.atomic != 0) ? "atomic" : "write", record.line);
    end
    return "";
  endfunction

  // A granted write that may commit must hold a snoop, never release it.
  // The write is the oldest uncommitted one of its line, and it may commit
  // when it is relaxed or its list was empty a few cycles before the snoop
  // arrived, with no unfinished barrier ahead. Earlier lines of its own
  // burst count as older, as the bridge links them.
  function string release_problem(bit [41:0] line, int snoop_cycle);
    localparam int SETTLE_CYCLES = 4;
    iocb_write_record owner;
    int last_commit = -1;

    if (!history.exists(line)) return "";
    owner = oldest_open(line);
    if (owner == null) return "";
    if (owner.atomic != 0)
      return $sformatf("SNOOP_RELEASED for line %h, which held no grant while the atomic to it was outstanding", line);
    if (behind_open_barrier(owner.order)) return "";
    if (!owner.relaxed) begin
      foreach (id_writes[owner.id][n]) begin
        iocb_write_record older = id_writes[owner.id][n];
        if (older.line_order >= owner.line_order) break;
        if (!on_list(older, owner.id, owner.ido, owner.tag)) continue;
        if (!settled(older)) return "";
        if (settle_cycle(older) > last_commit) last_commit = settle_cycle(older);
      end
    end
    if (last_commit >= snoop_cycle - SETTLE_CYCLES) return "";
    return $sformatf("SNOOP_RELEASED for line %h, whose write (id %0h tag %0h relaxed %0d) could commit: its stream had nothing older uncommitted since cycle %0d, and the snoop came in cycle %0d",
                     line, owner.id, owner.tag, owner.relaxed, last_commit, snoop_cycle);
  endfunction

  // CPU WRITES AND READS
  function void take_cpu_events();
    while (home.cpu_events.size() > 0) begin
      string message = cpu_event_seen(home.cpu_events.pop_front());
      if (message != "") problems.push_back(message);
    end
  endfunction

  // The home counts the changes to a line before each CPU access, which
  // places a CPU write in the line history and gives a CPU read its one
  // expected version.
  function string cpu_event_seen(cpu_event event_record);
    bit [41:0]  line = event_record.line;
    int         position;
    bit [511:0] value;
    bit         poison;

    if (!base.exists(line)) begin
      base[line] = event_record.prior;
      base_poison[line] = 0;
    end
    position = event_record.write_backs + event_record.atomics + event_record.cpu_writes
        - (change_offset.exists(line) ? change_offset[line] : 0);
    if (position < 0 || position > versions(line))
      return $sformatf("cpu%0d access to line %h after %0d changes, but the line has %0d writes", event_record.cpu,
                       line, position, versions(line));
    version(line, position, value, poison);

    if (event_record.kind == CPU_EVENT_READ) begin
      if (value != event_record.data)
        return $sformatf("cpu%0d read line %h as %h, expected %h after %0d changes", event_record.cpu, line,
                         event_record.data, value, position);
      return "";
    end

    if (value != event_record.prior)
      return $sformatf("cpu%0d wrote line %h over %h, expected %h after %0d changes", event_record.cpu, line,
                       event_record.prior, value, position);
    begin
      iocb_write_record record = new();
      record.cpu = 1;
      record.committed = 1;
      record.commit_cycle = cycle;
      record.accept_cycle = cycle;
      record.id = -1;
      record.serial = -1;
      record.order = -1;
      record.line = line;
      record.mask = event_record.mask;
      record.data = event_record.data;
      record.poison = (event_record.mask != '1) && poison;
      if (!history.exists(line)) history[line] = {};
      history[line].insert(position, record);
    end
    return "";
  endfunction

  static function bit [511:0] mask_bits(bit [63:0] mask);
    bit [511:0] bits;
    for (int offset = 0; offset < 64; offset++) bits[8*offset+:8] = {8{mask[offset]}};
    return bits;
  endfunction

  // READS
  // Versions of a line are numbered by the writes applied, 0 being the base.
  // A read must see every write of its own ID accepted before it and every
  // write whose B was seen before it.
  function int lowest_version(iocb_axi_burst burst, bit [41:0] line);
    int lowest = 0;
    touch(line);
    if (!history.exists(line)) return 0;
    foreach (history[line][k]) begin
      iocb_write_record record = history[line][k];
      if (record.id == burst.id || b_done.exists(record.serial)) lowest = k + 1;
    end
    return lowest;
  endfunction

  // Writes accepted before the given cycle may have reached the line.
  function int highest_version(bit [41:0] line, int cycle);
    int highest = 0;
    if (!history.exists(line)) return 0;
    foreach (history[line][k])
      if (history[line][k].accept_cycle < cycle) highest = k + 1;
    return highest;
  endfunction

  function void version(bit [41:0] line, int count, output bit [511:0] value, output bit poison);
    value = base[line];
    poison = base_poison[line];
    for (int k = 0; k < count; k++) begin
      iocb_write_record record = history[line][k];
      if (record.atomic != 0) begin
        bit [127:0] old_value;
        apply_atomic(record, value, poison, old_value);
        continue;
      end
      for (int offset = 0; offset < 64; offset++)
        if (record.mask[offset]) value[8*offset+:8] = record.data[8*offset+:8];
      poison = record.poison;
    end
  endfunction

  // An atomic works on the line as the home holds it when the atomic is
  // performed, which CPU writes can change after the AW was accepted. It is
  // therefore applied to the version before it, never from values fixed at
  // acceptance. A result with an error code leaves the line untouched.
  function void apply_atomic(iocb_write_record record, inout bit [511:0] value, inout bit poison,
                             output bit [127:0] old_value);
    iocb_axi_burst burst = record.burst;
    int         offset = int'(burst.addr[5:0]);
    int         operand = burst.size_bytes();
    bit [127:0] new_value;
    bit         write = 1;

    old_value = '0;
    for (int index = 0; index < operand; index++) old_value[8*index+:8] = value[8*(offset+index)+:8];
    if (record.fabric_error != IOCB_FAB_OK) return;
    case (record.atomic)
      IOCB_AXOP_ATOMIC_ADD: new_value = old_value + burst.atomic_operand(0);
      IOCB_AXOP_ATOMIC_SWAP: new_value = burst.atomic_operand(0);
      default: begin
        write = old_value == burst.atomic_operand(0);
        new_value = burst.atomic_operand(1);
      end
    endcase
    if (write)
      for (int index = 0; index < operand; index++) value[8*(offset+index)+:8] = new_value[8*index+:8];
    poison = poison || burst.poison;
  endfunction

  function int versions(bit [41:0] line);
    return history.exists(line) ? history[line].size() : 0;
  endfunction

  // FINAL IMAGE
  function void home_line(bit [41:0] line, output bit [511:0] value);
    for (int offset = 0; offset < 64; offset++)
      value[8*offset+:8] = home.mem_read({line, 6'(offset)});
  endfunction

  function int check_image(output string message);
    int mismatches = 0;
    foreach (base[line]) begin
      bit [511:0] expected;
      bit [511:0] seen;
      bit         poison;
      version(line, versions(line), expected, poison);
      home_line(line, seen);
      if (seen != expected) begin
        if (mismatches == 0)
          message = $sformatf("final image of line %h is %h, expected %h", line, seen, expected);
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  // After a reset the committed writes of a line are a prefix of its
  // history that holds at least every write answered on B.
  function int resync(output string message);
    int mismatches = 0;
    foreach (base[line]) begin
      bit [511:0] seen;
      int lowest = 0;
      int matched = -1;
      int total = versions(line);
      home_line(line, seen);
      for (int k = 0; k < total; k++) if (b_done.exists(history[line][k].serial)) lowest = k + 1;
      for (int k = total; k >= lowest; k--) begin
        bit [511:0] value;
        bit poison;
        version(line, k, value, poison);
        if (value == seen) begin
          matched = k;
          base_poison[line] = poison;
          break;
        end
      end
      if (matched < 0) begin
        if (mismatches == 0)
          message = $sformatf("line %h after reset is %h, which no committed prefix of its %0d writes (at least %0d) gives",
                              line, seen, total, lowest);
        mismatches++;
      end
      base[line] = seen;
      history.delete(line);
      change_offset[line] = home.line_changes(line);
    end
    b_done.delete();
    uncommitted.delete();
    id_writes.delete();
    barriers.delete();
    device_queue.delete();
    device_txn.delete();
    device_open.delete();
    device_busy = 0;
    atomic_records.delete();
    atomics_sent.delete();
    maintenance_pending.delete();
    return mismatches;
  endfunction
endclass
