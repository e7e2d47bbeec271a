// SMOKE
task automatic test_smoke();
  for (int number = 0; number < 24; number++)
    pending_lines.push_back(make_line(number % 2, LINE_POOL + number, number % 3 == 1 ? 1 : 0));
  run_until_idle(20000);
endtask

// RANDOM
task automatic test_random();
  int rounds = (N <= 8) ? 6 : 4;
  for (int round = 0; round < rounds; round++) begin
    streams = range(1, 4);
    relaxed_pct = range(0, 30);
    same_line_pct = range(0, 40);
    partial_pct = range(0, 70);
    empty_pct = range(0, 10);
    device_pct = range(0, 10);
    noncoherent_pct = range(0, 30);
    nosnoop_pct = range(0, 30);
    poison_pct = range(0, 10);
    retry_pct = range(0, 30);
    grant_error_pct = range(0, 10);
    data_poison_pct = range(0, 10);
    completion_error_pct = range(0, 20);
    snoop_pct = range(0, 30);
    alloc_pct = range(40, 100);
    fill_pct = range(40, 100);
    wreq_ready_pct = range(50, 100);
    ack_ready_pct = range(30, 100);
    latency_min = range(1, 10);
    latency_max = latency_min + range(0, 40);
    tick_period = range(0, 1) ? range(40, 120) : 0;
    slow_pct = tick_period > 0 ? range(0, 5) : 0;
    credit_delay_max = range(2, 40);
    reverse_batch = 0;
    add_random_lines(500);
    run_until_idle(400000);
  end
  $display("held commits %0d, releases %0d, snoops in a commit cycle %0d", held_commits, releases,
           decision_cycle_commits);
endtask

// Grants of a whole stream come back youngest first, so the chain must run
// one commit per cycle once the oldest write is granted.
task automatic burst_rate(int mask_kind, bit [1:0] rtype, bit nosnoop, string label);
  reverse_batch = N;
  latency_min = 20;
  latency_max = 20;
  rate_window = 1;
  rate_first = -1;
  rate_commits = 0;
  for (int number = 0; number < N; number++) begin
    line_item_t item = make_line(0, LINE_POOL + 64 * number, mask_kind);
    item.rtype = rtype;
    item.nosnoop = nosnoop;
    pending_lines.push_back(item);
  end
  run_until_idle(20000);
  rate_window = 0;
  begin
    real rate = real'(rate_commits) / real'(rate_last - rate_first + 1);
    $display("commit rate %s: %0d commits in %0d cycles (%0.2f per cycle)", label, rate_commits,
             rate_last - rate_first + 1, rate);
    if (rate_commits != N || rate < 0.9) fail($sformatf("%s commit rate %0.2f below 0.9", label, rate));
  end
  reverse_batch = 0;
endtask

task automatic test_reverse_grants();
  burst_rate(0, IOCB_RTYPE_COHERENT, 0, "full lines");
endtask

// R12: partial lines merge grant data on the read path at the same rate.
task automatic test_partial_rate();
  burst_rate(1, IOCB_RTYPE_COHERENT, 0, "partial lines");
endtask

// R11: no-snoop and non-coherent writes take the ownership path at line rate,
// and only device writes ask for a completion.
task automatic test_attributes();
  burst_rate(0, IOCB_RTYPE_NONCOHERENT, 0, "non-coherent");
  burst_rate(1, IOCB_RTYPE_COHERENT, 1, "no-snoop");
  device_pct = 50;
  completion_error_pct = 40;
  partial_pct = 50;
  nosnoop_pct = 30;
  noncoherent_pct = 30;
  add_random_lines(60);
  run_until_idle(50000);
endtask

// R2: a full write that is retried and a partial write to its line behind it.
// The partial write asks only after the full write commits. A granted head
// that a barrier keeps from committing is releasable, never holdable.
task automatic test_same_line_retry();
  int first;
  int second;
  int head;
  first = lines_total;
  retry_names[first] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL, 0));
  second = lines_total;
  pending_lines.push_back(make_line(0, LINE_POOL, 1));
  run_until_idle(5000);
  if (commit_cycle[index_of_name(second)] <= commit_cycle[index_of_name(first)])
    fail("partial write committed before the full write to its line");

  head = lines_total;
  pending_lines.push_back(make_line(1, LINE_POOL + 8, 0));
  run_cycles(2);
  commit_gate[index_of_name(head)] = 1;
  wait_phase(head, PH_GRANTED, 200);
  while (!acked[index_of_name(head)]) step();
  step();
  if (!wt_releasable[index_of_name(head)] || wt_holdable[index_of_name(head)])
    fail("granted head behind a barrier is not releasable");
  snoop_target = index_of_name(head);
  run_cycles(3);
  if (releases != 1) fail($sformatf("%0d releases, expected 1", releases));
  run_cycles(40);
  commit_gate[index_of_name(head)] = 0;
  run_until_idle(5000);
endtask

// R3: poison and grant errors reach the write-back and the line result.
task automatic test_poison();
  partial_pct = 60;
  grant_error_pct = 40;
  data_poison_pct = 50;
  poison_pct = 30;
  streams = 3;
  add_random_lines(80);
  run_until_idle(50000);
endtask

// R4: a write whose grant is late times out once, keeps waiting and still
// commits ahead of the younger write of its stream.
task automatic test_timeout();
  int slow;
  int young;
  tick_period = 30;
  slow = lines_total;
  defer_names[slow] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL, 1));
  young = lines_total;
  pending_lines.push_back(make_line(0, LINE_POOL + 1, 0));
  run_cycles(200);
  if (phase[index_of_name(young)] != PH_GRANTED) fail("younger write not granted");
  release_deferred(slow);
  run_until_idle(5000);
  if (commit_cycle[index_of_name(young)] <= commit_cycle[index_of_name(slow)])
    fail("younger write committed before the timed-out write");

  // A RETRY does not end the wait, and the resend starts a new one.
  retry_names[lines_total] = 1;
  latency_min = 70;
  latency_max = 70;
  pending_lines.push_back(make_line(0, LINE_POOL + 2, 0));
  run_until_idle(5000);

  // A device write whose COMPLETION is late times out while it waits for
  // it, and so does a write whose answers after a RETRY are all late.
  slow_pct = 100;
  begin
    line_item_t device = make_line(1, LINE_POOL + 3, 0);
    device.rtype = IOCB_RTYPE_DEVICE;
    pending_lines.push_back(device);
  end
  run_until_idle(5000);
  retry_names[lines_total] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL + 4, 0));
  run_until_idle(5000);
  slow_pct = 0;
  tick_period = 0;
endtask

// R8: grants of one stream return in reverse order while the granted head
// of another stream is snooped. With the unreserved data credits used up the
// other writes wait, and the held write commits ahead of all of them.
task automatic test_held_first();
  int other;
  credits = SNOOP_DEPTH;
  credits_frozen = 1;
  reverse_batch = N - 1;
  latency_min = 10;
  latency_max = 10;
  for (int number = 0; number < N - 1; number++)
    pending_lines.push_back(make_line(0, LINE_POOL + number, 0));
  run_cycles(3);
  reverse_batch = 0;
  latency_min = 30;
  latency_max = 30;
  other = lines_total;
  pending_lines.push_back(make_line(1, LINE_POOL + 100, 0));
  while (index_of_name(other) < 0 || !acked[index_of_name(other)]) step();
  snoop_target = index_of_name(other);
  run_cycles(HOLD_BOUND + 4);
  if (held_commits != 1) fail($sformatf("%0d held commits, expected 1", held_commits));
  if (commits_seen == N) fail("held write waited for the whole stream");
  credits = DATA_CREDITS;
  credits_frozen = 0;
  run_until_idle(10000);
endtask

// Pipeline model cases: snoops of writes in the cycle they commit are held
// or answered at once, never released, and parked writes commit in order.
task automatic test_decision_cycle();
  snoop_pct = 100;
  reverse_batch = N;
  latency_min = 10;
  latency_max = 10;
  for (int round = 0; round < 20; round++) begin
    for (int number = 0; number < N; number++)
      pending_lines.push_back(make_line(number % 2, LINE_POOL + 64 * number + round, 0));
    run_until_idle(20000);
  end
  $display("snoops in a commit cycle %0d, held commits %0d, releases %0d", decision_cycle_commits,
           held_commits, releases);
  if (decision_cycle_commits == 0) fail("no snoop met a commit in its decision cycle");
endtask

// S1: W0 strict, W1 relaxed, W2 strict in one stream. W1 and W2 are granted
// while W0 waits. W1 commits, and W2 must wait for W0.
task automatic test_chain_relaxed();
  int first;
  line_item_t item;
  first = lines_total;
  defer_names[first] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL, 0));
  item = make_line(0, LINE_POOL + 1, 0);
  item.relaxed = 1;
  pending_lines.push_back(item);
  pending_lines.push_back(make_line(0, LINE_POOL + 2, 0));
  run_cycles(100);
  if (phase[index_of_name(first + 1)] != PH_IDLE) fail("relaxed write did not commit");
  if (phase[index_of_name(first + 2)] != PH_GRANTED) fail("strict write left before the oldest");
  release_deferred(first);
  run_until_idle(5000);
  if (commit_cycle[index_of_name(first + 2)] <= commit_cycle[index_of_name(first)])
    fail("strict write committed before the oldest write");
endtask

// S6: with the unreserved data credits used up, write-backs of held writes
// still leave on the reserved credits.
task automatic test_reserved_bypass();
  int other;
  credits = SNOOP_DEPTH;
  credits_frozen = 1;
  for (int number = 0; number < 3; number++) pending_lines.push_back(make_line(0, LINE_POOL + number, 0));
  run_cycles(60);
  // A normal commit sends its write-back, so without an unreserved data
  // credit the three writes stay granted.
  if (commits_seen != 0) fail("normal writes committed without an unreserved data credit");
  other = lines_total;
  pending_lines.push_back(make_line(1, LINE_POOL + 50, 0));
  while (index_of_name(other) < 0 || !acked[index_of_name(other)]) step();
  snoop_target = index_of_name(other);
  run_cycles(HOLD_BOUND + 4);
  if (held_commits != 1) fail("held write did not commit");
  if (expect_reserved.size() != 0) fail("held write-back stuck behind normal write-backs");
  credits = DATA_CREDITS;
  credits_frozen = 0;
  run_until_idle(5000);
endtask

// Unexpected messages are dropped and logged as protocol errors.
task automatic test_protocol();
  int first;
  int second;
  fill_pct = 0;
  first = lines_total;
  pending_lines.push_back(make_line(0, LINE_POOL, 1));
  run_cycles(5);
  commit_gate[index_of_name(first)] = 1;
  inject(0, IOCB_RSP_GRANT, index_of_name(first), IOCB_FAB_OK, 0);
  run_cycles(5);
  fill_pct = 100;
  wait_phase(first, PH_GRANTED, 200);
  inject(1, IOCB_DAT_GRANT_DATA, index_of_name(first), IOCB_FAB_OK, 1);
  inject(0, IOCB_RSP_COMPLETION, index_of_name(first), IOCB_FAB_OK, 0);
  run_cycles(5);
  commit_gate[index_of_name(first)] = 0;
  run_until_idle(5000);

  second = lines_total;
  retry_names[second] = 1;
  defer_names[second] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL + 1, 0));
  wait_phase(second, PH_SENT, 200);
  wait_phase(second, PH_RESEND, 200);
  wait_phase(second, PH_SENT, 200);
  inject(0, IOCB_RSP_RETRY, index_of_name(second), IOCB_FAB_OK, 0);
  run_cycles(5);
  release_deferred(second);
  run_until_idle(5000);
endtask

// FAR ATOMICS
// Every opcode and operand size at an aligned and a random offset, with
// OKAY and error results. The ATOMIC message carries the operand bytes and
// zero elsewhere, and B takes the mapped result with the atomic's read
// tracker named for its R beat.
task automatic atomic_forms();
  int sizes[3] = '{4, 8, 16};
  int count = 0;
  int done_before = atomics_done;
  atomic_error_pct = 30;
  atomic_poison_pct = 30;
  for (int opcode = IOCB_AXOP_ATOMIC_ADD; opcode <= IOCB_AXOP_ATOMIC_CAS; opcode++)
    for (int size = 0; size < (opcode == IOCB_AXOP_ATOMIC_CAS ? 3 : 2); size++)
      for (int offset = 0; offset < 2; offset++) begin
        line_item_t item = make_atomic(count % 3, LINE_POOL + 200 + count, 4'(opcode), sizes[size],
                                       offset == 0 ? 0 : range(0, 63));
        item.poison = count % 4 == 3;
        item.nosnoop = count % 5 == 1;
        if (count % 3 == 2) item.rtype = IOCB_RTYPE_NONCOHERENT;
        pending_lines.push_back(item);
        count++;
      end
  run_until_idle(20000);
  if (atomics_done - done_before != count)
    fail($sformatf("%0d of %0d atomics completed", atomics_done - done_before, count));
  atomic_error_pct = 0;
  atomic_poison_pct = 0;
endtask

// W0, A1 and W2 in one stream, W0 held at the home. A1 is sent only after
// W0 commits, and W2 commits only after the result of A1. A relaxed atomic
// of the stream does not wait for W0.
task automatic atomic_stream();
  int first;
  int atomic;
  int young;
  int relaxed;
  line_item_t item;
  first = lines_total;
  defer_names[first] = 1;
  pending_lines.push_back(make_line(0, LINE_POOL, 0));
  atomic = lines_total;
  pending_lines.push_back(make_atomic(0, LINE_POOL + 1, IOCB_AXOP_ATOMIC_ADD, 8, 8));
  young = lines_total;
  pending_lines.push_back(make_line(0, LINE_POOL + 2, 0));
  relaxed = lines_total;
  item = make_atomic(0, LINE_POOL + 3, IOCB_AXOP_ATOMIC_SWAP, 4, 20);
  item.relaxed = 1;
  pending_lines.push_back(item);
  atomic_latency_min = 40;
  atomic_latency_max = 40;
  run_cycles(100);
  if (phase[index_of_name(atomic)] != PH_ATOMIC_WAIT) fail("atomic sent before the older write of its stream");
  if (phase[index_of_name(young)] != PH_GRANTED) fail("younger write of the stream not granted");
  if (sent_cycle[index_of_name(relaxed)] < 0) fail("relaxed atomic waited for the older write of its stream");
  release_deferred(first);
  run_until_idle(5000);
  if (sent_cycle[index_of_name(atomic)] <= commit_cycle[index_of_name(first)])
    fail("atomic sent before the older write committed");
  if (commit_cycle[index_of_name(young)] <= retire_cycle[index_of_name(atomic)])
    fail("younger write committed before the atomic result");
endtask

// An older write to the line from another stream, granted but not yet free
// to commit, holds the atomic back. The ATOMIC message leaves after that
// write-back, and a younger write to the line asks for ownership only after
// the result.
task automatic atomic_same_line();
  int older;
  int atomic;
  int young;
  older = lines_total;
  pending_lines.push_back(make_line(1, LINE_POOL + 8, 0));
  run_cycles(2);
  commit_gate[index_of_name(older)] = 1;
  atomic = lines_total;
  pending_lines.push_back(make_atomic(2, LINE_POOL + 8, IOCB_AXOP_ATOMIC_CAS, 8, 16));
  young = lines_total;
  pending_lines.push_back(make_line(3, LINE_POOL + 8, 1));
  wait_phase(older, PH_GRANTED, 200);
  run_cycles(60);
  if (phase[index_of_name(atomic)] != PH_ATOMIC_WAIT) fail("atomic sent while an older write to its line waits");
  if (request_cycle[index_of_name(young)] >= 0) fail("younger write asked for the line of a waiting atomic");
  commit_gate[index_of_name(older)] = 0;
  run_until_idle(5000);
  if (sent_cycle[index_of_name(atomic)] <= commit_cycle[index_of_name(older)])
    fail("atomic sent before the older write to its line committed");
  if (request_cycle[index_of_name(young)] <= retire_cycle[index_of_name(atomic)])
    fail("younger write asked for ownership before the atomic result");
endtask

// With only the reserved data credits in hand, no atomic is sent. Nor is
// one sent that may commit but not yet ask for its line.
task automatic atomic_gates();
  int atomic;
  credits = SNOOP_DEPTH;
  credits_frozen = 1;
  atomic = lines_total;
  pending_lines.push_back(make_atomic(0, LINE_POOL + 16, IOCB_AXOP_ATOMIC_ADD, 4, 0));
  run_cycles(60);
  if (phase[index_of_name(atomic)] != PH_ATOMIC_WAIT) fail("atomic sent on a reserved data credit");
  credits = DATA_CREDITS;
  credits_frozen = 0;
  run_until_idle(5000);

  fill_pct = 0;
  atomic = lines_total;
  pending_lines.push_back(make_atomic(1, LINE_POOL + 17, IOCB_AXOP_ATOMIC_SWAP, 8, 8));
  run_cycles(2);
  request_gate[index_of_name(atomic)] = 1;
  fill_pct = 100;
  run_cycles(60);
  if (phase[index_of_name(atomic)] != PH_ATOMIC_WAIT) fail("atomic sent without wt_may_request");
  request_gate[index_of_name(atomic)] = 0;
  run_until_idle(5000);
endtask

// A result that meets a device COMPLETION in one cycle waits for the next.
// A result more than three tick periods late raises no write timeout.
task automatic atomic_meets_completion();
  int device;
  int atomic;
  line_item_t item;
  int waits_before = atomic_waits;
  latency_min = 60;
  latency_max = 60;
  atomic_latency_min = 60;
  atomic_latency_max = 60;
  device = lines_total;
  item = make_line(4, LINE_POOL + 24, 1);
  item.rtype = IOCB_RTYPE_DEVICE;
  pending_lines.push_back(item);
  atomic = lines_total;
  pending_lines.push_back(make_atomic(5, LINE_POOL + 25, IOCB_AXOP_ATOMIC_SWAP, 8, 0));
  wait_phase(device, PH_DEV_SENT, 200);
  wait_phase(atomic, PH_ATOMIC_SENT, 200);
  // The entry takes the COMPLETION one cycle after the port.
  foreach (inbound[position])
    if (inbound[position].opcode == IOCB_RSP_COMPLETION && inbound[position].kind == 0 &&
        inbound[position].index == index_of_name(device) && atomic_results.size() == 1)
      atomic_results[0].due = inbound[position].due + 1;
  run_until_idle(5000);
  if (atomic_waits == waits_before) fail("no atomic result met a completion");

  tick_period = 30;
  atomic_latency_min = 4 * tick_period;
  atomic_latency_max = 4 * tick_period;
  pending_lines.push_back(make_atomic(0, LINE_POOL + 26, IOCB_AXOP_ATOMIC_CAS, 4, 32));
  run_until_idle(5000);
  tick_period = 0;
  latency_min = 4;
  latency_max = 4;
  atomic_latency_min = 4;
  atomic_latency_max = 20;
endtask

task automatic test_atomic();
  atomic_forms();
  atomic_stream();
  atomic_same_line();
  atomic_gates();
  atomic_meets_completion();
  $display("atomics %0d sent, %0d done, %0d results waited for a completion", atomics_sent, atomics_done,
           atomic_waits);
endtask

// Atomics mixed into random writes of every kind.
task automatic test_atomic_random();
  int rounds = (N <= 8) ? 4 : 3;
  for (int round = 0; round < rounds; round++) begin
    streams = range(1, 4);
    relaxed_pct = range(0, 30);
    same_line_pct = range(10, 40);
    partial_pct = range(0, 70);
    device_pct = range(0, 15);
    noncoherent_pct = range(0, 30);
    poison_pct = range(0, 10);
    retry_pct = range(0, 30);
    grant_error_pct = range(0, 10);
    completion_error_pct = range(0, 20);
    snoop_pct = range(0, 30);
    alloc_pct = range(40, 100);
    fill_pct = range(40, 100);
    wreq_ready_pct = range(50, 100);
    latency_min = range(1, 10);
    latency_max = latency_min + range(0, 40);
    tick_period = range(0, 1) ? range(40, 120) : 0;
    slow_pct = tick_period > 0 ? range(0, 5) : 0;
    credit_delay_max = range(2, 40);
    atomic_pct = range(10, 40);
    atomic_error_pct = range(0, 20);
    atomic_poison_pct = range(0, 20);
    atomic_latency_min = range(1, 20);
    atomic_latency_max = atomic_latency_min + range(0, 60);
    add_random_lines(400);
    run_until_idle(400000);
  end
  $display("atomics %0d sent, %0d done, %0d results waited for a completion", atomics_sent, atomics_done,
           atomic_waits);
  if (atomics_done == 0) fail("no atomic completed");
endtask

// Device writes back to back with one-cycle completions. The go of the next
// device write can reach the trackers only a cycle after the retire, while the
// registered go still names the retired tracker, which must not be sent again.
task automatic test_device_turn();
  int count = 3 * N;
  latency_min = 1;
  latency_max = 1;
  completion_error_pct = 20;
  for (int number = 0; number < count; number++) begin
    line_item_t item = make_line(number % 2, LINE_POOL + number, number % 3 == 2 ? 1 : 0);
    item.rtype = IOCB_RTYPE_DEVICE;
    pending_lines.push_back(item);
  end
  run_until_idle(50000);
  $display("device writes %0d retired, fewest cycles from a retire to the next device write-back %0d",
           device_retires, device_turn_gap);
  if (device_retires != count) fail($sformatf("%0d of %0d device writes retired", device_retires, count));
endtask

task automatic run_test();
  case (test)
    "smoke": test_smoke();
    "random": test_random();
    "reverse_grants": test_reverse_grants();
    "partial_rate": test_partial_rate();
    "attributes": test_attributes();
    "same_line_retry": test_same_line_retry();
    "poison": test_poison();
    "timeout": test_timeout();
    "held_first": test_held_first();
    "decision_cycle": test_decision_cycle();
    "chain_relaxed": test_chain_relaxed();
    "reserved_bypass": test_reserved_bypass();
    "protocol": test_protocol();
    "atomic": test_atomic();
    "atomic_random": test_atomic_random();
    "device_turn": test_device_turn();
    default: fail($sformatf("unknown test %s", test));
  endcase
endtask
