Microarchitecture
=================

The bridge is one clock domain with one synchronous active-low reset. Every
unit below is a module of its own, instantiated once in ``iocb_top`` and
connected by name. Shared widths and encodings come from
``rtl/include/iocb_defs.vh``. A tracker index is also the tracker's row in its
RAMs and the low bits of its fabric transaction ID.

Units
-----

=====================  ===================================================
Module                 Contents
=====================  ===================================================
``iocb_axi_front``     AXI skid buffers, acceptance stamps, burst splitting,
                       W lane placement, local errors, per-ID write burst
                       counts
``iocb_addr_map``      region compare for the AW and AR heads
``iocb_order_table``   allocation pipeline and CAM, ID and ID-and-tag lists,
                       same-line links, read ordering pointers, commit
                       eligibility and chain successors
``iocb_write_tracker`` write tracker state, free list, ownership buffer, grant
                       data and byte mask RAMs, ownership requests, grants,
                       releases, commit picker and chain, write-back, retire
``iocb_read_tracker``  read tracker state, free list, read data RAM, snapshot
                       reads, watch and replay, read timeouts
``iocb_resp_rob``      B burst table with per-ID order, R burst table, R beat
                       generation
``iocb_snoop_engine``  snoop queue, two-stage CAM, hold, release and miss,
                       parked snoops, snoop responses
``iocb_fabric_port``   link activation, credits, lane and channel
                       arbitration, retry lists, message dispatch
``iocb_maint_atomic``  device order, barriers
``iocb_error_unit``    error log, counters, timeout tick, interrupt
``iocb_apb_regs``      APB slave and register file
=====================  ===================================================

Unit interfaces
---------------

Every valid and ready pair below follows the AXI rule: a transfer happens in a
cycle where both are high, and valid with its payload is held until then.
Signals named ``*_flat`` carry one field per tracker, tracker ``i`` in bits
``[i*W +: W]``. Event signals without a ready are single-cycle pulses that the
receiver must always take.

Front end to ordering table
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end splits each burst into line operations, one per cycle and
channel, in burst address order (wrap order for WRAP). A line operation
carries the request's ID, tag, relaxed and ID-based ordering bits, poison,
no-snoop, opcode, region type, line address, acceptance stamp and the index of
its burst record in the reorder unit. A barrier is one write line operation
with the barrier opcode. Local errors (unmapped, FIXED burst, unsupported
opcode) produce no line operation, only a burst record with zero lines.

``wline_ready`` is high only while a write tracker is free (or the operation is
a barrier), and ``wline_index`` gives the allocated write tracker in the
transfer cycle. The front end then routes the line's W beats to that row.
``rline_ready`` is high only while a read tracker is free.

Acceptance stamps count accepted bursts on AW and AR together. An AW and an AR
accepted in the same cycle take the AW first. The front end holds a read line
back while an earlier-accepted write burst of its ID still has lines to hand
over. The ordering table links a read line only behind writes whose stamp is
older than the read's, so a write accepted after the AR never delays it.

Ownership buffer fill
~~~~~~~~~~~~~~~~~~~~~

W beats write the ownership buffer row of their line through a full-line port
(``obuf_write_data`` with a 512-bit bit mask built from the strobes). When the
last beat of a line is written the front end pulses ``line_done`` with the
line's final 64-bit byte mask. A line of a burst whose strobes are all zero
still completes with an empty mask.

Allocation
~~~~~~~~~~

The write and read trackers expose the head of their free lists
(``*_free_valid``, ``*_free_index``). The ordering table takes a tracker by
pulsing ``*_alloc_valid`` with the same index and the tracker's fields. A
tracker freed in cycle ``t`` may be offered again no earlier than cycle
``t + 2``, so a compare in flight never sees it reused. The allocation pulses
also go to the reorder unit (read trackers, for the line order of each burst)
and to the maintenance unit (device accesses and barriers).

Ordering state
~~~~~~~~~~~~~~

The ordering table drives registered vectors, one bit per tracker.

* ``wt_may_request``: no older live write or atomic to the same line and no
  unfinished barrier ahead. A write asks for ownership only with this bit set.
* ``wt_may_commit``: the write is the oldest uncommitted write on the list it
  waits on (ID list without ID-based ordering, ID-and-tag list with it), or it
  is relaxed, and no barrier blocks it.
* ``wt_chain_valid[i]`` and ``wt_chain_index_flat[i]``: the write that may
  commit in the cycle after write ``i`` commits, without arbitration. It is set
  only where ``i`` is the oldest uncommitted write on the list on which that
  successor waits.
* ``rt_may_issue``: every older same-line write has committed.
* ``rt_order_point``: every older write that the read must not pass has
  committed, or the read is relaxed.

``wt_retire`` is the one retire port. A commit or a device completion unlinks
exactly one write per cycle.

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
write-back path. From then on no release can reach it. ``wt_holdable`` and
``wt_releasable`` are the snoop engine's view of granted writes: holdable
means the write may commit now under every rule (including the chain
successor about to commit), releasable means granted and not holdable. A write
is never both.

Snoop engine
~~~~~~~~~~~~

Stage one compares the snoop line with every write and read tracker line.
Stage two qualifies with ``wt_holdable``, ``wt_releasable`` and ``rt_watched``
and decides. ``snp_release`` and ``snp_hold`` name one write tracker each. A
hold parks the snoop until ``wt_commit`` of that tracker, and a commit in the
same cycle as the hold decision answers the snoop at once. ``snp_mark`` marks
watched reads for replay. ``snp_retire`` pulses once per snoop whose response
has been sent, with ``snp_retire_held`` set when it was held, so the fabric
port can return the snoop credit under the reservation rule.

Read tracker and reorder unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read tracker sends snapshot reads on ``rreq`` and takes read data on
``rdat``. ``rt_ready`` is set when a line's final data is in the read data RAM,
its ordering point has passed and no replay is pending. ``rt_resp_flat`` and
``rt_poison`` qualify it. The reorder unit reads one AXI beat per cycle through
``rdata_read`` (one-cycle latency) and frees the tracker with ``rt_release``
after the line's last beat has been sent.

Device order and barriers
~~~~~~~~~~~~~~~~~~~~~~~~~

Device accesses are released one at a time. ``dev_go`` names the device
tracker (write or read) that may issue once its ordering point has passed. A
device write completes at its completion response, a device read when its
data arrives. Barriers block later writes through ``wt_barrier_blocked`` and
finish with ``bar_bdone``.
