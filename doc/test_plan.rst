Verification plan
=================

We verify the bridge at two levels. Unit testbenches cover the three units
whose rules are hardest to see from the ports: the ordering table, the write
tracker and the snoop engine. One top-level testbench drives every build
through the ports of ``iocb_top``, with expected values from a reference model
written from the interface specification. Every test is a line of
``dv/tests.list`` and runs under ``make test``.

Environment
-----------

Every test binary is built by Verilator with assertions on, and with
``--x-assign unique --x-initial unique``, so each seed starts from its own
random initial state. A test passes when it exits with 0 and its last line
starts with PASS. A crash, a missing PASS line or a run past 900 s is a
failure. Seeds are fixed in the test list.

Unit testbenches
~~~~~~~~~~~~~~~~

* Ordering table (``dv/unit/order_table``). Stand-ins for the front end, the
  trackers and the maintenance unit hand over lines, grant and retire writes
  and free reads. The testbench keeps its own stream order and checks
  ``wt_may_request``, ``wt_may_commit``, the chain successors,
  ``rt_may_issue`` and ``rt_order_point`` every cycle. It runs directed cases,
  random traffic with a reset in mid-traffic, a stamp wrap case and a barrier
  case.
* Write tracker (``dv/unit/write_tracker``). An ordering table stand-in keeps
  stream order. A home stand-in grants, retries, sends credit grants, returns
  grants in reverse order and injects grant errors, data poison and completion
  errors. A snoop stand-in drives holds and releases as the snoop engine
  would. The testbench checks requests, acknowledgements, write-back data and
  poison, commit order, retire and ``wt_bdone``, and prints the commit rate.
* Snoop engine (``dv/unit/snoop_engine``). Models of the write and read
  trackers and a reference engine check every decision, mark and response,
  and the answer bound, with and without response-channel stalls.
* Common blocks and RAMs (``dv/unit/common``, ``dv/unit/ram``). The FIFO, skid
  buffer, arbiter, picker and encoder run random traffic with backpressure,
  and the behavioral and ASAP7 RAM models run the same checks.

Top-level testbench
~~~~~~~~~~~~~~~~~~~

``dv/tb/iocb_tb.sv`` instantiates ``iocb_top`` with the build's parameters and
selects a test by ``+TEST`` and ``+SEED``. It contains:

* the root port AXI master, with random valid and ready backpressure on every
  channel, narrow, unaligned, WRAP and partial-strobe bursts, and W that may
  lead its AW,
* an APB driver for the region, CTRL and ID registers,
* the home model, with fixed or random ownership and memory latency, RETRY and
  CREDIT_GRANT, exact reverse-order grants, error and poison injection per
  line, link activation, and checks of the bridge side of every credit and
  home rule (snoop credit rule, reserved credits, snoop answer bound, write-back
  form after OWN_NODATA and OWN_DATA, retry order),
* two CPU caches that steal lines, so the bridge is snooped, and that act as
  ordering observers,
* the reference model, which gives the allowed versions of every read, the
  expected data and poison of every write-back, the commit order per stream
  and across barriers, and the final memory image, and which finds the
  committed prefix of every line after a reset,
* the scoreboard, which checks B and R order per ID, burst interleaving, RLAST,
  RRESP and RUSER,
* bound checkers (``dv/assert``), one per unit plus the AXI checker at the
  top and the fabric checker on the link and credits,
* a watchdog of 40,000 cycles at the full build and 100,000 otherwise.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Feature
     - Tests
     - What is checked
   * - common blocks
     - common_blocks, ram_behavioral, ram_asap7
     - handshakes, order, RAM read timing and masks
   * - basic path
     - top_smoke_small, _mid, _full
     - one full-line write and its read back
   * - random traffic
     - top_random_small, _mid, _full
     - mixed bursts with relaxed, IDO, tags, no-snoop, 3% AW poison and 3%
       barriers, against the model
   * - shared lines
     - top_random_shared_small
     - reads racing writes of other IDs, any allowed version
   * - local errors
     - top_errors_local_small
     - FIXED, bad WRAP length, 4 KB crossing, AxSIZE too large, bad opcodes,
       unmapped
   * - fabric errors and poison
     - top_errors_fabric_small
     - grant and read errors, read poison, AW poison, partial writes over
       poisoned lines, both POISON_SLVERR settings
   * - reset
     - top_reset_small, _mid
     - three resets in mid-traffic, AW, AR and APB in the first cycle after
       each
   * - snoops
     - top_snoop_next_write_small
     - releases of granted writes and the snoop rules
   * - observers and CPU caches
     - top_observers_small, _mid, top_home_observe_small, _mid,
       top_home_snoop_small, _mid
     - CPU caches read the lines of an ordered stream while it is written and
       fail on stale data at an older write; CPU steals and reads force
       snoops, releases and holds
   * - several homes
     - top_home_multi_small, _mid
     - four homes through HOME_TABLE, retries with early credit grants, CPU
       steals
   * - ordering table
     - order_table_directed_*, order_table_random_*, order_table_reset_small,
       order_table_wrap_*, order_table_barrier_*
     - directed cases, random with reset, stamp wrap, barrier limits
   * - write tracker
     - wt_smoke_small, wt_random_*
     - merge, poison, commit order and retire under random grants, retries,
       errors and snoops
   * - write tracker cases
     - wt_reverse_grants_*, wt_partial_rate_*, wt_attributes_small,
       wt_same_line_retry_small, wt_poison_small, wt_timeout_small,
       wt_held_first_*, wt_decision_cycle_*, wt_chain_relaxed_small,
       wt_reserved_bypass_small, wt_protocol_small
     - commit rate, attributes, review cases, protocol errors
   * - snoop engine
     - snoop_engine_directed_*, snoop_engine_random_*,
       snoop_engine_random_stall_*
     - hold, release, miss, marks, commit in the decision cycle, parking,
       response stalls, reset with parked snoops

Corner cases of the requirements
--------------------------------

=====================================  =========================================
Case                                   Tests
=====================================  =========================================
A snoop hits the line granted to       top_snoop_next_write_small, which fails
write N+1 while write N waits          if no granted write was released
Grants return in exact reverse order   top_reverse_grants_full,
for 128 lines                          wt_reverse_grants_full
A partial write follows a full write   top_partial_after_full_small,
to the same line in one stream         wt_same_line_retry_small
A retry lands on the oldest write      top_retry_oldest_small, where the home
                                       retries the oldest waiting write
Poisoned read data arrives while the   top_poison_mid_burst_small, with R held
same ID is mid-burst                   back so the ID is mid-burst
=====================================  =========================================

Cases of the plan review
------------------------

====  ====================================================================
Case  Tests
====  ====================================================================
S1    wt_chain_relaxed_small, order_table_directed_small and _mid
S2    not built yet (atomics)
S3    order_table_directed_small and _mid, order_table_wrap_small and
      _mid. For a store-and-forward master at the top level, test not
      written yet.
S4    snoop_engine_directed_small, _mid and _full
S5    test not written yet
S6    wt_reserved_bypass_small, top_snoop_next_write_small
====  ====================================================================

Targets
-------

The target tests print a ``MEASURED`` line and fail below the target. The
snoop answer bound is checked by the home model on every snoop of every
top-level test.

======================  ==================================================
Target                  Tests
======================  ==================================================
write bandwidth         top_write_bandwidth_full, top_write_bandwidth_mid
                        (16 bursts of 64 lines on one ID)
read bandwidth          top_read_bandwidth_full, top_read_bandwidth_mid
                        (64 bursts of 16 lines over 8 IDs)
idle read latency       top_read_latency_full, top_read_latency_mid (worst
                        of 8 single-line reads)
no-snoop write rate     top_no_snoop_rate_full (16 bursts of 64 no-snoop
                        lines on one ID, R11)
unaligned write rate    top_unaligned_rate_full (256 bursts of 256 bytes
                        starting 32 bytes into a line, R12)
snoop answer            every top-level test with snoops
======================  ==================================================

Ordering and coherence
----------------------

The random tests meet few snoops, and their CPU caches never write a line
that a stream reads. We therefore check the ordering rules directly in the
scoreboard and the home model, in every top-level test, and add tests that
make the rules matter.

Checks
~~~~~~

* Read ordering point. When the R data of a line arrives, every older write
  on the read's list must have committed, unless the read is relaxed. The
  data must be at least the version of the line at the last of those
  commits. That version counts every earlier write-back of the bridge except
  writes accepted after the read, and every CPU write seen more than two
  cycles earlier, because each of them marks a watched read.
* B after commit. B of a burst must follow the write-back of each of its
  lines, and B of a barrier the write-back of every older write. A B in the
  cycle of the last write-back is accepted.
* Release. SNOOP_RELEASED is an error when the oldest uncommitted write of
  the line is relaxed, or its list held no uncommitted older write for four
  cycles before the snoop arrived, and no unfinished barrier is ahead of it.
* Snoop answers against ownership. The home model accepts SNOOP_RELEASED
  only for a line it records as owned by the bridge. SNOOP_INVALID from the
  owner before its write-back means the snoop was held, so the write-back
  must follow within 24 cycles of the snoop and may use a reserved credit.
* Write-back and grant. A write-back needs a grant that reached the bridge
  in an earlier cycle. Its GRANT_ACK may come before or after it, as the
  specification allows, and must come exactly once.
* CPU accesses. The home model counts write-backs and CPU writes per line.
  The reference model uses the counts to place each CPU write in the line
  history and to check that each CPU read returns the current version. The
  final memory image includes CPU writes, and dirty lines are written back
  before it is read.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - What happens
   * - top_litmus_small, _mid, _full
     - Store buffering. A stream writes X and then reads Y while a CPU writes
       Y and then reads X, with random gaps, lines, home tables (1 to 4
       homes) and latencies, and a slow X in half of the rounds. Four to
       eight lanes run in parallel. Old Y together with old X fails for a
       read without relaxed ordering. A third of the reads are relaxed, and
       the test prints how often they give that outcome, which is allowed.
       The test fails if no ordered round had the CPU read old X.
   * - top_litmus_share_small, _mid, _full
     - As above, with a younger write of Y in the stream. The CPU first reads
       Y, which releases that write through SNP_SHARE and takes the bridge
       off the sharers, and then writes Y without a snoop. The read of Y must
       still replay. The test fails if no SNP_SHARE released a write.
   * - top_order_cpu_writers_small, _mid
     - Three ordered token streams with observers, while both CPUs write the
       other bytes of the same lines (half of them left dirty) and steal
       them, and two other IDs read them. A directed phase has the bridge
       take a dirty line with OWN_NODATA behind a slow older write and
       release it to a CPU, whose read must see the dirty bytes (plan review
       case S5). The test fails if no such release happened.
   * - top_order_held_snoops_small, _mid
     - The home gives ``SNOOP_DEPTH + 1`` data credits and returns each one
       150 to 300 cycles late. Eight granted stream heads are stolen at once,
       and all eight held write-backs must leave on reserved credits between
       two credit returns, with every snoop answered within 24 cycles (plan
       review case S6, model finding P10). Both tests fail at present and are
       listed in ``dv/known_issues.list``, because the bridge sends B and
       answers the snoop before the write-back of a write that has no
       unreserved credit.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The snoop credit rule counts held snoops whose response has left before
  their write-back, while the hold outcome answers a snoop after its
  commit. We accept a held snoop's response before its write-back.
* A commit is the cycle its write-back is sent, so B of a write whose
  write-back still waits for a credit is early.

Cover points to collect
-----------------------

* snoop outcome by opcode, and a commit in the decision cycle,
* held snoops outstanding, up to ``SNOOP_DEPTH``,
* a release followed by a new request and a new grant,
* replay marks by source (snoop, release, own commit) and replays sent,
* RETRY on each lane, a CREDIT_GRANT ahead of its RETRY, a retried oldest
  write,
* a WRAP burst that visits its first line twice, a narrow beat, an INCR burst
  ending at a 4 KB boundary,
* commits by held queue, chain successor and full pick,
* a full write-back queue, a write-back on a reserved credit,
* four barriers outstanding with a fifth waiting,
* device reads and writes interleaved across AR and AW,
* every error type, and an error in the clear window,
* every tracker kind timing out,
* all write or all read trackers in use, full B and R burst tables,
* a reset in each tracker state.

Not covered yet
---------------

* Far atomics are not built, so S2 and every atomic case wait for them.
* No top-level test uses a device region, CLEAN or INVALIDATE, a read
  timeout, a write timeout or a link drop.
* No test reads the error log, the counters, INT_STATUS or ``irq``.
* The read tracker and the reorder unit have no testbench of their own, and
  replay on the bridge's own commit (R7) has no test.
* The mutant table holds 16 of its 30 rows, drawn for the ordering table, the
  write tracker, the snoop engine and the common blocks. M04 and M12 are
  proved equivalent and M07 is waived.
* Coverage collection and the formal proofs are not set up. ``make synth``
  has timed the mid build only.
