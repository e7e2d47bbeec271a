Design review
=============

The architecture was reviewed against the requirements before design work
started, and the plan was reviewed again after the first fixes. Each case
below is a concrete run through the plan that broke it. The Microarchitecture and
the Interface specification carry the fixes. A case whose test does not exist
yet says so. Tests are named as in ``dv/tests.list``.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 64-line AW on ID 3 is still being split when an AR on ID 3 to its
       line 60 is accepted. The read is allocated within 4 cycles, sees only
       the first lines in the same-line and ordering checks, and returns old
       data. Device order across AR and AW broke the same way.
     - high
     - Order is order of acceptance. A read is not allocated while an
       earlier write burst of its ID still has lines to allocate, and device
       accesses are stamped at acceptance.
     - order_table_directed_small and order_table_directed_mid
       (stamps and device order cases), top_partial_after_full_small
       (reads behind one-line writes of their ID), top_case_r1_mid (the
       64-line burst) and top_case_r1_small (32 lines, the longest burst
       of the small build)
   * - R2
     - W1 (full, line L) is retried, and W2 (partial, line L, same stream) is
       granted. The home holds W1's re-request until L is written back, W2
       cannot commit before W1, and no snoop arrives. A held snoop on a
       granted head blocked by a barrier gives the same A/B deadlock.
     - high
     - A write asks for ownership only when nothing but its own stream's
       order can stop its commit. Hold means the write may commit now under
       every rule.
     - wt_same_line_retry_small, order_table_directed_small and
       order_table_directed_mid (same-line and barrier cases)
   * - R3
     - An unpoisoned 8-byte write is merged into a poisoned line from
       OWN_DATA, and the write-back goes out clean.
     - high
     - The write-back is poisoned if the burst or the grant data was
       poisoned or the grant carried an error, and B and the log report it.
     - wt_poison_small, top_errors_fabric_small
   * - R4
     - Write N times out and completes with SLVERR, write N+1 commits, and
       the late grant is returned empty. An observer sees N+1 with stale
       data at N.
     - high
     - A write timeout only logs and raises the interrupt. The write keeps
       waiting and commits in order. A read timeout completes with SLVERR
       and drops the late data.
     - wt_timeout_small for the write timeout, top_read_timeout_small and
       _mid for the read timeout
   * - R5
     - On ID 5 an IDO write with tag U is outstanding when an IDO write with
       tag T commits. A non-IDO read with tag U follows the tag list from T
       and passes the first write, and a later non-IDO write commits before
       it.
     - high
     - Every write is on its ID list and its ID-and-tag list. Requests
       without IDO wait on the first, requests with IDO on the second.
     - order_table_directed_small and order_table_directed_mid (IDO
       streams case)
   * - R6
     - A new line finds tracker 5 as its stream's tail in the cycle tracker
       5 commits and is freed. The next line gets tracker 5 and links behind
       a write that waits for itself.
     - high
     - A tracker freed during the allocation compare is masked from the hits
       and kept off the free list until the compare ends. The previous
       cycle's allocation is compared on a bypass.
     - order_table_directed_small and order_table_directed_mid (freed
       during compare case)
   * - R7
     - Read R (ID 1, line X) is watched behind write A (ID 1, line Y). Write
       W (ID 2, line X) commits without a snoop to the bridge. An observer
       sees new X and old Y, and R, ordered after A, then returns old X. A
       hold or release outcome missed the mark in the same way.
     - high
     - The bridge's own commit to a line marks watched reads of it before
       their ordering point. A snoop-invalidate marks whatever the write
       outcome.
     - snoop_engine_directed_small, _mid and _full (marks for every
       outcome), top_case_r7_small and _mid (mark by the bridge's own
       commit)
   * - R8
     - Grants for 100 lines of one stream return in reverse order while the
       granted head of another stream is snooped. The held snoop waits about
       100 commits. At the mid build 16 held snoops waited about 56 cycles.
     - high
     - A write with a parked snoop commits ahead of all others on a
       reserved data credit, ownership buffer rows are one line wide, and
       the snoop queue is at most 8 deep.
     - wt_held_first_small, wt_held_first_mid,
       snoop_engine_directed_small, _mid and _full (full queue of held
       snoops)
   * - R9
     - A 128-way pick, successor lookup and eligibility update need about
       2.6 ns against a 2.22 ns cycle. Split over two cycles, one stream
       reaches 50% of the bus.
     - high
     - The committing write's successor is registered and commits in the
       next cycle if granted, without arbitration. The full picker only
       starts chains.
     - wt_reverse_grants_small, _mid and _full (commit rate),
       top_write_bandwidth_mid, top_write_bandwidth_full
   * - R10
     - A device write completion and a relaxed commit on one ID unlink in
       one cycle. A read pointing at the second steps once onto the freed
       first and hangs.
     - high
     - One write is unlinked per cycle across the block. Device completions
       queue for the shared retire port.
     - order_table_directed_small and order_table_directed_mid (retire
       steps case), wt_attributes_small and wt_random_small_1 to _3
       (device completions among commits)
   * - R11
     - An ordered no-snoop write after a completion-based write waits a full
       round trip, about 1% of the bus.
     - medium
     - No-snoop and non-coherent writes take the ownership path with an
       attribute. Only device writes commit on completion.
     - wt_attributes_small, top_no_snoop_rate_full
   * - R12
     - W rows and grant data merges share one write port. One-beat partial
       writes need 1.8 writes per cycle, capping the stream at 50% to 71%.
     - medium
     - Grant data goes to its own RAM and is merged by the byte mask on the
       write-back read path.
     - wt_partial_rate_small, wt_partial_rate_mid, top_unaligned_rate_full

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - W0 strict, W1 relaxed and W2 strict are in one stream. W1 and W2 are
       granted while W0 waits. W1 commits and the chain commits W2, so W2 is
       visible before W0.
     - high
     - The chain continues to a successor only if the committing write was
       the oldest uncommitted write on the successor's list. Otherwise the
       successor goes to the full picker.
     - wt_chain_relaxed_small, order_table_directed_small and
       order_table_directed_mid (chain rule case)
   * - S2
     - An atomic takes the last read tracker while a read burst has sent
       some lines and waits for a tracker for the rest. The burst's R never
       completes.
     - high
     - Atomics take read trackers only between AR bursts.
     - top_atomic_trackers_mid
   * - S3
     - A store-and-forward DMA reads 16 lines on ID 0 and then issues the
       destination AW on ID 0, sending W only after the read completes.
       With 8 read trackers the late read lines link to the new writes,
       which wait for W, and the stream hangs.
     - high
     - Accepts are stamped, and a read line links only to writes accepted
       before its AR.
     - order_table_directed_small and order_table_directed_mid (stamps
       case), order_table_wrap_small, order_table_wrap_mid,
       top_case_s3_small (store-and-forward master)
   * - S4
     - A snoop-share releases a granted write of line X. The home drops the
       bridge from the sharers, so a later write to X by a core sends no
       snoop, and a watched read of X returns stale data.
     - high
     - Every release marks every watched read of the line for replay.
     - snoop_engine_directed_small, _mid and _full (a release by
       SNP_SHARE marks the watched read)
   * - S5
     - A core holds X dirty, and the bridge takes X with own-without-data.
       If the home dropped the dirty copy, a release leaves memory stale.
     - high
     - The home collects and keeps dirty data before granting
       own-without-data. Only the data transfer is omitted.
     - top_case_s5_small
   * - S6
     - Several snoops are held within 24 cycles, but only one data credit is
       reserved. The second write-back waits for the home to return it and
       misses the bound.
     - high
     - ``SNOOP_DEPTH`` data credits are reserved, and a snoop credit is
       returned only once the data credit its write-back used has come back.
     - wt_reserved_bypass_small, top_snoop_next_write_small (the home
       model checks the snoop credit rule and the answer bound),
       top_case_s6_small and _mid

Allocation pipeline review
--------------------------

The registered allocation pipeline (Microarchitecture, section Allocation) was
worked through concrete cases from its description. When the cases were then
checked against the RTL, it already behaved as fixed in cases A1, A2, A3 and
A5, and the text of the pipeline was corrected to say so.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - On ID 0, W1 (tag 1, IDO), W2 (tag 2), W3 (tag 3, IDO) and W4 (tag 3)
       are strict. W3 and W4 are granted long before W1 and W2. W3 has no
       predecessor on its own list, so read literally the chain rule lets W4
       commit right after W3 and pass W2.
     - high
     - A write chains only to a successor that waits on the same list. The
       predecessors are ignored only when that list is also the committing
       write's own wait list. W3 waits on its tag list and W4 on the ID
       list, so W3 keeps no chain to W4.
     - order_table_directed_small and order_table_directed_mid (chain
       across tags case), top_order_ido_lists_small and _mid
   * - A2
     - A barrier taken long after the last write, or as the first write
       after reset, waits for a busy bit that the retired write will never
       set again, and every later write hangs.
     - high
     - The barrier waits only while the last ``wt_alloc`` has not yet shown
       on ``wt_busy``, a reset flag that the first busy bit clears.
     - order_table_directed_small and order_table_directed_mid (barrier
       after idle case), order_table_barrier_small and _mid,
       top_barrier_first_idle_small and _mid
   * - A3
     - A read and a barrier of its line are taken in one cycle. The
       same-cycle bypass points the read at the write tracker index offered
       with the barrier, which the barrier never uses.
     - high
     - Both bypasses are qualified by the take of a write that pulses
       ``wt_alloc``.
     - order_table_directed_small and order_table_directed_mid (barrier
       with read case), top_barrier_read_line_small and _mid
   * - A4
     - The bridge is reset in mid-traffic while the home records it as the
       owner of a granted line, and the line is left owned without a
       tracker.
     - high
     - No change. The home treats the bridge as holding no line once the
       link drops (Interface specification, sections Reset and Home
       obligations), and reset drops the link.
     - top_reset_small, top_reset_mid
   * - A5
     - Write M (ID 0, line X) is in the link stage during the transfer of
       read R (ID 1, line X). M is not a row yet, and only the write's
       bypass was described, so R would issue before M commits.
     - medium
     - The read key is also compared with the write in the link stage, and
       that write is the read's wait or line pointer when it is older.
     - order_table_directed_small and order_table_directed_mid (read behind
       link case), top_write_read_other_id_small and _mid

Leave stage review
------------------

The two-step unlink (Microarchitecture, section Allocation, Retire and unlink) was
reviewed from its description before the RTL was read. The RTL already
behaved as fixed in cases L1 and L3, and the text was corrected to say so.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A read waits in L for a read tracker while the write it found leaves.
       If the allocation cycle used the answer bits of the read's first L
       cycle with a later leave register, ``rt_alloc_order_point`` could be
       set while an older write of its list is still live.
     - high
     - The answer bits are used only in the read's first L cycle. A read
       kept in L takes both outputs from its held pointers, which step past
       every leaving write. A bound assertion compares both outputs with the
       reduced and stepped answers at every allocation.
     - order_table_random_small and order_table_random_mid (alloc bits
       assertion, reads held in L), ``make formal-proof-readorder``
   * - L2
     - W1 commits and a held write takes the next commit slot, so W2 is no
       longer the chain successor. With the leave stage, W2's
       ``wt_may_commit`` would show only three cycles after W1's retire, and
       a snoop decided two cycles after the retire could release W2.
     - medium
     - A predecessor that retired in the previous cycle and heads its list
       counts as gone in the eligibility of the rows behind it, from per
       group copies of its head bits. A retire shows on its successors two
       cycles later, as before the leave stage.
     - order_table_directed_*, order_table_random_* and
       order_table_retire_* (eligibility checked every cycle against the
       model), top_chain_retire_small and _mid
   * - L3
     - S (relaxed) retires, then its predecessor R one cycle later, and new
       write N is linked behind R in the cycle S leaves. If the leave
       registers of R took S's successor (none) instead of N, N would be cut
       out of its list and never commit.
     - low
     - A write linked behind the retiring row wins over a leaving successor
       in the leave registers, as it does in the rows.
     - ``make formal-proof-order`` (leave registers against the row, list
       shape). No directed test. top_sweep_leave_link_* retires a strict
       predecessor before its successor, not a relaxed successor first.

Protocol model findings
-----------------------

The protocol models and their counterexamples are described in Protocol
models. Rows P2 to P12 were found by removing one rule at a time.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A credit grant overtakes its retry on the fabric, finds no retried
       request and is lost. The write waits for ever.
     - high
     - The bridge banks a credit grant that finds no retried request of its
       home and class and uses it for the next retry.
     - protocol model and top_case_p1_small
   * - P2
     - A release on a snoop-share ends the watch on a speculative read
       without marking it, and the read returns stale data.
     - high
     - Every release marks the watched reads of its line (S4).
     - protocol model and snoop_engine_directed_small
   * - P3
     - The home grants own-without-data without collecting a dirty copy, and
       a later release exposes stale memory.
     - high
     - The home collects dirty data before any grant (S5).
     - protocol model, and the home model enforces it in every top-level test
   * - P4
     - A snoop overtakes a grant whose acknowledgement is still in flight.
     - high
     - No snoop of a granted line before its GRANT_ACK arrives at the home.
     - protocol model, and the home model enforces it in every top-level test
   * - P5
     - The home snoops the bridge for the bridge's own snapshot read of a
       line it owns.
     - medium
     - The home holds every request of the recorded owner, reads included,
       until its write-back or release.
     - protocol model, and the home model enforces it
   * - P6
     - A watched read misses the bridge's own commit to its line (R7).
     - high
     - The bridge's own commit marks watched reads of the line.
     - protocol model and top_case_p6_small
   * - P7
     - Two bridges each hold the other's oldest line through a younger
       granted write and deadlock.
     - high
     - A write that may not commit releases on a snoop, and the oldest
       granted write holds.
     - protocol model and top_snoop_next_write_small (release of a younger
       granted write)
   * - P8
     - A snoop in stage two meets the commit of its write, is parked on the
       freed tracker and is never answered.
     - high
     - A commit in the decision cycle answers the snoop invalid at once.
     - pipeline model, snoop_engine_directed_small and wt_decision_cycle_small
   * - P9
     - The commit chain runs from a relaxed write to a strict successor that
       must still wait for an older write (S1).
     - high
     - The chain continues only from the oldest write on the successor's
       list.
     - pipeline model, wt_chain_relaxed_small and order_table_directed_small
   * - P10
     - A held snoop's credit returns with its answer, and a later held write
       finds no reserved data credit.
     - high
     - A held snoop's credit returns only after its write-back's data credit
       is back (S6).
     - pipeline model and top_case_p10_small
   * - P11
     - The continuation path goes ahead of held writes, and a held write
       waits past the bound.
     - high
     - Held writes commit first.
     - pipeline model and wt_held_first_small
   * - P12
     - The continuation commits a write that is not granted and sends a
       second write-back of its line.
     - high
     - Every commit path checks that its write is still granted.
     - pipeline model and top_case_p12_small
   * - P13
     - On one ID, a read of X, then writes of Y and X. The write of X asks
       for ownership while the read is at the home and is granted first.
       The home holds the read (H4) behind the write-back of X, which waits
       in stream order for Y.
     - high
     - A write asks for ownership only after every older read of its line
       has its answer (Interface specification, Writes, and H12).
     - protocol model and top_read_behind_younger_own_small, _mid, _full

Ownership hold review
---------------------

The rule that a write asks for ownership only after older reads of its line
have their answers was reviewed from the requirements, the Interface
specification and the Microarchitecture alone, before its tests ran. The
cases below are the faults found and the fixes taken.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 32 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - ID 0 reads four lines L0 to L3, then writes Y and L3 at once. Reads
       are split one line per cycle, so the write of L3 takes its tracker
       before the read of L3 is allocated, asks for ownership at once and is
       granted. The home holds the read of L3 (H4) until the write-back of
       L3, which waits for Y.
     - high
     - Until every read accepted before a write has reached the ordering
       table (the read frontier has passed its stamp), the write's probe is
       also blocked by every AR in the front end on its 4 KB page.
     - top_read_burst_younger_own_small and _mid
   * - O2
     - A read and a write of one line allocated in the same cycle. If the
       write waited for the read while the read was linked behind the write,
       they would wait for each other.
     - low
     - The rule covers reads accepted before the write or allocated before
       it. A read never links behind a write taken in its own link cycle,
       and a read linked behind an older write of its line never holds a
       write.
     - no test of its own, the sweep tests top_sweep_frontier_* place reads
       and writes in every cycle offset
   * - O3
     - ID 1 writes Y, which the home never answers, then sends a CLEAN of X.
       A relaxed write of X from ID 2 waits for the CLEAN, which waits for
       its ordering point behind Y, so it never asks for ownership and is
       never timed.
     - low
     - The Write rules name the wait. The case needs a home that breaks H2,
       and only the write of Y is logged.
     - top_own_after_read_answer_small and _mid (a CLEAN and an INVALIDATE
       ahead of a write)
   * - O4
     - H12 as first written also forbade a home to hold a grant of X behind
       the bridge's snoop response for Y, which is bounded and cannot
       deadlock.
     - low
     - H12 names only requests and data messages of the bridge.
     - no test, a rule of the home
   * - O5
     - A device read of X times out and stops holding writes of X while it
       keeps its device turn. A home slower than the timeout grants a later
       write of X, holds the device read (H4), and the device write behind
       it waits for the turn, as in P13 through the device order.
     - medium
     - A read that has timed out holds writes of its line until its late
       answer.
     - no test of its own, top_region_change_timeout_small and _mid run
       the case with a home that answers in time
   * - O6
     - An atomic waits at the ordering table for a write tracker, and the
       front end holds every read burst while an atomic waits. Every write
       tracker holds a write whose probe waits for a read accepted before
       it, and that read is the burst held behind the atomic. Found by
       top_atomic_random_small at seed 67, which hung until its cycle
       watchdog.
     - high
     - The front end holds only read bursts accepted after the waiting
       atomic. Reads accepted before it still reach the table, and there
       are only so many of them, so the atomic is not kept out for good.
     - top_atomic_random_small, _mid and _full
   * - O7
     - A write of ID 3 to Z is held at the home, then a read of ID 3 to X is
       answered while watched, then writes of ID 3 to Y (held) and X. The
       write of X passes its probe, since the read has its answer, and is
       granted. A CPU write marks the read, whose replay leaves at its
       ordering point after Z, and the home holds the replay (H4) behind
       the write-back of X, which waits in stream order for Y.
     - high
     - A write that may not commit yet under its ordering rules also waits
       while an older read of its line is watched. A write that may commit
       is granted and written back without waiting in stream order, so a
       replay held behind it waits only for its write-back.
     - top_younger_replay_small and _mid, top_younger_data_edge_small and
       _mid
