Microarchitecture
=================

The bridge is one clock domain with one synchronous active-low reset. Every
unit is a module of its own, instantiated once in ``iocb_top`` and connected
by name. Shared widths and encodings come from ``rtl/include/iocb_defs.vh``.
A tracker index is also the tracker's row in its RAMs and the low bits of its
fabric transaction ID. The builds and their parameters are listed in the
interface specification, section Builds.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Module
     - Submodules
     - Contents
   * - ``iocb_axi_front``
     - ``iocb_axi_front_split`` (one per address channel),
       ``iocb_axi_front_wdata``
     - burst queues, acceptance stamps, map lookup, local errors, burst
       splitting, W lane placement, B and R skid buffers
   * - ``iocb_addr_map``
     - none
     - region compare for the AW and AR queue heads
   * - ``iocb_order_table``
     - ``iocb_order_table_write_entry``, ``iocb_order_table_read_entry``,
       ``iocb_order_table_rows``
     - allocation compare and link, ID and ID-and-tag lists, same-line links,
       read pointers, commit eligibility, chain successors
   * - ``iocb_write_tracker``
     - ``iocb_write_tracker_entry``, ``iocb_write_tracker_commit``,
       ``iocb_write_tracker_writeback``, ``iocb_write_tracker_ack``,
       ``iocb_write_tracker_select``
     - tracker state, free list, ownership requests, grants, releases, commit
       selection, write-back RAMs and merge, retire
   * - ``iocb_read_tracker``
     - ``iocb_read_tracker_entry``
     - tracker state, free list, request mask and read data RAMs, snapshot
       reads, watch and replay, read timeouts
   * - ``iocb_resp_rob``
     - ``iocb_resp_rob_bresp``, ``iocb_resp_rob_rlist``,
       ``iocb_resp_rob_rbeat``
     - B burst table with per-ID order, R burst table and start pick, R beat
       generation
   * - ``iocb_snoop_engine``
     - none
     - two-stage CAM, hold, release and miss, parking slots, response queue
   * - ``iocb_fabric_port``
     - ``iocb_fabric_port_credits``, ``iocb_fabric_port_dispatch``,
       ``iocb_fabric_port_pending``, ``iocb_fabric_port_retry``
     - link, credits, output registers, inbound decode and checks, retry
       lists
   * - ``iocb_maint_atomic``
     - none
     - device queue, barrier table
   * - ``iocb_error_unit``
     - none
     - error log, counters, timeout tick, interrupt
   * - ``iocb_apb_regs``
     - none
     - APB slave and register file


Pipelines
---------

Cycle counts below are for an idle bridge with credits in hand. A later
stage that is busy stalls the earlier ones through its ready.

=====================  ======  ================================================
Path                   Stages  Steps
=====================  ======  ================================================
allocation             3       front end queue head (map lookup, checks,
                               first line, key copies), ordering table
                               transfer (compare of the key copies), link
read issue             4       AR handshake in cycle 0, line operation in
                               cycle 1, ``rt_alloc`` in cycle 2, request
                               register in cycle 3, ``m_fab_rreq_valid`` in
                               cycle 4
snoop decision         4       inbound register, stage one compare, stage two
                               decision, response queue, then the response
                               out register (``s_fab_snp_valid`` in cycle t,
                               an unheld answer on ``m_fab_rsp_valid`` in
                               t + 4)
commit and write-back  4       commit select with ``wt_commit``,
                               ``wt_retire`` and the RAM read (cycle t), merge
                               into a write-back queue (t + 1), port handshake
                               (t + 2), data out register (``m_fab_dat_valid``
                               in t + 3). A new chain comes from a full pick
                               registered one cycle earlier.
R beat generation      6       start pick, burst lookup with the burst fields
                               RAM read, field decode into the start FIFO,
                               beat (read data RAM read), output register,
                               output FIFO, then the R skid buffer
fabric in              2       inbound register and checks (message in t,
                               unit sees it in t + 1), credit pulse in t + 2.
                               A write tracker entry sees an answer in t + 2.
fabric out             1       one output register per channel and lane
=====================  ======  ================================================

Allocation
~~~~~~~~~~

Each address channel holds an active burst and a two-entry queue. The front
end counts open bursts from the address handshake to the B or last R
handshake and drops AWREADY or ARREADY at the limits of `Accepted bursts` in
the interface specification, so the queues never take a burst beyond them.
The map is
looked up at the head of the queue, so a region write can reach a burst that
was accepted but is still queued. The head produces one line operation per
contiguous run of beats in a line, so an INCR burst gives
``((aligned start + bytes - 1) >> 6) - (start >> 6) + 1`` lines. A WRAP burst
with a container of 64 bytes or less is one line. A larger one is
``container / 64`` lines, plus one when the start is not line aligned, because
the first line is visited again at the end. The burst record and the first
line may transfer in the same cycle.

We keep order of acceptance with 12-bit stamps (``IOCB_STAMP_WIDTH``). A read
leaves the head of its queue only after every older write burst of its ID has
handed over its last line in an earlier cycle, found by a stamp compare over
the four pending bursts of the other channel (active, two queued, input). A
device burst hands over lines only after every older burst of the other
channel has handed over all of its lines. A barrier is never looked up in the
map. It goes as one line operation of type coherent, and its W beats are
dropped. The measured idle path is one cycle from AR handshake to line
operation, and the full build hands over 64 write and 64 read lines in 66
cycles.

The ordering table takes a line operation in the stages below. No ready waits for
a table search, and every signal that reaches all rows of a table leaves a
register of that table.

=====  ==========================  ===============================================
Stage  Cycle (idle read)           Work
=====  ==========================  ===============================================
K      AR handshake (0)            Each splitter loads its line register. In the
                                   same edge the ordering table loads its key
                                   copies from the splitter's next-line outputs
                                   (``m_wkey_*``, ``m_rkey_*``).
T      line operation (1)          Transfer. Ready comes from registers. Every
                                   write row compares the key copies and writes
                                   its hit registers. A write takes
                                   ``wt_free_index`` and pulses ``wt_alloc``.
L      link (2)                    The hits are qualified by the registered take,
                                   reduced, bypassed and stepped past the leaving
                                   write. A write is linked into its row. A read,
                                   or an atomic taken in T, pulses ``rt_alloc``
                                   with ``rt_alloc_may_issue`` and
                                   ``rt_alloc_order_point``.
A      read entry (3)              The table's read entry and the read tracker's
                                   entry are written from per-group copies of the
                                   allocation.
=====  ==========================  ===============================================

The read request register is loaded from ``rt_alloc`` in L, so an idle read
still has ``m_fab_rreq_valid`` in cycle 4. The compare overlaps the splitter's
line register rather than following it, because a key register behind the
transfer would add a cycle to every read.

Registers
^^^^^^^^^

==============================  =========  ==========================================
Register                        Copies     Holds
==============================  =========  ==========================================
``wkey_*_reg``, ``rkey_*_reg``  one per    ID, tag, line (and the read's ID-based
                                16 rows    ordering bit and stamp) of the line each
                                           splitter offers in this cycle
``wkey_class_reg``              one        barrier, atomic and device bits of the
                                           offered write, for the ready
``frontier_reg``                one per    the read frontier of the previous cycle
                                16 rows
``write_hit_reg`` and read      per row    raw compare of the key copies with the
hit registers                              row, unqualified
``bypass_*_reg``                one        key compares against the write in L and
                                           between the two offered lines
write bypass and previous       one per    the write bypass bits and the index,
write                           16 rows,   stamp and age of the write linked in the
                                one for L  previous cycle
``link_write_*_reg``            one        the write taken in T, with its take bit
``read_link_*_reg``             one        the read taken in T, with its take bit
``unlink_index_reg``            one per    the write retired in the previous cycle,
                                16 rows    also as ``unlink_onehot_reg``
``leave_*_reg``                 one per    the write retired two cycles before, with
                                16 rows,   its predecessor and successor fields per
                                one for L  list, also as ``leave_onehot_reg``
``answer_*_reg``                one        whether the read's wait and line answers
                                           exist in L and name the write leaving
                                           in L
``read_link_ido_reg``           one per    the ID-based ordering bit of the read
                                16 rows    in L
``read_alloc_*_reg``            one per    the read allocated in the previous cycle
                                16 rows    (index, pointers, ID, tag, bits)
``free_index_reg``              one per    read free-list head of the previous cycle
                                16 rows
eligibility registers           per row    ``wt_may_request``, ``wt_may_commit``,
                                           chain, ``rt_may_issue``,
                                           ``rt_order_point``
==============================  =========  ==========================================

Every register with one copy per 16 rows is an ``iocb_copy_reg`` instance of
its own, because synthesis merges flops with equal inputs within one module.

The key copies follow the splitter's line register at every edge, so they
always hold the fields of the offered line, whether it is taken or not. A row
compares them in every cycle, and its hit register is qualified in L by the
registered take. The compare cone is key copy, comparator and hit register.

Transfer
^^^^^^^^

``s_rline_ready`` is ``rt_free_valid`` and the front end's read hold, and it is
low while the read link stage keeps a read for another cycle (see Atomics
below). ``s_wline_ready`` depends on the class bits of the key copy:

* a normal write needs ``wt_free_valid``, no barrier in L and no device hold,
* a barrier needs only that the barrier in L (if any) leaves in this cycle,
* an atomic needs a free write and read tracker, no barrier, read or atomic in
  L and no write hold from the front end.

All of these are registers of the table, of the tracker free lists or of the
front end's hold logic, from the previous cycle. A write takes
``wt_free_index`` and pulses ``wt_alloc`` (with ``wt_alloc_id`` and
``wt_alloc_tag``) in T, because the write free list pops every cycle and the
front end routes the line's W beats by ``s_wline_index``.

Link
^^^^

The write hits give, per list (ID, ID and tag, line), the tail that the new
write goes behind. Two bypasses stand in for writes that are not yet rows:

* the write in L during T is linked only at the end of T. It is the new
  write's predecessor when their keys match, and the read's wait or line
  pointer when their keys match and its stamp is lower than the read's,
* a read taken in the same cycle as a write takes that write as its wait or
  line pointer when the keys match and the write's stamp is lower.

Both bypasses are qualified by the take of a write that pulses ``wt_alloc``.
A barrier never becomes a row, so it is never a bypass candidate.

The predecessor answer is written into the new row at the end of L, so it
must reach every row in the cycle it is found. Each group of 16 rows steps the
reduced table answer on its own, with its own copies of the write bypass, the
previous write and the leave registers, and the rows of a group see only
their group's answer. The copy for L feeds the leave registers and the read
side.

If the answer is the write that leaves in L, the link steps to that write's
predecessor from the leave registers. The new row is written at the end of L,
and the row behind it gets its successor at the same edge. A read answers with
the youngest write older than it on its wait list and on its line list,
stepped the same way, and pulses ``rt_alloc`` if a read tracker is free.
Without one it stays in L and steps its pointers past every write that leaves
until it is allocated.

``rt_alloc_may_issue`` and ``rt_alloc_order_point`` go with the allocation.
The read tracker loads its request register from them in the same cycle, so
both are taken from registers. In T every row works out whether it will answer
the read in L and whether that answer is the write leaving in L, from its
next state, and the table registers the OR over the rows. In the read's first
L cycle the two outputs need only these bits, the pair and bypass bits and
the leave register's predecessor valid bits. A read kept in L takes them from
its held pointers, which are registers as well. The rows take the ordering
bit of the read in L from per-group copies. The read tracker keeps per-group copies of the
allocation, from which its entry and the table's read entry are written in A.
The read entry steps its pointers past the write that leaves in A.

Retire and unlink
^^^^^^^^^^^^^^^^^

``wt_retire`` is registered with its index copied per 16 rows and decoded
once (``unlink_onehot_reg``). A write then leaves the lists in two steps:

* in the cycle after the retire the rows select the retiring row's
  predecessor and successor fields (valid, index, stamp, age, chainable, tail)
  and the table loads them into the leave registers, one copy per 16 rows and
  one for the link stage,
* in the next cycle (the leave cycle) the row is cleared, its neighbours take
  the fields from the leave registers, the link and read link stages step past
  it and the read entries step their pointers past it.

The retiring row stays in its lists until the leave cycle, so the compares and
the link stage treat it as a live row in the cycle after its retire. Its
fields can still change in that cycle, and the leave registers are loaded
with the row's next state rather than its current one:

* a predecessor or successor that leaves in the same cycle is replaced by that
  write's own predecessor or successor from its leave registers. This happens
  when two neighbours of one list retire in consecutive cycles, which the
  commit chain does at one write per cycle,
* a new write that the link stage puts behind the retiring row in the same
  cycle becomes its successor, and the row is no longer a tail. This wins
  over a successor that leaves in the same cycle, as it does in the rows.

The age bits in the leave registers are one cycle old. Each copy ORs in the
stamp compare against its own group's frontier copy, so the rows see the same
age bits as if the write had left one cycle earlier.

The eligibility registers are loaded from the next state of each row. A row
takes a predecessor that retired in the previous cycle and heads its list as
gone already, from per-group copies of the retiring row's head bits, so a
retire in cycle ``c`` shows in ``wt_may_request`` and ``wt_may_commit`` of
the rows behind it in cycle ``c + 2``, one cycle later than a link. The
retired row clears its own outputs in ``c + 2`` as well, because the write
tracker may offer it again in its leave cycle. The chain successor of a row
changes only in the leave cycle, in ``c + 3``, and the read entries show the
retire in ``rt_may_issue`` and ``rt_order_point`` in ``c + 3``. The commit
chain does not wait for that. A write chains only to
its successor on a list that the successor waits on, and only if the
successor is not relaxed. When that list is also the write's own wait list
and the write is not relaxed, the chain bit does not look at the write's
predecessors, because the write commits only after every older write of that
list has committed. Otherwise the write needs no predecessor on that list. So
a chain of one stream commits one write per cycle.

A retire of the write that a new line finds meets the line in one of these
stages:

* retired before T - 2: the row has left before the compare,
* retired in T - 2: the row leaves at the end of T, and in L the hit row
  answers with its own predecessor, which it keeps after leaving,
* retired in T - 1: the row leaves in L and the link steps past it,
* retired in T: the new row is written behind the retiring write in L, and
  the leave registers take the new write as its successor,
* retired in L: the new row is written behind the retiring write and is
  unlinked from it in the leave cycle like any other successor, because the
  link wins over the leaving successor in the row behind.

A read in L steps past the write that leaves in L. A pointer to a write
retired in T is stepped in A by the read entry, which is the leave cycle of
that write. Barriers, the device hold and atomic readiness never look at the
unlink. A barrier waits on ``wt_busy``, which drops at the retire itself, and
the device hold and the atomic's ready depend only on the link stage
registers.

The write tracker never offers a tracker in the cycle after its retire (a
bound assertion checks it), so a tracker is linked again at the earliest one
cycle after its old row has left.

Barriers, device order and atomics
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A barrier is taken even with no free write tracker and waits in L while a
barrier entry is missing or the last ``wt_alloc`` has not yet shown on
``wt_busy``. The second condition is a reset flag that ``wt_alloc`` sets and
the first busy bit of that tracker clears, so a barrier never waits for a
write that has already retired. Writes are held while a barrier is in L, also in the cycle it leaves,
so ``bar_alloc`` and ``wt_alloc`` never pulse together. A barrier in L is not
a bypass candidate.

A device write is held while the read link stage holds a device read, so the
maintenance unit sees device allocations in acceptance order. An older device
read is never offered in the same cycle as a device write, because the front
end hands over a device burst only after every older burst of the other
channel has handed over its lines. The hold therefore needs no read handshake
of the same cycle, and a bound assertion checks the pairing.

An atomic is taken in T with ``wt_alloc_rt_index`` set to the read free-list
head, and pulses ``rt_alloc`` from the write link registers in L with
``rt_alloc_wt_index``, may issue and ordering point set. Its ready requires
that nothing pops the read free list in T, so the head is the same in L. A
read taken in the atomic's T waits one cycle in the read link stage and keeps
stepping, and ``s_rline_ready`` is low in that cycle. The front end's holds
keep atomics and read bursts from starving each other as before.

Reset
^^^^^

Every valid, take, hit, pending and eligibility register is reset. The key
copies and the link fields are not, because every use is qualified by a reset
take. A reset in mid-traffic drops whatever is in K, T, L and A together with
the trackers and the front end, and the first line after reset is compared
against an empty table. The home forgets the bridge's ownership when it sees
the link drop (interface specification, section Reset), so no line is left
owned without a tracker.

Every write and read entry is one module. An entry gets its own index on a
port tied at the instance, and the table decodes the link, predecessor,
retire and free-list indices once and hands each row its select bit.

Stamps count AR bursts only. An AR carries its own number, and an AW carries
the number of the last AR accepted before it, so a write is older than a read
exactly when its stamp is lower. The front end reports the read frontier, the
stamp of the oldest AR that has not handed over all of its lines (or of the
next AR when none is pending). The frontier moves by at most one per cycle,
and the table uses it one cycle late, which only sets age bits one cycle
later. Every write stamp in the ordering table carries an age bit that is set
once the frontier has passed the stamp, and from then on the write is older
than every read still to come. AW stamps waiting in the front end are raised
to one below the frontier instead. So every stamp that is compared lies
within a few ARs of the frontier, and the modulo compare is exact however
many bursts pass while a write waits, including bursts that complete locally.

Commit
~~~~~~

The commit unit picks one write per cycle in this order:

* held writes (those with a parked snoop), in hold order, from a queue of 8,
* a device write whose turn has come,
* the registered chain successor of the previous commit,
* the registered pick of the full picker.

The chain continues to the next non-relaxed write on the ID list (without
ID-based ordering) or on the ID-and-tag list (with it). The committing write
needs no predecessor there, unless that list is its own wait list and it is
not relaxed (see Allocation). The ID list is preferred if both qualify. The
chain ignores barrier blocking, because a granted write is never blocked.
``wt_retire`` pulses in the commit cycle itself and ``wt_bdone`` one cycle
later. A device COMPLETION waits in a register and blocks commits for one
cycle to take the retire port. A tracker returns to the free list only after
its GRANT_ACK and its write-back have left and its error reports have
drained, while ``wt_busy`` drops at retire. The home matches a write-back by
its transaction ID, so that ID must not be reused earlier.

The write-back path reads the ownership buffer, byte mask and grant data RAMs
in the commit cycle and merges by the mask in the next. Device writes have no
grant, so their bytes outside the mask are sent as zero. The RAMs are read in
every cycle, so the commit decision reaches only their read addresses. The
started tracker and the retired tracker are registered as one-hot vectors,
and their index and fields (line, home, poison, burst index, response) are
selected in the next cycle for the write-back and for ``wt_bdone``. The fields are written only at
allocation or before the commit, so they still hold in that cycle. Only
``wt_commit_line`` is selected in the commit cycle, from the held write and
from the chain successor or pick, while the commit is decided. Held write-backs go
to their own queue, so a held commit is never refused for want of normal
queue space. Both queues drain in commit order, kept by a one-bit order FIFO.

A normal commit (or device write) starts only if the unreserved data credits
in hand exceed the write-backs already started and not yet taken by the
port, held ones included. Each of those lowers the count in hand before the
new one reaches the port, and a held write-back leaving first could
otherwise spend the last credit above ``SNOOP_DEPTH`` that a queued normal
write-back was started on. A normal write-back therefore never waits for a
credit after its commit, and a held one waits at most for the few write-backs
started before it. The head of the order FIFO stays until the port takes
it, so ``m_wb_valid`` comes from the queues' flops and never waits for
``m_wb_ready``. A release discards the grant's data, poison and
error, and the line result and poison come from the grant in effect at
commit.

The registered pick commits on ``pick_go``, which carries ``wt_may_commit``
and so settles late in the cycle. The full picker therefore runs twice, once
with the registered pick among its requests and once without it, and
``pick_go`` only selects between the two results. The chain successor is
looked up for the held write, the registered successor and the pick before
the decision in the same way.

Measured in the unit testbench with grants returned youngest first, the
commit rate is 1.00 per cycle at the small build for full lines, partial
lines, non-coherent and no-snoop writes. The mid build commits a batch of 16
full or partial lines in 17 cycles (0.94), and the full build 128 full lines
in 129 cycles (0.99), so one cycle of each batch passes without a commit.

Read probe
~~~~~~~~~~

A coherent or non-coherent write line sends its ownership request, and its
request after a release, only when it holds a pass from the read probe. The
pass means that no read line of its line that was accepted or allocated
before it (any ID) is still waiting for its answer. A read counts while its
read tracker entry may issue (``rt_may_issue``) and its request waits to be
sent, is at the home or waits on a retry list for its credit grant. For a
write without ``wt_may_commit`` a read also counts after its answer for as
long as it is watched, because a mark in that time sends a replay at the
ordering point, and the home would hold that replay behind the write's grant
until a write-back that waits in stream order. A write with
``wt_may_commit``, which it keeps until it retires, commits as soon as it is
granted, so such a replay waits only for its write-back. The probe carries
the bit of the picked write (``wt_probe_free``). A read that has timed out
counts until its late answer, because a device read keeps the device turn
until then. An atomic's read tracker and a read that still
waits for an older write of its line do not count. The last kind waits for a
write that the probing write waits for too, so leaving it out keeps the hold
free of deadlock. Device writes and atomics take no ownership and are never
probed.

Reads accepted before the write that have not reached the ordering table
are covered too. A read burst hands over one line per cycle and a write
never waits for a read at the AW head, so a write accepted after an AR can
take its tracker before a later line of that read. The table gives each row
``wt_reads_in``, its aged bit, which is set once the read frontier has passed
the write's stamp. The probe carries the bit of the picked write
(``wt_probe_aged``), and while it is low the probe is also blocked by every
AR that the front end still holds on the write's 4 KB page
(``ar_pending_valid``, ``ar_pending_page``: the active burst, the two queued
ones and the one being accepted). A burst never leaves its page, so a page
compare covers all its lines, and ARs of other pages hold no write.

The probe is a pipeline of six cycles with one probe per cycle:

=====  ============================  ==========================================
Cycle  Unit                          Work
=====  ============================  ==========================================
p0     write tracker                 round-robin pick among entries in FILL or
                                     ASK with ``wt_may_request``, no pass and
                                     no probe in flight, into the probe
                                     register with its ``wt_reads_in``
p1     read tracker                  probe copied per group of 16 entries, and
                                     the link stage read (``rt_link_*``), the
                                     ``rt_alloc`` read and, for a write
                                     without ``wt_reads_in``, the pending ARs
                                     sampled
p2     read tracker                  every entry compares its line, the two
                                     sampled reads compare theirs and the
                                     pending ARs their page, into hit
                                     registers
p3     read tracker                  OR of the hits into the result register
                                     (``rt_probe_*``)
p4     write tracker                 result copied per group of 16 entries
p5     write tracker                 the entry sets its pass, or is probed
                                     again later if blocked
=====  ============================  ==========================================

A pass is kept through a RETRY and its credit grant and is cleared by a
release and by a new allocation. Probing starts in FILL, so for a full line
it overlaps the W beats. A watch starts only when a read's request leaves,
while the read counts, so after the pass of a write without
``wt_may_commit`` no read of the line accepted before it can send a replay.
Waiting for the watch to end is waiting for the read's ordering point, which
depends only on writes older than the read, so the hold closes no loop of
waits.

No read accepted or allocated before the write escapes the compare. The
write is taken in T and has ``wt_may_request`` from T + 2 at the earliest,
so p0 >= T + 2. A read accepted before the write that is still pending in
the front end at p1 is compared by page. Its burst stops pending in the
cycle after its last line is taken, when that line is in the link stage, so
a read that has left the front end by p1 is in one of the places below. A
read taken in T or earlier is in the link stage from the cycle after it was
taken until its ``rt_alloc`` in cycle a, and its entry can be compared from
a + 2, so at p2 the read is in one of three places:

* a <= p0, and the entry is compared itself with ``rt_may_issue``, which
  shows from a + 2,
* a = p1, and the ``rt_alloc`` sample of p1 holds it with
  ``rt_alloc_may_issue``,
* a > p1, and the link stage sample of p1 holds it with the link stage's
  line answer (``rt_link_may_issue``).

The may-issue bits are current at the compare. An older write of the line
that retires in cycle c gives the probing write ``wt_may_request`` from
c + 2, so p0 >= c + 2. The link stage steps past that write in c + 2 and the
read entries show it in ``rt_may_issue`` from c + 3, one cycle after the
write tracker and no later than p1. A read that is younger than
the write points at it or at a younger write of the line in every one of
these places, so it never blocks the write.

Snoop engine
~~~~~~~~~~~~

The engine has no input FIFO. A snoop is compared in the cycle it arrives from
the fabric port and decided in the next. ``snp_hold``, ``snp_release`` and
``snp_mark`` are combinational from the registered hits and the current
``wt_*`` and ``rt_watched`` vectors, so ``snp_hold`` depends on ``wt_commit``
of the same cycle. A commit in the decision cycle gives no hold pulse, and the
snoop is answered SNOOP_INVALID with ``snp_retire_held`` low. An undefined
opcode is answered SNOOP_INVALID and touches no tracker. A held snoop waits in
one of ``SNOOP_DEPTH`` parking slots. A parked write stays holdable, so a later
snoop of its line is parked on the same write. That snoop gives no second
``snp_hold``, because the write has one reserved write-back, and its answer
has ``snp_retire_held`` low. An answer enters the response queue in its
decision or commit cycle and is offered on ``m_snprsp`` in the next. The
answers of committed parked snoops enter one per cycle, oldest parked snoop
first. Each slot keeps the set of slots parked before it
(``parked_older_reg``), so a committed snoop waits only for older ones and
is never passed by a snoop parked after it. With
8 held snoops back to back the worst answer took 5 cycles at the top-level
ports in the unit testbench.

Fabric port
~~~~~~~~~~~

Readies to the units use ``m_fab_link_ack`` directly, and ``link_up`` (STATUS)
is registered one cycle late. Credit counters clear when the link drops. The
snoop credit rule is built with three counters:

* ``owed``, ``SNOOP_DEPTH`` at reset, plus one per ``snp_retire``, minus one
  per credit given, plus what the home held when the link dropped,
* ``bal``, held retires minus reserved write-backs sent,
* D and R, the data-out and response-out credits in hand.

One credit is given, and pulsed in the next cycle, when the link is up,
``owed > 0``, ``owed > bal``, ``D + owed - bal > SNOOP_DEPTH`` and
``R + owed > SNOOP_DEPTH``. This is the rule of the interface specification,
section Credits.

Protocol errors on inbound messages are found in the inbound stage. Several
protocol errors in one cycle give one ``err_valid`` pulse. Two answers to one
transaction in one cycle keep the data message and report the response. A rough synthesis (Yosys and ABC, OpenSTA, ASAP7 slow corner, full
build, no wire load) gave 1.61 ns on the worst path against 2.22 ns.

Device order, barriers and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The device queue has ``WRITE_TRACKERS + READ_TRACKERS`` entries. Device
allocations are registered before they enter it, which keeps the ordering
table's allocation decision off the queue's write enables. Each group of 16
queue slots is written from its own copy of those registers. A device write and
read allocated in one cycle are queued write first. The head is registered,
and the next device access gets its turn in the cycle after the previous one
completes. An access allocated into an idle queue gets its turn two cycles
after its allocation, so a device read reaches its turn in cycle 4 at the
earliest and is outside the 4-cycle idle read latency. The write tracker
registers its turn once more before it reaches the trackers, so a device
write issues one cycle later than a device read would.

The write trackers and the read trackers each take their own copy of the
head (``wt_go`` and ``rt_go``), because the index selects in every tracker and
one flop would drive both units. A copy holds zero while the head belongs to
the other side, and ``dev_go_write`` tells the sides apart.

The barrier table holds ``IOCB_BARRIERS`` (4) barriers, and the ordering table
holds a fifth barrier in its link stage while four wait for ``bar_bdone``. A
write keeps the set of barriers that were incomplete at its allocation.
``bar_bdone`` comes at least 2 cycles after the last write of the barrier's
set leaves ``wt_busy``, at most one per cycle, lowest entry first.

The error unit has two stages. Status, log and counts change two cycles after
a report reaches it, and ``irq`` follows INT_STATUS by one cycle. The ``irq``
register clears at the first edge of reset, so its output is gated with
``rst_n`` like the other outputs and is low in every reset cycle. Every report
carries the address or line, ID and tag that the log takes, so the error unit
reads no tracker state. The front end reports at most one error per cycle, AW
first, so an AR error waits one cycle. The fabric port reports a protocol
error with the message's line, if it has one, and counts its protocol errors
of a cycle (up to 8).

Each tracker keeps the ID and tag of its burst from allocation, beside its
line. A tracker report is built in two steps. One flagged tracker is picked
and the pick is registered as a one-hot vector, and in the next cycle the
picked tracker's line, ID and tag are selected into the report register. A
tracker that finishes in that cycle is not handed out by the free list for two
more cycles, so the fields still belong to the error.

* The read tracker reports one error per cycle, from flags that hold a
  tracker until it is picked, and its errors are counted from their reports.
  Each answer is logged when it arrives, also one that a replay replaces, and
  a replay is not sent before the pick of the answer it replaces.
* The write tracker's error flags are its error events registered, and last
  one cycle. One flagged tracker of a cycle is reported, with zero line, ID
  and tag for a protocol error, whose message names no line. The flags of
  every tracker are counted per type in a population count over two stages
  (groups of 16 trackers, then the groups), so the answer decode ends at the
  flag register. The counts arrive with the report, three cycles after the
  entry takes the answer, and set INT_STATUS, so a count, its INT_STATUS bit
  and the log entry change in the same cycle even when many trackers fail at
  one timeout tick.

The timeout tick prescaler runs freely from reset, and its period compare is
registered one cycle ahead of the 256-cycle wrap. The write tracker takes the
tick through a register of its own, together with the fabric answers (see
the interfaces between units, section Write tracker and fabric port).

The APB slave has ``s_apb_pready`` low in reset and high from the first cycle
after it. ``s_apb_prdata`` and ``s_apb_pslverr`` are registered from the
address held in the setup phase. ``int_clear`` and ``log_clear`` pulse in the
access phase, and register writes take effect in the next cycle.

Far atomics
~~~~~~~~~~~

An atomic is a write line operation that also takes a read tracker. Most of
its path is shared with writes and reads:

* The AW channel checks the form and the device region at the queue head. A
  good atomic sends its B record, then its R record, and its line one cycle
  after the R record, so that the reorder unit already holds the burst when
  the line is linked to it. The R record port is shared with AR. An atomic
  record goes first unless an AR record is already waiting there, and it
  always describes one INCR beat of size S.
* Its W beat is written over the operand bytes whatever the strobes, and
  ``line_done`` carries the operand mask (S bytes, or 2S for
  compare-and-swap).
* The ordering table links it as a write and takes the read free list head
  in its link stage (``rt_alloc`` with the atomic's fields from the link
  registers, ``wt_alloc_rt_index`` in the transfer cycle and
  ``rt_alloc_wt_index`` for the pair). It is ready only while no read or
  atomic is in a link stage, and a read taken with it waits one cycle.
* The write tracker holds it in ``STATE_ATOMIC_WAIT`` until it may request
  and may commit, picks one such atomic per cycle into the device issue slot,
  and sends it through the normal write-back queue as an ATOMIC message on
  unreserved credits. The data outside the mask is zero, as for a device
  write.
* The fabric port sends it on the read tracker's transaction ID and records
  that the tracker waits for ATOMIC_RESULT with no retry allowed.
* The read tracker starts its timeout at the write-back handshake
  (``atomic_sent``), writes ATOMIC_RESULT into the read data RAM, and queues
  the result or timeout for the write tracker on ``atomic_done``. That result
  shares the device completion register and takes the retire port in a cycle
  without a commit.
* ``wt_bdone`` carries the read tracker index into the B table. At the AXI B
  handshake the front end pulses ``bsent`` for that tracker, and only then is
  the line ``rt_ready`` for its R beat.

The watch compare for the bridge's own commits also takes the line of every
ATOMIC message, one cycle after the handshake.

A locally completed atomic has no trackers. Its R record is held in the AW
channel until the B handshake of its own B, so the AW channel waits behind it
for that time.

Two rules keep reads and atomics from starving each other. The front end
raises ``wline_hold`` while the AR channel is inside a burst, and the ordering
table then does not take an atomic. It raises ``rline_hold`` while an atomic
waits, the AR channel is between bursts and the next read burst was accepted
after the atomic, and the ordering table then does not take the first line of
that burst. A read burst accepted before the atomic is never held: the atomic
waits for a write tracker, a write tracker's ownership request may wait until
every read accepted before the write has reached the ordering table, and
holding such a read would close a loop. Both act on ready, so a line once
offered stays valid. An atomic waits at the AW head for older AR
bursts of its ID, and a read waits for older AW bursts of its ID including
their R records, so R records of one ID arrive in order of acceptance.

RAMs
----

Every RAM goes through ``iocb_ram_1r1w``. Read data is valid only in the cycle
after ``rd_en``, a read and write of one row in one cycle return the old data,
and a mask bit of 1 writes. For synthesis, an array stays in flops only when
it has fewer than 4,096 bits and fewer than 256 bits for each macro it would
take. With its write enables and read mux a flop array takes about 0.85 um\ :sup:`2`
a bit, against 229 um\ :sup:`2` for a 64x64 macro, so a larger array is
cheaper in macros. It is tiled from ``fakeregfile_64x64`` when it is at most
64 rows deep, otherwise from ``fakeregfile_128x64``, with banks chosen by the
upper address bits and a registered bank select. The macros register their
read data (218 ps after the clock at the slow corner), so only the bank
select mux follows them.

==================  ==========================  ==========  ==========  ===========
RAM                 Width x depth               small       mid         full
==================  ==========================  ==========  ==========  ===========
ownership buffer    512 x ``WRITE_TRACKERS``    8 x 64x64   8 x 64x64   8 x 128x64
byte masks          64 x ``WRITE_TRACKERS``     1 x 64x64   1 x 64x64   1 x 128x64
grant data          512 x ``WRITE_TRACKERS``    8 x 64x64   8 x 64x64   8 x 128x64
read request masks  64 x ``READ_TRACKERS``      1 x 64x64   1 x 64x64   2 x 128x64
read data           ``DATA_WIDTH`` x            8 banks,    4 banks,    1 bank,
                    ``READ_TRACKERS``, one      8 x 64x64   8 x 64x64   16 x 128x64
                    bank per AXI beat of a
                    line
R burst fields      (``ID_WIDTH`` + 27) x       flops       1 x 64x64   2 x 128x64
                    ``READ_TRACKERS``
==================  ==========================  ==========  ==========  ===========

The small build uses 26 macros, the mid build 27 and the full build 37.
Tracker addresses, IDs and tags are flops because they are compared every
cycle.

Queues
------

===========================  ===========================  ===================
Queue                        Unit                         Depth
===========================  ===========================  ===================
AW and AR burst queues       front end                    2 each, plus the
                                                          active burst
W skid buffer                front end                    2
W route FIFO                 front end                    8 lines
B and R skid buffers         front end                    2 each
write-back queues            write tracker                3 normal, 3 held
held commits                 write tracker                8
GRANT_ACK                    write tracker                one register,
                                                          round robin
parking slots                snoop engine                 ``SNOOP_DEPTH``
response queue               snoop engine                 ``SNOOP_DEPTH``,
                                                          rounded up to a
                                                          power of two
retry lists                  fabric port                  linked through the
                                                          trackers, one per
                                                          home and class
device queue                 maintenance                  ``WRITE_TRACKERS +
                                                          READ_TRACKERS``
barrier table                maintenance                  4
B burst table                reorder                      ``WRITE_TRACKERS``
R burst table                reorder                      ``READ_TRACKERS``
R start FIFO                 reorder                      4
R output FIFO                reorder                      3
===========================  ===========================  ===================

A skid buffer or FIFO has a registered ``s_ready``, low in reset and in the
first cycle after it.

The write trackers, the read trackers and both burst tables of the reorder
unit take entries from one free-list block (``iocb_free_list``). It keeps a
bit per free entry and a registered head, so an entry freed in cycle t can be
the head from t + 2.

Timing at 450 MHz
-----------------

The cycle is 2.22 ns. We keep each stage to about one compare tree, and
pickers wider than 32 requests are built in two levels of 16. The paths we
watch are these:

* the snoop CAM over 128 write and 256 read tracker lines, compared in stage
  one and qualified in stage two,
* the allocation compare of the key copies over the live trackers into the
  hit registers, and the reduce, bypass and link in the next stage,
* commit selection (held queue, device turn, chain successor, registered
  pick) into ``wt_commit`` and the snoop engine's same-cycle hold check,
* the write-back merge after a macro read,
* the ownership request and read request pickers over 128 and 256 trackers,
* the read probe compare of one line with 256 read tracker lines,
* the R start pick over 256 trackers and the R beat address step,
* the snoop credit compare in the fabric port.

``make synth`` runs the synthesis step of the stock OpenROAD flow for ASAP7
on the mid and full builds (``syn/config.mk``) and times the netlist with
OpenSTA at the slow corner against ``syn/iocb_top.sdc``. Every block pin has
a 600 ps maximum external delay, and the minimum delays only matter for
hold, which is checked in layout. The reset input is not timed before
placement, because its net is not buffered until then. No wires or clock
skew are modelled in this report, so its slacks are optimistic for paths
between units. ``make sta-mid`` times the mid netlist again with both (see
Layout, section Budgets between units). The report of a build is
``build/synth/<build>/report.txt``. A unit synthesized alone
(``make synth-unit-<build>-<unit>``) gets the port budgets of that section.

Both builds are synthesized hierarchically with Yosys's own Verilog reader.
Modules above about 200 gate equivalents keep their boundary, and ABC maps a
kept module once, however many instances share it. The reader names a module
built with parameters ``$paramod$<hash>\<name>``, and ``keep_hierarchy
-min_cost`` never keeps a module whose name starts with ``$``, so at first
every unit was flattened into the top and mapped in one ABC run.
``syn/name_modules.tcl`` renames these modules after their source before the
hierarchy is chosen (``iocb_fifo_1``, ``iocb_fifo_2`` and so on where one
source module is built several ways). The ordering table entries
get their own index on a tied port, so one write entry module serves every
row. The read entries are under the size limit and are flattened into the
ordering table, which is then the largest ABC run.

A register that is copied per group of rows is an instance of
``iocb_copy_reg``, which keeps its boundary at any size. Yosys merges flops
with equal inputs inside one module, so copies written as plain registers
came out of synthesis as one register again. The read tracker's allocation,
commit line and ATOMIC line, the write tracker's answers and timeout tick,
and the device queue's allocation are copied this way.

No path is optimized across a kept boundary, and ABC maps each module as if
its inputs arrived with the clock. A path through several units therefore
comes out slower than in a flat netlist. On the mid build the flat netlist
has 844 ps more worst slack (+509.2 against -334.6 ps) and 7% less area, for
1.6 times the CPU time in Yosys. We keep the hierarchy because the report
takes its cells and area by unit from it and because the units are laid out
one by one. A flat run is made with ``make synth-mid SYNTH_HIERARCHICAL=0``.
Its report has one unit in the cell table, but the worst path of each unit is
still found from the flop names. A flat run of the full build has not been
tried. The slacks of the hierarchical runs below are therefore pessimistic
for paths between units, and the flat run is the better guide to the logic
depth of such a path.

``syn/config.mk`` selects the ABC speed script for the small and mid builds
and for a unit synthesized alone at any build, and the area script for the
whole full build. On the mid build the speed script
gave -218.4 ps of worst slack against -347.3 ps with the area script and 6%
less area, for 1.5 times the CPU time in Yosys. At the full build the ABC
step took 39 minutes with the area script. With the speed script it was still
mapping the R list after 53 minutes, and that run was stopped, so there are
no full figures with the speed script.

We aim for 333 ps of setup slack (15% of the cycle) at this step, because
wires and clock skew are not modelled yet. The RTL of this release (commit
a6fbe42) gives:

.. list-table:: Synthesis of this release, units kept, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 18 12 12 14 14 16 14

   * - Build
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup slack
     - Wall time
     - Measured by
   * - mid, speed script
     - 177,884
     - 30,098
     - 27 x 64x64
     - +425.8 ps
     - 12 min
     - ``make synth-mid``
   * - full, area script
     - 1,305,589
     - 173,525
     - 37 x 128x64
     - +328.3 ps
     - 35 min
     - ``make synth-full``

The mid build's worst path runs from the AW address port through the AW
splitter's line count. The full build's is described after its unit table.
Both runs were made at the same time on a machine shared with a test run,
and the full build peaked at 4.5 GB. The next table gives runs made on the
RTL before the timing changes, while the flow was being set up, and the unit
tables after it come from the runs of this release.

.. list-table:: Synthesis of the RTL before the timing changes, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 22 11 10 11 11 13 9 13

   * - Build and flow
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup slack
     - Wall time (Yosys CPU)
     - Peak memory
     - Measured by
   * - mid, units kept, speed script
     - 171,024
     - 28,700
     - 27 x 64x64
     - -334.6 ps
     - 19 min (490 s)
     - 0.75 GB
     - ``make synth-mid``
   * - mid, no module kept, speed script
     - 151,605
     - 26,679
     - 27 x 64x64
     - +509.2 ps
     - 26 min (777 s)
     - 0.73 GB
     - ``make synth-mid SYNTH_HIERARCHICAL=0``
   * - mid, units kept, area script
     - 191,656
     - 30,446
     - 27 x 64x64
     - -447.9 ps
     - 11 min (333 s)
     - 0.79 GB
     - ``make synth-mid ABC_AREA=1``
   * - mid, old RAM rule, units kept, speed script
     - 196,652
     - 31,424
     - 24 x 64x64
     - -218.4 ps
     - 17 min (580 s)
     - 0.81 GB
     - ``make synth-mid``
   * - mid, old RAM rule, units kept, area script
     - 219,447
     - 33,495
     - 24 x 64x64
     - -347.3 ps
     - 37 min (376 s)
     - 0.88 GB
     - ``make synth-mid ABC_AREA=1``
   * - mid, old RAM rule, no module kept, area script
     - 183,897
     - 29,865
     - 24 x 64x64
     - +568.5 ps
     - 46 min (509 s)
     - 2.2 GB
     - ``make synth-mid ABC_AREA=1 SYNTH_CANONICALIZE_TCL=``
   * - full, units kept, area script
     - 1,175,541
     - 156,621
     - 37 x 128x64
     - -5,037.9 ps
     - 1 h 42 min (3,116 s)
     - 4.1 GB
     - ``make synth-full``
   * - mid, slang front end, area script
     - 217,654
     - 33,347
     - 24 x 64x64
     - -299.8 ps
     - 22 min
     - not taken
     - ``make synth-mid``
   * - full, slang front end, speed script, RTL before the timing changes
     - 1,025,325
     - 143,184
     - 37 x 128x64
     - -4,626.4 ps
     - 2 h 21 min in Yosys
     - 3.1 GB
     - ``make synth-full``

The first row is the flow of ``syn/config.mk``. The rows with the old RAM
rule keep the byte masks and R burst fields of the mid build in flops. The
RAM rule changes nothing at the full build, where every RAM has 4,096 bits or
more. The full build has the same flops in every unit as the slang run (within
16), and its worst path runs from the maintenance unit through the commit
choice into an ordering table write entry. The
slang rows come from earlier runs of the RTL of their time and are kept for
comparison. Every run was made on a machine shared with other jobs, with a
load average of about 30 on 8 cores, so the wall times vary by a factor of
three between runs of similar work. The CPU time of the Yosys step is given
in brackets.

.. list-table:: Cells, flops, macros and worst path of each unit, mid build (``make synth-mid``)
   :header-rows: 1
   :widths: 16 10 9 7 44 14

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst path (start to end)
     - Slack (ps)
   * - top level glue
     - 25
     - 11
     - 0
     - ``s_axi_awuser[20]`` to ``s_axi_awready``
     - +808.5
   * - ``u_addr_map``
     - 4,111
     - 0
     - 0
     - no flops, ports only
     -
   * - ``u_apb_regs``
     - 4,794
     - 727
     - 0
     - ``s_apb_paddr[4]`` to ``u_apb_regs/prdata_reg[3]``
     - +1,150.4
   * - ``u_axi_front``
     - 14,061
     - 1,959
     - 0
     - ``s_axi_awaddr[31]`` to ``u_axi_front/u_aw_split/lines_left_reg[1]``
     - +425.8
   * - ``u_error_unit``
     - 3,034
     - 427
     - 0
     - ``s_apb_psel`` to ``u_error_unit/log_addr_reg[0]``
     - +1,054.5
   * - ``u_fabric_port``
     - 12,214
     - 2,429
     - 0
     - ``m_fab_link_ack`` to ``u_fabric_port/u_dispatch/err_count_reg[1]``
     - +746.4
   * - ``u_maint_atomic``
     - 2,929
     - 526
     - 0
     - ``u_fabric_port/u_credits/dat_count_reg[2]`` to ``u_maint_atomic/wt_go_index_reg[1]``
     - +910.2
   * - ``u_order_table``
     - 44,330
     - 4,023
     - 0
     - ``u_order_table/g_write_entry[1].u_entry/live_reg`` to ``u_order_table/g_write_entry[0].u_entry/pred_aged_reg[0]``
     - +547.7
   * - ``u_read_tracker``
     - 27,966
     - 3,946
     - 9
     - ``m_fab_link_ack`` to ``u_read_tracker/g_tracker[29].u_entry/ready_reg``
     - +974.8
   * - ``u_resp_rob``
     - 21,568
     - 3,237
     - 1
     - ``u_resp_rob.u_rlist/picked_tracker_reg[0]`` to ``u_resp_rob.u_rlist/above_last_reg[31]``
     - +1,060.0
   * - ``u_snoop_engine``
     - 5,028
     - 406
     - 0
     - ``u_fabric_port/u_credits/dat_count_reg[2]`` to ``u_snoop_engine/queue_entry_reg[7][10]``
     - +771.3
   * - ``u_write_tracker``
     - 37,824
     - 6,201
     - 17
     - ``u_write_tracker/u_commit/continuation_valid_reg`` to ``u_write_tracker/u_commit/pick_index_reg[2]``
     - +992.2

.. list-table:: Cells, flops, macros and worst path of each unit, full build (``make synth-full``)
   :header-rows: 1
   :widths: 16 10 9 7 44 14

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst path (start to end)
     - Slack (ps)
   * - top level glue
     - 39
     - 17
     - 0
     - ``s_axi_awuser[23]`` to ``s_axi_awready``
     - +904.2
   * - ``u_addr_map``
     - 5,564
     - 0
     - 0
     - no flops, ports only
     -
   * - ``u_apb_regs``
     - 4,624
     - 727
     - 0
     - ``s_apb_paddr[10]`` to ``u_apb_regs/prdata_reg[15]``
     - +950.8
   * - ``u_axi_front``
     - 28,125
     - 4,083
     - 0
     - ``s_axi_awaddr[35]`` to ``u_axi_front/u_aw_split/resp_reg[1]``
     - +654.1
   * - ``u_error_unit``
     - 3,788
     - 461
     - 0
     - ``s_apb_psel`` to ``u_error_unit/log_addr_reg[44]``
     - +1,030.5
   * - ``u_fabric_port``
     - 44,602
     - 6,469
     - 0
     - ``s_fab_rsp_txn[1]`` to ``u_fabric_port/u_dispatch/err_count_reg[2]``
     - +771.8
   * - ``u_maint_atomic``
     - 34,232
     - 5,004
     - 0
     - ``u_write_tracker/device_index_reg[0]`` to ``u_maint_atomic/wt_go_index_reg[0]``
     - +328.3
   * - ``u_order_table``
     - 532,098
     - 35,086
     - 0
     - ``u_order_table/link_write_valid_reg`` to ``u_order_table/g_write_entry[0].u_entry/pred_stamp_reg[33]``
     - +523.2
   * - ``u_read_tracker``
     - 250,757
     - 31,427
     - 18
     - ``m_fab_link_ack`` to ``u_read_tracker/g_tracker[113].u_entry/ready_reg``
     - +622.9
   * - ``u_resp_rob``
     - 189,458
     - 29,183
     - 2
     - ``u_resp_rob.u_rlist/picked_tracker_reg[3]`` to ``u_resp_rob.u_rlist/picked_tracker_reg[5]``
     - +593.5
   * - ``u_snoop_engine``
     - 34,568
     - 766
     - 0
     - ``u_write_tracker/device_index_reg[0]`` to ``u_snoop_engine/queue_entry_reg[2][4]``
     - +502.7
   * - ``u_write_tracker``
     - 177,734
     - 21,752
     - 17
     - ``u_write_tracker/device_index_reg[0]`` to ``u_write_tracker/u_commit/u_held_queue/storage_reg[2][1]``
     - +389.8

The whole full build meets the clock, and its worst path, +328.3 ps, runs
from the write tracker's device turn (``device_index_reg``) through the
commit decision into the maintenance unit's go index, a path between two
kept units. Every unit's worst path inside the whole build has at least
+389.8 ps but the maintenance unit and the write tracker, which share that
path. The ordering table's worst path, +523.2 ps, runs from the link stage's
take into a new row's predecessor stamp.

The tables of the previous release had the full build at -4,907.4 ps, with
the AR splitter's line count reaching the ordering table's take decision,
the frontier reaching the stamp compares of every write entry, and the
pending unlink reaching the maintenance unit and the snoop engine. The
registered allocation pipeline, the two-step unlink and the per-group
copies (see Allocation) removed those paths.

The write tracker was also synthesized alone with
``make synth-unit-mid-write_tracker`` and ``make synth-unit-full-write_tracker``.
Every port of the unit then carries the 600 ps budget, so the worst paths
below start at ports that are registers in the other units. Before the
changes, ``dev_go_index`` ran through the device ready select, the commit
choice and the line select over every tracker into ``wt_commit_line``. The
device turn is now registered at the unit input, the commit line is chosen
from two candidates selected ahead of the decision, and the started and
retired trackers are registered before their fields are selected.

.. list-table:: Write tracker alone, slow corner, before placement
   :header-rows: 1
   :widths: 22 12 40 12

   * - Build and RTL
     - Cells
     - Worst path (start to end)
     - Slack (ps)
   * - mid, before
     - 39,101
     - ``dev_go_index[1]`` to ``wt_commit_line[17]``
     - +339.4
   * - mid, now
     - 40,475
     - ``m_wb_credits[3]`` to ``wt_retire_valid``
     - +546.3
   * - full, before
     - 115,901
     - ``dev_go_index[0]`` to ``wt_commit_line[11]``
     - -27.4
   * - full, now
     - 124,793
     - ``wt_may_commit[111]`` to ``wt_retire_valid``
     - +365.8

The ordering table was also synthesized alone, with every port budgeted
600 ps in and 600 ps out.

.. list-table:: Ordering table alone, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 24 12 10 14 26 14

   * - Build and RTL
     - Cells
     - Flops
     - Worst setup slack
     - Worst path (start to end)
     - Measured by
   * - mid, pending unlink, atomic ready still with the device hold
     - 37,446
     - 3,317
     - +265.0 ps
     - ``s_rline_stamp[6]`` to ``rt_order_point[23]``
     - ``make synth-unit-mid-order_table``

The worst mid path runs from the read line stamp through the device hold and
an atomic's ready into the read allocation and out on ``rt_order_point``.
Every path that ends at a flop had at least +866.2 ps. The atomic ready no
longer waits on the device hold, which takes the stamp compare off this path,
but the table has not been synthesized again since that change. A full run
of the table alone was stopped after about 50 minutes in the ABC mapping of
the table's own level, which holds the 256 flattened read entries, so the
full build has no unit figures of the current RTL.

The reorder unit, fabric port, snoop engine, address map and APB registers
were synthesized alone at the full build with the ABC speed script and every
port budgeted 600 ps in and out (``make synth-unit-full-<unit>``). Each run
was made on the commit named in the table, two at a time on the shared
machine (load average about 20 on 8 cores). Flops are summed over the unit's
kept modules. Most of the reorder unit's time went into the ABC mapping of
the R list (``iocb_resp_rob_rlist``).

.. list-table:: Units alone at the full build, speed script, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 14 9 7 7 35 9 8 11

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst path (start to end)
     - Slack (ps)
     - Wall time
     - Commit
   * - ``fabric_port``
     - 37,791
     - 6,469
     - 0
     - ``s_fab_rsp_txn[0]`` to ``u_dispatch/err_count_reg[2]``
     - +589.4
     - 5 min
     - 574f30a
   * - ``snoop_engine``
     - 26,966
     - 766
     - 0
     - ``wt_busy[57]`` to ``snp_hold_valid``
     - +339.2
     - 13 min
     - 574f30a
   * - ``addr_map``
     - 4,111
     - 0
     - 0
     - ``aw_addr[31]`` to ``aw_type[1]``
     - +402.0
     - 4 min
     - 574f30a
   * - ``apb_regs``
     - 4,804
     - 727
     - 0
     - ``s_apb_paddr[9]`` to ``int_clear[0]``
     - +635.0
     - 4 min
     - 574f30a
   * - ``resp_rob``, RTL before the start pick change
     - 201,806
     - 29,200
     - 2 x 128x64
     - ``u_rlist/picked_tracker_reg[0]`` to ``u_rlist/above_last_reg[41]``
     - +227.8
     - 99 min
     - 574f30a
   * - ``resp_rob``
     - 203,093
     - 29,200
     - 2 x 128x64
     - ``u_rlist/picked_tracker_reg[6]`` to ``u_rlist/picked_tracker_reg[0]``
     - +394.7
     - 92 min
     - c277512
   * - ``error_unit``
     - 3,299
     - 461
     - 0
     - ``fp_err_valid`` to ``increment_reg[62]``
     - +1,048.5
     - 4 min
     - e133c3d
   * - ``maint_atomic``, RTL before the allocation pipeline change
     - 25,913
     - 4,605
     - 0
     - ``bar_alloc_valid`` to ``barrier_clear_reg[2]``
     - +1,135.2
     - 3 min
     - e133c3d
   * - ``write_tracker``, with its own report fields
     - 140,270
     - 21,745
     - 17 x 128x64
     - ``wt_may_commit[91]`` to ``u_commit/pick_index_reg[4]``
     - +104.8
     - 8 min
     - e133c3d
   * - ``order_table``, registered allocation pipeline
     - 348,500
     - 31,413
     - 0
     - ``unlink_onehot_reg[63]`` to ``g_write_entry[0].u_entry/pred_aged_reg[0]``
     - -3,972.5
     - 47 min
     - e9d993b
   * - ``order_table``, leave registers and per-group link answers
     - 388,715
     - 35,086
     - 0
     - ``link_write_valid_reg`` to ``g_write_entry[112].u_entry/chain_index_reg[6]``
     - +276.2
     - 13 min
     - 4dce4e6
   * - ``read_tracker``, registered allocation pipeline
     - 213,455
     - 28,793
     - 18 x 128x64
     - ``commit_line_reg[26]`` to ``g_tracker[0].u_entry/marked_reg``
     - -88.8
     - 35 min
     - e9d993b
   * - ``axi_front``, registered allocation pipeline
     - 21,929
     - 4,083
     - 0
     - ``u_ar_split/lines_left_reg[3]`` to the output ``m_wkey_stamp[10]``
     - +363.7
     - 18 min
     - e9d993b
   * - ``maint_atomic``, registered allocation pipeline
     - 26,072
     - 4,611
     - 0
     - ``wt_retire_index[3]`` to ``wt_go_index_reg[3]``
     - +1,103.0
     - 16 min
     - e9d993b
   * - ``read_tracker``, commit and ATOMIC lines copied per group
     - 224,114
     - 31,427
     - 18 x 128x64
     - ``dev_go_index[4]`` to ``u_request_picker/above_last_reg[49]``
     - +131.6
     - 8 min
     - 8006174
   * - ``read_tracker``, round-robin mask from the picked requests
     - 225,595
     - 31,427
     - 18 x 128x64
     - ``dev_go_index[7]`` to the mask RAM read address
     - +54.8
     - 14 min
     - 0add30a
   * - ``read_tracker``, round-robin mask from the grant
     - 225,430
     - 31,427
     - 18 x 128x64
     - ``dev_go_index[4]`` to the mask RAM read address
     - -94.8
     - 12 min
     - 0dafe3c
   * - ``write_tracker``, kept answer copies, commit picker run twice
     - 145,757
     - 21,752
     - 17 x 128x64
     - ``wt_may_commit[39]`` to ``atomic_pick_index_reg[5]``
     - +336.6
     - 12 min
     - e6109fa
   * - ``write_tracker``, atomic picker run twice as well
     - 146,247
     - 21,752
     - 17 x 128x64
     - ``wt_may_commit[47]`` to the output ``wt_retire_valid``
     - +301.8
     - 8 min
     - 09e2456
   * - ``maint_atomic``, kept device queue copies
     - 27,821
     - 5,004
     - 0
     - ``wt_retire_index[3]`` to ``rt_go_index_reg[0]``
     - +1,065.8
     - 5 min
     - 6f73974

The fabric port's worst path counts the protocol errors of an inbound
response, and its worst path into a flop of another kept module is +795.7 ps
(``s_fab_rsp_txn[0]`` to a read wait flop of ``u_pending``). The snoop
engine's worst path is the hold decision, which is combinational from the
current ``wt_*`` vectors (see Snoop engine). It runs from ``wt_busy`` through
the encoder of the hit tracker and its compare with ``wt_commit_index`` to
``snp_hold_valid``. Its worst path into a flop is +682.9 ps. The address map has
no flops, and its path is the page compare and region pick from the start
address to the region type. The APB registers' worst path into a flop is
+1,125.6 ps. The error unit was run after its error reports took their own
fields, which removed its per-tracker ID and tag inputs. Its worst path runs
from the fabric port's error pulse into the increment of an error count. The
maintenance unit was run before the restructured allocation pipeline reached
it, and its worst path runs from a barrier allocation into a barrier's flag
that its set of incomplete writes is empty.

The ordering table meets the clock alone since the unlink takes two steps
(see Allocation). With the leave registers alone it was at -3,333.5 ps,
because the link answer reached every row from one gate. With per-group link
answers it was at -42.1 ps, because the read link stage's ordering bit did
the same, and then at -26.0 ps on ``rt_alloc_order_point`` through the link
stage's take. Its worst path now runs from the link stage's take through the
new row's select into its chain register, and every port path has at least
+689.0 ps. The netlist keeps all 148 ``iocb_copy_reg`` instances of the unit,
3,788 flops in all.

The read tracker missed the clock alone while ``commit_line_reg`` drove the
own-commit compare of all 256 entries. With a copy of the line per group of
16 entries it has +131.6 ps. Its worst path now takes ``dev_go_index`` at the
port budget through the device turn decode, an entry's request, the request
picker and its encoder into the picker's round-robin mask, and the same cone
reaches the mask RAM's read address at +204.5 ps. We built the mask as a
prefix OR twice, from the two pickers' requests and from the grant, and both
runs were slower (see the table). The mapping grew a longer buffer tree on
the upper picker's valid, which selects the grant, so the encoder and shift
stay.

The write tracker meets the aim alone since the commit picker runs twice. Its
worst path takes ``wt_may_commit`` through the device write's ready check
and the device issue decision into the atomic picker, which leaves out the
atomic issued in that cycle. The commit pick has +386.2 ps and
``wt_retire_valid`` +366.4 ps. Running the atomic picker twice in the same
way gave +301.8 ps, because the issue decision then fanned out further and
its buffer tree slowed ``wt_retire_valid`` and the commit pick. That change
was reverted. Every other kept module of the unit has at least +450.8 ps.

Every per-group copy is present in the netlists as its own instance of
``iocb_copy_reg``:

* read tracker, 16 groups of 174 flops (2,784),
* write tracker, 8 groups of 25 flops (200),
* maintenance unit, 24 groups of 17 flops (408).

The maintenance unit has 393 flops more than before, so its plain group
copies had been merged into one register. The write tracker's answer copies
were never merged, because each group loads only for its own answers, and
only its timeout tick gained copies. These runs were made one at a time, at a
load average of 9 to 16.

The reorder unit fell short of the aim in the R start pick. Its worst path
ran from the picked tracker register (``picked_tracker_reg``), through the
compare of a waiting first line against it, the two pickers over 256
trackers, the grant encoder and a 256-bit shift, into the round-robin mask
(``above_last_reg``). The trackers above the granted one are exactly those
with a request below them, so the mask is now a prefix OR of the request
vectors, which runs beside the pickers. The 20 worst endpoints of the earlier
netlist were all mask bits. Leaving the mask out, its worst path was +358.7
ps, from ``picked_tracker_reg[0]`` through the pick and the grant encoder back
into ``picked_tracker_reg[6]`` (read with OpenSTA from the same netlist).
With the change the reorder unit meets the aim at +394.7 ps, and its worst
path is now the pick and grant encoder into ``picked_tracker_reg``.

Line data is kept in macros wherever a RAM holds it. The write-back queues
(3 entries each), the R output FIFO (3 entries) and the W and R skid buffers
(2 entries) stay in flops. They are at most 3 deep against the 64 rows of the
smallest macro, and the macro's registered read would add a cycle to the
write-back and R paths.

The largest flop arrays outside ``iocb_ram_1r1w`` at the full build hold
indexes and tags, not line data. The device queue of the maintenance unit
(3,456 flops) takes two writes a cycle and reads its head without a register,
and the read retry links of the fabric port (2,048 flops) are read without a
register, while a macro has one write port and a registered read. The tags,
IDs and line indexes of the ordering table's read entries and the links of
the R list are registers of each entry's own logic and stay in flops.

Layout
------

The mid build alone has over 170,000 cells, so we lay the block out unit by
unit. ``make pnr-<unit>`` runs the stock OpenROAD flow for ASAP7 on one unit
with the synthesis config and SDC, ``DESIGN_NAME`` set to the unit's module
and the unit's parameters taken from its row in the Makefile. The address
map has no clock port and is timed from a virtual clock of the same period.
The corners are WC (slow) and BC (fast). A register-file macro is placed
inside the unit that owns its RAM, with a halo of 2 um.

Every port delay of a unit is taken from the clock arrival at one flop of
the unit, the first flop by name (``set_input_delay -reference_pin`` and
``set_output_delay -reference_pin``). A unit input is launched, and an
output captured, by a flop of another unit behind its own clock tree, and
the units are to be assembled under one balanced tree, so that flop is
clocked about when the reference flop is. Before the clock tree is built the
reference arrival is the ideal edge. Earlier runs took the minimum input
delay from the ideal edge, first 50 ps and then 150 ps, and hold repair at
the clock tree step ran out of buffers on the front end and on the write
tracker (see Hold at the clock tree step).

``syn/pnr_report.sh`` reads the flow's reports and metrics and writes
``build/pnr/<unit>/report.txt``. A run passes when the route step's own check
finds every net routed, the detailed router reports no DRC violation, and
neither the worst setup path nor the worst hold path over both corners has
negative slack. A missing report, section or figure fails the run, and so does
a finish report older than the log of an earlier step, which is left from a
previous run.

Budgets between units
~~~~~~~~~~~~~~~~~~~~~

A path between two units is checked in two runs, the driving unit's up to
its output port and the receiving unit's from its input port. The maximum
delays of the two ports must leave the wire between the units and the skew
between their clock trees, so for every net between two units

    output budget of the driver + input budget of the receiver >= 2,222 ps + allowance

The allowance is 78 ps into a unit with flops. The address map has none
and passes every path on to a unit that captures it, so it gets only the
28 ps of wire. The two parts are these:

* 28 ps of wire, the Elmore delay of 100 um of signal wire with the
  platform's RC (0.0323 kOhm and 0.173 fF per um). 100 um is about the
  distance between the centres of two neighbouring units of the mid build,
  whose dies are 60 to 120 um on a side.
* 50 ps of skew between the trees of two units. A unit tree has up to about
  500 ps of insertion delay at WC (244 to 493 ps in the write tracker at the
  small build), and a top-level tree that balances the roots of the units
  should match them to about a tenth of that.

``make budgets`` runs ``syn/interunit.tcl``, which times the units-kept
netlist of the mid build (``make synth-mid``) at WC with the allowance on
every net between units. For each such net it takes the arrival at the
driving pin and the worst slack at the receiving unit's pins. The slack is
shared equally by the units on the worst path through the net, which gives
each unit half on a path from a flop of one unit to a flop of the next.
Some paths pass through a unit without a flop, such as every path through
the address map and the snoop engine's same-cycle hold check (``wt_commit``
to ``snp_hold``), and then each unit on the path gets its share. A unit with
flops takes the skew on every input, so a path through such a unit is
charged the skew once more, and that is taken from the path's slack before
it is shared. Because one budget serves every path through a port, the
script also looks at the worst path that passes through the driving or the
receiving unit and moves the split towards it, by at most half of the worst
path's own split. The input budget of a receiving port is the arrival plus
the allowance plus the share of the units before it, and the output budget
of a driving port is the period less the arrival and that share, taken over
all of its receivers. A net with no timed path, such as a constant bit,
gets half of the period and allowance on each side. No budget is below
130 ps (50 ps of clock to output plus the allowance), and the script reports
an error if any pair of budgets leaves less than the allowance.

The budgets are written as one file per unit under ``syn/budgets``, and
``syn/iocb_top.sdc`` applies the file of the unit it constrains. A run of
``make budgets`` takes about 15 minutes. The files must be made again when
the ports of a unit or the logic near them change. A budgeted port that a
unit no longer has is skipped, and a port without a budget gets the block
budget. A unit synthesized alone at another build gets the budgets of the
port bits that the mid build has.

Each unit was synthesized alone at the mid build with the budgets of
f7abd4b (``make synth-unit-mid-<unit>``, commit 43b09bb, the write tracker
at 3b7e130) and timed at WC before placement:

.. list-table:: Units alone with the unit budgets, mid build, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 24 12 50 14

   * - Unit
     - Cells
     - Worst path (start to end)
     - Slack (ps)
   * - address map
     - 4,111
     - ``ar_addr[26]`` to ``ar_type[1]``
     - +106.8
   * - APB registers
     - 4,794
     - ``regions_reg[291]`` to ``cfg_regions[291]``
     - +289.7
   * - front end
     - 14,624
     - ``u_aw_split/line_stamp_reg[6]`` to ``m_rline_hold``
     - -63.2
   * - error unit
     - 3,110
     - ``log_clear`` to ``log_addr_reg[0]``
     - +434.3
   * - fabric port
     - 12,162
     - ``s_wb_valid`` to ``atomic_sent_valid``
     - +119.1
   * - maintenance and atomics
     - 2,926
     - ``wt_retire_valid`` to ``rt_go_index_reg[1]``
     - +273.7
   * - ordering table
     - 44,317
     - ``s_wkey_rtype[1]`` to ``wkey_rtype_reg[1]``
     - +118.9
   * - read tracker
     - 31,247
     - ``atomic_sent_valid`` to ``g_tracker[13].u_entry/state_reg[0]``
     - +134.4
   * - reorder unit
     - 21,767
     - ``rt_ready[21]`` to ``rdata_read_valid``
     - +238.0
   * - snoop engine
     - 4,888
     - ``wt_commit_valid`` to ``snp_hold_valid``
     - +13.3
   * - write tracker
     - 39,104
     - ``u_writeback`` order FIFO head to ``m_wb_reserved``
     - +58.0

One unit misses. The front end misses by 63.2 ps on the path from the stamp
of its AW split to ``m_rline_hold``, the hold of reads accepted after a
waiting atomic, which came after the budgets. The front end's layout with
the same budgets met setup with +4.0 ps (README, layout table). The snoop
engine has the least slack of the units that meet the clock.

The other delays are the same for every unit:

=========================  =================================================
Constraint                 Value
=========================  =================================================
block pins, maximum        600 ps in and out
unit inputs, minimum       50 ps (the clock-to-output time of the launching
                           flop and its buffer, a little under that of the
                           library's flops at BC)
unit outputs, minimum      -50 ps, so every output holds until 50 ps after
                           the edge, as the inputs assume
reset                      the same as the other inputs
input driving cell         ``BUFx2_ASAP7_75t_R``, the flow's port buffer
output load                18 fF, the 100 um wire and one gate input
=========================  =================================================

Note that the driving cell adds its own delay (about 16 ps at WC) after the
input budget, which already holds the driver's delay, so a unit run is that
much pessimistic on its inputs. The skew between unit trees is not in the
hold checks of a unit run. It is seen only in the hold check of the whole
netlist below, which comes before any hold repair.

``make sta-mid`` times the same netlist with the allowance as clock
uncertainty (50 ps for setup and for hold) and the 28 ps and 17.3 fF on
every net between units, setup at WC and hold at BC, and writes the worst
slack of each pair of units and the worst paths between units to
``build/sta/mid/report.txt``. Paths from and to the block pins keep their
600 ps. The reset is left out, because its net is not buffered before
layout and every unit takes it from the block pin.

On the units-kept mid netlist of the present RTL (``make synth-mid`` at
3b7e130) it gives the figures below. Every pair of units meets setup, the
write tracker's pairs with +606.2 ps or more.

.. list-table:: Paths between units, mid build, before placement
   :header-rows: 1
   :widths: 22 12 66

   * - Check
     - Worst slack
     - Path (start to end)
   * - setup at WC
     - +254.4 ps
     - ``s_axi_araddr[18]`` through the AR splitter and the address map into
       ``u_axi_front/u_ar_split/device_wait_reg``
   * - hold at BC into macros
     - -41.0 ps
     - ``u_axi_front/u_wdata/done_mask_reg[11]`` to a write data pin of the
       write tracker's mask RAM
   * - hold at BC, pairs that meet it
     - +2.7 ps
     - write tracker to read tracker, the least of the pairs without a
       violation

Every hold violation between units is on the write data of a register-file
macro, whose library hold time is 50 ps. The write tracker, read tracker and
reorder unit have such receiving pins below zero, fed by the front end, the
fabric port and the ordering table. A unit run sees these pins with the
50 ps input assumption and no skew, so its hold repair only adds the unit's
own margin (``HOLD_SLACK_MARGIN``, 20 ps in the trackers and none in the
reorder unit). With 50 ps of skew between the trees such a path can still
miss hold by up to 30 ps in the trackers and 50 ps in the reorder unit after
assembly.

Unit sizes
~~~~~~~~~~

Every unit is laid out at the mid build with its full tracker counts. It is
the largest build at which each unit stays under the 60,000 cells we allow a
run (about 18 GB on ASAP7). The ordering table, the largest unit, has 44,330
cells at the mid build (``make synth-mid``) and 532,098 at the full build
(``make synth-full``), and the read tracker, reorder unit and write tracker
each have over 150,000 cells at the full build. Some smaller units of the
full build would fit a run, but none of its units has been laid out.

The reorder unit and the write tracker were also run at the small build (64-bit
data, 8 write and 8 read trackers), to find out whether the 150 ps budget
clears hold repair on a unit of many flops and how long detailed routing takes
on a unit of about 30,000 cells. These runs are trials of the flow and not the
sizes of ``make pnr``.

The top has no layout of its own, because it holds no logic. The fabric port
drives ``atomic_sent_valid`` from its write-back handshake and opcode, which
was the top's one assignment before, so ``iocb_top`` is only wiring between
the units. The synthesis report counts a few cells under the top of the small
build, because the reorder unit's own registers (7 flops and their reset
gates) fall below the keep size and are flattened into the top. They are laid
out with the reorder unit. The wiring would be placed by an assembly that
takes the laid-out units as blocks, the flow's hierarchical route, which we
have not run. Until then the paths between units are covered by the unit
budgets and by ``make sta-mid`` on the synthesized netlist.

Hold at the clock tree step
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the minimum input delay taken from the ideal edge, no single figure
fitted every unit. At 150 ps the reorder unit at the small build had 24 hold
endpoints after the tree was built and the fabric port 1,512, which the
repair fixed with 3 and 1,928 buffers. The write tracker at the small build
has a tree of up to six buffer levels with 244 to 493 ps of insertion delay
at WC, and 2,643 endpoints fed from its ports violated hold, down to -314.9
ps from ``rst_n``. The repair stopped at its buffer limit at -205.8 ps.

With the delays taken from a flop of the unit, the launch follows the unit's
own tree at both corners. The front end, fabric port, reorder unit and error
unit then had no hold violation at the clock tree step. The read tracker at
the mid build repaired 391 endpoints with 644 buffers. The write tracker at
the mid build repaired 1,170 endpoints with 3,410 buffers (2.6% of its
area), all on the write data pins of its register-file macros, whose library
hold time is 50 ps. After global routing one such pin was still at -4.2 ps at
BC, where the macro clock has a 277 ps slew. A first try that set a minimum
input delay per unit from the WC insertion delay of its own tree was
dropped, because at BC it left the input hold check loose by about half the
tree.

``syn/config.mk`` now has the two trackers repair hold to 20 ps
(``HOLD_SLACK_MARGIN``), so that routing cannot take a macro pin below zero.
On the write tracker at 034a079 the clock tree step then repaired 1,165
endpoints with 2,952 buffers to +20.0 ps. The routed write tracker at
3b7e130 ended with +29.2 ps of hold at BC (README, layout table).

Run time
~~~~~~~~

Detailed routing takes most of a run, and pin access and the first routing
pass take most of that. The reorder unit at the small build (8,124 cells)
spent 12.5 minutes in global routing, most of it in pin access, and 28
minutes in the first detailed routing pass, with 2 threads at about 60% of a
core each on the shared machine. That pass left 1,482 violations, 1,153 of
them on M2 (657 end-of-line keep-outs), and 45% of the wire was on M2. The
APB registers (4,569 cells) had left 1,381 violations after their first pass,
and a run at 25% utilization and 0.45 density left 1,369, so spreading the
cells does not help. This points at the cells' pin access on M2 rather than at
crowding.

Padding cells by two sites in global placement and one in detailed placement
keeps neighbouring cells from abutting, which is what makes pin access slow.
On the reorder unit at the small build it cut pin access from 15 CPU minutes
to 1, over global and detailed routing, and global and detailed routing
together from 59 to 43 CPU minutes. The router still needed four passes
(1,420, 108, 57 and 0 violations against 1,482, 123, 53 and 0), so the M2
violations themselves are not fewer. The run took 40 minutes against 109,
most of the difference being a less loaded machine, and passed with the same
figures (table below).

On the write tracker, with its 17 macros and 3,022 pins, detailed placement
could not place 7 port buffers and one other buffer with the padding. With the
padding in global placement only, one clock buffer could not be placed at the
clock tree step. Without padding both steps passed. ``syn/config.mk``
therefore pads every unit except the write tracker and the read tracker,
which hold the macros of the small build. The reorder unit has one macro at
the mid build and passed with the padding. The reorder unit (21,484 cells)
routed in 55 minutes in all at the mid build. The write tracker at the mid
build (52,660 cells after the flow's buffers, 17 macros) spent 54 minutes in
detailed routing with 6 threads, in five passes (11,113, 2,011, 1,373, 10
and 0 violations), and its run peaked at 20.2 GB. Its whole run took 80 minutes.

The detailed router of the ordering table at the mid build (44,330 cells,
padded) holds 11 to 15 GB. Its first run was ended by the kernel for want
of memory at 60% of the first pass, at 11.4 GB, while two other units were
routing beside it. Since then the runs on this machine pass their detailed
routing one at a time, or two small units together, so that the routers
fit in its 24 GB, and a run that waited for its turn says so.

Results
~~~~~~~

The figures of every run, with the commit of its RTL and SDC, are in the
layout table of the README (Friarbird-IOCB, section Measured results). Cells
and area there are the flow's final standard-cell count and area, with the
buffers it inserted. Run time is the sum of the flow's step times, with the
thread count given in the table, on a machine shared with tests and other
runs. The hold figure is the worst hold path over both corners, marked (WC)
where it fell at WC. A run that waited for memory before its detailed
routing, as described under Run time, has that wait taken out of its run
time.

The pins of a unit must fit along its die edge, about ten per micron, so the
snoop engine (2,224 pins) and fabric port (3,537) are laid out at 20%
utilization. At 40% the snoop engine's pin placement failed. The error unit
once took the line, ID and tag vectors of every tracker (3,563 pins) and did
not route at 10%. It has 610 port bits at the mid build since its reports
carry their own fields, and it passed at 40%. On the RTL of fd38dc0 the write tracker had 3,482 pins at the
mid build, the read tracker 2,758, the ordering table 2,456 and the reorder
unit 527, which fit at 40%.

Note that the BC Liberty files of the platform come from a later release than
the WC files, and the flow warns (STA-1111) that the timing groups of the
XOR, XNOR and half-adder cells of the BC files are not found in the WC cells.
We did not check how OpenSTA times those arcs at BC.

Unit interfaces
---------------

Every valid and ready pair below follows the AXI rule: a transfer happens in a
cycle where both are high, and valid with its payload is held until then.
Signals named ``*_flat`` carry one field per tracker, tracker ``i`` in bits
``[i*W +: W]``. Event signals without a ready are single-cycle pulses that the
receiver must always take.

Address map
~~~~~~~~~~~

The front end presents the start address of each queue head on
``aw_map_addr`` and ``ar_map_addr`` and gets the region type back in the same
cycle. The map compares page numbers only, and a region with base above
limit matches nothing.

Front end to ordering table
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end splits each burst into line operations, one per cycle and
channel, in burst address order (wrap order for WRAP). A line operation
carries the request's ID, tag, relaxed and ID-based ordering bits, poison,
no-snoop, opcode, region type, line address, acceptance stamp and the index of
its burst record in the reorder unit. A read line operation also carries
``rline_mask``, the bytes of its run of beats. A barrier is one write line
operation with the barrier opcode. Local errors (unmapped, refused) produce no
line operation, only a burst record with zero lines on ``bburst`` or
``rburst``.

Each splitter also drives ``wkey_*`` or ``rkey_*``, the ID, tag, line, stamp
and class of the line its line register holds after the next edge, with
``*key_load`` high when the register takes a new line. The ordering table
keeps its key copies from these. Both readies come from registers.
``wline_ready`` is high only while a write tracker is free (or the operation
is a barrier) and no hold applies, and ``wline_index`` gives the allocated
write tracker in the transfer cycle. The front end then routes the line's W
beats to that row. ``rline_ready`` is ``rt_free_valid`` unless the read hold
or an atomic in the link stage holds it.

Acceptance stamps count accepted AR bursts, and an AW takes the stamp of the
last AR before it, so an AW and an AR accepted in the same cycle take the AW
first. The ordering table links a read line only behind writes whose stamp is
lower than the read's, and ``read_frontier`` tells it which stamps no read
still to come can be older than.

Ownership buffer fill
~~~~~~~~~~~~~~~~~~~~~

W beats write the ownership buffer row of their line through a full-line port
(``obuf_write_data`` with a 512-bit bit mask built from the strobes). In the
cycle of the line's last row write the front end pulses ``line_done`` with the
line's final 64-bit byte mask. Beats are counted from AWLEN and WLAST is
ignored. A line whose strobes are all zero still completes with an empty mask.

The W route takes bursts in AW order. The entry of a burst's last line, or
the single dropped entry of a burst without lines, carries the burst's B
index. One cycle after that entry takes its last beat the front end pulses
``wlast`` with the index, and the B table sends no B before it. A burst
without lines, a barrier or a locally completed atomic can otherwise be done
long before its W beats arrive. A tracked line commits only after its
``line_done``, so ``wlast`` always comes first for tracked bursts and costs
them no B cycle.

Allocation
~~~~~~~~~~

The write and read trackers expose the head of their free lists
(``*_free_valid``, ``*_free_index``). The ordering table takes a tracker by
pulsing ``*_alloc_valid`` with the same index and the tracker's fields, among
them the ID and tag (``*_alloc_id``, ``*_alloc_tag``). ``rt_alloc`` also
carries ``rt_alloc_may_issue`` and ``rt_alloc_order_point``, the read's
ordering bits in its allocation cycle. A
tracker freed in cycle ``t`` may be offered again no earlier than cycle
``t + 2``, so a compare in flight never sees it reused. The allocation pulses
also go to the reorder unit (read trackers, for the line order of each burst)
and to the maintenance unit (device accesses), and ``bar_alloc`` carries a
barrier's burst index to the maintenance unit.

Ordering state
~~~~~~~~~~~~~~

The ordering table drives one bit per tracker.

* ``wt_may_request``: no older live write to the same line and no unfinished
  barrier ahead. A write asks for ownership only with this bit set and a
  pass from the read probe.
* ``wt_reads_in``: every read accepted before the write has reached the
  table. Without it the read probe also compares the write's page with the
  ARs still in the front end.
* ``wt_may_commit``: the write is the oldest uncommitted write on the list it
  waits on (ID list without ID-based ordering, ID-and-tag list with it), or it
  is relaxed, and no barrier blocks it (``wt_barrier_blocked`` from the
  maintenance unit).
* ``wt_chain_valid[i]`` and ``wt_chain_index_flat[i]``: the write that may
  commit in the cycle after write ``i`` commits, without arbitration.
* ``rt_may_issue``: every older same-line write has committed.
* ``rt_order_point``: every older write that the read must not pass has
  committed, or the read is relaxed.

Every bit is a register of the linked state. A write shows from the cycle
after its link, and a retire in cycle ``c`` shows from ``c + 2``.
``rt_may_issue`` and ``rt_order_point`` of a read show from the second cycle
after its ``rt_alloc``, and the read tracker uses ``rt_alloc_may_issue`` and
``rt_alloc_order_point`` until then. ``wt_retire`` is the one
retire port. A commit or a device completion unlinks exactly one write per
cycle. ``wt_alloc_id`` and ``wt_alloc_tag`` (with ``wt_alloc_valid``) and
``rt_alloc_id`` and ``rt_alloc_tag`` (with ``rt_alloc_valid``) give the ID and
tag of each allocation, which the trackers keep for their error reports. The
table's ``wt_id_flat``, ``wt_tag_flat``, ``rt_id_flat`` and ``rt_tag_flat``
have no reader among the units.

Write tracker and fabric port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write tracker presents one ownership request per cycle on ``wreq`` and one
write-back per cycle on ``wb``. A write-back with ``wb_reserved`` set is a
commit that holds a parked snoop and may use a reserved data credit. The
grant acknowledgement goes out on ``ack``. From the fabric port it receives
grants, retries and completions for write transactions on ``wrsp``, matched
credit grants on ``wregrant`` (the request may now be sent again with
``allow_retry`` low) and grant data on ``wdat``.

Each of these comes from one register of the fabric port, so the write
tracker registers them again before they reach its entries. Every group of
16 trackers has its own copy of the ``wrsp``, ``wregrant`` and ``wdat``
control fields, loaded only for an answer to that group, and the timeout tick
is copied per group with them. An entry therefore takes an answer one cycle after
the port. The grant data itself is written into the grant data RAM in the
port cycle, under ``data_expected``, which leaves out a tracker that takes
another answer in that cycle. A device write retires two cycles after its
COMPLETION reaches the write tracker.

``wt_commit`` pulses in the cycle a write leaves the granted state for the
write-back path, with the line on ``wt_commit_line`` for the read tracker's
own-commit compare. From then on no release can reach it. ``wt_holdable`` and
``wt_releasable`` are the snoop engine's view of granted writes: holdable
means the write may commit now under every rule (including the registered
chain successor and a parked write), releasable means granted and not
holdable. A write is never both. ``wt_bdone`` carries the burst index and line
result to the reorder unit.

Read probe
~~~~~~~~~~

The write tracker sends one probe per cycle to the read tracker and gets its
result three cycles later, in the order of the probes. The ordering table
shows the read in its link stage to the read tracker, and the front end the
ARs that have not reached the table.

==========================  =============  ====================================
Port                        From           Meaning
==========================  =============  ====================================
``wt_probe_valid``          write tracker  a probe, one cycle
``wt_probe_index``          write tracker  the write tracker probed
``wt_probe_line``           write tracker  its line
``wt_probe_aged``           write tracker  every read accepted before the
                                           write has reached the table
``wt_probe_free``           write tracker  the write has ``wt_may_commit``
``ar_pending_valid``        front end      ARs not yet at the table (active,
                                           two queued, being accepted)
``ar_pending_page``         front end      their 4 KB pages
``rt_probe_valid``          read tracker   the result of the probe of three
                                           cycles before
``rt_probe_index``          read tracker   the write tracker of that probe
``rt_probe_blocked``        read tracker   a read of the line still waits for
                                           its answer, or, for a write
                                           without ``wt_probe_free``, is
                                           still watched
``rt_link_valid``           ordering       a read is in the link stage
                            table
``rt_link_line``            ordering       its line
                            table
``rt_link_may_issue``       ordering       no older write of its line is live
                            table
==========================  =============  ====================================

Snoop engine
~~~~~~~~~~~~

Stage one compares the snoop line with ``wt_line_flat`` and ``rt_line_flat``.
Stage two qualifies with ``wt_busy``, ``wt_holdable``, ``wt_releasable`` and
``rt_watched`` and decides. ``snp_release`` and ``snp_hold`` name one write
tracker each. A hold parks the snoop until ``wt_commit`` of that tracker.
``snp_mark`` marks watched reads for replay. ``snp_retire`` pulses once per
snoop response handed to the fabric port, with ``snp_retire_held`` set when
it was held, for the snoop credit rule.

Read tracker and reorder unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read tracker sends snapshot reads on ``rreq`` and takes answers on
``rrsp``, ``rregrant`` and ``rdat``. An allocation that may issue goes
straight from ``rt_alloc`` to the request register. The entries are written
one cycle later from a copy of the allocation per group of 16, together with
that bypass decision and the own-commit and ATOMIC compares of that cycle, so
no allocation field is broadcast from one register to every entry. The
own-commit compare runs one cycle after ``wt_commit``, and the ATOMIC compare
one cycle after ``atomic_sent``. Each group of 16 entries compares against its
own copy of those lines, registered with its allocation copy.

The request register is loaded, from the pick or from ``rt_alloc``, only
when a read-lane credit will be in hand in the next cycle. That is
``m_rreq_ready`` while the register is empty and ``m_rreq_spare`` (two or
more credits) while it is being sent. A loaded request is therefore taken by
the fabric port in the next cycle and is valid on ``m_fab_rreq`` in the
cycle after. The entry decides the opcode at the pick, READ_WATCHED before
the read's ordering point and READ_ONCE at or after it, and its watch starts
with the handshake on ``m_rreq``. A read that waits for a credit, a resend
after a CREDIT_GRANT included, stays unpicked, so its opcode still follows
its ordering point when the credit comes. A fall of the link acknowledge can
leave a request in the register, and it is then held unchanged until reset.

``rt_ready`` is set when a line's final data is in the read
data RAM, its ordering point has passed and no replay is pending.
``rt_resp_flat`` and ``rt_poison`` qualify it. The reorder unit reads one AXI
beat per cycle through ``rdata_read`` (one-cycle latency) and frees the
tracker with ``rt_release`` once the line's last beat has been read. The
reorder unit registers ``rt_alloc`` at its input, so its R list and beat
stage learn of a line one cycle after the read tracker. A line is ready three
or more cycles after its allocation, so this costs no R cycle. Clean,
invalidate and timed-out lines read as zero. B and R leave the reorder unit on
``b`` and ``r`` into the front end's skid buffers.

An R beat carries the line's merged response, its raw poison bit and a flag
for the first beat of the line. ``CTRL.POISON_SLVERR`` is applied after the R
skid buffer, at the AXI port:

* The front end registers the setting, and a line takes the registered value
  in the first cycle its first beat is valid on R. A write therefore reaches
  lines whose first beat is first valid from the second cycle after the APB
  transfer.
* The choice is held for every later beat of the line and while a beat waits
  for RREADY, so RRESP and RUSER never change within a line.
* A poisoned line gives SLVERR with RUSER[0] low when the setting is on, and
  OKAY with RUSER[0] high when it is off. A line with an error code keeps its
  code and never sets RUSER[0].

Device order and barriers
~~~~~~~~~~~~~~~~~~~~~~~~~

Device accesses are released one at a time. ``wt_go`` or ``rt_go`` names the
device tracker that may issue once its ordering point has passed. A
device write completes at its completion response (``wt_retire``), a device
read when its data arrives (``rt_device_done``). Barriers block later writes
through ``wt_barrier_blocked`` and finish with ``bar_bdone``.

Errors and registers
~~~~~~~~~~~~~~~~~~~~

The front end, write tracker, read tracker and fabric port each report at most
one error per cycle on their ``err_*`` port, with the fields that the log
takes.

============  =============  ===============================================
Port          From           Fields
============  =============  ===============================================
``fe_err_*``  front end      valid, type, byte address, ID, tag
``wt_err_*``  write tracker  valid, type, line, ID, tag, and ``wt_err_counts``
                             with the number of errors of each type
``rt_err_*``  read tracker   valid, type, line, ID, tag
``fp_err_*``  fabric port    valid, type, line, and ``fp_err_count`` with the
                             number of protocol errors
============  =============  ===============================================

The register file drives the ``cfg_*``
configuration, ``int_mask``, ``int_clear`` and ``log_clear``, and reads back
``int_status``, the ``log_*`` fields, ``err_counts`` and ``link_up``. The
error unit drives ``timeout_tick`` to both trackers.

Known limitations
-----------------

Timing aim
~~~~~~~~~~

Every unit meets the clock alone at the full build with the ABC speed script
and every port budgeted 600 ps (``make synth-unit-full-<unit>``), and both
whole builds meet it. Two units stay below the 333 ps aim alone, the ordering
table at +276.2 ps and the read tracker at +131.6 ps. The figures of every
unit, the cost of the kept unit boundaries, the area script of the whole full
build and the ``iocb_copy_reg`` instances are given under Timing at 450 MHz.
The read probe (see Read probe) came after the runs of units alone at the
full build, and they were not repeated. The whole full build of commit
029fd95, with the read probe, has +389.8 ps with the ABC area script
(``make synth-full``, 1,329,900 cells, 27 minutes), on a path inside the
write tracker from its device turn into the held queue of its commit
unit.

The read tracker's worst path takes the device turn (``dev_go_index``)
through an entry's request, the request picker and its encoder. A copy of
the device turn per group of entries would change the ports between the read
tracker and the maintenance unit, and it was not tried.

Layout status
~~~~~~~~~~~~~

Every unit passed ``make pnr-<unit>`` at the mid build with the unit budgets
of the present SDC (README, layout table). The laid-out units have not been
assembled, so the paths between units have not been timed after layout.

The write tracker holds 17 register-file macros, and the routes must climb
over them. With a 2 um macro halo its global routing overflowed on M6 above
the macros at 40% and at 30% utilization, and a 10 um halo at 40% left no
room for the cells in macro placement. With an 8 um halo at 30%, the setting
of ``syn/config.mk``, it routes without overflow. Its worst setup path after
layout runs from ``wt_alloc_valid`` into a tracker entry.

The read tracker is laid out at 30% as well, because at 40% its clock tree
step could not place one of the dummy loads that balance its tree
(DPL-0036). Its detailed routing at 30% took 55 minutes with 6 threads, in
eight passes from 13,175 violations after the first to none, and its run
peaked at 16.1 GB.

Both trackers are laid out without cell padding, because with padding the
write tracker's placement could not place its port buffers (see Run time).

Mixed traffic
~~~~~~~~~~~~~

Mixed read and write traffic of one ID runs below line rate on R. With AR
and AW bursts of one ID alternating, the full build moves 98% of the W bus
but 74 to 75% of the R bus (``top_mixed_one_id_*``). A read is not allocated
while an earlier write burst of its ID still has lines to allocate, so each
read burst starts its memory latency late. With relaxed writes the full
build's R falls to 55 to 61% (``top_mixed_relaxed_*_full``). The data-out
channel is then nearly full of write-backs, some granted relaxed writes wait
over 300 cycles for theirs while the median is 99, and the reads of their
list wait for them at their ordering point. With reads and writes on two IDs
both buses run at 98 to 100% (``top_mixed_two_ids_*``).

The requirements give no figure for mixed traffic. The one-ID and relaxed
tests fail below 90% on either bus and are listed in
``dv/known_issues.list``. The figure of every mixed
test is in the verification plan, section Targets.

File sizes
~~~~~~~~~~

``iocb_top.v`` (1,393 lines) is not split, because it holds only the wiring
of the eleven units. Eight other files have 608 to 1,116 lines
(``wc -l rtl/*.v``). A rough count that leaves out port lists, declarations
and port connections found no more than about 320 lines of logic in any of
them, so they are not split further. That count was made while the ordering
table had 811 lines, before the two-step unlink brought it to 1,116, and has
not been repeated.
