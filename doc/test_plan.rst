Verification plan
=================

We verify the bridge at two levels. Unit testbenches cover the four units
whose rules are hardest to see from the ports: the ordering table, the write
tracker, the snoop engine and the error unit. One top-level testbench drives
every build through the ports of ``iocb_top``, with expected values from a
reference model written from the interface specification. Every test is a
line of ``dv/tests.list`` and runs under ``make test``.

Environment
-----------

Every test binary is built by Verilator with assertions and coverage on, and
with ``--x-assign unique --x-initial unique``, so each seed starts from its own
random initial state. A test passes when it exits with 0 and its last line
starts with PASS. A crash, a missing PASS line or a run past 1,800 s is a
failure. Seeds are fixed in the test list.

Unit testbenches
~~~~~~~~~~~~~~~~

* Ordering table (``dv/unit/order_table``). Stand-ins for the front end, the
  trackers and the maintenance unit hand over lines, grant and retire writes
  and free reads. The lines are offered from a model of the splitter's line
  register, whose next value drives the key ports. The testbench keeps its own
  stream order and checks ``wt_may_request``, ``wt_may_commit``, the chain
  successors, ``rt_may_issue`` and ``rt_order_point`` every cycle, with a
  retire shown from the second cycle after it, and the allocation's own
  ordering bits with each ``rt_alloc``. It runs directed cases,
  random traffic with a reset in mid-traffic, a stamp wrap case, a barrier
  case and a retire case. The retire case covers the unlink that lands one
  cycle after ``wt_retire``. A strict stream of four writes must retire on
  four consecutive cycles through the chain, and a read is allocated at
  offsets around the retire of the write it waits on until one allocation
  falls in the cycle after that retire, where ``rt_alloc_may_issue`` and
  ``rt_alloc_order_point`` must already show the write gone. The directed
  cases include the cases of the allocation pipeline review in the design
  review (A1, A2, A3 and A5): a tagged write behind a plain write of its ID,
  a barrier after a long idle time, a barrier and a read of its line taken
  together, and a read of another ID taken while a write of its line is in
  the link stage.
* Write tracker (``dv/unit/write_tracker``). An ordering table stand-in keeps
  stream order. A home stand-in grants, retries, sends credit grants, returns
  grants in reverse order and injects grant errors, data poison and completion
  errors. A snoop stand-in drives holds and releases as the snoop engine
  would. A read tracker stand-in returns the results of far atomics. The
  testbench checks requests, acknowledgements, write-back data and poison,
  ATOMIC messages, commit order, retire and ``wt_bdone``, and prints the
  commit rate. Every error report must carry the line, ID and tag given to
  its tracker at allocation (zero for a protocol error), and every error must
  be counted.
* Snoop engine (``dv/unit/snoop_engine``). Models of the write and read
  trackers and a reference engine check every decision, mark and response,
  and the answer bound, with and without response-channel stalls.
* Error unit (``dv/unit/error_unit``). The testbench drives reports from the
  front end, write tracker, read tracker and fabric port and checks the log,
  counts, INT_STATUS and ``irq`` in every cycle against a model written from
  the interface specification (sections Errors, Timeouts and Registers). The
  directed test checks each source's address, ID and tag in the log, the
  cycle in which they appear, two to four reports in one cycle, the first
  error kept until a clear, a clear in the cycle of an error and in the cycle
  after, INT_STATUS clears, ``irq``, saturation at 0xFFFF and the tick period,
  including TIMEOUT 0 and a TIMEOUT lowered mid-period. The random test mixes
  reports of every source with clears and mask changes.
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
  form after OWN_NODATA and OWN_DATA, retry order). A test can hold every
  answer to a line until a chosen cycle, send a snoop of a line in a chosen
  cycle, grant resends with no delay and hold the answers of one lane until
  all its trackers are open. A timed snoop waits while H3 forbids it, and a
  timed grant waits while a snoop of its line is out (H5),
* two CPU caches that steal lines, so the bridge is snooped, and that act as
  ordering observers. A CPU read may keep a clean copy, which the home lists
  and removes on every change of the line, on a grant to the bridge and on
  INVALIDATE, but not on CLEAN,
* the reference model, which gives the allowed versions of every read, the
  expected data and poison of every write-back, the commit order per stream
  and across barriers, and the final memory image, and which finds the
  committed prefix of every line after a reset,
* the scoreboard, which checks B and R order per ID, burst interleaving, RLAST,
  RRESP and RUSER,
* bound checkers (``dv/assert``), one per unit plus the AXI checker at the
  top and the fabric checker on the link and credits,
* a watchdog of 40,000 cycles at the full build and 100,000 otherwise.

A test ends 200 cycles after the AXI side is quiet, and the home model then
reports any work left open. GRANT_ACK has no time bound and needs an
unreserved response credit, so with few credits the acknowledgements of
every write tracker can still be leaving when AXI goes quiet. The 200 cycles
therefore start again at every GRANT_ACK that arrives while grants are still
unacknowledged.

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
   * - trackers full with mixed traffic
     - top_stress_fill_mixed_small, _mid
     - the stress traffic with fill phases that carry narrow and WRAP
       bursts, barriers and random B and R backpressure. Every write and
       every read tracker must be open at the home while each of these is
       in flight (see Stress and regression)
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
       order_table_wrap_*, order_table_barrier_*, order_table_retire_*
     - directed cases, random with reset, stamp wrap, barrier limits, the
       pending unlink after a retire
   * - write tracker
     - wt_smoke_small, wt_random_*
     - merge, poison, commit order and retire under random grants, retries,
       errors and snoops
   * - write tracker cases
     - wt_reverse_grants_*, wt_partial_rate_*, wt_attributes_small,
       wt_same_line_retry_small, wt_poison_small, wt_timeout_small,
       wt_held_first_*, wt_decision_cycle_*, wt_chain_relaxed_small,
       wt_reserved_bypass_small, wt_protocol_small, wt_device_turn_small, _mid
     - commit rate, attributes, review cases, protocol errors, device writes
       back to back with one-cycle completions while the registered device
       turn still names the retired tracker
   * - write tracker atomics
     - wt_atomic_small, _mid, wt_atomic_random_small, _mid
     - every opcode and operand size, the ATOMIC message (operand bytes, zero
       bytes elsewhere, mask, AW poison, read tracker ID, unreserved credit),
       the atomic waiting for the older writes of its stream and line and for
       ``wt_may_request``, an older write-back of the line leaving first,
       younger writes waiting for the result, a result that meets a device
       COMPLETION, a result after three tick periods with no timeout, and
       ``wt_bdone`` with the mapped result and the read tracker of the R
       beat. The R beat after the B handshake is outside this unit.
   * - error unit
     - error_unit_directed_small, _full, error_unit_random_small, _full
     - log fields of every source, several reports in one cycle, log and
       INT_STATUS clears, counts with saturation, ``irq``, the timeout tick
   * - snoop engine
     - snoop_engine_directed_*, snoop_engine_random_*,
       snoop_engine_random_stall_*
     - hold, release, miss, marks, commit in the decision cycle, parking,
       three snoops parked on one write, response stalls, reset with parked
       snoops
   * - far atomics, bring-up
     - top_atomic_rtl_smoke_small, _mid
     - every opcode at every legal size, the old value on R after the B
       handshake, the home's memory after the operation, four IDs in flight,
       a broken form and an unmapped atomic. The test checks B and R itself
       and runs without the scoreboard, so only the reference model's checks
       on the fabric messages cover it.
   * - chained retire meeting a new line
     - top_sweep_leave_link_small, _mid, _full
     - writes A and B of ID 1 (lines 1 and 2) are granted, A late, so B
       commits through the chain in the cycle after A and leaves the lists
       while A's leave registers are in use. Write C of ID 1 to line 2 is
       accepted from six cycles before to six after A's commit. C must
       commit after B, and ask for line 2 only after B's commit.
   * - retire meeting a new line
     - top_sweep_retire_small, _mid, _full
     - write A of ID 1 is granted so that it commits from eight cycles
       before to eight after the acceptance of the next write of ID 1, of a
       read of ID 1 to A's line, or of a write of ID 2 to A's line. The
       younger write must commit after A, the read must be sent no earlier
       than A's write-back and return A's bytes, and the write of ID 2 must
       ask for ownership no earlier than A's write-back. Every offset must
       be reached.
   * - read and write of one line
     - top_sweep_read_write_small, _mid, _full
     - a write and a read of one line accepted in one cycle and up to three
       cycles apart either way, same or other ID, relaxed or not, with and
       without ID-based ordering (the read on another tag). Only the
       write's grant is held. A read behind a write of its ID must be sent
       no earlier than the write-back and return its bytes, and a read ahead
       of the write must complete while the write still waits.
   * - barrier at a stalled table
     - top_sweep_barrier_stall_small, _mid
     - two-line writes take every write tracker with their grants held, then
       a barrier, a device write, a device read, a write of ID 1, a second
       device write and a coherent read. The grants are let go from three
       cycles before to eight after the barrier's acceptance, together or
       three cycles apart. The barrier's B, the later ownership request and
       the device writes must come no earlier than the last older
       write-back, and the device accesses must go one at a time in order.
       When the grants are let go six or more cycles after the barrier, the
       coherent read must be sent before the last older write-back.
   * - read frontier and write links
     - top_sweep_frontier_small, _mid, _full
     - on one ID, a two-line write at cycle 0 and a one-line write at
       cycle 1, with two reads at cycles d and d + 1 for d from -3 to 3. One
       read goes to a line of the writes, and the other completes locally
       (FIXED, a three-beat WRAP or unmapped). Reads accepted before the
       first write must complete while its grant is held, a read behind a
       write of its line must be sent no earlier than its write-back, and
       R order, data and ordering points come from the scoreboard.
   * - atomic beside a read burst
     - top_sweep_atomic_reads_small, _mid
     - held two-line reads take all but two read trackers, then a four-line
       read of ID 1 and an atomic of ID 1 or 2, to a line of the burst or
       another line, are accepted up to four cycles apart either way. The
       held reads are let go one or ten cycles later. The read burst and the
       atomic must both complete within 400 cycles of the release, with the
       old value and R order checked by the scoreboard.
   * - reset during the sweeps
     - top_sweep_reset_small, _mid
     - cases of the retire sweep and of an atomic beside a read are cut by
       a reset from four cycles before to four after their meeting. An AW,
       an AR and an APB read of ID come in the first cycle after each reset
       and must be taken in that cycle, the home must hold a committed
       prefix of every line, and a clean case must pass after each reset.
   * - error log fields
     - top_error_fields_small, _mid
     - every error source in turn (unmapped and refused bursts on AW and AR,
       grant error on the second line of a burst, AW poison, poisoned
       GRANT_DATA, device COMPLETION error, read data error on the third line
       of a burst, read poison, CLEAN error, atomic result error, write and
       read timeouts, an undefined snoop opcode and a GRANT to a read
       tracker). ERR_INFO, ERR_ADDR and ERR_TAG must hold the type, ID,
       address and tag of the failing request, and every count and
       INT_STATUS bit must match the model. Then pairs: two read data errors
       or two grant errors one to four cycles apart must log the first, a
       grant error and a read data error up to two cycles apart must log one
       of them whole, and AW and AR local errors up to two cycles apart must
       log the earlier one, the AW in a shared cycle.
   * - stream lists with mixed ID-based ordering
     - top_order_ido_lists_small, _mid
     - four ordered writes of ID 0 to four lines, W1 tag 1 with ID-based
       ordering, W2 tag 2 without, W3 tag 3 with and W4 tag 3 without. The
       home grants W3 and W4 after about 90 cycles and W1 and W2 after about
       150. W4 must commit after W1, W2 and W3, W2 after W1, and a CPU
       reading W1 to W3 once W4 is written back must see their data. W3 may
       pass W1 and W2. Four rounds, full and partial lines.
   * - barrier first and after idle
     - top_barrier_first_idle_small, _mid
     - a barrier as the first write after reset (twice) and after 2,000
       idle cycles (twice), each followed by writes and a read. Every
       barrier must get its B and the writes behind it must drain.
   * - barrier and read of one line
     - top_barrier_read_line_small, _mid
     - a barrier of ID 2 and a read of ID 3 to one line accepted in one
       cycle, with no write for 300 cycles and in every other round an older
       write of the line waiting 40 cycles for its grant. The read must
       complete within 300 cycles, and a later write of the line must drain.
   * - write then read of another ID
     - top_write_read_other_id_small, _mid
     - a write of ID 0 and a read of ID 1 to one line, the read accepted
       zero to four cycles after the write, whose grant is held ten cycles.
       The data is free by the specification, so the scoreboard accepts any
       allowed version, and the read must complete. Full and partial writes.
   * - read ahead of a granted younger write
     - top_read_younger_grant_small, _mid
     - a read of ID 3 to line X, then writes of ID 3 to line Y (grant held)
       and to line X, zero to four cycles later. The home grants in two
       cycles and answers reads in sixty, so X is granted while the read is
       outstanding and the home holds the read (H4). The read must complete
       while the grant of Y is held, because both writes were accepted after
       it.
   * - chain retire and a new access of its line
     - top_chain_retire_small, _mid, _full
     - writes of ID 1 are let go together, either three writes of line X,
       each asking for ownership only after the one before commits, or four
       writes of four lines ending with X, which retire one per cycle. A
       write of X or a read of X, both of ID 1, is accepted from zero to
       eight cycles after each retire of the chain. The ownership requests
       and write-backs of X must alternate, the new write must commit after
       the whole chain, and the read must be sent no earlier than the last
       chain write-back of X and return its bytes or later data. A second
       read of ID 1 to another line follows the read, so that R order is
       checked by the data. In the four-line chain a CPU that sees the
       write-back of X must see the three older lines. Every retire and gap
       must be reached.
   * - retire meeting two new accesses of its line
     - top_chain_three_way_small, _mid
     - write W of ID 1 to line X commits from four cycles after to eight
       cycles before the cycle in which a partial write of X from ID 2 and a
       read of X from ID 3 are both accepted, alone or with a successor of
       its stream on another line let go with it. The write of ID 2 must ask
       for ownership no earlier than W's write-back and be merged over W's
       bytes, the successor must commit after W, and the read must be sent
       no earlier than W's write-back and return W's bytes or later data,
       because W's line was allocated first.
   * - barrier and device write beside a retiring chain
     - top_chain_barrier_small, _mid
     - four writes of ID 1 to four lines retire one per cycle. A barrier of
       ID 1, a device write of ID 1 or a barrier of ID 2 is accepted from
       three cycles before the first retire to eight after it, followed by a
       write of ID 1 and a write of ID 2. The barrier's B and the ownership requests of both
       later writes must come no earlier than the last chain write-back. The
       device write must be sent no earlier than the last chain write-back,
       and the later write of ID 1 must commit after its COMPLETION.
   * - snoop of a chain successor
     - top_chain_snoop_small, _mid
     - four writes of ID 1 to four lines are granted and let go together. A
       SNP_INVALIDATE of the line of write k + 1 arrives from two cycles
       before to eight after the write-back of write k, for k from 0 to 2.
       From the cycle after that write-back, write k + 1 may commit under
       every ordering rule, so the snoop must be held or missed and never
       answered SNOOP_RELEASED. The reference model allows a release for a
       few cycles after the older commit, so the test checks the answer
       itself. Each snoop must get one answer within 24 cycles, a held
       snoop's write-back must leave within the same bound, and every
       offset must be reached.
   * - read waiting for a tracker beside a chain
     - top_chain_read_wait_small, _mid
     - held two-line reads take every read tracker. Three writes of line X
       of ID 1 are let go, a read of X of ID 1 is accepted and waits for a
       tracker, and a further write of X of ID 1 follows it with its grant
       held. The held reads are let go so that the first of them completes
       from zero to eight cycles after each retire of the chain. The read
       must be sent no earlier than the last chain write-back, return the
       last chain data, and complete within 400 cycles while the grant of
       the later write is held, because that write was accepted after it.
   * - reset after a retire
     - top_chain_reset_small, _mid
     - a four-line chain, which retires one per cycle, and a three-write
       chain of one line are reset one to three cycles after each retire
       (one cycle only for the first three retires of the four-line chain,
       which are followed by the next retire), counted to the first cycle
       with ``rst_n`` low. The home must hold exactly the chain writes that
       were written back, and from the second cycle of reset the AXI
       readies and valids, ``s_apb_pready``, the link request, every fabric
       valid, every credit output and ``irq`` must be low. A write and a read
       of ID 1 to the line retired last and an APB read of ID must be taken
       in the first cycle after reset, the read must be sent no earlier than
       the write-back of that write, and a write of ID 1 to another line and
       a clean chain must follow.
   * - younger writes of a read's ID
     - top_younger_same_id_small, _mid
     - a read of ID 3 to line X, then writes of ID 3 to Y (grant held 300
       cycles) and X, zero to two cycles later, with both lines full, Y
       partial, X partial, three writes of X, X no-snoop or X relaxed, and
       with the read a CLEAN or an INVALIDATE. The home grants in 2 cycles
       and answers reads in exactly 60. The read must end within 96 cycles of
       its AR at the small build and 92 at the mid build (idle request bound
       of 4, the 60-cycle read, one line of R beats and a margin of 24). Its
       R data must equal the last READ_DATA of its line and the line as it
       was before the writes, and each B of ID 3 must follow the release of
       Y, or the B before it, within 40 cycles.
   * - younger writes of another stream
     - top_younger_other_stream_small, _mid
     - as above with the writes from ID 5, or from ID 3 with ID-based
       ordering and tag 2 (the read with tag 1, with or without ID-based
       ordering), full or partial. With ID 3 the checks are those of the
       same-ID test. A write of ID 5 may take ownership while the read is
       outstanding, so the read may wait for the write-back of X (H4). Its
       bound then runs from that write-back plus one line of beats and the
       margin, and the scoreboard checks its data.
   * - replay while a younger write waits
     - top_younger_replay_small, _mid
     - a write of ID 3 to line Z is held, then a read of ID 3 to X, writes of
       ID 3 to Y (held) and X. Zero or ten cycles after the read's first data
       or X's grant, a CPU writes X. Z is let go four cycles after the CPU
       write. The read must send READ_WATCHED and one READ_ONCE after Z's
       write-back, end within the read bound of that write-back and return
       the last READ_DATA, which must hold the CPU's line. The snoop must be
       answered SNOOP_INVALID, because the write of X holds no grant, which
       it may ask for only after the read's ordering point.
   * - snoop at the data of a read before a younger write
     - top_younger_data_edge_small, _mid
     - as the replay case with an SNP_INVALIDATE from the home in place of
       the CPU write, aimed from three cycles before to three after the
       read's first READ_DATA, each offset tried up to three times. The read
       was sent before the snoop, so it must replay once in every case, with
       the same checks as the replay case and the line unchanged. An offset
       that is never reached fails the test.
   * - reads of one line, then a write
     - top_younger_many_reads_small, _mid
     - reads of line X from IDs 3, 4, 3 and 5, then, once all four requests
       have left, a write of X from ID 3 (full) or ID 7 (partial). In half
       the cases 30 more reads of X from ID 6 follow, one every 16 cycles.
       Each older read must end within the read bound plus one line of beats
       per read ahead of it, or for a read of another ID within that margin
       of the write-back of X. The reads of the write's ID must return the
       line from before the write. The write's B must come within 42 cycles
       of the last READ_DATA of the older reads.
   * - other writes beside reads of one line
     - top_younger_write_rate_small, _mid
     - four reads of a line wait at the home, and a write of ID 7 waits
       behind them on the same line or for its own grant on another line.
       A single write and a stream of 32 full-line writes of ID 6 to other
       lines are measured in both setups. Beside reads of the line, the
       single write may take at most 2 cycles more from AW to B, the stream
       must keep 95% of its W rate, and its B latency from the first AW may
       grow by at most 2 cycles on average and 4 at worst.
   * - reset while a younger write waits
     - top_younger_reset_small, _mid
     - a read of ID 3 to X is held at the home, and writes of ID 3 to Y
       (grant held) and X follow. The bridge is reset 2, 10 or 40 cycles
       after the AW of X. A write and a read of X from ID 3, or one of them,
       come in the first cycle after reset and must be accepted there. The
       write's B must come within 46 cycles of link up. The read must end
       within the read bound of link up, or 42 cycles later when it follows
       the write.
   * - write behind a read waiting for a tracker
     - top_hold_link_wait_small, _mid
     - every read tracker but one holds a read of ID 5 that the home keeps
       back. A two-line read of ID 3 to P and X follows, so X must wait for
       a tracker, then writes of ID 3 to Y in another page (grant held) and
       to X, zero or two cycles apart, with X full or partial. One held read
       is let go. The read must end within 104 cycles at the small build and
       96 at the mid build of the cycle after that read's RLAST (idle request
       bound of 4, the 60-cycle read, two lines of R beats and a margin of
       24), without waiting for the grant of Y. The write of X must ask for
       ownership after the last READ_DATA of X, X must come back as it was
       before the write, and both B of ID 3 must follow the release of Y
       within 40 cycles each.
   * - device read across a region change
     - top_hold_device_region_small, _mid
     - region 7 makes eight pages device. A device read of ID 4 to line X is
       answered RETRY and its CREDIT_GRANT is kept back. A region of lower
       number then makes X's page coherent, and a device write of ID 2 to the
       next device page and a write of ID 2 to X (full or partial) follow.
       The CREDIT_GRANT is let go 0 or 40 cycles after the AW of X. The bridge
       must not hang. The device read must send READ_DEVICE twice and end
       with OKAY and the line from before the write. The write of X must ask
       for ownership after the READ_DATA, and the device write must leave
       after it. Both B of ID 2 must be OKAY.
   * - later writes across a region change under a device read
     - top_region_change_hang_small, _mid, _full,
       top_region_change_timeout_small, _mid
     - region 7 makes the device pages P and P + 1. A device read of ID 4
       to line X in P is held at the home, or answered RETRY with its
       CREDIT_GRANT kept back. Region 0 then makes P coherent, and a device
       write of ID 2 to P + 1 and a full write of ID 2 to X follow from the
       third cycle after the APB transfer. The home lets the read go once X
       is granted, or 60 cycles after the AW of X. The read and both writes
       must complete with OKAY within 6,000 cycles of the AW of X. The
       timeout tests set TIMEOUT to 1, and in both tests ERR_COUNT of
       READ_TIMEOUT must read zero at the end.
   * - read ahead of a later write of its line granted at once
     - top_read_behind_younger_own_small, _mid, _full
     - a read of ID n to X, then writes of ID n to Y and X, for n = 1, 3, 5
       and 7, with X full or partial and the writes zero or two cycles after
       the AR. Reads take 30 cycles at the home, X is granted in 2 cycles
       and Y no earlier than 400 cycles after the AR. RLAST of X must come
       within 58 cycles of the AR plus one line of beats (idle request bound
       of 4, the 30-cycle read and a margin of 24).
   * - ownership after the answer of older reads of the line
     - top_own_after_read_answer_small, _mid
     - a read of X waits at the home, and a write of X is accepted after the
       read's request has left. The home lets the read go 60 cycles after
       the AW. The write must ask for ownership only after the answer to the
       read. The pairs are: reads and writes of ID 3, a read of ID 3 and a
       partial write of ID 5, a watched read of ID 1 behind a held write of
       ID 1 and a write of ID 6, a CLEAN and a write of ID 4, an INVALIDATE
       of ID 4 and a partial write of ID 6, two device reads of ID 4 whose
       page is made coherent before the write (ID 2, or a partial write of
       ID 4), a non-coherent read of ID 3 and a write of ID 5, and a relaxed
       read and a write of ID 2.
   * - write beside a read that has its answer
     - top_own_not_behind_answered_read_small
     - a write of ID 1 to B is held at the home, so a read of ID 1 to X is
       sent as READ_WATCHED and waits for its ordering point. After the
       READ_DATA of X, a full or partial write of X from ID 5 or ID 6 must
       ask for ownership and be written back within 200 cycles of its AW,
       while B is still held.
   * - read opcode after a wait for a read-lane credit
     - top_watched_after_credit_small, _mid, _full
     - the home gives one read-lane credit. A write of ID 2 to Y, full or
       partial, waits for its grant, and a read of ID 3 to Z takes the
       credit, whose return the home holds. A read of ID 2 to X follows. Y
       is granted 20 cycles later, and the credit comes back 60 or 10 cycles
       after the write-back of Y. X must be sent as READ_ONCE. In two more
       cases the first READ_WATCHED of X is answered RETRY, and its
       CREDIT_GRANT comes before or after the write-back of Y while the
       credit is held. The resend must be READ_ONCE.
   * - error lines and the read ordering point
     - top_read_error_order_small, _mid
     - a one- or two-line read of ID 3 whose first line gets DATA_ERROR,
       NONEXISTENT or PROTOCOL on READ_DATA (also as a device read), poison
       with POISON_SLVERR set, or an error code on the COMPLETION of a CLEAN
       or an INVALIDATE, while the home holds the grant of a write. When the
       write is on the read's list (the ID list, the read's line, or the
       ID-and-tag list), no R beat may be valid before its write-back, and a
       read of the write's line, a CLEAN, an INVALIDATE and a device read may
       not be sent before it. When it is not
       (relaxed read, another tag under ID-based ordering, another ID), the
       read must end within 400 cycles while the write waits. For this test
       the scoreboard checks the ordering point at the first beat of every
       line that reached the fabric, error lines included. Two passes, the
       second with AXI backpressure.
   * - B after the last W beat
     - top_b_after_last_w_small, _mid, _full
     - an unmapped INCR burst of 16 full beats, a FIXED burst of 8 beats, a
       barrier with AWLEN 7, an atomic with AWLEN 3, an atomic of 2 bytes,
       an atomic to an unmapped page and a tracked INCR burst of 16 beats,
       with W offered in 15% of cycles. They are written one at a time, then
       queued together on IDs 1 and 2 (the second time with BREADY in 40%
       of cycles), and last with W offered 24 cycles ahead of an AW that is
       held back. B must be valid only from the cycle after the handshake of
       its burst's last W beat, stay stable without BREADY and carry DECERR,
       SLVERR or OKAY as its burst requires in per-ID order.
   * - W before AW
     - top_w_before_aw_small, _mid, _full
     - each burst of the test above offers its W beats while its AW is held
       back for 24 cycles, and at most two W beats may be taken before the
       AW is accepted. Its B must come after its last W beat as above.
   * - POISON_SLVERR chosen once per line
     - top_poison_slverr_timing_small, _mid, _full
     - a poisoned line is read with R always ready and a fixed memory
       latency of 30 cycles, and CTRL.POISON_SLVERR is flipped (both ways)
       so that its access phase falls k cycles before the first R beat is
       valid, k from -5 to 9 for a single full beat and -5 to 2 for eight
       beats of 8 bytes. A line whose first beat is valid from the second
       cycle after the access phase must use the new value. For k of 0 and
       1, and for lines already on R, either value is accepted, but every
       beat of a line must carry the setting of its first beat. The test
       fails unless k of 0 to 6 (single beat) and -3 to 0 (eight beats)
       were reached. A poisoned line also waits behind a poisoned beat of
       its ID held on R, CTRL is flipped and RREADY rises 50 cycles later,
       so the line must use the new value. RRESP, RUSER, RID, RLAST and
       RDATA must stay stable while RREADY is low. Lines with DATA_ERROR or
       NONEXISTENT and poison must return SLVERR or DECERR with RUSER 0
       under both settings.
   * - outputs in every cycle of reset
     - top_irq_in_reset_small, _mid, _full
     - from power-up with random flop state and through every later reset,
       the AXI readies and valids, ``s_apb_pready``, the link request, every
       fabric valid, every credit output and ``irq`` must be low in each
       cycle with ``rst_n`` low, the first one included. With INT_MASK
       0x3FF an AW to an unmapped page raises ``irq``, and ``rst_n`` is held
       low for 1, 2 or 3 cycles, 0 to 2 cycles later. ``irq`` must be low
       after reset.
   * - B after the last W beat, behind tracked writes
     - top_local_b_after_w_small, _mid
     - an unmapped INCR burst of 16 beats, a FIXED burst of 8 beats, a
       barrier with AWLEN 7, an atomic to an unmapped page and an atomic
       with AWLEN 3, one at a time and behind a two-line write of their ID,
       with W offered in 5%, 14% or 40% of cycles. No BVALID may be seen
       unless more W bursts than B handshakes have ended in earlier cycles.
   * - POISON_SLVERR per line
     - top_poison_line_setting_small, _mid
     - a poisoned line read as 8 beats of 8 bytes with R always ready, and
       a CTRL write that flips POISON_SLVERR swept from 3 cycles after to 5
       cycles before the line's first R beat is valid. The line must take the
       new setting when the access phase is 2 or more cycles before that
       beat and the old one otherwise, on every beat. Then the line waits
       behind a clean burst of its ID held on R, the setting changes, and R
       is released 50 cycles later. The line must take the new setting.
   * - irq in a short reset
     - top_irq_reset_small, _mid
     - with INT_MASK 0x3FF an unmapped write raises ``irq``, and ``rst_n``
       is then held low for 1, 2 or 3 cycles. ``irq`` must be low in every
       cycle with ``rst_n`` low.

Far atomics
-----------

The home model performs ADD, SWAP and CAS on its own memory. An ATOMIC waits
for its latency and then, like any request, for every CPU operation on its
line to finish and for a dirty CPU copy to be collected, so no CPU holds the
line while it changes. The home answers ATOMIC_RESULT with the old value in
the operand lanes and random bytes elsewhere. It can inject an error code or
poison per line, and a read error or read poison injected on a line applies
to its atomics too. With an error code the home leaves memory unchanged, and
with AW poison it poisons the line. When the bridge is a sharer of the line,
the home can first send it SNP_INVALIDATE, which must miss. A test can hold
the reads of chosen lines at the home and release them one at a time.

The home counts the atomics it performs on a line among the line's changes,
so CPU reads and writes are placed correctly between atomics.

The reference model applies an atomic to the version of its line that comes
before it in the line's history, and takes the old value when its
ATOMIC_RESULT arrives. By then every CPU write that the home performed before
the atomic has been placed ahead of it, so CPU writes may change the line
between the AW's acceptance and the operation. It checks every ATOMIC message (opcode, mask, operand bytes, zero bytes outside
the mask, poison, ``comp``, a read tracker transaction ID), and it checks that
the message leaves only after every older write and atomic of its stream, of
its line and ahead of a barrier has committed. The atomic commits when its
ATOMIC_RESULT arrives, so a younger write of its stream or line that commits
earlier fails. The scoreboard expects one B and one R beat in the R order of
the ID at the AW's acceptance, and fails an R beat that is valid before the B
handshake. A barrier's B fails while anything accepted before it is still
uncommitted.

A compare-and-swap may be marked so that its compare value is set to the old
value estimated at acceptance, so hits and misses are both covered. Such an
atomic does not send W ahead of its AW, and a CPU write before the operation
can turn its hit into a miss.

The timeout test sets ``TIMEOUT`` to 1 and makes the home answer after 1,400
cycles. The model lets younger writes of the stream pass the atomic from two
tick periods after its ATOMIC message, since the timeout falls somewhere in
the third period.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - What is checked
   * - top_atomic_forms_small, _mid
     - every opcode at every legal size and every aligned offset of a line,
       compare-and-swap hits and misses, adds that wrap, WSTRB ignored, reads
       of the same lines by the same IDs
   * - top_atomic_broken_small, _mid
     - AWLEN above 0, WRAP, FIXED, bad sizes, misaligned addresses,
       compare-and-swap wider than the bus, AxSIZE above the bus, unmapped and
       device regions, each with B, one R beat with zero data and the
       UNSUPPORTED and UNMAPPED counts
   * - top_atomic_errors_small, _mid
     - every error code and poison on ATOMIC_RESULT, both together, poisoned
       lines, AW poison, both settings of ``CTRL.POISON_SLVERR``, the READ,
       POISON_IN and POISON_OUT counts and the logged address, ID and tag
   * - top_atomic_timeout_small, _mid
     - B and R SLVERR at the timeout, a younger write of the stream passing
       it, READ_TIMEOUT counted once and logged, the late result dropped with
       no log entry, and the next atomic of the line seeing the late one
   * - top_atomic_order_small, _mid
     - B and R order with writes and reads of the same IDs and lines, R held
       back and B ready as low as 10%
   * - top_atomic_observe_small, _mid
     - token swaps between token writes of one stream to other lines, with
       both CPUs checking that a newer token never shows beside an older one
       missing
   * - top_atomic_barrier_small, _mid
     - atomics before and after barriers while other IDs write with slow
       grants
   * - top_atomic_steal_small, _mid
     - CPUs holding the line of an atomic that waits at the home or behind an
       older write of its line, and the home invalidating the bridge before
       half of the atomics
   * - top_atomic_protocol_small, _mid
     - READ_DATA to an atomic, ATOMIC_RESULT with the read bit clear and
       ATOMIC_RESULT to a read, each counted as PROTOCOL and dropped while
       the atomic and the read complete
   * - top_atomic_trackers_mid
     - reads of ID 1 hold 31 of the 32 read trackers, a two-line burst of ID 2
       takes the last, and an atomic of ID 2 arrives. The home holds every
       answer, so the second line must not ask yet, and then answers the reads
       of ID 1 one every 80 cycles. The burst's second line must ask before
       the atomic is sent, and everything must drain (review case S2).
   * - top_atomic_random_small, _mid, _full
     - random traffic with 5% of writes as atomics, 3% AW poison, 3% barriers
       and a CPU stealing recent lines, one page per stream
   * - top_atomic_directed_full
     - the directed atomic tests above except the tracker case, one after
       another in one run
   * - top_atomic_cpu_writers_small, _mid
     - 160 atomics on four lines from four IDs, with partial writes and reads
       of the same lines, while both CPUs write them (whole lines, masked
       bytes, lines left dirty) and read them. The ATOMIC_RESULT, the R old
       value and every CPU access are checked against the line history. The
       test fails unless some atomic found its line changed by a CPU write
       after its acceptance, which a model with old values fixed at
       acceptance gets wrong.
   * - top_atomic_aw_poison_small, _mid
     - every opcode and legal size, poisoned on AW, to a line that holds no
       poison and has nothing injected, in a coherent region and in a
       non-coherent one with no-snoop, with both settings of
       ``CTRL.POISON_SLVERR``. The ATOMIC message must carry poison, and the
       home answers a clean ATOMIC_RESULT. B and the R beat must be OKAY
       with RUSER 0 and the old value, only the POISON_OUT count may rise
       (by one), INT_STATUS must hold only its bit, and the log must hold
       the line address, ID and tag. A read of the line and a second atomic
       without AW poison must then see poison (RUSER set, or SLVERR), with
       two POISON_IN and B OKAY. The reference model counts POISON_OUT for
       every poisoned ATOMIC message.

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
S2    top_atomic_trackers_mid
S3    order_table_directed_small and _mid, order_table_wrap_small and
      _mid, top_case_s3_small
S4    snoop_engine_directed_small, _mid and _full
S5    top_case_s5_small
S6    wt_reserved_bypass_small, top_snoop_next_write_small,
      top_case_s6_small and _mid
====  ====================================================================

Read path and review cases
--------------------------

These directed tests run in the top-level testbench. The home model can hold
the ownership requests of a line, hold its read requests, stall its
READ_DATA in the data channel, apply its write-backs late and stop returning
the credits of a channel. It logs every fabric message so that a test can
check what the home saw. A replay is checked on the fabric side as exactly
one READ_ONCE of the same tracker, sent after the first READ_DATA and not
before the older write's write-back. On AXI the reference model checks the
data against the line's history, CPU writes included.

Every test of the table also runs at the full build. Each ``make
test-<name>_full`` took between 3 and 39 s on the shared machine, the longest
being top_read_order_full, which runs 100 bursts instead of 160 to stay under
a minute.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tests
     - Case and check
   * - top_read_replay_small, _mid, _full
     - A watched read of ID 1 waits behind an ungranted write of ID 1. A CPU
       write sends SNP_INVALIDATE while the READ_DATA is held in the data
       channel, and in a second case after it has arrived. The read must
       replay and return the CPU's data. In a third case a write of ID 2
       commits the line and the home applies its write-back late, so a CPU
       request snoops the bridge while only the read is there. SNP_SHARE
       must not replay the read, and SNP_INVALIDATE must. A relaxed read is
       sent as READ_ONCE and returns while the older write still waits. A
       younger write of its line must not ask for ownership while the read's
       answer is held, and its commit does not replay the read.
   * - top_read_resend_small, _full
     - A watched read is retried and its CREDIT_GRANT is held. If the older
       write commits first, the read must be sent again as READ_ONCE.
       Otherwise it is sent again as READ_WATCHED, and a later
       SNP_INVALIDATE must still replay it.
   * - top_read_send_credit_small, _mid
     - The home gives one read-lane credit, and a read of another ID takes
       it while the home keeps its return. A watched read of ID 1, and in a
       second case the resend of a retried one, waits for the credit while
       the older write of ID 1 commits. Each must leave as READ_ONCE once
       the credit comes back, 60 cycles after the commit.
   * - top_read_share_reader_small, _mid
     - The home sends SNP_SHARE for a line where the bridge has only a
       watched read, which H8 forbids a real home to do. The answer must be
       SNOOP_INVALID and the read must not be sent again. The home model
       keeps the bridge as a sharer, so a CPU write then invalidates the read,
       which must replay and return the CPU's data.
   * - top_read_replay_error_small, _mid
     - The first READ_DATA of a watched read carries DATA_ERROR or poison,
       and a CPU write marks the read. The replay's clean data must reach R
       with OKAY and RUSER 0, and the replaced answer must be logged and
       counted (ERR_INFO, ERR_ADDR_LO, INT_STATUS and every ERR_COUNT).
   * - top_read_timeout_small, _mid, _full
     - R4, read side. With TIMEOUT at 1 the home holds one line of a
       two-line read. That line returns SLVERR with zero data between 2 and
       3 tick periods after its request, and the other line and a later read
       of the ID keep their order. The late READ_DATA is dropped, the
       tracker serves a later read, and the log holds one READ_TIMEOUT with
       the ID and the line address.
   * - top_read_timeout_replay_small, _mid
     - With TIMEOUT at 1, a watched read of ID 1 waits behind an ungranted
       write of ID 1, gets RETRY, and its CREDIT_GRANT is held until it has
       timed out. The resend must be READ_WATCHED, and a CPU write then
       marks it. The older write commits before the late READ_DATA is let
       through. The line must return SLVERR with zero data, not before the
       older write's write-back, and the read must not be sent a third time.
       Three rounds, the last with AXI backpressure.
   * - top_poison_mid_burst_mid, top_read_poison_ctrl_small, _mid, _full
     - Poisoned lines in 8-line bursts while R is held back, first with
       POISON_SLVERR clear (OKAY, RUSER set) and then set (SLVERR, RUSER
       clear).
   * - top_read_order_small, _mid, _full
     - 160 bursts (100 at full) of up to 16 lines over 16 IDs with 10%
       writes, a memory latency of 1 to 150 cycles and R ready 20% to 80% of
       cycles, against the scoreboard's per-ID order and interleaving checks.
   * - top_read_line_stage_small, _mid
     - The reorder unit registers ``rt_alloc``, so it learns of a line one
       cycle after the read tracker. Each of 8 rounds sends 24 one- or
       two-line reads of one ID with gaps of 0 to 6 cycles, then one read of
       more lines than there are trackers (32 at small, 64 at mid), and the
       home answers in one cycle. Some line allocations reach the R list in
       the cycle the older burst of their ID starts (cover
       ``line_head_at_older_start``), the long read's later lines take
       trackers that its earlier lines have released, and R must keep its
       per-ID order. The checker asserts that no line is ready before the R
       list knows it.
   * - top_case_r1_small, _mid, _full
     - R1. An AR of ID 3 right after the AW of a long burst of ID 3 (32 lines
       at small, 64 lines at mid and full), aimed at its last lines while W
       is slowed. The read must return the write's data.
   * - top_case_r7_small, _mid, _full, top_case_p6_small, _full
     - R7 and P6. A watched read of ID 1 has its answer, and then a younger
       write to its line (ID 2, or a relaxed write of ID 1 for P6) commits
       before the older write of ID 1 is granted. The read must replay after
       that commit and return the new data.
   * - top_case_p1_small, _full
     - P1. Every first request is retried, and its CREDIT_GRANT goes out
       ahead of the RETRY. Each request must be sent again exactly once with
       ``allow_retry`` low.
   * - top_case_p10_small, _full, top_case_s6_small, _mid, _full
     - P10 and S6. The home gives ``SNOOP_DEPTH + 1`` data credits and
       returns none. The heads of 7 (P10) or 9 (S6) streams are granted, and
       CPU steals snoop them together. A write without an unreserved credit
       must stay granted without B, and its snoop must be held and answered
       within the bound with the write-back on a reserved credit.
   * - top_case_p12_small, _full
     - P12. Two strict writes of one stream to a line. After the first
       commits, the home holds the second's grant for 100 cycles, and no
       second write-back or B may appear in that time.
   * - top_case_s3_small, _full
     - S3. A 16-line read on ID 0, then a 16-line AW on ID 0 whose W is held
       until the read has completed. The read must complete.
   * - top_case_s5_small, _full
     - S5. A CPU writes a line as the bridge asks for it without data, and
       the bridge's grant is released to a second CPU before it commits. The
       second CPU must read the first CPU's data.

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
mixed rate, one ID      top_mixed_one_id_4_full, _64_full, _4_mid,
                        _64_mid (AR and AW bursts of 4 or 64 lines
                        alternating on ID 0, 1024 lines each way to
                        separate lines, W and R each at 90%, known
                        failures)
mixed rate, two IDs     top_mixed_two_ids_4_full, _64_full, _4_mid,
                        _64_mid (as above with the reads on ID 1)
mixed rate, relaxed     top_mixed_relaxed_4_full, _64_full, _4_mid,
                        _64_mid (as the one-ID case with relaxed writes,
                        known failures)
snoop answer            every top-level test with snoops
======================  ==================================================

The mixed tests set the home latencies of the single-direction tests of
their build (90-cycle ownership and 180-cycle memory at the full build, 45 and
90 at the mid build). With reads and writes on one ID, R stays near 75% at
both builds, because a read is not allocated while an earlier write burst of
its ID still has lines to allocate. Every AR therefore waits for the write
ahead of it, and its memory latency is no longer hidden. Relaxed writes do
not help, and at the full build some of them commit only after the whole
stream, which holds the ordering point of later reads. Each figure below is
the ``MEASURED`` line of ``make test-<test>``.

=========================  ==========  ==========
Test                       W (%)       R (%)
=========================  ==========  ==========
top_mixed_one_id_4_full    98.0        74.0
top_mixed_one_id_64_full   98.0        75.1
top_mixed_two_ids_4_full   97.9        100.0
top_mixed_two_ids_64_full  98.4        100.0
top_mixed_relaxed_4_full   90.1        60.9
top_mixed_relaxed_64_full  97.6        54.8
top_mixed_one_id_4_mid     100.0       75.0
top_mixed_one_id_64_mid    100.0       76.2
top_mixed_two_ids_4_mid    100.0       100.0
top_mixed_two_ids_64_mid   100.0       100.0
top_mixed_relaxed_4_mid    100.0       75.0
top_mixed_relaxed_64_mid   100.0       76.2
=========================  ==========  ==========

Ordering and coherence
----------------------

The random tests meet few snoops, and their CPU caches never write a line
that a stream reads. We therefore check the ordering rules directly in the
scoreboard and the home model, in every top-level test, and add tests that
make the rules matter.

Checks
~~~~~~

* Read ordering point. When the first R beat of a read arrives, every older
  write on the read's list must have committed, unless the read is relaxed.
  A device write counts as committed from the cycle after its COMPLETION.
  The data of each line must be at least the version of the line at the last
  of those commits, because a read sees every write that committed before
  its ordering point. That version counts every earlier write-back of the
  bridge, younger writes and other streams included, and every CPU write
  seen more than two cycles earlier, since the home performs a CPU write
  only after the bridge has answered its SNP_INVALIDATE. Lines that return
  an error response are checked against the ordering point only in
  top_read_error_order, which turns that check on.
* Commit order within a burst. The lines of a write burst without relaxed
  ordering commit in split order. Every write-back is checked against the
  earlier lines of its own burst, as it is against the older writes of its
  stream.
* Maintenance order. In the cycle of the first request of a CLEAN or
  INVALIDATE line, every older write on its list and every older write of
  its ID to its line must have committed in that cycle or earlier, and a
  device write in an earlier cycle. When several maintenance bursts wait on
  one line, the request is matched to the oldest one that it suits, so a
  request sent early for a younger burst of the same line can go unseen.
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
  Both orders of answer and write-back are accepted, and the home model
  prints how often the answer came first. It sends SNP_SHARE only for a line
  that it records as owned by the bridge, and a SNP_SHARE of any other line
  (sent by a test) must be answered SNOOP_INVALID and leaves the sharer
  listing in place.
* Write-back and grant. A write-back needs a grant that reached the bridge
  in an earlier cycle. Its GRANT_ACK may come before or after it (H3) and
  must come exactly once. The home model prints how often it came after.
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
       still replay. The test fails if no SNP_SHARE released a write. The CPU
       waits for the bridge to hold Y for up to 600 cycles in half of the
       rounds and up to 0 to 100 cycles in the others, because in an ordered
       round that write asks for Y only after the read's ordering point.
   * - top_order_cpu_writers_small, _mid
     - Three ordered token streams with observers, while both CPUs write the
       other bytes of the same lines (half of them left dirty) and steal
       them, and two other IDs read them. A directed phase has the bridge
       take a dirty line with OWN_NODATA behind a slow older write and
       release it to a CPU, whose read must see the dirty bytes (plan review
       case S5). The test fails if no such release happened.
   * - top_order_own_commit_small, _mid
     - A read waits behind a slow write of its stream while a younger write
       of another ID to the read's line commits without a snoop to the
       bridge (design review case R7, model finding P6). The read must
       return the new data. Three or six lanes run 80 rounds each, and the
       test fails if the younger write never committed first.
   * - top_order_held_snoops_small, _mid
     - The home gives ``SNOOP_DEPTH + 1`` data credits and returns each one
       150 to 300 cycles late. Eight granted stream heads are stolen at once,
       and all eight held write-backs must leave on reserved credits between
       two credit returns, with every snoop answered within 24 cycles (plan
       review case S6, model finding P10). A write that has no unreserved
       credit must stay granted, so that its snoop is held and its B waits
       for the write-back.
   * - top_burst_order_small, _mid, _full
     - Eight rounds of two or three write bursts of the longest length the
       build allows in one page (32 lines at small, 64 lines of 4 KB at mid
       and full), full and partial strobes, WRAP bursts that visit their
       first line twice and unaligned INCR bursts to the page end. Half of
       the rounds grant in exact reverse order, the others after 1 to 200
       cycles, and both CPUs steal lines of the bursts. A later line that
       commits before an earlier line of its burst fails, unless the burst
       is relaxed. The test fails if no line was granted ahead of an earlier
       line of its burst.
   * - top_maintenance_order_small, _mid
     - A write whose grant the home holds, then a CLEAN or INVALIDATE of one
       to three lines on its list and a CLEAN of another tag with ID-based
       ordering. No request of the ordered burst may reach the home before
       the write's commit, and the maintenance order check above applies
       with no slack. The test prints the fewest cycles seen from the last
       older commit to a request.
   * - top_read_device_order_small, _mid
     - 120 rounds of a device write of one or two lines followed by a read of
       the same ID, with slow COMPLETIONs. Reads on the device write's list
       must not return data before the cycle after its COMPLETION, and reads
       of another tag with ID-based ordering and relaxed reads may pass. The
       test fails if no read was ordered behind a device write.
   * - top_device_handover_small, _mid
     - 96 rounds of two device accesses of different IDs, a write and a read
       in either order, with the second sent 0 to 47 cycles after the first
       and the COMPLETION and READ_DATA 2 to 4 cycles after the request. A
       device allocation waits one cycle in a register before it is queued,
       and the rounds place the second access at the head of the device
       order in the cycle the first completes (cover points
       ``device_write_at_head_done`` and ``device_read_at_head_done``). The
       model checks device order, data and responses, and the test fails
       unless all 192 accesses reach the fabric.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The snoop credit rule counts held snoops whose response has left before
  their write-back, while the hold outcome answers a snoop after its
  commit. We accept a held snoop's response before its write-back.
* A commit is the cycle its write-back is sent, so B of a write whose
  write-back still waits for a credit is early.
* A read and a younger write to one line are listed as free, but the bridge's
  own commit marks every watched read of the line. We therefore require a
  read to see a younger write that committed before the read's ordering
  point.
* Age is the order of acceptance, which does not order the lines of one
  burst. We require the lines of a write burst without relaxed ordering to
  commit in split order, because the burst is one write of its stream and
  an observer must not see its later lines without its earlier ones.
* The clear window is given relative to the cycle in which an error reaches
  the error unit, which the ports do not show. We place that cycle three
  cycles before ``irq`` rises, from the stated delays of INT_STATUS and
  ``irq``.

Stress and regression
---------------------

The stress tests (``top_stress_small``, ``_mid`` and ``_full``) run deep random
traffic through the top-level testbench. Reads and writes come from two
generators, each keeping up to 12 bursts waiting in the master (48 at the mid
and full builds), and 30% of bursts fall in a two-page window that every ID
and tag shares. Both CPUs read or steal a line that the bridge has just
requested, every 1 to 6 cycles. The home starts with 4 to 16 credits on each
request lane and ``SNOOP_DEPTH + 1`` to 16 data and response credits, so the
snoop credit reserve binds.

The traffic runs in phases of a random number of bursts. Each phase draws:

* ownership and memory latencies from 1 to 40, 200 to 400 or 1 to 400 cycles,
* random grant order, or exact reverse order in batches of 4 up to
  ``WRITE_TRACKERS`` requests,
* RETRY on both lanes at up to 30%, early credit grants and retries of the
  oldest write,
* credit returns delayed by up to 80 cycles, stalls of 10 to 100 cycles in the
  home's credit pulses and stalls of 5 to 60 cycles in its snoops, responses
  and data messages,
* AXI backpressure, with B or R held low for 20 to 400 cycles at a time,
* reads only, writes only or both. The second phase is one of reads only,
  with memory answering after 380 to 400 cycles, and the third one of writes
  only, with ownership after 200 to 400 cycles. Both are long enough to fill
  the trackers. In these fill phases the home answers nothing on the filled
  lane until every tracker of that lane has an open transaction, or for at
  most 3,000 cycles, and it retries the first request of the phase on that
  lane and 2% to 10% of all requests. A fill phase lasts until that hold
  has ended, even when the master has already queued all its bursts.

A tracker counts towards the occupancy goal only while its transaction is
open at the home, so the phases of reads only or writes only leave out what
keeps a line from asking or holds a tracker after its answer:

* credit delays,
* the retry of the oldest write and reverse grant order,
* barriers, narrow bursts (many R beats per line) and WRAP bursts (a first
  line visited twice),
* the shared window, and backpressure or stops on AW, W, B and R.

Their writes walk through their ID's window, so that no two live writes share
a line. The generators of both kinds count as running from the start, so the
generator that a phase pauses queues nothing in it.

Besides the checks of every top-level test, among them the 24-cycle snoop
answer bound on every snoop, a stress test fails unless the home saw
``WRITE_TRACKERS`` write and ``READ_TRACKERS`` read transactions open at the
same time, RETRY on both lanes and at least one snoop. The plusarg
``+AMPLE_CREDITS`` keeps 16 data and response credits and returns them
without stalls. It is used to separate faults that need a credit shortage.

``make regress`` runs the random, shared-window, stress, litmus, atomic
random, CPU writer, observer and home snoop tests at every build over fixed
seeds, one run for each seed of a line of
``dv/regress.list``, and ends with a count of passed and failed runs. It is
not part of CI. A seed that fails is added to ``dv/tests.list`` with its own
name and listed in ``dv/known_issues.list``.

We first ran ``make -j3 regress`` (204 runs, 22 minutes on the shared
machine), before the last change to the phase of reads only. It reported 154
passed and 50 failed.

=================================  ====  ======  ======
Runs                               Runs  Passed  Failed
=================================  ====  ======  ======
stress, full                       8     0       8
stress, mid                        16    0       16
stress, mid, ``+AMPLE_CREDITS``    6     6       0
stress, small                      30    4       26
stress, small, ``+AMPLE_CREDITS``  10    10      0
random, every build                82    82      0
random_shared, small               24    24      0
litmus and litmus_share            28    28      0
=================================  ====  ======  ======

Every failure is the known write-back fault of the stress tests. A write is
committed while it waits for a data credit, so B, a snoop miss, the next
request of its tracker or a younger write-back can leave before its
write-back. The runs with ample credits all pass. Because the fault has one
cause, the failing seeds were not added one by one. ``top_stress_small``,
``_mid`` and ``_full`` carry it in ``dv/tests.list``. The runs also showed
that the full build did not fill its trackers. The eight runs had at most
120 to 231 of 256 read trackers and 114 to 128 of 128 write trackers open at
once, and two mid runs reached 31 of 32 read trackers. The phase of reads
only now lets earlier writes drain first, because writes that wait to
allocate hold back the reads of their IDs and with them AR. This change was
run at the small build only.

The regression ran before the commit of a write was made to wait for an
unreserved data credit. With that change, ``top_stress_small`` first fails
after 44,558 cycles instead of within the first few hundred, with the same
fault. A held write-back can still take the credit that a queued write-back
counted on. ``top_stress_mid`` now passes with all trackers filled.
``top_stress_full`` fell short of its goal (121 of 128 write and 145 of 256
read trackers) because of the stimulus. The phase of reads only began with
48 write bursts queued, its narrow bursts held read trackers for their R
beats, and live writes met on their lines. With the fill phases above it
reaches 128 of 128 write and 256 of 256 read trackers and passes, and it runs
800 bursts so that the phases after the fill phases still retry on both lanes
(42 write and 34 read retries with seed 49).

The list then held 308 runs, with two seeds of each port meeting test at
the small and mid builds. On the RTL of commit 33c10ce ``make -j6 regress`` took 13
minutes on a shared machine, including the build of the full testbench, and
all 308 runs passed. At commit 5abe740 one run of 308 failed on the end of
the test (below), and at commit 84afd5d, with the RTL and testbench of
0c4b230, all 324 runs of the present list passed in 28 minutes with
``make -j2 regress``. At commit 6b8029c, after the read probe, ``make -j3
regress`` took 37 minutes and 4 of the 324 runs failed: the stress runs
``regress_stress_full_3002``, ``_3005``, ``_3006`` and ``_3007`` ended with
at most 110 to 127 of the 128 write trackers in use at once, below the
stress test's goal of all of them. In ``_3002`` the phase of writes only
ended, and with it the home's hold, once the master had queued the phase's
bursts, before the last trackers had asked for ownership, and the read
probe's few cycles per request made that more likely. Fill phases now last
until the hold ends. At commit 9de6514, with that change and the read
probe's watch rule, ``make -j3 regress`` took 28 minutes on a shared
machine and all 324 runs passed.
An earlier run had 4 stress runs short of their own
stimulus goals (``regress_stress_full_3003``, ``_3006`` and ``_3008`` and
``regress_stress_mid_2102``) and 5 atomic_random failures that came from the
reference model's expected poison.

The fill phases then left out retries and let answers free trackers before
the last ones filled. They now hold the filled lane's answers and retry on
it, as described above. A retried request stays open at the home until its
resend is answered, so retries do not lower the occupancy count. With
this change ``regress_stress_full_3003``, ``_3006`` and ``_3008`` and
``regress_stress_mid_2102`` pass, each full run with 128 of 128 write and
256 of 256 read trackers open at once and retries on both lanes. Of the
other stress runs of the seed list, all 40 small runs, the other five full
runs and all 22 mid runs were run and passed,
as did ``top_stress_small``, ``_mid`` and ``_full``.

A later ``make regress`` failed ``regress_stress_full_3006`` with five grants
that the home model reported as never acknowledged. The home had given 10
response credits, two above the reserve, so after the last B (cycle 3281)
the bridge sent one GRANT_ACK per returned credit, 107 in 300 cycles, round
robin over the 128 write trackers. The end check came 200 cycles after AXI
went quiet, before the last five. The bridge kept the rules of the Interface
specification (sections Credits and Outbound responses), which give
GRANT_ACK no time bound. The end of a test now waits while acknowledgements
are still arriving (see Top-level testbench), and the run passes in 3,796
cycles with every grant acknowledged. ``top_ack_backlog_small`` and ``_mid``
build the same backlog on purpose.

Mixed fill phases
~~~~~~~~~~~~~~~~~

``top_stress_fill_mixed_small`` and ``_mid`` run the same traffic, 400 bursts
by default, with fill phases that keep the traffic that the fill phases above
leave out. After the first three phases, two of every three phases fill a
lane. In a fill phase:

* 25% of the bursts are narrow and 20% WRAP, on both channels,
* B and R ready are drawn from 20% to 100%, and B or R may stop for 20 to
  400 cycles as in the other phases,
* a narrow write starts at any byte of its first line and covers up to
  eight lines, and a WRAP write either wraps within one line or starts on a
  line, so that no write line is visited twice,
* once the phase has sent ``WRITE_TRACKERS`` write lines since its last
  barrier, each further write is a barrier with a chance of 50%.

A write behind an unfinished barrier may hold a tracker without asking, and
the home answers nothing on the filled lane until every tracker asks. A
barrier is therefore sent only behind a full set of older lines, and a
second visit of a write line, which waits for the first visit to commit, is
left to the other phases. Reads may visit a line twice, because both visits
ask at once.

The test counts the cycles in which every write tracker has an open
transaction at the home, and of those the cycles in which:

* a barrier is between its acceptance and its B,
* an open ownership request belongs to a narrow or to a WRAP write (the
  oldest uncommitted write of the request's line),
* B is valid and not ready.

It counts the cycles in which every read tracker is open in the same way,
and of those the cycles in which an open read request is for a line that
only narrow reads (or only WRAP reads) in flight touch, and in which a read
whose R was held back at least once is still in flight. Each count is
printed as a ``MEASURED fill_<kind>_<build>`` line, and the test fails if
any count is zero. The specification does not say when a read tracker is
freed, so R held back in a cycle with every read tracker open is printed
but not required.

========================================  ========  ========
Cycles, seed of the test list             small     mid
========================================  ========  ========
every write tracker open                  15,817    4,374
of these, a barrier in flight             8,000     1,441
of these, a narrow write open             7,964     3,673
of these, a WRAP write open               4,394     2,085
of these, B held back                     779       381
every read tracker open                   7,348     1,299
of these, a narrow read open              2,005     1,299
of these, a WRAP read open                3,391     1,252
of these, a held-back read in flight      3,697     452
========================================  ========  ========

The figures were read from ``make test-top_stress_fill_mixed_small`` and
``make test-top_stress_fill_mixed_mid``, which ran in 22 s and 16 s on the
shared machine. The 16 seeds of the test in ``dv/regress.list`` (1151 to
1160 at the small build, 2151 to 2156 at the mid build) came after the
regression runs above, so the list now holds 324 runs. We ran these 16 alone
and all passed, with the smallest count 70 cycles (a held-back read in
flight, mid seed 2154).

The full build is not in the test list, because it needs more than the
3 minutes we allow a full-build test. We ran it with ``scripts/run_test.sh``
on the full testbench of ``make test``, with ``+TEST=stress_fill_mixed
+SEED=355``. With 400 bursts it ran 2 minutes and 7 phases and reached 125
of 128 write trackers, so it failed its goals. With 800 bursts it ran 4 minutes, filled both lanes and met every
count except the held-back read (0 cycles), and it failed on that count.

Coverage
--------

Every test binary is built with Verilator line, branch and user coverage, and
every run of ``make test`` writes its own coverage data. ``make coverage``
merges the data of all runs of the test list, unit and top-level, at every
build. Only the RTL is measured, because ``dv/coverage.vlt`` turns coverage off
in the testbench. A point counts as hit when any instance at any build hit it.
The target fails below 90% of the line points or 90% of the branch points of
the RTL in total, and a unit below 80% gets directed tests, not exclusions.

Exclusions are listed in ``dv/coverage_exclusions``, each with its reason. Only
three kinds of logic may be listed: a branch of a parameter that no shipped
build uses, logic that only a bound checker reads, and an arm that is
unreachable by construction. An excluded point that a test hits fails the
target.

Results by unit
~~~~~~~~~~~~~~~

The figures below are from ``make coverage`` over the test list. A line point is one of Verilator's statement blocks, and a branch
point is one arm of an ``if`` or of a conditional operator. No RTL point is
excluded.

The table is from ``make coverage`` in the ``.ci/run`` at commit 0c4b230.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Line points hit
     - Branch points hit
   * - ``common/asap7/fakeregfile_128x64``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``common/asap7/fakeregfile_64x64``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``common/asap7/iocb_ram_1r1w``
     - 5 of 5 (100.0%)
     - 8 of 8 (100.0%)
   * - ``common/iocb_copy_reg``
     - 3 of 3 (100.0%)
     - 3 of 4 (75.0%)
   * - ``common/iocb_fifo``
     - 4 of 4 (100.0%)
     - 14 of 14 (100.0%)
   * - ``common/iocb_free_list``
     - 2 of 2 (100.0%)
     - 6 of 6 (100.0%)
   * - ``common/iocb_onehot_encoder``
     - 2 of 2 (100.0%)
     - none
   * - ``common/iocb_popcount``
     - 3 of 3 (100.0%)
     - 4 of 4 (100.0%)
   * - ``common/iocb_priority_picker``
     - 8 of 8 (100.0%)
     - 2 of 2 (100.0%)
   * - ``common/iocb_ram_1r1w``
     - 3 of 3 (100.0%)
     - 6 of 6 (100.0%)
   * - ``common/iocb_rr_arbiter``
     - 5 of 5 (100.0%)
     - 8 of 8 (100.0%)
   * - ``common/iocb_rr_picker``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``common/iocb_skid_buffer``
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - ``include/iocb_defs``
     - 1 of 1 (100.0%)
     - none
   * - ``iocb_addr_map``
     - 2 of 2 (100.0%)
     - 4 of 4 (100.0%)
   * - ``iocb_apb_regs``
     - 27 of 27 (100.0%)
     - 28 of 28 (100.0%)
   * - ``iocb_axi_front``
     - 3 of 3 (100.0%)
     - 34 of 34 (100.0%)
   * - ``iocb_axi_front_split``
     - 16 of 16 (100.0%)
     - 82 of 82 (100.0%)
   * - ``iocb_axi_front_wdata``
     - 5 of 5 (100.0%)
     - 16 of 16 (100.0%)
   * - ``iocb_error_unit``
     - 14 of 14 (100.0%)
     - 20 of 20 (100.0%)
   * - ``iocb_fabric_port``
     - 7 of 7 (100.0%)
     - 14 of 14 (100.0%)
   * - ``iocb_fabric_port_credits``
     - 11 of 11 (100.0%)
     - 16 of 16 (100.0%)
   * - ``iocb_fabric_port_dispatch``
     - 4 of 4 (100.0%)
     - 10 of 10 (100.0%)
   * - ``iocb_fabric_port_pending``
     - 10 of 10 (100.0%)
     - 20 of 20 (100.0%)
   * - ``iocb_fabric_port_retry``
     - 3 of 3 (100.0%)
     - 18 of 18 (100.0%)
   * - ``iocb_maint_atomic``
     - 19 of 20 (95.0%)
     - 45 of 46 (97.8%)
   * - ``iocb_order_table``
     - 24 of 24 (100.0%)
     - 28 of 28 (100.0%)
   * - ``iocb_order_table_heads``
     - 2 of 2 (100.0%)
     - none
   * - ``iocb_order_table_read_entry``
     - 4 of 4 (100.0%)
     - 26 of 26 (100.0%)
   * - ``iocb_order_table_reads``
     - 6 of 6 (100.0%)
     - 52 of 52 (100.0%)
   * - ``iocb_order_table_rows``
     - 6 of 6 (100.0%)
     - none
   * - ``iocb_order_table_write_entry``
     - 19 of 19 (100.0%)
     - 50 of 50 (100.0%)
   * - ``iocb_read_tracker``
     - 14 of 14 (100.0%)
     - 18 of 18 (100.0%)
   * - ``iocb_read_tracker_entry``
     - 23 of 23 (100.0%)
     - 48 of 48 (100.0%)
   * - ``iocb_read_tracker_report``
     - 11 of 11 (100.0%)
     - 11 of 12 (91.7%)
   * - ``iocb_resp_rob``
     - 1 of 1 (100.0%)
     - 2 of 2 (100.0%)
   * - ``iocb_resp_rob_bresp``
     - 17 of 17 (100.0%)
     - 12 of 12 (100.0%)
   * - ``iocb_resp_rob_rbeat``
     - 17 of 17 (100.0%)
     - 16 of 16 (100.0%)
   * - ``iocb_resp_rob_rlist``
     - 26 of 26 (100.0%)
     - 38 of 38 (100.0%)
   * - ``iocb_snoop_engine``
     - 16 of 16 (100.0%)
     - 32 of 32 (100.0%)
   * - ``iocb_write_tracker``
     - 11 of 11 (100.0%)
     - 16 of 16 (100.0%)
   * - ``iocb_write_tracker_ack``
     - 4 of 4 (100.0%)
     - 6 of 6 (100.0%)
   * - ``iocb_write_tracker_commit``
     - 6 of 6 (100.0%)
     - 42 of 42 (100.0%)
   * - ``iocb_write_tracker_entry``
     - 28 of 28 (100.0%)
     - 51 of 56 (91.1%)
   * - ``iocb_write_tracker_report``
     - 12 of 12 (100.0%)
     - 6 of 6 (100.0%)
   * - ``iocb_write_tracker_request``
     - 5 of 5 (100.0%)
     - 6 of 6 (100.0%)
   * - ``iocb_write_tracker_select``
     - 7 of 7 (100.0%)
     - 4 of 4 (100.0%)
   * - ``iocb_write_tracker_writeback``
     - 4 of 4 (100.0%)
     - 8 of 8 (100.0%)
   * - Total
     - 430 of 431 (99.8%)
     - 848 of 856 (99.1%)

The points never hit are the ``else`` arm at line 21 of ``iocb_copy_reg``,
the ``if`` at line 253 and the ``else if`` line 177 of ``iocb_maint_atomic``,
the ``else`` arm at line 199 of ``iocb_read_tracker_report``, and five arms
of the conditional operators at lines 365 to 367 of
``iocb_write_tracker_entry``. ``make coverage`` lists them by file and line.
``iocb_copy_reg`` is the one unit below 80% of its branch points (3 of 4),
because no copy register with a reset was seen without its load asserted
in any test, so the arm that holds the value is never taken. We did not
check whether every such copy is loaded in every cycle by design.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in
``dv/assert/iocb_cover_top.sv``, bound into ``iocb_top``, and in
``dv/assert/iocb_cover_entries.sv``, bound into every write and read tracker
entry. ``make coverage`` prints the count of each and fails if one is never hit. A cover point
counts only after the first reset has ended.

* The corner cases of the requirements: a snoop releases a granted write while
  an older write of the bridge still waits for its grant, a run of 128 grants
  in exact reverse order of their requests, a partial line write completing
  behind a full write of the same ID to the same line that is still in its
  tracker, a RETRY to the oldest write tracker in use, and poisoned read data
  arriving for an ID whose R burst is open.
* Each of the ten error types captured in the log, and a new error captured in
  the cycle of a log clear.
* Every fabric opcode in its direction: READ_WATCHED, READ_ONCE, READ_DEVICE,
  CLEAN and INVALIDATE on the read request lane, OWN_NODATA and OWN_DATA on the
  write request lane, WB_FULL, WB_PARTIAL and ATOMIC on data out, SNOOP_INVALID,
  SNOOP_RELEASED and GRANT_ACK on response out, both snoop opcodes, GRANT,
  RETRY, CREDIT_GRANT and COMPLETION on response in, and READ_DATA, GRANT_DATA
  and ATOMIC_RESULT on data in.
* RETRY on each lane, and a CREDIT_GRANT that arrives before the RETRY of its
  transaction.
* Snoop outcomes. Hold, release and miss for each snoop opcode, and a commit
  in the decision cycle. Hold and release meet only a granted tracker, so a
  miss is covered against a tracker of the line in FILL, ASK, SENT, RETRIED,
  RESEND and DRAIN, and against no tracker at all. A released write that
  asks again and is granted again.
* Replay marks by an invalidating snoop and by a release, and a replay sent
  after a snoop mark and after the bridge's own commit to the line.
* A WRAP read that visits its first line twice, narrow reads and writes, and
  INCR reads and writes that end at a 4 KB boundary.
* Commits from the held queue, by chain successor and by the full pick, a full
  write-back queue, and a write-back on a reserved credit.
* Four barriers outstanding with the AW of a fifth waiting, and device reads
  and writes interleaved in both orders.
* Each atomic opcode at each size: add and swap at 4 and 8 bytes,
  compare-and-swap at 4, 8 and 16 bytes.
* Every write tracker and every read tracker in use at once, at each of the
  small, mid and full builds, and the B and R burst tables full.
* A timeout of a write tracker, of a read and of an atomic.
* A reset with a write tracker in FILL, ASK, SENT, GRANTED and DRAIN, and with
  a read tracker in WAIT, PENDING and DONE.
* A line allocation that reaches the R list through its register in the
  cycle the older burst of its ID starts, and one that reaches a beat stage
  waiting for it (``iocb_resp_rob_checker``). The second is hit by
  top_stress_small and the peripheral tests, not by top_read_line_stage.

The snoop engine checker adds a hold, a release, a mark, ``SNOOP_DEPTH``
snoops inside and a stalled snoop response. The maintenance unit checker adds
a device write and a device read that reach the head of the device order in
the cycle the previous device access completes.

A cover point that no test hits yet is listed in ``dv/coverage_exclusions``
with its reason. It is reported as KNOWN and does not fail the target, in the
way a test in ``dv/known_issues.list`` does not fail ``make test``. These are
listed now:

* ``snoop_miss_drain``. The cover masks the snoop engine's write hits with
  ``wt_busy``, which drops at retire, before the write-back leaves. A tracker
  in DRAIN is therefore never counted. ``top_snoop_drain`` snoops a line whose
  write-back has arrived while its GRANT_ACK waits, and that snoop is counted
  under ``snoop_miss_no_tracker``.
* ``writeback_queue_full``. A normal write-back is started only with an
  unreserved data credit for it, held write-backs ahead of it leave on
  reserved credits, and both queues drain in commit order at one message per
  cycle. We found no way for the home to stall the normal queue from the
  ports.
* ``mark_by_release``, a snoop that releases a write and marks a watched
  read. A write is released only while it may not commit, and such a write
  asks for ownership only after every older read of its line has passed its
  ordering point, while younger reads of the line wait for its commit. So no
  read of the released write's line is watched. The snoop engine still marks
  on a release, as the Interface specification says, and nothing reaches
  that case from the ports.

Periphery at the top level
--------------------------

These tests drive the address map, maintenance operations, device order,
barriers, timeouts, the link, the error unit and the registers through the
ports of ``iocb_top``. Each runs at the small and mid builds unless the
table says otherwise. The reference model keeps the expected count of every
error type, so every test that ends with a count check compares all ten
ERR_COUNT words and INT_STATUS with it.

The reference model and the environment also check, in every top-level
test:

* device accesses reach the home one at a time in order of acceptance, AW
  first in a shared cycle, with the request mask of the line,
* a device write carries its bytes under its mask and zero elsewhere, and its
  B follows its COMPLETION,
* no ownership request or write-back leaves past a barrier with an older
  write still open, and a barrier's B follows every older commit,
* CLEAN and INVALIDATE return zero data with the RRESP of their COMPLETION,
  and a timed-out read returns SLVERR with zero data.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What is checked
   * - top_periph_error_count
     - write timeouts on most write trackers at one tick while three writes
       behind a held head are granted with an error again and again, several
       PROTOCOL errors in one cycle, two in a row on one idle tracker, AW and
       AR local errors in one cycle, and grant errors on every write tracker
       released and granted again many times. Every error must be counted.
       Runs at small, mid and full.
   * - top_periph_error_agree
     - every write tracker times out at one tick, and INT_STATUS and the log
       are cleared as soon as the count rises. With no error after the clear,
       the bit and the log must stay clear. The error unit checker also fails
       any cycle where a count rises without its INT_STATUS bit or the log
       fills without a count. Runs at small and mid.
   * - top_periph_store_forward
     - a read with more lines than read trackers, then 2,500 (mid 3,000)
       writes that complete locally, then the destination AW on the read's
       ID with its W held until the read completes. Nothing may hang.
   * - top_periph_maintenance
     - CLEAN and INVALIDATE behind writes of their stream, with IDO, WRAP,
       narrow and unaligned bursts, completion errors and CPU steals. Each
       request must come after every older write of its stream has been
       written back. The test's own check allows 4 cycles, and the
       maintenance order check of the reference model allows none. A CPU
       read afterwards must see the current line.
   * - top_periph_maintenance_device
     - CLEAN and INVALIDATE into a device region complete with SLVERR and
       reach no fabric channel (small only).
   * - top_periph_device
     - device reads and writes of the same IDs as coherent traffic, with
       completion and read errors.
   * - top_periph_regions
     - four phases of region and CTRL default type settings, overlapping
       regions and a region with base above limit. Every request carries the
       attributes of its region type.
   * - top_periph_barriers
     - random barriers among token writes of eight IDs with CPU observers,
       then six barriers behind a write whose line a CPU holds, each
       followed by a write where the build's write trackers allow (only the
       first at the small build, whose eight write bursts may wait for B).
       Only that
       write may ask for ownership until it commits, no barrier may
       complete, the fifth barrier must be accepted on AW, and a read of
       another ID must complete meanwhile.
   * - top_periph_timeouts
     - a write held for five tick periods logs once, raises ``irq`` and
       commits in order under an observer. A held read returns SLVERR, its
       late data is dropped, and its tracker serves later reads. TIMEOUT 0
       stops the ticks, and only bits 15:0 are kept.
   * - top_periph_registers
     - reset value and access of every register in
       ``dv/tests/cases/iocb_registers.txt``, and PSLVERR with zero data
       outside the map. Runs at small, mid and full.
   * - top_periph_error_log
     - each of the ten error types alone, with ERR_INFO, ERR_ADDR, ERR_TAG,
       the count, INT_STATUS, ``irq`` under INT_MASK and the clears. The log
       keeps the first of two errors.
   * - top_periph_log_clear
     - an unmapped read at a high address, a read data error and a FIXED
       write, each logged with its own type, ID, address and tag. After each
       clear of the log, ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI and ERR_TAG must
       read zero.
   * - top_periph_link
     - no message or credit before link up, STATUS, the initial credits, a
       fall of the link acknowledge logged as PROTOCOL, and three resets in
       mid-traffic after which the home holds no line for the bridge.
   * - top_periph_reset
     - resets in mid-traffic with device accesses, barriers and CPU steals,
       then AW, AR and APB in the first cycle after each. Runs at small, mid
       and full.
   * - top_clear_window
     - an unmapped AR whose error reaches the error unit in cycle t, with a
       write-one-to-clear of INT_STATUS, and in a second sweep of the log
       through ERR_INFO bit 31, in access phase A. We take t as three cycles
       before ``irq`` rises, because INT_STATUS changes two cycles after the
       error reaches the unit and ``irq`` follows one cycle later. The error
       must keep its INT_STATUS bit, or stay logged with its type and ID in
       place of an older UNSUPPORTED error, when A is at most t + 1, and be
       gone when A is t + 2 or later. The sweep must place A at t - 1 to
       t + 2 at least.
   * - top_invalidate_copies
     - both CPUs keep clean copies of one to four lines, which their next
       reads must hit, or one CPU keeps a line dirty. After the last R beat
       of an INVALIDATE of the lines, which follows an older write of its
       stream in half of the rounds, every CPU read must miss and no line may
       be dirty in a CPU.
   * - top_invalidate_attributes
     - as top_invalidate_copies, with the INVALIDATE carrying NOSNOOP in a
       coherent region, NONCOHERENT in a non-coherent region, both, or
       NONCOHERENT from the default type. Each line must be requested once,
       with those attributes and no DEVICE bit, and no beat of a line may be
       valid before its COMPLETION. At the last R beat the home must list no
       CPU copy and no dirty line, and every CPU read afterwards must miss.
       Every fourth round sends CLEAN instead, whose dirty lines must be
       collected by then.
   * - top_reset_held_snoop
     - the home gives one data credit above the reserve and returns none, so
       granted stream heads stay granted. A CPU steal snoops one of them and
       reset follows zero to three cycles later. The test counts a reset
       when the snoop's line was granted and no answer or write-back of it had
       left before reset, and fails with fewer than four of eight. After
       each reset, traffic and steals of the same lines must complete and the
       home must hold every written line as a committed prefix.
   * - top_snoop_retried
     - a write is answered RETRY and its CREDIT_GRANT is held while the home
       snoops the line with SNP_INVALIDATE. The answer must be
       SNOOP_INVALID, the write must be sent again on its own transaction ID
       with ``allow_retry`` low once the CREDIT_GRANT arrives, and a younger
       write of the same ID must commit after it. Both lines are read back
       against the reference model. Four rounds, at small and mid.
   * - top_snoop_resend
     - the same, with the snoop placed from two cycles before to five cycles
       after the release of the CREDIT_GRANT, one offset in each of eight
       rounds, so that one of them meets the tracker before its resend
       leaves. Runs at small and mid.
   * - top_snoop_drain
     - the home returns no response credit until the bridge is down to the
       ``SNOOP_DEPTH`` reserve, so the GRANT_ACK of a write waits after its
       write-back has arrived. A snoop of the line must be answered
       SNOOP_INVALID, and the GRANT_ACK must follow once credits come back.
       Runs at small and mid.
   * - top_ack_backlog
     - the home gives one response credit above the ``SNOOP_DEPTH`` reserve
       and returns each one after 40 cycles, and one stream writes twice as
       many full lines as there are write trackers. When AXI goes quiet, at
       least half of the write trackers must still hold a grant whose
       GRANT_ACK has not arrived, and every one must arrive before the end
       of the test. Runs at small and mid.
   * - top_meet_snoop_grant
     - the home sends SNP_INVALIDATE of a line from three cycles before the
       GRANT of its write to eight after it, with and without an older
       write of the same ID still ungranted, and with the bridge down to its
       reserved data credits so that the write cannot commit before the
       snoop. A snoop before the grant must
       miss, and the grant then comes one to three cycles after the answer,
       as H5 allows no earlier. After the grant the snoop waits for the
       GRANT_ACK (H3), so the sweep starts at the first cycle after it. The
       answer must be SNOOP_RELEASED behind the older write and SNOOP_INVALID
       otherwise, within 24 cycles, and a released write must ask again and
       be granted again before its write-back. A held write must leave its
       write-back after the snoop and within 24 cycles of it. Runs at small
       and mid.
   * - top_meet_snoop_commit
     - a granted write waits for an older write of its ID, and the older
       one is granted so that it commits one cycle before, in or one cycle
       after the arrival of a snoop of the younger line. The grant time is
       corrected from the measured grant-to-write-back delay until each
       offset is met. Hold and release are both allowed near the commit
       (the reference model judges a release), a snoop after the younger
       write-back must miss, a held snoop's write-back must leave within 24
       cycles, and a released write must be granted again. Full and partial
       younger writes, at small, mid and full.
   * - top_meet_tracker_refill
     - every write tracker waits for a grant and four more AWs are offered.
       None may be taken, and once the first write commits and gets B the
       first waiting AW must be taken in the cycle of that B handshake or
       the next. The same for read trackers, read data, RLAST and AR. A
       second round stops B or R for 30 cycles after the commit or the data.
       Runs at small and mid.
   * - top_meet_retry_grant
     - the RETRY of one write meets the GRANT_DATA of another from two
       cycles before to two after. Then a RETRY is followed by its
       CREDIT_GRANT ahead of it, one or two cycles after it, and the home
       grants the resend in the next cycle. The resend must keep its
       transaction ID and opcode with ``allow_retry`` low, and both writes
       must be written back once. Runs at small, mid and full.
   * - top_meet_read_commit
     - a read of a line is taken on AR one cycle before, in or one cycle
       after the write-back of a write of that line accepted earlier, of the
       same or another ID. The read must return the write's bytes. Then a
       watched read waits for an older write of its ID to another line, and
       a younger write of another ID to the read's line commits two or one
       cycles before or after that older write (both write-backs cannot
       share a cycle). A commit before the ordering point must be seen,
       through one READ_ONCE sent no earlier than the ordering point. Runs
       at small and mid.
   * - top_meet_device_retire
     - a device write or an atomic of ID 1 completes one cycle before, in or
       one cycle after the commit of a relaxed write of ID 1. A younger
       ordered write of ID 1 must commit after both. Runs at small, mid and
       full.
   * - top_error_registers
     - clean traffic through a programmed coherent region leaves every count,
       INT_STATUS and the log at zero. Then one unmapped write, further
       unmapped and refused bursts, one poisoned read line and one grant
       error, each checked in ERR_COUNT, INT_STATUS and the log, with the
       clears between them (small only).

The meeting tests (``top_meet_*``) were each run once at the small build in
a scratch copy of the testbench with one expectation or stimulus broken, and
each failed: a snoop after the grant behind an older write expected as a
miss, a snoop before the older commit required to be released, a resend
required to keep ``allow_retry`` high, the home answering reads of the
written line with its data from before the write, and the younger ordered
write required to commit before the device answer. ``top_meet_tracker_refill``
fails on the design itself.

Formal proofs
-------------

``make formal`` proves properties of the RTL with SymbiYosys. Each proof
runs on a proof top in ``dv/formal`` that holds the unit carrying the
property, at 4 write and 4 read trackers, 48-bit addresses and
``SNOOP_DEPTH`` 8. The inputs of the proof top are free except for the
assumptions listed below, and the proof starts with one reset cycle and is
never reset again. Line data, the byte enables of the ownership buffer and
the home table are held at zero where the proof top says so, because no
proved property reads them.

Each proved property is a single-expression concurrent assertion in a
checker of ``dv/assert``. The same checker is bound in every Verilator test
that builds its unit, so the simulations check the same text. The snoop
checkers are bound at ``iocb_top``, because the snoop answer depends on the
fabric port and the snoop engine together, and the proof top binds them in
the same way.

.. list-table::
   :header-rows: 1
   :widths: 14 22 40 24

   * - Proof
     - Module proved
     - Properties
     - Engine and reach
   * - credits
     - ``iocb_fabric_port`` with ``iocb_snoop_engine``
     - no outbound message without a credit, no outbound counter below zero
       or past 255, no more than 16 response-in and data-in credits owed
       (``iocb_credit_checker``)
     - smtbmc yices, k-induction, unbounded
   * - snoops
     - the same
     - snoop credits with the home, inside the bridge and owed back add up
       to ``SNOOP_DEPTH``, the response credits in hand cover every snoop
       given a credit, every snoop is answered within 24 cycles, committed
       parked snoops are answered oldest first
       (``iocb_snoop_count_checker``, ``iocb_snoop_answer_checker``), and a
       write is held at most once before its commit (``hold_once``)
     - smtbmc yices, k-induction, unbounded
   * - holds
     - the same
     - ``hold_once`` alone, with the rule that a held write commits within
       12 cycles removed
     - smtbmc yices, k-induction, unbounded
   * - commit
     - ``iocb_write_tracker_commit``
     - a write commits only while granted and never in the cycle of its
       release, is never releasable while it may commit, commits within
       ``WRITE_TRACKERS`` + 2 cycles in which it may commit and no held or
       device write takes the port, and a held write commits within 12
       cycles in which the reserved path is free
       (``iocb_commit_select_checker``)
     - smtbmc yices, k-induction, unbounded
   * - order
     - ``iocb_order_table``
     - a write without relaxed ordering may commit only when no write
       allocated before it on its list is still live, and a write that
       retires names a chain successor only when it is that successor's one
       live older write of the list or there is none
       (``iocb_commit_order_checker``)
     - smtbmc bitwuzla, k-induction at depth 3, unbounded
   * - readorder
     - ``iocb_order_table``
     - a read tracker is at its ordering point only when every write of its
       list accepted before its AR has retired, a relaxed read or atomic is
       at it in its ``rt_alloc`` cycle (``iocb_read_order_checker``). The
       ordering point is ``rt_alloc_order_point`` in the allocation cycle and
       the cycle after it, and ``rt_order_point`` from then on
     - smtbmc bitwuzla, bounded, depth 8 (depth 12 in
       ``make formal-deep-readorder``)
   * - bresp
     - ``iocb_resp_rob_bresp``
     - B answers only an accepted burst of its ID, each burst once, only
       after every line of the burst is done, and in the order of
       acceptance per ID (``iocb_bresp_checker``)
     - smtbmc yices, k-induction, unbounded
   * - rbeat
     - ``iocb_resp_rob_rbeat``
     - every R beat belongs to a started burst that still owes beats and
       carries its ID, and RLAST is set on exactly the last beat of the
       burst, so a burst that ends has exactly its AxLEN + 1 beats
       (``iocb_rbeat_checker``)
     - smtbmc yices, k-induction, unbounded
   * - owner
     - ``iocb_write_tracker`` with ``iocb_snoop_engine``
     - no two trackers of one line hold it at once, a tracker holds a line
       (granted, or committed with its write-back not yet taken) only
       between a grant and the write-back or release that gives it back, a
       write-back leaves only for a held line and a reserved one only for a
       write that took a hold, a release reaches only a granted write, every
       tracker is allocated only when unused, retires only while live and is
       freed only after its retire, each tracker is in exactly one of the
       free list, the free list head and use, and one B contribution follows
       each retire (``iocb_ownership_checker``)
     - smtbmc yices, k-induction, unbounded
   * - read
     - ``iocb_read_tracker``
     - every read tracker is allocated only when unused and free, by exactly
       the entry that the allocation names, is in exactly one of the free
       list, the free list head and use, is freed only while in use (so at
       most once per allocation) and only after its release, and is released,
       ready or on ``m_rreq`` only while in use (``iocb_read_life_checker``)
     - smtbmc yices, k-induction, unbounded
   * - readprogress
     - ``iocb_read_tracker``
     - every read tracker is freed at most 26 cycles after its allocation
       under the timely environment listed under Progress
       (``iocb_read_progress_checker``)
     - smtbmc yices, k-induction at depth 29, unbounded
   * - ownerprogress
     - ``iocb_write_tracker`` with ``iocb_snoop_engine``
     - a write tracker retires at most 49 cycles after its data is in and
       its predecessors have retired, under the timely environment listed
       under Progress (``iocb_owner_progress_checker``)
     - smtbmc yices, k-induction at depth 15, unbounded

The k-induction proofs use helper assertions. Of the snoops parked on one
write and not yet committed, exactly one took the hold and it is the
oldest, and no parked snoop is older than the commit age of 14 cycles. The
held queue of the commit selection holds exactly the parked
writes, each once, and the registered picks match their indices. These are
in ``dv/formal/iocb_formal_helpers.sv`` and are bound only in the formal
build, because they read memories of the RTL. The same file holds
``hold_once``, which the snoops and holds proofs assert and the commit proof
assumes. The holds proof removes the commit time rule of the port proof, so
the commit proof does not rest on a rule that it shows itself.

The ordering table's commit order closes by k-induction with helper
assertions in ``dv/formal/iocb_formal_order_lists.sv``, which are bound only
in the formal build because they read the list state of the write entries.
They state the ID and ID-and-tag lists against the commit order checker's
record of live writes and their order of allocation.

* The record's order of allocation is a strict total order on the writes
  that are live or whose unlink is pending.
* A linked row is live in the record or is the row whose unlink is pending,
  a live write is linked or was allocated in the cycle before, and its ID,
  tag, IDO and relaxed bits match the record.
* The pending unlink names at most one row, its index and valid bit agree
  with the decoded row, and that row is linked and no longer live.
* A write's predecessor on each list is linked, has the same key, was
  allocated earlier and names the write as its successor, and a successor
  names the write as its predecessor.
* The tail bit of a linked write is set exactly when it has no successor,
  each list key has at most one tail, every older linked write of the key
  is the predecessor or older than it, and a write with a younger write of
  its key has a successor.
* The chain bit kept with a successor matches that successor's IDO and
  relaxed bits.
* The registered eligibility agrees with the entry's own state. A set
  ``wt_may_commit`` belongs to a linked write that is relaxed or has no
  predecessor on the list it waits on, and the chain valid bit and index
  are exactly those that the entry's successor, chain bit, predecessor,
  IDO and relaxed bits give.
* In the link stage, the predecessor that the hit registers, the bypass and
  the step past the pending unlink give on the ID and ID-and-tag lists is
  the youngest linked write of that key other than the one whose unlink is
  pending, and there is one exactly when such a write exists.
* The per-group copies of the pending unlink match ``unlink_valid_reg`` and
  ``unlink_index_reg``, and the write key copies hold the fields of the
  offered write line.
* The proof environment's live, allocated and retired records match those
  of the checkers.

The induction does not depend on stamps. The ``order_bmc`` task of the
same file runs the commit order checker and the helpers as a bounded check
with abc bmc3 to depth 12, and it is the run that the planted faults of this
proof use, because a failing induction step alone is no counterexample.

The read ordering proof is bounded. The read order checker records, when a
read line transfers, the live writes of its list whose stamp is older or
whose age bit is set, and the write allocated in the same cycle if its stamp
is older. The set follows the read through the link stage to its
``rt_alloc``, and a relaxed read or an atomic gets an empty set. A write
tracker allocated again leaves every set. The check of the same checker that
a read reaches its ordering point as soon as its writes have retired
(``order_point_when_clear``) runs in simulation but is removed from the
proof with ``chformal``, because it tripled the time per step.

A k-induction run with helper assertions on the stamps and age bits of the
linked writes and on the wait pointers of the read trackers and of the read
in the link stage did not finish its induction step within 10 minutes at
depth 3, with yices or boolector, so we keep a bounded proof. On the
registered allocation pipeline, abc bmc3 spent 290 s on step 5 alone and
boolector over a minute on step 6, while smtbmc with bitwuzla finishes
depth 7 in about 90 s and depth 8 in about 260 s, so both read ordering
tasks use bitwuzla. The proof top loads its line registers in the reset
cycle, so lines transfer from step 1. Depth 8 (steps 0 to 7) covers reads
that reach ``rt_alloc`` from step 2 behind writes allocated from step 1,
the retire of a write from step 4, the step of a written read entry past
the pending unlink and the registered ordering point after it. F44 first
fails at step 7, which is why we raised the depth from 7. A write tracker
can be allocated again at step 6 at the earliest, so the proof does not
reach the ordering point of a read that waits on such a write. ``make
formal-deep-readorder`` runs the same checker to depth 12, which covers
every write tracker allocated, retired and allocated again at the earliest
the environment allows, with a read taken together with it whose ordering
point shows at step 11. That run is outside CI and has not been run to
completion (see Results).

The planted faults of the read ordering proof run the deep task, which stops
at the first failing step.

The B proof closes by induction with helper assertions on the links of
the table. The checker's record of which waiting burst was accepted before
which is a strict order, the tail of an ID is its youngest waiting burst,
and every other waiting burst links to the next younger burst of its ID.
The helper file also holds the check that each waiting table entry counts
the lines the B checker expects, which the B proof reads.

The R beat proof runs at 64-bit data, 4 read trackers, 4 burst indices and
2-bit IDs, with beat data held at zero. The beats owed by a burst are spread
over the active burst, the output stage and the three-entry output FIFO,
so the proof needs helper assertions, also in the helper file. The owed
count of each burst equals the beats left in the active burst plus its
beats in the output stage and FIFO, the FIFO pointers agree with its count,
and a beat there has RLAST set exactly when the owed count equals its
burst's beats up to and including it. Without them the proof did not close
with abc pdr in 7 minutes, and a bounded run with bitwuzla took minutes per
step past step 12.

The ownership proof runs on ``iocb_formal_owner``, which holds the whole
write tracker and the snoop engine, so that the grant, the commit, the
release and the write-back all lie inside it. The fabric port side is free
and follows the home model listed under Assumptions. The proof top uses
10-bit addresses (16 lines), which is enough for every pattern of equal and
different lines among four trackers, because the trackers and the engine
only compare lines. The bridge sends no snoop answer with data. A held snoop
is answered SNOOP_INVALID and its line leaves as the reserved write-back of
the held write, so the rule for data sent with a snoop answer is the rule
for the reserved write-back.

The checker counts a line as held by a tracker from the GRANT or GRANT_DATA
that the port delivers for it until the port takes its write-back or the
snoop engine decides its release. A tracker believes it holds its line
while it is granted, and after its commit until its write-back has left.
The proof shows that a tracker believes this only while the checker counts
the line as held, that no two trackers of one line believe it at once, and
that the write-back and release of a tracker happen only while it holds the
line. Together these give both halves of exclusive ownership at the
bridge's side: after the write-back or release leaves, the tracker does not
hold the line again before a new grant.

The proof runs k-induction at depth 12. The induction step closes from
depth 4 on, but the base case must reach a fault, and the planted faults of
this proof fail at steps 4 to 13, most of them after a grant and a commit.
A tracker acts on a fabric answer one cycle after the port, because the
write tracker registers the answers per group of trackers, and it asks for
ownership only after its read probe has passed. F19 therefore fails at
step 12 and F16 at step 13, outside the depth, and both are run in the
bounded task ``owner_bmc`` of depth 18. The induction rests on
helper assertions (``iocb_owner_state_checker`` in the helper file) that tie
the checker and the home model to the tracker states. The home model's
records match the tracker states (a request at the home, a retried request,
a device write or atomic on its way), the request register holds a tracker
in its sent state, and each committed write has exactly one write-back in
the read stage or in one of the two output queues until the port takes it.
The home model records an answer in the cycle the port delivers it, so the
helpers count an answer waiting in the write tracker's answer registers
(``group_rsp_valid_reg``, ``group_dat_valid_reg`` and
``group_regrant_valid_reg`` with their lanes and opcode) as taken, and state
that such an answer only meets a tracker in the state that expects it. The
commit selection helpers of the commit proof are bound as well, together
with helpers on the snoop engine. The parked slots are in a strict order
of age, the snoops inside the engine add up to those the home has sent and
not seen answered, and a write is parked in the commit selection exactly
while a parking slot waits on it. The sby script maps the RAMs and queues
to flops before the proof, so that the line data bits, which no property
reads, are dropped as unused. With the data kept, a bounded run of the
whole write tracker took over a minute per step from step 9.

The snoop answer bound is argued in stages, and each stage is an assertion.
A snoop reaches the engine one cycle after the port and is decided in the
next, so an answer entered at the decision is three cycles old a cycle later.
A held write commits within 12 cycles of its hold (an assumption of the port
proof), so every snoop parked on it sees the commit at most 14 cycles old.
The answers of committed parked snoops enter the response queue one per
cycle, oldest parked snoop first. The engine keeps, for each parking slot,
the set of slots parked before it, and ``older_by_age`` ties that set to
the ages in the checker. A parked snoop of age 14 has committed, and any
older one would be older than 14, so it is the oldest committed snoop and
leaves in that cycle (``leaves_by_commit_age``). This is stricter than
``parked_in_time``, which requires each to leave its slot by age 22. Every
snoop inside the bridge holds a response credit, so the queue moves one
place per cycle, and ``answer_on_schedule`` requires an answer's age plus
its distance from the head to stay within 23. It is then on
``m_fab_rsp_valid`` within 24 cycles.

The engine used to answer committed parked snoops lowest slot first. A
bounded run of the snoops task at depth 34 with abc bmc3 on that engine
found a snoop parked in slot 2 whose write committed at age 14 and which
was then passed by nine younger snoops, parked in slots 0 and 1 one per
cycle and each committed in the cycle after its hold. It left its slot at
age 23, so its answer could not reach the port within 24 cycles.
``snoop_engine_directed_small`` repeats this pattern in its
``oldest answer first`` case, which fails on the old engine with answers out
of order.

The read tracker proof runs on ``iocb_formal_read``, which holds the read
tracker alone at 10-bit addresses and 64-bit data. Its allocation, release,
atomic and fabric inputs follow ``iocb_read_home_env`` (see Assumptions),
and the ordering bits, snoop marks, commits, device turns, timeout ticks and
the ready signals of the request lane and the atomic result port are free.
Line data, byte masks, homes and the ID and tag of error reports are held
at zero, and the sby script maps the mask and read data RAMs to flops, so
their bits drop out as unused.

``iocb_read_life_checker`` records for each tracker whether it is in use
(allocated and not yet freed) and whether it has been released since its
allocation. A tracker is freed when its entry raises ``finish``, which
needs the release from the reorder unit and a final answer. The proof shows
the following.

* An allocation names a tracker that is not in use, exactly that entry sees
  the allocation in the next cycle (from the group copies of ``rt_alloc``),
  and the entry is then in its free state (``read_alloc_unused``,
  ``read_alloc_named``, ``read_alloc_free_entry``). With the rule that the
  ordering table allocates the free list head, the tracker taken is the one
  that the free list offered.
* Each tracker is in exactly one of the free list, the free list head and
  use (``read_one_place``).
* A tracker is freed only while in use, so at most once per allocation, and
  only after its release (``read_freed_in_use``,
  ``read_freed_after_release``).
* A release, a ready line and a request on ``m_rreq`` belong only to a
  tracker in use (``read_release_in_use``, ``read_ready_in_use``,
  ``read_request_in_use``).

The induction rests on helpers in ``iocb_read_state_checker``, which read
the entry registers of the four trackers and are bound only in the formal
build. A tracker is in use exactly while its entry is busy or takes the
allocation, and the release record matches the entry's own once the entry
has taken it. A request at the home model is held by a pending entry with
the same retry permission, a request in the request register belongs to a
pending entry that the home has not seen yet (or to the entry taking the
allocation that loaded it), a retried request waits in the retry state, and
an atomic whose ATOMIC message has not left waits in the wait state with
retry off. The allocation checks on the entries are in the same module for
the same reason. The proof closes by k-induction at depth 12, and the
planted faults of this proof fail in the base case at steps 4 to 10.

Progress
~~~~~~~~

The two progress tasks bound the life of a tracker. Each runs on the proof
top of its safety proof with a timely environment added, which bounds every
wait of a tracker on a unit outside the proof. The interface specification
states no latency for the home, the reorder unit or the ordering table, so
the bounds are ours and are kept small to keep the proofs short. A bound of
N cycles means that the event comes at the latest in the Nth cycle of the
wait, counting the first cycle in which the wait is visible. Both tasks
turn the assertions of their safety task into assumptions with
``chformal``, because the safety task proves them under fewer assumptions,
and prove their own properties and helpers.

The read progress task (``readprogress``) proves ``read_freed_in_time`` of
``iocb_read_progress_checker``. Every read tracker is freed (``finish``) at
most 26 cycles after its ``rt_alloc``. A device read counts from the later
of its allocation and the device answer of the last device read allocated
before it, because the device order serves device reads one at a time. The
timely environment (``iocb_read_timely_env``) adds the rules below to those
of the read proof.

.. list-table:: Timely environment of the read progress task
   :header-rows: 1
   :widths: 80 20

   * - Wait
     - Cycles
   * - Answer to a read lane request or ATOMIC message, after it leaves
     - 2
   * - Credit grant after a RETRY
     - 1
   * - ``m_rreq_ready`` and ``m_atomic_done_ready`` while valid
     - 1
   * - ``m_rreq_spare``, at any time
     - 1
   * - ``rt_may_issue`` and ``rt_order_point`` after ``rt_alloc``, and set
       from then on
     - 3
   * - Device turn of the oldest open device read
     - 3
   * - ATOMIC message after ``rt_alloc``
     - 3
   * - Release after ``rt_ready``
     - 2
   * - B of an atomic after its result is taken
     - 2

The environment also keeps timeout ticks at least 256 cycles apart, as
``TIMEOUT`` x 256 does, so no wait bounded here times out. Answers carry no
error code and no poison. Error reports are picked lowest tracker first, and
with error answers allowed an induction counterexample at a bound of 32 held
a report of tracker 3 for up to 12 cycles while trackers 0 to 2 kept
receiving errors. The base case of that run, to depth 35, found no failure. Whether that wait has a bound is open. Allocations use
defined opcodes, no read tracker is allocated in an unmapped region, and no
atomic in a device region.

The bound is the smallest at which the proof closes. At 25 the induction
step fails on a device CLEAN that waits for its turn, is retried and is
sent again behind the requests of the other trackers. A bounded run of
40 steps from reset with the bound at 25 found no counterexample, so the
true worst case may be shorter. The proof runs k-induction at depth 29,
three steps past the bound, so that a failing path of the induction step
must allocate its tracker inside the path. It rests on the helpers of
``iocb_read_progress_helpers``. A pending entry has its request at the home
or in the request register, a retrying entry has a RETRY without its credit
grant, an atomic in WAIT still owes its ATOMIC message, only an atomic holds
a result for the write tracker, an atomic whose result was taken waits for
its B, and the environment's record of open device reads matches the
entries.

The write progress task (``ownerprogress``) proves
``write_retired_in_time`` of ``iocb_owner_progress_checker``. A write
tracker retires at most 60 cycles after the first cycle in which its line's
data is in and the ordering table has set both ``wt_may_request`` and
``wt_may_commit`` for it, which the table does once every older write of its
list and of its line has retired. Device writes and atomics are not
allocated in this task, because their turn and result come from units
outside the proof. The timely environment (``iocb_owner_timely_env``) adds
the rules below to the home model of the owner proof.

.. list-table:: Timely environment of the write progress task
   :header-rows: 1
   :widths: 80 20

   * - Wait
     - Cycles
   * - GRANT, GRANT_DATA or RETRY after the request leaves, counted while no
       other tracker holds the line
     - 3
   * - Credit grant after a RETRY
     - 2
   * - ``m_wreq_ready`` while valid, ``m_wb_ready``, and at least 8 data
       credits in hand
     - 2
   * - Read probe result after the probe leaves on ``wt_probe``, for every
       probe, and the result is a pass while the write is counted
     - 3
   * - Every read accepted before a write has reached the ordering table
       (``wt_reads_in``)
     - 0

The ordering table keeps ``wt_may_request`` and ``wt_may_commit`` of a live
write set once they are set, and gives ``wt_may_request`` to no tracker
while another live tracker of its line has it, asks for the line or holds
it. Snoops, ``m_snprsp_ready``, ``m_ack_ready`` and the chain inputs keep
only the rules of the owner proof.

A write that may commit is never released, so from the start of the count
a tracker passes ASK without a pass, ASK with a pass, SENT, RETRIED, RESEND,
SENT and GRANTED at most once each. The checker bounds each stage and states
that the wait so far is at most the bounds of the stages passed plus the
time in the current one, so the induction needs to reach only the longest
stage, not the whole wait.

===========================  ======  =====================================
Stage                        Cycles  Assertion
===========================  ======  =====================================
ASK without a pass           11      ``write_probe_in_time``
ASK with a pass, or RESEND   7       ``write_request_in_time``
SENT                         11      ``write_answer_in_time``
RETRIED                      3       ``write_regrant_in_time``
GRANTED                      10      ``write_commit_in_time``
===========================  ======  =====================================

The sum over the path ASK, SENT, RETRIED, RESEND, SENT, GRANTED is 60. The
home answers a request only after the write-back of the line's last owner
has left (H4), so ``write_back_in_time`` bounds that write-back to 7 cycles
after its retire, inside the SENT bound. With a request bound of 6 the base
case fails, and with a commit bound of 9 the induction step fails, so we
kept 7 and 10. A bounded run to depth 36 with a single bound of 28 in place
of the stage sum failed at step 33. Its tracker was retried, waited seven
cycles in RESEND behind the requests of the other three trackers and
committed behind two held writes, so the real worst case is at least 29
cycles and the stage sum is not tight. The proof runs k-induction at depth
15. Its helpers state that no tracker is in a device or atomic state, that a
counted tracker is in one of the six states from ASK to GRANTED and has left
ASK once retried, and that the start order queue of the write-back path
holds one entry per queued write-back with its reserved bit and agrees with
its pointers (``iocb_owner_progress_helpers``). A further helper states that
a write has a probe in flight exactly while the probe is in the probe
register, in the environment or in the result copy, and never together with
a pass (``iocb_owner_probe_helpers``).

Neither progress property is bound in the Verilator tests. The testbench's
home model answers after 20 to 40 cycles (up to 180 in the target tests),
holds a request for a line that the bridge owns until its write-back (H4)
and delays credit grants, so its latency exceeds the bounds above and both
properties would fail there for reasons outside the bridge. They are
formal-only.

Assumptions
~~~~~~~~~~~

All assumptions of the safety proofs are in ``dv/formal/iocb_formal_env.sv``. The home and link
assumptions of the port proof encode H1 and H9 only.

* Link (H1). ``m_fab_link_ack`` rises only after a cycle with
  ``m_fab_link_req`` high, and stays high while ``m_fab_link_req`` is high.
* Inbound credits (H1, H9). The home sends a snoop, response or data message
  only while the link is up and while it holds a credit of that channel,
  counted from the cycle after each credit pulse.
* Write tracker seen by the port proof. A reserved write-back is sent only
  for a write that held a snoop, and a held write commits within 12 cycles of
  its hold. The second rule is stated on the age of every parked snoop whose
  write has not committed, which is safe because a snoop parked behind the
  holding snoop is younger. The commit selection proof shows the rule for
  the cycles in which the reserved path is free. The owner proof shows the
  first rule for each write (``reserved_after_hold``), which implies the
  count that the port proof assumes.
* Commit selection proof. No write is granted in the first cycle after
  reset. A write stays granted until it commits or is released, is not
  granted again within 5 cycles of its commit, and keeps ``may_commit``
  until it commits once it has it. The snoop engine releases only a
  releasable write and holds only a holdable one, never both in one cycle,
  and holds a write at most once before its commit (``hold_once`` of the
  holds proof). A device write is never granted.
* Ordering table proof. The proof top offers each line from a line register
  and drives the key ports from the inputs that the register takes at the
  next edge, as the splitters do, so the key copies always hold the offered
  line. A write tracker retires once per allocation and not within two
  cycles of its allocation (a retire always follows an answer from the
  fabric, several cycles later), and comes back to the free list no earlier
  than two cycles after its retire. In the commit order proof a write
  retires only while ``wt_may_commit`` is set or as the chain successor of
  the write retired in the cycle before (``retire_eligible``), because the
  write tracker commits nothing else. The read ordering proof removes this
  assumption with ``chformal`` and retires any live write. Tags take four
  values, which is enough for every pattern of equal and different tags
  among four trackers, because the table only compares them.
* Ordering table proof, stamps. The read frontier starts at any value and
  moves up by at most one per cycle. A read line in its line register
  carries a stamp from the frontier to three above it, and a write line a
  stamp from two below the frontier to three above it, each channel in stamp
  order. This holds at the ports because the front end holds at most four AR
  bursts that have not handed over all of their lines (active, two queued,
  input), an AW carries the number of the last AR accepted before it and is
  raised to one below the frontier while it waits (one cycle after the
  frontier moves), and each channel hands over its lines in order of
  acceptance. ``iocb_stamp_window_checker`` asserts the same rules at
  ``iocb_top`` in every top-level test, and ``top_random_small``,
  ``top_random_mid``, ``top_smoke_small`` and the seven ``top_sweep_*_small``
  tests pass with them. It is not bound in the ordering table's unit tests,
  whose stimulus moves the frontier by several ARs at once.
* B proof. Each line of an accepted burst reports its done once, and the
  done of a barrier is counted as its single line.
* R beat proof. A burst index is started again only after every R beat of
  its previous burst has been sent, because the read list frees the index
  at the handshake of the last beat.
* Ownership proof (``iocb_owner_home_env``). The home answers each request
  of a write tracker once (H2), with GRANT only for OWN_NODATA, GRANT_DATA
  only for OWN_DATA, RETRY only for a request sent with ``allow_retry``
  high and COMPLETION only for a device write, and sends a credit grant only
  to a retried request. It grants a line only while no other tracker holds
  it (H4, H5). The model counts a line as given back when the release is
  decided, which is earlier than the home learns of it from SNOOP_RELEASED,
  so the model allows every grant that a real home can send. The home
  sends a snoop only while fewer than ``SNOOP_DEPTH`` of its snoops are
  unanswered, which the snoop credits guarantee (H9 and the reserve rule).
  The ordering table allocates only the head of the free list, the front
  end reports the last beat of each line once and never allocates an
  atomic in a device region (it answers it with SLVERR), and an atomic
  result comes only for an ATOMIC message that has left, once. No
  assumption restricts the order or timing of grants, retries, snoops,
  commits (``wt_may_commit`` and the chain inputs are free) or the port's
  ready signals. The read probe results (``rt_probe_*``) and
  ``wt_reads_in`` are free too.
* Read tracker proof (``iocb_read_home_env``). The ordering table allocates
  only the head of the read free list, with ``rt_alloc_index`` equal to
  ``rt_free_index`` (Allocation in the architecture notes). The reorder unit
  releases a tracker only while its line is ready and once per allocation,
  because it learns of each line once from ``rt_alloc`` and releases it
  after the line's last beat has been read. The write tracker sends an
  atomic's ATOMIC message once per allocation and not in the cycle of the
  read allocation or the next, which the entry needs to take it. The
  ATOMIC message leaves from the write-back path several registers after
  ``wt_alloc``, and the read allocation of an atomic comes one cycle after
  ``wt_alloc``. The home answers each read lane
  request and each ATOMIC message once (H2), with data for a read or an
  atomic, COMPLETION for CLEAN and INVALIDATE and RETRY only for a request
  sent with ``allow_retry`` high, and the fabric port passes on a credit
  grant only to a retried request. The fields of an allocation, the ordering
  bits (``rt_alloc_may_issue``, ``rt_alloc_order_point``, ``rt_may_issue``,
  ``rt_order_point``),
  snoop marks, commits, device turns, timeout ticks, the B handshake of an
  atomic, the ready signals, the write probes and the link stage read
  (``wt_probe_*``, ``rt_link_*``) and the pending ARs
  (``ar_pending_*``) are free, except that ``m_rreq_spare``
  comes only with ``m_rreq_ready`` and keeps ``m_rreq_ready`` high in the
  next cycle, as two credits in hand do.

* Progress tasks. The timely environments and the rules of the ordering
  table listed under Progress, in ``dv/formal/iocb_formal_read_progress.sv``
  and ``dv/formal/iocb_formal_owner_progress.sv``. They apply only to the
  progress tasks.

No assumption restricts the order of grants, retries, credit grants or
snoops, or a snoop in the cycle of a grant. The home may send a second snoop
of a line while the first is unanswered.

Planted faults
~~~~~~~~~~~~~~

``dv/formal/faults.tsv`` holds deliberate one-line faults. Each is applied to
a copy of the tree, and its row passes only if its proof then fails on an
assertion. A fault whose proof still passes, or ends undecided, fails
``make formal``.

F43 to F45 replace F08, F41 and F42, whose lines left the RTL with the
registered allocation pipeline of the ordering table. Each makes the same
change on the line that now holds the rule: the wait list of
``may_commit_reg`` (F43), the unlink compare of the read entry's wait
pointer (F44) and the relaxed bit loaded at allocation (F45).

.. list-table::
   :header-rows: 1
   :widths: 8 18 50 24

   * - Fault
     - Proof
     - Change
     - Caught by
   * - F01
     - credits
     - the read lane is ready without a credit
     - ``rreq_send_credited``
   * - F02
     - snoops
     - a parking slot is never freed
     - ``snoop_credits_conserved``
   * - F03
     - snoops
     - GRANT_ACK may use the reserved response credits
     - ``responses_covered``
   * - F04
     - snoops
     - the stage-two answer skips a response queue slot
     - ``queue_count_matches``
   * - F05
     - commit
     - every granted write is releasable
     - ``committable_not_releasable``
   * - F06
     - commit
     - a chain successor commits without being granted
     - ``commit_only_granted``
   * - F07
     - commit
     - the registered pick is never valid
     - ``commits_in_time``
   * - F09
     - bresp
     - every burst heads its ID
     - ``table_matches``
   * - F10
     - bresp
     - a burst counts as done with one line left
     - ``b_after_every_line``
   * - F11
     - snoops
     - a snoop parked behind a held one holds the write again
     - ``hold_once``
   * - F12
     - snoops
     - committed parked snoops are answered lowest slot first
     - ``answer_oldest_first``
   * - F13
     - snoops
     - a slot that leaves stays in the older set of the other slots
     - ``older_parked``
   * - F14
     - holds
     - the change of F11
     - ``hold_once``
   * - F15
     - rbeat
     - RLAST is also set on a beat that ends a line
     - ``last_matches_owed`` (a helper)
   * - F16
     - owner
     - a committed write forgets its pending write-back after one cycle
     - ``one_write_back_queued``, ``owed_is_pending`` and
       ``owned_is_granted_or_pending`` (helpers)
   * - F17
     - owner
     - a released write stays granted
     - ``held_only_when_owned``
   * - F18
     - owner
     - the snoop engine releases any busy write of the line
     - ``release_while_granted``
   * - F19
     - owner
     - a tracker leaves drain with its write-back or reports pending
     - ``freed_without_ownership``
   * - F20
     - owner
     - the B contribution of a retire repeats in every later cycle
     - ``bdone_per_retire``
   * - F21
     - owner
     - a retire reaches every tracker waiting for the retire port
     - ``live_is_busy`` (a helper)
   * - F30
     - read
     - a read tracker is freed at its final answer without waiting for its
       release
     - ``read_freed_after_release``
   * - F31
     - read
     - an allocation keeps the release of the tracker's previous line
     - ``read_released_matches`` (a helper)
   * - F32
     - read
     - the free list keeps its head after an allocation that goes straight
       to the request register
     - ``read_one_place``
   * - F33
     - read
     - an entry never learns that its allocation went straight to the request
       register
     - ``read_request_pending`` (a helper)
   * - F34
     - read
     - the group copy of an allocation repeats in every later cycle
     - ``read_alloc_named``, ``read_alloc_free_entry``
   * - F50
     - readprogress
     - an atomic's result stays pending after the write tracker takes it, so
       its read tracker is never freed
     - ``read_freed_in_time``
   * - F51
     - ownerprogress
     - the round-robin picker no longer moves past its last grant, so it
       always favours the lowest requesting tracker
     - ``write_request_in_time``
   * - F40
     - order
     - the predecessor of a leaving tail does not become the tail
     - ``tail_last`` (a helper)
   * - F43
     - order
     - a write without IDO waits on its ID-and-tag list
     - ``commit_in_list_order``
   * - F44
     - readorder
     - a read steps its wait pointer on every unlink
     - ``order_point_after_writes``
   * - F45
     - readorder
     - every read counts as relaxed once its entry is written
     - ``order_point_after_writes``

Results
~~~~~~~

In the ``.ci/run`` at commit 3b4f3b2, ``make formal`` passed all 12 proofs and
caught all 31 planted faults. The table and times below come from earlier
runs, some of them of single proofs.

``make -j3 formal`` took about 640 s of wall time on 8 cores shared with
other jobs (load average 20 to 30). Each proof has a time-out, 1,800 s for
the two proofs of the ordering table, 600 s for the owner proof and 420 s
for the others, and a time-out fails it.

==============  ======  ==========  ======
Proof           Result  Reach       Time
==============  ======  ==========  ======
credits         pass    unbounded   9 s
snoops          pass    unbounded   134 s
holds           pass    unbounded   18 s
commit          pass    unbounded   58 s
order           pass    unbounded   126 s
bresp           pass    unbounded   15 s
rbeat           pass    unbounded   61 s
owner           pass    unbounded   104 s
readorder       pass    depth 8     264 s
read            pass    unbounded   8 s
readprogress    pass    unbounded   17 s
ownerprogress   pass    unbounded   55 s
==============  ======  ==========  ======

All 21 planted faults of that run were caught, each by the assertion named
in its row, F01 to F15 in 3 s to 29 s and the six faults of the owner proof
in 123 s to 155 s.

The owner row comes from a later run of ``make formal-proof-owner`` alone,
after the write tracker began to register the fabric answers, and its faults
F16 to F21 were run again with ``make formal-fault-<id>`` and caught in 67 s
to 128 s. F17 now also fails the helper ``owned_is_granted_or_pending``.

The order and readorder rows come from a later run on the registered
allocation pipeline of the ordering table, with ``make formal-proof-order``,
``make formal-proof-readorder`` and ``make formal-fault-<id>`` for F40 and
F43 to F45 run alone on the same kind of loaded machine. All four faults
were caught by the assertions named in their rows: F40 in 47 s, F43 in 24 s
(the helper ``commit_from_state`` failed with it), F44 in 59 s at step 7 and
F45 in 13 s. A run of ``make formal-deep-readorder`` on this table passed
steps 0 to 7 in 18 minutes on a loaded machine and was stopped after step 8
had run for more than 30 minutes, so depth 12 is not reached. The CI task
of readorder took 1,128 s in a later run on a machine loaded with
synthesis, layout and other proofs, so its time-out is 30 minutes where the
other proofs have 7 to 10. On the table with the two-step unlink the commit
order proof's induction step took 351 to 594 s with yices and ran past
30 minutes once on a loaded machine, and took 36 s with bitwuzla, so it
runs on bitwuzla with a 30-minute time-out.
Before the port, the depth-12 run on the previous table was stopped after
step 7 had run for 9 minutes, so we expect it to take hours.

With the read probe, ``make formal-proof-<name>`` passed owner (68 s,
unbounded), ownerprogress (305 s, unbounded), read (5 s, unbounded),
readprogress (80 s, unbounded) and readorder (140 s, depth 8), each run
alone or two at a time beside other jobs. ``make formal-fault-<id>`` caught
F16 to F21 in 46 s to 70 s (F16 and F19 in ``owner_bmc``), F30 to F34 in 4 s
to 6 s, F44 in 135 s, F45 in 9 s, F50 in 47 s and F51 in 67 s, each by the
assertions named in its row.

We also ran ``top_smoke_small``, ``top_random_small``, ``top_random_mid``,
``top_read_order_small``, ``order_table_directed_small``,
``order_table_random_small`` and ``order_table_reset_small`` with the
updated read order checker, and all of them pass.
With the previous checker ``top_smoke_small`` failed on
``order_point_when_clear``, because it expected ``rt_order_point`` to show a
retire one cycle after it.

The read proof was added later and run alone with ``make formal-proof-read``
(8 s), and its faults with ``make formal-fault-F30`` to
``make formal-fault-F34``, each caught in 7 s to 12 s by the assertions
named in its row.

The progress tasks were added later still and run alone with ``make
formal-proof-readprogress`` and ``make formal-proof-ownerprogress``, first
on a machine with a load average between 11 and 20 (46 s and, with the stage
bounds then in place, 154 s) and last near 8 (17 s and 55 s, the times in
the table). ``make formal-proof-read`` (2 s) and ``make formal-proof-owner``
(25 s) passed again with the progress tasks in their sby files. ``make
formal-fault-F50`` and ``make formal-fault-F51`` caught their faults by the
assertions named in their rows, F50 in 19 s and F51 in 22 s. Each runs the
bounded task ``progress_bmc`` of its sby file, at depth 40 for the read and
24 for the write, because the base case of the proof ends before a tracker
counted in the first cycles can pass its bound. On the proof task alone the
induction step fails and the run ends undecided.

``iocb_ownership_checker`` is bound in every test that builds the write
tracker, and ``iocb_ownership_sva`` states the same rules as implications
beside it, so every top-level test and every write tracker unit test runs
both. ``iocb_read_life_sva`` states the life of a read tracker in the same
way for every test that builds the read tracker: it is allocated only when
unused, released once per allocation, freed only after its release, and it
is in exactly one of the free list, the free list head and use, and it is
ready or on ``m_rreq`` only while in use. ``iocb_read_life_checker``, bound
beside it in the same tests, holds the single-expression form of these
rules that the read proof proves.

The B and R proofs cover part of the rule that every line of a burst gets
exactly one B contribution or one set of R beats. The ownership proof
shows that a write tracker is allocated only when unused, retires at most
once per allocation and is freed only after its retire, and that exactly
one B contribution (``wt_bdone_valid``) follows each retire. The B proof
assumes that each line reports its done once and shows that B then follows
every line of its burst, once. That each line of a burst gets its own
tracker is not proved. The write progress task shows that an ordinary
write retires within a bound once its data is in and its predecessors have
retired, under the timely environment listed under Progress. For
reads, the R beat proof shows that a started burst sends exactly its
AxLEN + 1 beats with RLAST on the last, assuming that a burst index is
started again only after its last beat. The read proof shows that a read
tracker is freed at most once per allocation and only after its release,
and the read progress task that it is freed within 26 cycles of its
allocation under the timely environment. The read ordering point is
bounded at depth 8 (steps 0 to 7).

Gate-level checks
-----------------

``make gate`` runs two checks on the synthesized netlist of the small build
(``make synth-small``), outside CI.

* ``gate-test`` runs ``top_random_small`` at its seed from ``dv/tests.list``
  with the netlist in place of the RTL. Yosys reads the platform's Liberty
  files for the cell functions and the register-file models, flattens the
  netlist and declares the build's parameters on it, so that the testbench
  and its two port checkers (``iocb_top_checker`` and
  ``iocb_fabric_checker``) bind unchanged. The bound checkers of
  ``dv/assert/iocb_assert.f`` and the cover points of
  ``dv/assert/iocb_cover_top.sv`` name RTL internals and are left out. The
  run uses the same Verilator options and random initial state as
  ``make test``.
* ``gate-reset`` builds ``dv/gate/iocb_gate_reset_tb.v`` in Icarus with the
  netlist and the platform's RVT cell models, so every flop starts at X. The
  test fails unless a registered output is still X before the first clock
  edge. It holds ``rst_n`` low for 8 cycles, with every input known and every
  valid low, and checks that the outputs listed under Reset in the interface
  specification are known and low from the first edge. It then releases
  reset, answers the link request as a home would, and checks for 64 idle
  cycles and through a read of every word offset of the APB map that every
  valid, ready, credit, link, interrupt and APB output is known.

The results below are from the hierarchical small-build netlist of commit
034a079, with 106,219 cells and 26 register-file macros, read by Yosys's own
Verilog front end and mapped with the ABC speed script (+496.7 ps before
placement). On an earlier netlist mapped with the ABC area script, the
Verilator build and run took 15 minutes and 3.3 GB and the Icarus run about
6 minutes, on a machine shared with other jobs. No run time was recorded for
this one.

.. list-table:: Gate-level results, small build
   :header-rows: 1

   * - Check
     - Result
     - Measured by
   * - ``top_random_small``, seed 3, on the netlist
     - PASS (11,335 cycles)
     - ``make gate-test``
   * - Control outputs known and reset values from X
     - PASS (2,121 cycles)
     - ``make gate-reset``

Faults aimed at by the newer directed tests
-------------------------------------------

Each test below is aimed at one fault. We showed that it can see the fault
by breaking its expectation or its stimulus in a scratch copy of the tree,
never in the product, and running it once at the small build with its seed
from ``dv/tests.list``. Every run failed, with the message given.

==========================  ===============================  ===============================  ===================================
Test                        Fault aimed at                   Broken in the copy               Failure seen
==========================  ===============================  ===============================  ===================================
top_burst_order             a later line of a burst commits  the model demands that no line   the first write-back of a burst
                            before an earlier one            commits before a later line      (cycle 229)
top_invalidate_copies       INVALIDATE leaves a CPU copy     the test sends CLEAN instead     a CPU hits its copy after the R
top_clear_window            the error loses to a clear in    the window is one cycle shorter  an error one cycle before the clear
                            its window                                                        is kept
top_maintenance_order       CLEAN or INVALIDATE leaves       the model demands 4 cycles       a request in the cycle of the older
                            before an older commit           after the last older commit      write-back
top_reset_held_snoop        no reset meets a held snoop      reset 40 cycles after the snoop  0 of 8 resets with a held snoop
top_read_device_order       R data before an older device    the COMPLETION counts 1,000      R data before its ordering point
                            write has completed              cycles late
top_atomic_cpu_writers      the old value is taken at the    the model keeps the old value    the ATOMIC_RESULT disagrees with
                            AW's acceptance                  estimated at acceptance          the model
top_atomic_aw_poison        AW poison reaches the R beat of  the test expects RUSER set       RUSER 0 on the R beat of the first
                            a clean result                   after a clean result             poisoned atomic
top_invalidate_attributes   NOSNOOP or NONCOHERENT spares    the home keeps CPU copies on an  CPU copies listed at the R of
                            CPU copies                       INVALIDATE with either bit       round 0
top_read_error_order        an error line leaves R before    the ordered reads of the first   RVALID in cycle 58 with the older
                            its ordering point               case are sent relaxed            write-back in cycle 98
==========================  ===============================  ===============================  ===================================

Not covered yet
---------------

* The read tracker and the reorder unit have no testbench of their own, and
  the common round-robin picker (``iocb_rr_picker``) is exercised only
  through the units that use it.
* M06 and M07 of the mutant table are waived and M12 is proved equivalent.
  The table holds the 30 rows of the requirements, but 18 of them are in
  control logic, not half, because a draw of one row always takes a control
  line, and most rows that replaced lines which had gone were drawn one at a
  time. The lines of M01 and M02 went with the registered allocation
  pipeline, and M35 and M36 were drawn in their place. The line of M35, a
  group copy of the pending unlink, went when the copies became
  ``iocb_copy_reg`` instances, so M35 left the table. M37 was drawn in its
  place from the reorder unit, which had the fewest rows for its share of
  the eligible lines. M37 lets the R beat generator take the next line's
  read tracker whenever one is linked, not only where the burst crosses
  into that line. top_random_small catches it when R data of a four-line
  burst matches no version of its line (cycle 75), and the cycle watchdog
  also expires later in that run. M04
  changes the reset value of a compare register, which the pipeline masks
  in the first cycle after reset, and order_table_random_small catches it
  with the check that a compare hit is registered only for a row that was
  live (``iocb_order_entry_checker``). M04 was proved
  equivalent on the ordering table before the pipeline. M06 was caught by the check that no tracker is
  freed with an error report pending, until reports stopped queuing and the
  mutated term could no longer hold a tracker alone. M17 was waived until
  top_read_timeout_replay_small reached its case, and that test now catches
  it. M30 did not build and was replaced by M31. The line
  of M21 was rewritten for far atomics, so the row left the table and M32
  replaced it. The line of M27 went when INT_STATUS began to follow the write
  tracker counts, and M33 replaced it. The line of M11 went when snoops could
  park together on one write, and M34 replaced it.
* The read ordering point is proved only to depth 8, which does not reach
  the ordering point of a read behind a write tracker allocated again. The
  owner proof does not show that every line of a burst gets its own
  tracker.
* The progress tasks hold only under their timely environments (see
  Progress). The read task assumes answers without error codes or poison,
  because a tracker's error reports can wait behind those of lower
  trackers, and a bound for that wait is not known. The write task covers
  ordinary writes only, not device writes or atomics, and starts its count
  once the ordering table has let the write request and commit, so the
  waits inside the ordering table are not bounded. Neither bound is shown
  to be tight, and neither property runs in simulation, because the
  testbench's home model is slower than the bounds.
* The read probe is checked at the top level only. In the owner proof its
  results are free inputs, and the progress task assumes that every read
  accepted before a write has reached the ordering table
  (``wt_reads_in``). The page compare with the ARs still in the front end
  is covered by ``top_read_burst_younger_own_small`` and ``_mid``, and no
  proof includes the front end.
* The slot-order wait of the old snoop engine, a parked snoop answered after
  24 cycles, was found by a deeper bounded run of the snoops task and is
  reproduced by ``snoop_engine_directed_small``, but by no top-level test.
* The read proof runs the read tracker alone, at 10-bit addresses and with
  the line data, masks, homes and report fields held at zero. That the
  ATOMIC message never leaves within a cycle of its read allocation is
  assumed there and not proved across the two trackers.
* The owner proof runs at 10-bit addresses and with the line data, byte
  enables and home table held at zero. Its home model counts a release as
  reaching the home when it is decided.
* The read ordering proof removes the check that a read reaches its
  ordering point as soon as its writes have retired, which only the
  simulations run.
* The port proof assumes that a held write commits within 12 cycles of its
  hold. The commit selection proof shows this only for cycles in which the
  reserved write-back path is free, and that this path is always free at
  the top level is not proved.
* The scoreboard accepts for a read any write accepted before its first R
  beat, where the specification bounds it by the arrival of the read's final
  data or its ordering point. The reference model accepts a snoop release up
  to four cycles after the older commit, where the specification allows none
  once the write may commit. The tests of those cases (``top_younger_*``,
  ``top_chain_snoop_*``) check the exact rule themselves, and the other
  checks were not tightened.
* The leave stage case in which a new write is linked behind a row whose
  successor leaves in the same cycle has no directed test. It is covered by
  the commit order proof.
* Some meetings cannot be placed by the port meeting tests. In
  ``top_meet_snoop_grant`` the home's rules H3 and H5 keep a snoop and a
  grant of one line apart, so snoops aimed 0 to 4 cycles after a GRANT all
  land at +5, and a hold is seen only while the bridge is down to its
  reserved data credits. Two write-backs never share a cycle, so in
  ``top_meet_read_commit`` a read's ordering point and another write's commit
  are at least one cycle apart. Near the commit, ``top_meet_snoop_commit``
  accepts a hold or a release.
* The mixed fill stress test runs at the small and mid builds only, and its
  phases of writes only send no WRAP write that visits a line twice (see
  Stress and regression).
* The maintenance order check matches a request to the oldest waiting burst
  of its line that it suits, so an early request for a younger burst of the
  same line can go unseen.
* Of the ten newer directed tests, only top_burst_order runs at the full
  build, and none is in the regression seed list.
* Most directed tests run at the small and mid builds only.
* The home of the Murphi message model always waits for GRANT_ACK before a
  snoop, so the case in which the write-back ends that wait (H3) is checked
  only at the top level (Protocol models, section Decisions).
* The three cover points listed in ``dv/coverage_exclusions`` are never hit.
