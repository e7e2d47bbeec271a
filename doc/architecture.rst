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
     - ``iocb_order_table_write_entry``, ``iocb_order_table_read_entry``
     - allocation compare and link, ID and ID-and-tag lists, same-line links,
       read pointers, commit eligibility, chain successors
   * - ``iocb_write_tracker``
     - ``iocb_write_tracker_entry``, ``iocb_write_tracker_commit``,
       ``iocb_write_tracker_writeback``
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
                               first line), ordering table transfer (compare
                               against the table and the bypass), link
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
                               unit sees it in t + 1), credit pulse in t + 2
fabric out             1       one output register per channel and lane
=====================  ======  ================================================

Allocation
~~~~~~~~~~

Each address channel holds an active burst and a two-entry queue. The map is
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

The ordering table compares a new line in the transfer cycle and links it in
the next. A write takes ``wt_free_index`` and pulses ``wt_alloc`` in the
transfer cycle, because the write free list pops every cycle. A read takes
``rt_free_index`` in the link stage and pulses ``rt_alloc`` one cycle after
the transfer. If the write that the compare found retires during the compare
or the link, the new request goes behind that write's own predecessor.
Masking the freed tracker alone is not enough when a relaxed tail retires
while an older write is still live. Writes are held while a barrier is in the
link stage, so ``bar_alloc`` and ``wt_alloc`` never pulse together. A device
write is held while an older device read has not had its ``rt_alloc``, so the
maintenance unit sees device allocations in acceptance order.

Stamps count AR bursts only. An AR carries its own number, and an AW carries
the number of the last AR accepted before it, so a write is older than a read
exactly when its stamp is lower. The front end reports the read frontier, the
stamp of the oldest AR that has not handed over all of its lines (or of the
next AR when none is pending). The frontier moves by at most one per cycle.
Every write stamp in the ordering table carries an age bit that is set once
the frontier has passed the stamp, and from then on the write is older than
every read still to come. AW stamps waiting in the front end are raised to one
below the frontier instead. So every stamp that is compared lies within a few
ARs of the frontier, and the modulo compare is exact however many bursts pass
while a write waits, including bursts that complete locally.

Commit
~~~~~~

The commit unit picks one write per cycle in this order:

* held writes (those with a parked snoop), in hold order, from a queue of 8,
* a device write whose turn has come,
* the registered chain successor of the previous commit,
* the registered pick of the full picker.

The chain continues to the next non-relaxed write on the ID list (without
ID-based ordering) or on the ID-and-tag list (with it) when the committing
write has no predecessor there. The ID list is preferred if both qualify. The
chain ignores barrier blocking, because a granted write is never blocked.
``wt_retire`` pulses in the commit cycle itself and ``wt_bdone`` one cycle
later. A device COMPLETION waits in a register and blocks commits for one
cycle to take the retire port. A tracker returns to the free list only after
its GRANT_ACK and its write-back have left and its error reports have
drained, while ``wt_busy`` drops at retire. The home matches a write-back by
its transaction ID, so that ID must not be reused earlier.

The write-back path reads the ownership buffer, byte mask and grant data RAMs
in the commit cycle and merges by the mask in the next. Device writes have no
grant, so their bytes outside the mask are sent as zero. Held write-backs go
to their own queue, so a held commit is never refused for want of normal
queue space. Both queues drain in commit order, kept by a one-bit order FIFO.

A normal commit (or device write) starts only if the unreserved data credits
in hand exceed the write-backs already started and not yet taken by the
port, held ones included. Each of those lowers the count in hand before the
new one reaches the port, and a held write-back leaving first could
otherwise spend the last credit above ``SNOOP_DEPTH`` that a queued normal
write-back was started on. A normal write-back therefore never waits for a
credit after its commit, and a held one waits at most for the few write-backs
started before it. A normal write-back raises ``m_wb_valid`` only in a cycle
where ``m_wb_ready`` is high, because the port's ready depends on
``m_wb_reserved`` alone. A release discards the grant's data, poison and
error, and the line result and poison come from the grant in effect at
commit.

Measured in the unit testbench, the commit rate is 1.00 per cycle with grants
returned youngest first at every build, for full lines, partial lines,
non-coherent and no-snoop writes.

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
decision or commit cycle and is offered on ``m_snprsp`` in the next. When
several snoops are parked on the committing write, their answers enter one
per cycle from the commit on. With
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

The device queue has ``WRITE_TRACKERS + READ_TRACKERS`` entries. A device
write and read allocated in one cycle are queued write first. ``dev_go`` is
registered, and the next device access gets it in the cycle after the
previous one completes. A device read therefore reaches its turn in cycle 3
at the earliest and is outside the 4-cycle idle read latency.

The barrier table holds ``IOCB_BARRIERS`` (4) barriers, and the ordering table
holds a fifth barrier in its link stage while four wait for ``bar_bdone``. A
write keeps the set of barriers that were incomplete at its allocation.
``bar_bdone`` comes at least 2 cycles after the last write of the barrier's
set leaves ``wt_busy``, at most one per cycle, lowest entry first.

The error unit has two stages. Status, log and counts change two cycles after
an event, and ``irq`` follows INT_STATUS by one cycle. The front end reports
at most one error per cycle, AW first, so an AR error waits one cycle. The
read tracker reports one error per cycle, from flags that hold a tracker until
its report has gone, and its errors are counted from their reports. Each
answer is logged when it arrives, also one that a replay replaces, and a replay
is not sent before the report of the answer it replaces. Write tracker error flags last one cycle, and the write tracker reports
one flagged tracker of that cycle, which gives the log its line, ID and tag.
Every error event of the write trackers is counted per type in a population
count over two pipeline stages (groups of 16 trackers, then the groups). The
counts arrive with the report and also set INT_STATUS, so a count, its
INT_STATUS bit and the log entry change in the same cycle even when many
trackers fail at one timeout tick. The fabric port counts its protocol errors
of a cycle (up to 8) in the same way. The timeout
tick prescaler runs freely from reset, and its period compare is registered
one cycle ahead of the 256-cycle wrap.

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
  in the same transfer cycle (``rt_alloc`` with the atomic's fields,
  ``wt_alloc_rt_index`` and ``rt_alloc_wt_index`` for the pair). It is
  ready only while no read is in the link stage.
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
waits and the AR channel is between bursts, and the ordering table then does
not take the first line of the next read burst. Both act on ready, so a line
once offered stays valid. An atomic waits at the AW head for older AR
bursts of its ID, and a read waits for older AW bursts of its ID including
their R records, so R records of one ID arrive in order of acceptance.

RAMs
----

Every RAM goes through ``iocb_ram_1r1w``. Read data is valid only in the cycle
after ``rd_en``, a read and write of one row in one cycle return the old data,
and a mask bit of 1 writes. For synthesis, an array of less than 4,096 bits
stays in flops. One of 4,096 bits or more is tiled from ``fakeregfile_64x64`` when it is at
most 64 rows deep, otherwise from ``fakeregfile_128x64``, with banks chosen by
the upper address bits and a registered bank select. The macros register
their read data, so only the bank select mux follows them.

==================  ==========================  ========  =========  ===========
RAM                 Width x depth               small     mid        full
==================  ==========================  ========  =========  ===========
ownership buffer    512 x ``WRITE_TRACKERS``    flops     8 x 64x64  8 x 128x64
byte masks          64 x ``WRITE_TRACKERS``     flops     flops      1 x 128x64
grant data          512 x ``WRITE_TRACKERS``    flops     8 x 64x64  8 x 128x64
read request masks  64 x ``READ_TRACKERS``      flops     flops      2 x 128x64
read data           ``DATA_WIDTH`` x            8 banks,  4 banks,   1 bank,
                    ``READ_TRACKERS``, one      flops     flops      16 x 128x64
                    bank per AXI beat of a
                    line
R burst fields      (``ID_WIDTH`` + 27) x       flops     flops      2 x 128x64
                    ``READ_TRACKERS``
==================  ==========================  ========  =========  ===========

The full build uses 37 macros and the mid build 16. Tracker addresses, IDs
and tags are flops because they are compared every cycle.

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
* the allocation compare over the live trackers with the link-stage bypass,
* commit selection (held queue, device turn, chain successor, registered
  pick) into ``wt_commit`` and the snoop engine's same-cycle hold check,
* the write-back merge after a macro read,
* the ownership request and read request pickers over 128 and 256 trackers,
* the R start pick over 256 trackers and the R beat address step,
* the snoop credit compare in the fabric port.

``make synth`` runs the synthesis step of the stock OpenROAD flow for ASAP7
on the mid and full builds (``syn/config.mk``) and times the netlist with
OpenSTA at the slow corner against ``syn/iocb_top.sdc``. Every data port has a
600 ps maximum and a 50 ps minimum external delay. The reset input is not
timed before placement, because its net is not buffered until then. No wires
or clock skew are modelled at this step, so the slacks below are optimistic.
The report of a build is ``build/synth/<build>/report.txt``.

Both builds are synthesized hierarchically. Modules above about 200 gate
equivalents keep their boundary, and the slang front end gives every
instance its own module, so ABC runs once per kept instance (over 500 runs at
the full build). A kept module that holds many small flattened instances is
one large ABC run. At the full build these are the ordering table, which
takes in its 256 read entries, and the R list of the reorder unit. With the
ABC speed script the full run spent over 20 minutes in each of the two and
2 h 21 min in Yosys altogether, so ``syn/config.mk`` now selects the area
script for both builds. A full run with the area script was stopped in its
coarse steps after about an hour to make room for the mid run, so the full
build has no figures of the current RTL. No path is optimized across a kept boundary, and a
path through several units picks up a buffer or two at each one.

We aim for 333 ps of setup slack (15% of the cycle) at this step, because
wires and clock skew are not modelled yet.

.. list-table:: Synthesis results, ASAP7 slow corner, 2.222 ns
   :header-rows: 1
   :widths: 16 16 12 14 14 12 16

   * - Build and RTL
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup slack
     - Wall time
     - Measured by
   * - mid, first run (speed script, RTL before the timing changes)
     - 197,671
     - 31,495
     - 24 x 64x64
     - -153.4 ps
     - 19 min
     - ``make synth-mid``
   * - mid, current RTL (area script)
     - 217,654
     - 33,347
     - 24 x 64x64
     - -299.8 ps
     - 22 min
     - ``make synth-mid``
   * - full, first run (speed script, RTL before the timing changes)
     - 1,025,325
     - 143,184
     - 37 x 128x64
     - not taken
     - 2 h 21 min in Yosys
     - ``make synth-full``

The mid rows come from two runs. The first was taken with the speed script
on the RTL before the timing changes below, the second with the area script
on the current RTL. The first full run finished its netlist, but its
timing report had not been read when these figures were written down. The
wall times were taken on a machine shared with other jobs.

.. list-table:: Cells, flops and macros by unit, mid build, current RTL
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um\ :sup:`2`)
   * - ``u_addr_map``
     - 5,378
     - 0
     - 0
     - 566
   * - ``u_apb_regs``
     - 4,515
     - 727
     - 0
     - 621
   * - ``u_axi_front``
     - 16,334
     - 1,924
     - 0
     - 2,050
   * - ``u_error_unit``
     - 8,935
     - 431
     - 0
     - 981
   * - ``u_fabric_port``
     - 12,983
     - 2,429
     - 0
     - 1,873
   * - ``u_resp_rob``
     - 27,982
     - 4,326
     - 0
     - 3,846
   * - ``u_write_tracker``
     - 43,736
     - 6,863
     - 16
     - 9,552
   * - ``u_read_tracker``
     - 39,936
     - 5,006
     - 8
     - 6,996
   * - ``u_maint_atomic``
     - 2,587
     - 476
     - 0
     - 380
   * - ``u_order_table``
     - 49,541
     - 3,472
     - 0
     - 5,781
   * - ``u_snoop_engine``
     - 5,723
     - 326
     - 0
     - 700
   * - top level glue
     - 4
     - 0
     - 0
     - 0

.. list-table:: Worst path of each unit, mid build, current RTL
   :header-rows: 1
   :widths: 20 60 20

   * - Unit
     - Worst path (start to end)
     - Slack (ps)
   * - ``u_apb_regs``
     - ``s_apb_paddr[10]`` to ``u_apb_regs/s_apb_prdata[12]``
     - +983.2
   * - ``u_axi_front``
     - ``u_axi_front/u_aw_split/slot0_valid_reg`` to ``u_axi_front/u_aw_split/m_burst_resp[1]``
     - +682.5
   * - ``u_error_unit``
     - ``s_apb_pwrite`` to ``u_error_unit/log_type[1]``
     - +1097.5
   * - ``u_fabric_port``
     - ``m_fab_link_ack`` to ``u_fabric_port/u_dispatch/err_count[2]``
     - +702.4
   * - ``u_maint_atomic``
     - ``u_axi_front/u_ar_split/record_valid_reg`` to ``u_maint_atomic/queue_reg[38][4]``
     - +625.8
   * - ``u_order_table``
     - ``u_maint_atomic/dev_go_index[0]`` to ``u_order_table/g_write_entry[0].u_entry/pred_aged[0]``
     - -299.8
   * - ``u_read_tracker``
     - ``u_axi_front/u_ar_split/m_line_stamp[3]`` to ``u_read_tracker/u_mask_ram/rd_data[17]``
     - +331.2
   * - ``u_resp_rob``
     - ``u_axi_front/u_ar_split/record_valid_reg`` to ``u_resp_rob.u_rlist/g_tracker[12].next_reg[0]``
     - +709.9
   * - ``u_snoop_engine``
     - ``u_fabric_port/u_credits/dat_count_reg[1]`` to ``u_snoop_engine/queue_entry_reg[7][11]``
     - +966.4
   * - ``u_write_tracker``
     - ``u_fabric_port/u_credits/dat_count_reg[1]`` to ``u_write_tracker/u_writeback/u_mask_ram/rd_data[16]``
     - +454.0
   * - ``ports``
     - ``u_fabric_port/link_req_reg`` to ``m_fab_link_req``
     - +1455.0

Two paths are short of the aim:

* ``u_order_table``, at -153.4 ps in the first run and -299.8 ps now. The
  path starts at the data credit count of the fabric port in the first run
  and at ``dev_go_index`` of the maintenance unit now. Both run through the
  commit choice into ``wt_retire``, then through the ordering table's unlink
  select over every row into a write entry. We tried unlinking one cycle
  after ``wt_retire``, which takes the unlink select off this path. It broke
  the commit chain, because a chain successor is only offered once its
  predecessor has left the table, and the ordered write rate of the full
  build fell to 54% (``make test-top_write_bandwidth_full``). The change was
  taken back before it was synthesized.
* ``u_read_tracker``, at +127.1 ps in the first run and +331.2 ps now. The
  path ran from the AR splitter through the ordering table's read take and
  the allocation bypass of ``rt_may_issue`` into the read request pick and the
  mask RAM address. The trackers now take ``rt_may_issue_stored``, which has
  no allocation bypass, so the pick starts at registers. The bypass still
  serves ``rt_alloc``. The worst path now starts at the AR splitter
  (``m_line_stamp``) and still ends at the mask RAM read register.

Line data is kept in macros wherever a RAM holds it. The write-back queues
(3 entries each), the R output FIFO (3 entries) and the W and R skid buffers
(2 entries) stay in flops. They are at most 3 deep against the 64 rows of the
smallest macro, and the macro's registered read would add a cycle to the
write-back and R paths. The byte mask arrays of the mid build (1,024 and
2,048 bits) are under the 4,096-bit limit and stay in flops.

Layout
------

The mid build alone has over 250,000 cells, so we lay the block out unit by
unit. ``make pnr-<unit>`` runs the stock OpenROAD flow for ASAP7 on one unit
with the synthesis config and SDC, ``DESIGN_NAME`` set to the unit's module
and the unit's parameters taken from its row in the Makefile. Every input and
output of the unit gets the same 600 ps maximum and 50 ps minimum budget
against the 2.222 ns clock. This treats each unit edge like a chip port, which
is stricter than most paths between units and looser than a few. The address
map has no clock port and is timed from a virtual clock of the same period.
Reset is timed in layout. The corners are WC (slow) and BC (fast). A
register-file macro is placed inside the unit that owns its RAM, with a halo
of 2 um.

``syn/pnr_report.sh`` reads the flow's reports and metrics and writes
``build/pnr/<unit>/report.txt``. A run passes when the route step's own check
finds every net routed, the detailed router reports no DRC violation, and
neither the worst setup path nor the worst hold path over both corners has
negative slack. A missing report or figure fails the run.

We chose the sizes from a hierarchical synthesis of the small and mid builds.
Every unit of the mid build is under 42,000 cells, so every unit is laid out
at the mid build with its full tracker counts. The top has two cells of its
own, so its run (``pnr-top``) lays out the whole small build, 132,998 cells
in ``make synth-small``. No legal size brings the top under the 60,000 cells
we allow a run. With 4 write and 4 read trackers, the smallest the
specification allows, it still has 126,845 cells, because the ownership
buffer and grant RAMs of the write tracker fall below 4,096 bits and move
from macros into flops.

.. list-table:: Layout of each unit, ASAP7, 2.222 ns clock
   :header-rows: 1

   * - Unit
     - Build
     - Cells (synthesis)
     - Cells (layout)
     - Area (um\ :sup:`2`)
     - Macros
     - Worst setup slack, WC (ps)
     - Worst hold slack, BC (ps)
     - DRC
     - Run time
     - Target
   * - ``addr_map``
     - mid
     - 4,114
     - 4,906
     - 500.1
     - 0
     - +193.7
     - +144.4
     - 0
     - 40 min
     - ``make pnr-addr_map``
   * - ``maint_atomic``
     - mid
     - 2,987
     - 3,287
     - 421.9
     - 0
     - +958.4
     - +8.4 (WC)
     - 0
     - 62 min
     - ``make pnr-maint_atomic``
   * - ``snoop_engine``
     - mid
     - 4,509
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-snoop_engine``
   * - ``apb_regs``
     - mid
     - 4,717
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-apb_regs``
   * - ``error_unit``
     - mid
     - 9,471
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-error_unit``
   * - ``fabric_port``
     - mid
     - 12,266
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-fabric_port``
   * - ``axi_front``
     - mid
     - 13,056
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-axi_front``
   * - ``resp_rob``
     - mid
     - 27,847
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-resp_rob``
   * - ``read_tracker``
     - mid
     - 37,230
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-read_tracker``
   * - ``order_table``
     - mid
     - 40,426
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-order_table``
   * - ``write_tracker``
     - mid
     - 41,059
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-write_tracker``
   * - ``top``
     - small
     - 132,998
     - not run
     -
     -
     -
     -
     -
     -
     - ``make pnr-top``

Cells (synthesis) are the unit's cells in the hierarchical synthesis of its
build (``make synth-mid``, ``make synth-small``). Cells (layout) and area are
the flow's final standard-cell count and area, with the buffers it inserted.
Run time is the sum of the flow's step times on a shared machine, with 3
threads. A slack marked (WC) in the hold column is the worst hold path over
both corners and fell at WC, so the BC hold slack is no smaller.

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

``wline_ready`` is high only while a write tracker is free (or the operation
is a barrier), and ``wline_index`` gives the allocated write tracker in the
transfer cycle. The front end then routes the line's W beats to that row.
``rline_ready`` equals ``rt_free_valid``.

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

Allocation
~~~~~~~~~~

The write and read trackers expose the head of their free lists
(``*_free_valid``, ``*_free_index``). The ordering table takes a tracker by
pulsing ``*_alloc_valid`` with the same index and the tracker's fields. A
tracker freed in cycle ``t`` may be offered again no earlier than cycle
``t + 2``, so a compare in flight never sees it reused. The allocation pulses
also go to the reorder unit (read trackers, for the line order of each burst)
and to the maintenance unit (device accesses), and ``bar_alloc`` carries a
barrier's burst index to the maintenance unit.

Ordering state
~~~~~~~~~~~~~~

The ordering table drives registered vectors, one bit per tracker.

* ``wt_may_request``: no older live write to the same line and no unfinished
  barrier ahead. A write asks for ownership only with this bit set.
* ``wt_may_commit``: the write is the oldest uncommitted write on the list it
  waits on (ID list without ID-based ordering, ID-and-tag list with it), or it
  is relaxed, and no barrier blocks it (``wt_barrier_blocked`` from the
  maintenance unit).
* ``wt_chain_valid[i]`` and ``wt_chain_index_flat[i]``: the write that may
  commit in the cycle after write ``i`` commits, without arbitration.
* ``rt_may_issue``: every older same-line write has committed.
* ``rt_order_point``: every older write that the read must not pass has
  committed, or the read is relaxed.

``rt_may_issue`` and ``rt_order_point`` are correct in the ``rt_alloc`` cycle,
and a write retired in that cycle shows one cycle later. The read trackers
take ``rt_may_issue_stored``, the same bit without the allocation cycle, so
that the allocation path stays out of the request pick. A tracker requests
from its second cycle on, when the two are equal. ``wt_retire`` is the one
retire port. A commit or a device completion unlinks exactly one write per
cycle. ``wt_id_flat``, ``wt_tag_flat``, ``rt_id_flat`` and
``rt_tag_flat`` give the error unit the ID and tag of every tracker.

Write tracker and fabric port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write tracker presents one ownership request per cycle on ``wreq`` and one
write-back per cycle on ``wb``. A write-back with ``wb_reserved`` set is a
commit that holds a parked snoop and may use a reserved data credit. The
grant acknowledgement goes out on ``ack``. From the fabric port it receives
grants, retries and completions for write transactions on ``wrsp``, matched
credit grants on ``wregrant`` (the request may now be sent again with
``allow_retry`` low) and grant data on ``wdat``.

``wt_commit`` pulses in the cycle a write leaves the granted state for the
write-back path, with the line on ``wt_commit_line`` for the read tracker's
own-commit compare. From then on no release can reach it. ``wt_holdable`` and
``wt_releasable`` are the snoop engine's view of granted writes: holdable
means the write may commit now under every rule (including the registered
chain successor and a parked write), releasable means granted and not
holdable. A write is never both. ``wt_bdone`` carries the burst index and line
result to the reorder unit.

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
straight to the request register. Each entry makes that bypass decision
again from its own ``rt_may_issue`` and ``rt_order_point`` bits, and matches
the allocation against the free-list head register rather than
``rt_alloc_index``, so no late decision is broadcast to every entry. The
own-commit compare runs one cycle after ``wt_commit``. ``rt_ready`` is set when a line's final data is in the read
data RAM, its ordering point has passed and no replay is pending.
``rt_resp_flat`` and ``rt_poison`` qualify it. The reorder unit reads one AXI
beat per cycle through ``rdata_read`` (one-cycle latency) and frees the
tracker with ``rt_release`` once the line's last beat has been read. The
reorder unit registers ``rt_alloc`` at its input, so its R list and beat
stage learn of a line one cycle after the read tracker. A line is ready three
or more cycles after its allocation, so this costs no R cycle. Clean,
invalidate and timed-out lines read as zero. B and R leave the reorder unit on
``b`` and ``r`` into the front end's skid buffers.

Device order and barriers
~~~~~~~~~~~~~~~~~~~~~~~~~

Device accesses are released one at a time. ``dev_go`` names the device
tracker (write or read) that may issue once its ordering point has passed. A
device write completes at its completion response (``wt_retire``), a device
read when its data arrives (``rt_device_done``). Barriers block later writes
through ``wt_barrier_blocked`` and finish with ``bar_bdone``.

Errors and registers
~~~~~~~~~~~~~~~~~~~~

The front end, write tracker, read tracker and fabric port each report at most
one error per cycle on their ``err_*`` port, the trackers by index and the
front end and fabric port by address. The register file drives the ``cfg_*``
configuration, ``int_mask``, ``int_clear`` and ``log_clear``, and reads back
``int_status``, the ``log_*`` fields, ``err_counts`` and ``link_up``. The
error unit drives ``timeout_tick`` to both trackers.
