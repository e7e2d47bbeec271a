Interface specification
=======================

The bridge connects one AXI4 slave port to our coherent fabric. A write
becomes globally visible by taking unique ownership of its 64-byte line and
then writing the line back. A read is a snapshot read that may leave ahead of
older writes of its stream and is replayed if its line changes before its
ordering point. Configuration and the error log sit on an APB slave.

We specify here what is seen at the ports of ``iocb_top``. The reference
model and the tests are written from this document alone, and where it and
the RTL disagree, this document decides which one is fixed.

Builds
------

The whole block runs on one clock (``clk``, 450 MHz target) with one
synchronous active-low reset (``rst_n``). A line is always 64 bytes, and the
fabric data path is always 512 bits. Three builds are shipped.

========================  ==========  ==========  ==========
Parameter                 small       mid         full
========================  ==========  ==========  ==========
``DATA_WIDTH``            64          128         512
``ID_WIDTH``              4           6           8
``WRITE_TRACKERS``        8           16          128
``READ_TRACKERS``         8           32          256
``ADDR_WIDTH``            48          48          48
``HOMES``                 1           1           1
``SNOOP_DEPTH``           8           8           8
``REGIONS``               8           8           8
BUILD register            0x08030707  0x08151F0F  0x0837FF7F
========================  ==========  ==========  ==========

``HOMES`` is the home count at reset. It sets the reset value of the home
table.

Other values are legal within these limits:

* ``DATA_WIDTH`` is 64, 128, 256 or 512.
* ``ID_WIDTH`` is 1 to 16.
* ``WRITE_TRACKERS`` and ``READ_TRACKERS`` are powers of two from 4 to 256,
  and ``READ_TRACKERS`` is at least ``WRITE_TRACKERS``.
* ``HOMES`` is 1 to 16, ``SNOOP_DEPTH`` is 1 to 8 and ``REGIONS`` is 1 to 16.
* ``ADDR_WIDTH`` is 48. The line address on the fabric is ``ADDR_WIDTH - 6``
  bits wide (42 bits).

Ports
-----

A valid and ready pair on AXI and APB follows the AMBA rules. Fabric channels
have no ready. A message is sent in the cycle its valid is high, and the
sender must hold a credit for it.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=========  ===  =====  =======================================================
Port       Dir  Width  Meaning
=========  ===  =====  =======================================================
``clk``    in   1      Clock. Every input is sampled and every output changes
                       on its rising edge.
``rst_n``  in   1      Synchronous active-low reset.
``irq``    out  1      Interrupt, registered. High in the cycle after
                       ``INT_STATUS & INT_MASK`` is nonzero.
=========  ===  =====  =======================================================

AXI slave
~~~~~~~~~

The AR ports mirror the AW ports (``s_axi_arid`` to ``s_axi_aruser``).

=================  ===  ==============  ======================================
Port               Dir  Width           Meaning
=================  ===  ==============  ======================================
``s_axi_awvalid``  in   1               Write address valid.
``s_axi_awready``  out  1               Write address ready.
``s_axi_awid``     in   ``ID_WIDTH``    Write ID.
``s_axi_awaddr``   in   ``ADDR_WIDTH``  Byte address of the first beat.
``s_axi_awlen``    in   8               Beats minus one.
``s_axi_awsize``   in   3               Bytes per beat, as a power of two.
``s_axi_awburst``  in   2               0 FIXED, 1 INCR, 2 WRAP.
``s_axi_awlock``   in   1               Ignored.
``s_axi_awcache``  in   4               Ignored.
``s_axi_awprot``   in   3               Ignored.
``s_axi_awqos``    in   4               Ignored.
``s_axi_awuser``   in   24              Request attributes (see
                                        `AxUSER and RUSER`_).
``s_axi_wvalid``   in   1               Write data valid.
``s_axi_wready``   out  1               Write data ready.
``s_axi_wdata``    in   ``DATA_WIDTH``  Write data.
``s_axi_wstrb``    in   ``DATA_WIDTH``  Byte strobes, one per byte lane.
                        / 8
``s_axi_wlast``    in   1               Last beat. Not checked, because beats
                                        are counted from AWLEN.
``s_axi_bvalid``   out  1               Write response valid.
``s_axi_bready``   in   1               Write response ready.
``s_axi_bid``      out  ``ID_WIDTH``    ID of the burst being answered.
``s_axi_bresp``    out  2               0 OKAY, 2 SLVERR, 3 DECERR.
``s_axi_arvalid``  in   1               Read address valid.
``s_axi_arready``  out  1               Read address ready.
``s_axi_rvalid``   out  1               Read data valid.
``s_axi_rready``   in   1               Read data ready.
``s_axi_rid``      out  ``ID_WIDTH``    ID of the burst (the AWID for an
                                        atomic).
``s_axi_rdata``    out  ``DATA_WIDTH``  Read data. Bytes outside the beat's
                                        active lanes carry no meaning.
``s_axi_rresp``    out  2               0 OKAY, 2 SLVERR, 3 DECERR.
``s_axi_rlast``    out  1               Last beat of the burst.
``s_axi_ruser``    out  1               Bit 0 is poison.
=================  ===  ==============  ======================================

AxLOCK, AxCACHE, AxPROT and AxQOS are accepted and ignored, and EXOKAY is
not returned.

APB slave
~~~~~~~~~

=================  ===  =====  ===============================================
Port               Dir  Width  Meaning
=================  ===  =====  ===============================================
``s_apb_psel``     in   1      Select.
``s_apb_penable``  in   1      Access phase.
``s_apb_pwrite``   in   1      Write.
``s_apb_paddr``    in   12     Byte offset. An offset that is not a multiple
                               of 4 is outside the map.
``s_apb_pwdata``   in   32     Write data.
``s_apb_prdata``   out  32     Read data.
``s_apb_pready``   out  1      High in every access phase out of reset, so
                               there are no wait states.
``s_apb_pslverr``  out  1      High in the access phase of a transfer to an
                               offset outside the map.
=================  ===  =====  ===============================================

Fabric port
~~~~~~~~~~~

``LA`` is the line address width, ``ADDR_WIDTH - 6``. Outbound messages leave
on the ``m_fab_*`` outputs and their credits are inputs. Inbound messages
arrive on the ``s_fab_*`` inputs and their credits are outputs. A credit
signal carries one pulse per credit. The write lane has the same fields as
the read lane except the mask (``m_fab_wreq_valid`` to
``m_fab_wreq_credit``).

==========================  ===  ======  =====================================
Port                        Dir  Width   Meaning
==========================  ===  ======  =====================================
``m_fab_link_req``          out  1       Link request from the bridge.
``m_fab_link_ack``          in   1       Link acknowledge from the home side.
``m_fab_rreq_valid``        out  1       Read lane request.
``m_fab_rreq_opcode``       out  4       Request opcode.
``m_fab_rreq_txn``          out  9       Transaction ID.
``m_fab_rreq_home``         out  4       Destination home.
``m_fab_rreq_addr``         out  ``LA``  Line address.
``m_fab_rreq_attr``         out  3       Request attributes.
``m_fab_rreq_mask``         out  64      Bytes of the line that the burst
                                         touches.
``m_fab_rreq_allow_retry``  out  1       The home may answer RETRY.
``m_fab_rreq_credit``       in   1       Read lane credit.
``m_fab_dat_valid``         out  1       Outbound data message.
``m_fab_dat_opcode``        out  4       Data opcode.
``m_fab_dat_txn``           out  9       Transaction ID.
``m_fab_dat_home``          out  4       Destination home.
``m_fab_dat_addr``          out  ``LA``  Line address.
``m_fab_dat_mask``          out  64      Byte mask.
``m_fab_dat_data``          out  512     Line data, byte i in bits 8i+7:8i.
``m_fab_dat_poison``        out  1       The line is poisoned.
``m_fab_dat_comp``          out  1       A COMPLETION is wanted (device
                                         write).
``m_fab_dat_atomic``        out  4       AxUSER opcode of a far atomic, zero
                                         otherwise.
``m_fab_dat_credit``        in   1       Outbound data credit.
``m_fab_rsp_valid``         out  1       Outbound response.
``m_fab_rsp_opcode``        out  4       Response opcode.
``m_fab_rsp_txn``           out  9       Transaction ID of an acknowledged
                                         grant.
``m_fab_rsp_snoop_id``      out  8       Snoop ID being answered.
``m_fab_rsp_home``          out  4       Destination home.
``m_fab_rsp_credit``        in   1       Outbound response credit.
``s_fab_snp_valid``         in   1       Snoop.
``s_fab_snp_opcode``        in   4       Snoop opcode.
``s_fab_snp_id``            in   8       Snoop ID chosen by the home.
``s_fab_snp_home``          in   4       Sending home.
``s_fab_snp_addr``          in   ``LA``  Line address.
``s_fab_snp_credit``        out  1       Snoop credit.
``s_fab_rsp_valid``         in   1       Inbound response.
``s_fab_rsp_opcode``        in   4       Response opcode.
``s_fab_rsp_txn``           in   9       Transaction ID being answered.
``s_fab_rsp_home``          in   4       Sending home.
``s_fab_rsp_class``         in   1       Lane of a CREDIT_GRANT (0 read lane,
                                         1 write lane).
``s_fab_rsp_error``         in   2       Fabric error code.
``s_fab_rsp_credit``        out  1       Inbound response credit.
``s_fab_dat_valid``         in   1       Inbound data message.
``s_fab_dat_opcode``        in   4       Data opcode.
``s_fab_dat_txn``           in   9       Transaction ID being answered.
``s_fab_dat_home``          in   4       Sending home.
``s_fab_dat_error``         in   2       Fabric error code.
``s_fab_dat_poison``        in   1       The line is poisoned.
``s_fab_dat_data``          in   512     Line data.
``s_fab_dat_credit``        out  1       Inbound data credit.
==========================  ===  ======  =====================================

AXI requests
------------

AxUSER and RUSER
~~~~~~~~~~~~~~~~

AWUSER and ARUSER share one layout.

=====  =======  ==============================================================
Bits   Field    Meaning
=====  =======  ==============================================================
15:0   tag      Stream tag (the PCIe requester). It orders only with ID-based
                ordering and is recorded in the error log.
16     relaxed  Relaxed ordering.
17     ido      ID-based ordering.
18     poison   The write data is poisoned. Ignored on AR.
19     nosnoop  No-snoop. Sets the NOSNOOP fabric attribute. Ignored for
                atomics.
23:20  opcode   Operation, see below.
=====  =======  ==============================================================

=======  ===========  =======  ===============================================
Opcode   Name         Channel  Operation
=======  ===========  =======  ===============================================
0        NORMAL       AR, AW   Read or write.
1        CLEAN        AR       Make memory current for every line of the
                               burst.
2        INVALIDATE   AR       Make memory current and remove every cached
                               copy, for every line of the burst.
3        BARRIER      AW       Write barrier.
4        ATOMIC_ADD   AW       Far fetch-and-add.
5        ATOMIC_SWAP  AW       Far swap.
6        ATOMIC_CAS   AW       Far compare-and-swap.
7 to 15  none         none     Unsupported.
=======  ===========  =======  ===============================================

RUSER bit 0 is poison. It is set on every beat of a poisoned line unless
``CTRL.POISON_SLVERR`` is set (see `Errors`_). A line with an error code
returns RUSER 0, poisoned or not.

Accepted bursts
~~~~~~~~~~~~~~~

INCR bursts of any length and alignment within a 4 KB page, WRAP bursts of
2, 4, 8 or 16 beats, and narrow beats are supported. The start address of a
WRAP burst must be aligned to its size, as AXI requires. The bridge does not
check it and treats an unaligned start as aligned down to the size. The
address region is decoded once per burst from its start address, when the
burst reaches the head of its channel's two-entry queue, at or after
acceptance (see `Address map`_).

The following complete locally with SLVERR and send nothing to the fabric:

* a FIXED burst,
* an INCR burst that crosses a 4 KB boundary,
* a WRAP burst whose length is not 2, 4, 8 or 16 beats,
* AxSIZE above the bus width,
* an opcode that is not valid on its channel (table above),
* CLEAN, INVALIDATE or an atomic whose address is in a device region,
* an atomic that breaks the form given in `Far atomics`_.

These checks come first. A burst that passes them and whose region type is
unmapped completes locally with DECERR. A barrier goes through the same
checks, but its region is not decoded. A barrier that fails them completes
locally with SLVERR and orders nothing.

Every write burst, including a barrier, an atomic and a burst that completes
locally, has its AWLEN + 1 W beats accepted and gets one B. The B is valid
only after the handshake of the burst's last W beat. Every read burst
gets ARLEN + 1 R beats, and the last carries RLAST. A local error
takes its place in the per-ID order of B or R like any other burst, and its R
beats carry zero data.

At most ``WRITE_TRACKERS`` write bursts and ``READ_TRACKERS`` read bursts
(atomics count on both) may wait for their last B or R handshake. Beyond that
AW or AR is stalled. An atomic AW is also stalled while
``READ_TRACKERS - 1`` read bursts wait, because an AR may be taken in the
same cycle. A burst stops counting in the cycle after its last handshake.

Writes
~~~~~~

A write burst is split into line operations in address order (wrap order for
WRAP), one for each run of consecutive beats that falls in one line. Each line
operation takes a write tracker. A WRAP burst whose wrap container is larger
than a line and whose start is not line aligned visits its first line twice,
at the start and at the end, and the two visits are separate line operations
(two trackers, two ownership requests and two write-backs, or two reads).
Up to two W beats can be accepted before their AW, or before their line holds
a tracker. Later beats wait until their line holds a tracker. The strobes of
all beats of a line are merged into a 64-bit byte mask.

For a coherent or non-coherent line the bridge then:

* asks for ownership (OWN_NODATA for a full mask, OWN_DATA otherwise) once
  all of these hold:

  * the line's data is complete,
  * no older write or atomic to the same line is still live,
  * every read line of the same line that was accepted before the write, or
    allocated before it, has the answer to its request (READ_DATA or
    COMPLETION), whatever its ID, and including device reads, CLEAN and
    INVALIDATE but not atomics, and, unless the write may commit now under
    every ordering rule, is no longer watched,
  * no unfinished barrier is ahead of the write,

* acknowledges the grant with GRANT_ACK,
* commits when the ordering rules allow, by sending the write-back (WB_FULL
  for a full mask, WB_PARTIAL otherwise, ``comp`` 0),
* frees the tracker in the cycle of the commit.

A re-request after a release waits in the same way. A replay of such a read
sent after the write found these conditions met can reach the home while the
write holds its grant, and then waits for that write's write-back, which
follows the grant without waiting in stream order. A read that has timed
out holds writes back until its late answer arrives.

A line whose strobes are all zero still takes this path with an empty mask.
The write-back data is the ownership buffer merged over the grant data by the
byte mask, so for OWN_DATA every byte is defined. For OWN_NODATA the mask is
full.

A device line is sent as a single WB_FULL or WB_PARTIAL with ``comp`` 1 under
the device order (see `Ordering`_) and completes when its COMPLETION arrives.
Bytes outside the mask of a device write are sent as zero.

B is sent once every line of the burst has committed (or completed), in AXI
order per ID. Its response is the worst line result, DECERR over SLVERR over
OKAY. The bridge does not wait for the home to process write-backs, because
ownership keeps the write visible from the commit on.

Reads
~~~~~

A read burst is split into line operations in the same way, each taking a
read tracker. A read line sends its request as soon as every older write to
the same line has committed. It does not wait for older writes to other
lines.

==================================  ============  ==========================
Read line                           Opcode        Sent
==================================  ============  ==========================
before its ordering point           READ_WATCHED  at once
at or after it, or relaxed          READ_ONCE     at once
device region                       READ_DEVICE   under device order
CLEAN or INVALIDATE                 CLEAN or      at the ordering point
                                    INVALIDATE
==================================  ============  ==========================

The opcode follows the state of the read in the cycle its request is valid
on the read lane (``m_fab_rreq_valid``). A request that waits for a read lane
credit is not sent until it has one, and it takes its opcode when it is sent.
If the ordering point is reached in the cycle the request is sent, either
READ_WATCHED or READ_ONCE may be used.

The R beats of a line are sent only after its ordering point has passed, its
final data has arrived and no replay is pending (see `Read ordering point and
replay`_).

R beats follow AXI order per ID. The beats of one burst are sent together,
and bursts of different IDs interleave only at burst boundaries. Each beat
takes RRESP and RUSER from its line. CLEAN and INVALIDATE return ARLEN + 1
beats of zero data, each with the RRESP of its line's COMPLETION.

Barriers
~~~~~~~~

A barrier is an AW with opcode BARRIER. Apart from the checks of `Accepted
bursts`_ its address is ignored, and its W beats are discarded. It completes
when every write, atomic and device write accepted before it has committed or
completed, and then returns B OKAY in its place in per-ID order. No write,
atomic or device write accepted after it asks for ownership, commits or is
sent before the barrier completes. Barriers do not order reads, and they apply
to all IDs and tags.

At most four barriers (``IOCB_BARRIERS``) are outstanding. A fifth barrier is
accepted on AW like any other burst and then waits until one of the four has
completed. The write line operations accepted after it wait with it, and reads
are not held.

Far atomics
~~~~~~~~~~~

An atomic is an AW with opcode 4, 5 or 6. It must meet this form, or it
completes locally with SLVERR:

* AWLEN is 0 and the burst is INCR,
* the operand size S is 2^AWSIZE bytes, 4 or 8 for add and swap, 4, 8 or 16
  for compare-and-swap,
* for compare-and-swap 2S is not more than the bus width in bytes,
* the address is aligned to S (add, swap) or 2S (compare-and-swap).

The operands are in the single W beat. For add and swap the operand is the S
bytes at the address. For compare-and-swap the compare value is the S bytes
at the address and the swap value the next S bytes. WSTRB is ignored.
Operands are little-endian. Add wraps at the operand size, and
compare-and-swap writes the swap value only if the old value equals the
compare value.

The atomic takes one write tracker and one read tracker. It is sent at its
ordering point as an ATOMIC data message (``m_fab_dat_atomic`` = the opcode,
``m_fab_dat_mask`` = the operand bytes, ``m_fab_dat_poison`` = AW poison,
``m_fab_dat_txn`` = its read tracker's transaction ID). The home finds the
operand offset and size from the mask, performs the operation and returns
ATOMIC_RESULT with the old value in the lanes of the S bytes at the address.
The atomic counts as committed when ATOMIC_RESULT arrives. It takes its
read tracker only between read bursts, not while a read burst has some lines
allocated and others waiting, so that such a burst can always finish.

Every accepted atomic, including one that completes locally, returns one B
and then one R beat with RID = AWID and RLAST high. The R beat is sent
only after the B handshake, in the R order of that ID at the AW's acceptance.
The old value is placed in the lanes of the S bytes at the address. The AXI
master must accept B without waiting for R.

The ATOMIC message carries the whole line (``m_fab_dat_addr``, the home of
the line from ``HOME_TABLE``, ``m_fab_dat_comp`` 0). The operand bytes sit in
their own lanes of the line and every other byte is zero. The mask covers S
bytes for add and swap and 2S bytes for compare-and-swap, the compare value
in the lower half. No-snoop and the non-coherent region type do not change
the message.

B carries OKAY or the AXI response of the ATOMIC_RESULT error code. The R
beat carries the same RRESP, and poison on ATOMIC_RESULT sets RUSER[0] (or
gives SLVERR when ``CTRL.POISON_SLVERR`` is set) while B stays OKAY. With an
error code, the R data carries no meaning. Bytes of the R beat outside the S
bytes at the address carry no meaning either.

Atomics are not retried. The ATOMIC message goes on the outbound data
channel, whose credit is its reservation, so the home must take it and answer
it exactly once with ATOMIC_RESULT (see H11).

The bridge holds no ownership for an atomic and keeps no copy of its line. A
snoop of the line is decided as if the atomic were absent, so with no granted
write of the line it misses and is answered SNOOP_INVALID. An outstanding
atomic never delays a snoop. While an atomic is outstanding, no write of its
line is granted to the bridge, because older writes of the line have been
written back ahead of it on the data channel and younger ones do not ask for
ownership before it has committed.

Atomics of different lines and streams are outstanding together, each with
its own two trackers, up to the tracker counts.

An atomic takes its write tracker and its read tracker in one allocation.
While a read burst has some of its lines allocated and others still waiting
for a read tracker, no atomic is allocated, even if a read tracker is free.
The burst's remaining lines then take the read trackers that free up, and the
atomic waits until the burst has its last line.

An atomic whose AW is poisoned is sent with ``m_fab_dat_poison`` set and is
logged as POISON_OUT, with B OKAY.

An atomic that fails the form above or is in a device region gets B SLVERR
and one R beat SLVERR with zero data, RUSER 0 and RLAST. One in an unmapped
region gets DECERR on both. Both are logged once, as for any refused or
unmapped burst, and keep the R-after-B rule and the R order of the ID.

Address map
-----------

Regions are 4 KB pages set by a base and a limit page, both inclusive, and a
type. A burst's page is compared with every enabled region, and the lowest
numbered match gives the type. With no match the type is ``CTRL`` default
type.

====  ============  ==========================================================
Type  Name          Treatment
====  ============  ==========================================================
0     coherent      Ownership path for writes, snapshot reads.
1     non-coherent  As coherent, with the NONCOHERENT attribute so that the
                    home can skip CPU snoops.
2     device        Device writes with completion, READ_DEVICE reads, strict
                    device order.
3     unmapped      DECERR locally.
====  ============  ==========================================================

The home of a line is ``HOME_TABLE`` entry ``fold``, where ``fold`` is the
XOR of the 4-bit slices of the line address (``addr[47:6]``), starting at
bit 0, with the top slice padded with zeros. The home is chosen when the line
is allocated and kept with its tracker, so a re-request goes to the same
home.

Fabric port
-----------

The port has a request channel with a read lane and a write lane, an outbound
data channel, an outbound response channel, and inbound snoop, response and
data channels. Each channel and each request lane delivers in order between
the bridge and one home. There is no order across channels or homes.

Opcode names are those of the shared definitions (``iocb_defs.vh``) without
the ``IOCB_`` prefix and the channel prefix. Snoop opcodes keep ``SNP_``.

Link activation
~~~~~~~~~~~~~~~

``m_fab_link_req`` is low in reset and high from the first cycle after reset.
The home drives ``m_fab_link_ack`` from a register, and it may be high in a
cycle only if ``m_fab_link_req`` was high in the cycle before. Once raised,
it stays high as long as ``m_fab_link_req`` is high. The link is up in every
cycle where both are high. STATUS bit 0 shows the link up one cycle after
the link comes up.

The bridge sends messages, takes inbound messages and counts or returns
credits only while the link is up. The home must do the same. The link drops
only when the bridge is reset. A fall of ``m_fab_link_ack`` while
``m_fab_link_req`` is high is logged as a PROTOCOL error, and the bridge's
behaviour is then undefined until reset.

Credits
~~~~~~~

Every channel and request lane is credited by its receiver. Every message
sent uses one credit of its channel or lane. Each credit counter is 8 bits,
starts at zero when the link comes up, and a credit can be used from the
cycle after its pulse at the earliest. After link up each receiver gives its
initial credits as pulses, at most one per cycle per channel. The bridge gives
its own from the cycle after the link comes up.

==================================  ========  ================================
Credits                             Given by  Initial count
==================================  ========  ================================
snoop (``s_fab_snp_credit``)        bridge    ``SNOOP_DEPTH``, under the
                                              reserve rule below
response in (``s_fab_rsp_credit``)  bridge    16
data in (``s_fab_dat_credit``)      bridge    16
read lane, write lane               home      at least 1 each
data out, response out              home      at least ``SNOOP_DEPTH + 1``
                                              each
==================================  ========  ================================

The home must not have more than 255 credits outstanding with the bridge
on one channel. The bridge always accepts an inbound message for which it
gave a credit, and returns that credit when the message's buffer entry frees.
For the response-in and data-in channels that is two cycles after the message
(message in cycle t, credit pulse in cycle t + 2).

The bridge reserves ``SNOOP_DEPTH`` outbound data credits for write-backs of
writes that hold a parked snoop, and ``SNOOP_DEPTH`` outbound response
credits for snoop responses. Any other outbound data message or GRANT_ACK is
sent only while more than ``SNOOP_DEPTH`` credits of its channel are in hand.

Snoop credits follow a reserve rule. Let N be the snoop credits given so
far minus the snoop responses sent, H the number of those N snoops whose
held write-back has already left, and P the number of held snoops whose
response has been sent but whose write-back has not. The bridge gives a snoop
credit, initial or returned, only if afterwards all of these hold:

* N is at most ``SNOOP_DEPTH`` and at most the response-out credits in hand,
* N - H + P is at most ``SNOOP_DEPTH`` and at most the data-out credits in
  hand.

It gives at most one snoop credit per cycle. A snoop credit whose snoop was
held therefore comes back only after its write-back has left and the data
credit that it used has returned, and every snoop that the home can send
finds a reserved response credit and, if held, a reserved data credit.

Transaction IDs
~~~~~~~~~~~~~~~

A transaction ID is 9 bits. Bit 8 is set for a read tracker, and bits 7:0 are
the tracker index. Every answer carries the transaction ID of its request. A
snoop response carries the snoop ID and home of its snoop, and a GRANT_ACK
goes to the home of its grant.

===========================================  =========================
Message                                      Transaction ID
===========================================  =========================
read lane requests                           the read tracker
write lane requests, write-backs, GRANT_ACK  the write tracker
ATOMIC data message                          the atomic's read tracker
===========================================  =========================

Request lanes
~~~~~~~~~~~~~

====  ============  =====  ===================================================
Code  Opcode        Lane   Meaning and answer
====  ============  =====  ===================================================
1     READ_WATCHED  read   Snapshot read. The home keeps the bridge on the
                           line's sharer list. Answer READ_DATA.
2     READ_ONCE     read   Snapshot read, no sharer entry. Answer READ_DATA.
3     READ_DEVICE   read   Uncached read of the mask bytes. Answer READ_DATA.
4     CLEAN         read   Answer COMPLETION once memory is current.
5     INVALIDATE    read   Answer COMPLETION once memory is current and no
                           cached copy remains.
8     OWN_NODATA    write  Unique ownership without data (full mask). Answer
                           GRANT.
9     OWN_DATA      write  Unique ownership with the line (partial mask).
                           Answer GRANT_DATA.
====  ============  =====  ===================================================

Any request sent with ``allow_retry`` high may instead be answered with
RETRY. The request mask is the set of bytes that the line operation's run of
beats touches in the line, for every read lane opcode. The home uses it only
for READ_DEVICE.

========  ===========  ===========================
Attr bit  Name         Set when
========  ===========  ===========================
0         NOSNOOP      AxUSER nosnoop is set.
1         NONCOHERENT  The region is non-coherent.
2         DEVICE       The region is device.
========  ===========  ===========================

NOSNOOP and NONCOHERENT let the home skip snooping CPU caches.

Outbound data
~~~~~~~~~~~~~

====  ==========  ============================================================
Code  Opcode      Meaning and answer
====  ==========  ============================================================
1     WB_FULL     Full-line write-back. With ``comp`` 0 it carries ownership
                  back and has no answer. With ``comp`` 1 it is a device write
                  answered by COMPLETION.
2     WB_PARTIAL  As WB_FULL, with the byte mask. The home writes only the
                  mask bytes.
3     ATOMIC      Far atomic. Answer ATOMIC_RESULT.
====  ==========  ============================================================

``m_fab_dat_poison`` is set on a write-back when the burst was poisoned on
AW, the grant data was poisoned, or the grant carried an error code. Data
messages are not retried, because the credit is their reservation.

Outbound responses
~~~~~~~~~~~~~~~~~~

====  ==============  ========================================================
Code  Opcode          Meaning
====  ==============  ========================================================
1     SNOOP_INVALID   The bridge holds no copy of the line. If the home
                      records the bridge as owner, the line's write-back is on
                      its way.
2     SNOOP_RELEASED  Ownership is given back unused, and the home's copy is
                      current.
3     GRANT_ACK       The grant with this transaction ID has arrived. Sent
                      once for every GRANT and GRANT_DATA, before or after
                      that line's write-back.
====  ==============  ========================================================

Snoop responses have priority over GRANT_ACK.

Inbound messages
~~~~~~~~~~~~~~~~

========  ====  ==============  ==============================================
Channel   Code  Opcode          Meaning
========  ====  ==============  ==============================================
snoop     1     SNP_INVALIDATE  Another agent takes the line unique.
snoop     2     SNP_SHARE       Another agent reads a line that the home
                                records as owned by the bridge (H8).
response  1     GRANT           Ownership granted for OWN_NODATA.
response  2     RETRY           The request was not taken and waits for a
                                credit grant.
response  3     CREDIT_GRANT    The home will take one request of this home
                                and class sent with ``allow_retry`` low.
                                ``s_fab_rsp_txn`` has no meaning.
response  4     COMPLETION      Answer to CLEAN, INVALIDATE or a device write.
data      1     READ_DATA       Line data for a read lane read.
data      2     GRANT_DATA      Ownership granted with the current line for
                                OWN_DATA.
data      3     ATOMIC_RESULT   Old value of a far atomic.
========  ====  ==============  ==============================================

The error field is used on GRANT, COMPLETION and every data message, and
ignored on RETRY and CREDIT_GRANT. A GRANT or GRANT_DATA with an error code
still transfers ownership.

====  ===========  ============  ==================================
Code  Error        AXI response  Typical cause
====  ===========  ============  ==================================
0     OK           OKAY          none
1     DATA_ERROR   SLVERR        uncorrectable data
2     NONEXISTENT  DECERR        no memory or device at the address
3     PROTOCOL     SLVERR        a fault in the fabric
====  ===========  ============  ==================================

Fields that a message does not use carry no meaning and must be ignored by
the receiver.

Retry and credit grant
~~~~~~~~~~~~~~~~~~~~~~

Every request is first sent with ``allow_retry`` high. A RETRY puts the
request on a list for its home and class (read lane or write lane), in order
of RETRY arrival. A CREDIT_GRANT is matched to the oldest request on the list
of its home and class, and that request is sent again on the same lane with
the same transaction ID, address, attributes and mask, and with
``allow_retry`` low. The home must accept it. The opcode is unchanged, except
that a READ_WATCHED is chosen again by the rule of `Reads`_ in the cycle of
the resend, so it is sent again as READ_ONCE if its read has reached its
ordering point. A CREDIT_GRANT that finds no
waiting request is counted and matched to the next RETRY of that home and
class, which is then sent again at once.

Home obligations
~~~~~~~~~~~~~~~~

The bridge's rules hold only if every home keeps these.

H1. It keeps the link and credit rules above and gives its initial credits
after link up without waiting for the bridge's.

H2. It answers every request exactly once with the answer in the tables, or
with RETRY if ``allow_retry`` is high. It does not retry a request sent with
``allow_retry`` low, and it sends one CREDIT_GRANT of the right class for
each RETRY.

H3. It sends no snoop to the bridge for a line granted to the bridge before
that grant's GRANT_ACK or the line's write-back arrives, whichever is first.
The bridge may send GRANT_ACK before or after the write-back, and the home
must accept both orders. A GRANT_ACK that arrives after the write-back only
closes the grant.

H4. It holds a request from the bridge for a line that it records as owned by
the bridge until the bridge's write-back or release of that line arrives.

H5. It grants no line to the bridge while a snoop of that line to the bridge
is outstanding.

H6. Before granting OWN_NODATA it collects and keeps any dirty copy, so that
memory is current and only the data transfer is omitted. GRANT_DATA carries
the current line.

H7. A write-back with ``comp`` 0 carries ownership back to the home with the
new data. After SNOOP_INVALID from the owning bridge it waits for that
write-back, which may arrive before or after the response (see `Snoops`_).
After SNOOP_RELEASED its own copy is current.

H8. It sends SNP_INVALIDATE to the bridge whenever another agent takes a line
on which the bridge is a sharer or owner, and SNP_SHARE or SNP_INVALIDATE
when another agent reads a line that it records as owned by the bridge. It
sends SNP_SHARE for no other line. After a snoop response, and after taking
back ownership, it no longer lists the bridge as a sharer of that line, with
one exception. A SNP_SHARE of a line that it did not record as owned by the
bridge is answered SNOOP_INVALID and marks no read, so after that answer the
home keeps the bridge on the line's sharer list.

H9. It sends at most as many snoops as it holds snoop credits.

H10. When the link drops it treats the bridge as holding no line and as a
sharer of none, drops every message to the bridge and every request of the
bridge still waiting, carries out every data message it received before the
drop (write-backs, device writes, atomics), and starts its credit counts
again from zero.

H11. On ATOMIC it performs the operation at the line's home as one
indivisible step against every other agent. It snoops CPU caches holding the
line as it would for a write (including the NONCOHERENT case, which the
message does not carry), answers with exactly one ATOMIC_RESULT carrying the
transaction ID and home of the message, and places the old value in the lanes
of the S bytes at the operand offset (the lower half of the mask for
compare-and-swap). An answer with an error code means that memory was not
changed. A poisoned line is operated on and its old value is answered with
poison. When ``m_fab_dat_poison`` is set, the line is poisoned after the
operation, whether or not compare-and-swap wrote it. It may snoop the bridge
for the line, and the bridge then answers by the rules of `Snoops`_.

H12. It gives GRANT, GRANT_DATA and CREDIT_GRANT to the bridge, and answers
a read lane request that it does not hold by H4, without waiting for a
request or data message of the bridge about another line. A write's
ownership request waits
for the answers to older reads of its line, and a device read, CLEAN or
INVALIDATE is sent only at its turn or ordering point, which waits for older
writes to commit. A home that held one of these messages until the bridge
wrote back another line could therefore deadlock.

Snoops
------

The bridge takes one snoop per cycle. Each snoop is compared with every write
and read tracker and decided in stage two, without waiting behind earlier
snoops. Responses of snoops that are not held leave in the order of their
decisions, and a held snoop is answered after its write's commit.

=======  ==============================  =====================================
Outcome  Condition                       Action and response
=======  ==============================  =====================================
hold     A write of the line is granted  The snoop is parked until that
         and may commit now under every  write's commit, then answered
         ordering rule, or commits in    SNOOP_INVALID. A commit in the
         the cycle of the decision.      decision cycle answers at once.
release  A write of the line is granted  The write gives ownership back,
         and may not commit yet.         returns to asking for ownership with
                                         a new request, and the snoop is
                                         answered SNOOP_RELEASED.
miss     No write of the line is         SNOOP_INVALID.
         granted (including one whose
         request is still outstanding).
=======  ==============================  =====================================

The stage-two rule settles a grant, commit or allocation that meets a snoop in
its decision cycle. Hold and release are exclusive. A write that may commit,
or commits in that cycle, is never released, so the oldest granted write of a
stream always commits. A write released in a cycle cannot commit in that
cycle. Writes with a parked snoop commit ahead of every other write, in the
order their snoops were held, on reserved data credits.

The commit of a write with a parked snoop sends the write-back on the
outbound data channel and the SNOOP_INVALID on the response channel. These
channels are not ordered, so the answer may leave before, with or after the
write-back, and the home waits for the write-back (H7). Both leave within the
bound of `Targets`_.

Reads of the line are marked for replay as follows:

* SNP_INVALIDATE marks every watched read of the line, whatever the write
  outcome.
* A release marks every watched read of the line, whichever snoop caused it.
* SNP_SHARE that finds no granted write marks nothing. It is a miss, so a
  SNP_SHARE of a line where the bridge has only reads is answered
  SNOOP_INVALID. H8 keeps the home from sending one.

A snoop waits for no request of the bridge, only for the commit of a write
that may commit now, and parked snoops do not block later snoops. The answer
bound is given under `Targets`_.

Ordering
--------

Streams
~~~~~~~

A request without ID-based ordering belongs to the stream of its AXI ID. A
request with ID-based ordering belongs to the stream of its AXI ID and tag.
Every write and atomic is on two lists, that of its ID and that of its ID and
tag, whatever its bits. A request without ID-based ordering waits on the ID
list, and one with it waits on the ID-and-tag list. Age is the order of
acceptance. Across AW and AR, an AW and an AR accepted in the same cycle count
as the AW first.

Write rules
~~~~~~~~~~~

* A write or atomic without relaxed ordering commits only after every older
  write and atomic on its list has committed, including relaxed ones.
* A relaxed write or atomic is unordered except for the same-line rule,
  barriers and, for a write, the wait for older reads of its line (see
  `Writes`_).
* A write or atomic asks for ownership (or is sent) only after every older
  write and atomic to the same line has committed, whatever its stream or
  bits. So writes to one line commit in order of acceptance.
* The lines of one burst share one acceptance. Those of a burst without
  relaxed ordering commit in the order of the split, and those of a relaxed
  burst in any order.
* A device write and an atomic count as committed when their answer
  arrives.

So when an observer sees a write without relaxed ordering, it also sees
every older write on that write's list.

Read ordering point and replay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read is ordered after every write and atomic of its list that was accepted
before its AR. Its ordering point is reached when all of them have committed.
A relaxed read reaches it at once. A read is not allocated while an earlier
accepted write burst of its ID still has lines to allocate, and a read line
depends only on writes accepted before its AR, so a write accepted after the
AR does not delay it.

A read waits before it sends its request until every older write or atomic
to the same line has committed. For writes of its own ID this includes every
write accepted before its AR. For writes of other IDs it includes those whose
line was allocated first, and the outcome with a write of another ID whose
burst was still being split is free.

A read is watched from the cycle its READ_WATCHED is valid on the read lane
through the cycle its ordering point is reached. A watched read is marked for
replay by:

* a SNP_INVALIDATE of its line,
* a release of a write of its line,
* a commit (write-back with ``comp`` 0) or ATOMIC message of the bridge to
  its line.

A marked read may also be a read whose line only shares part of its address
with the event, because a false mark costs only a replay. At its ordering
point a marked read waits for the answer to its outstanding request, then
sends one READ_ONCE, and the new data replaces the old. A tracker has at
most one fabric transaction outstanding. Unwatched reads are not marked.

A read line returns the line as it stood at one instant, no earlier than its
ordering point and no later than the arrival of its final data or its
ordering point, whichever is later. It therefore sees every write to the line
that committed before its ordering point. This includes the bridge's own
writes of any stream, younger ones too, and writes of other agents. A write of
another agent counts from the cycle its SNP_INVALIDATE reaches the bridge, or
from the cycle the home performs it if the home sends the bridge no snoop.

Device order
~~~~~~~~~~~~

Device accesses (device reads and device writes, per line) are issued one at
a time in order of acceptance across AR and AW. Each waits for its own
ordering point and for the previous device access to complete. A device read
completes when its READ_DATA arrives, a device write when its COMPLETION
arrives.

Responses
~~~~~~~~~

B and R each follow AXI order per ID across all request kinds. Local errors,
barriers and atomics take their place by acceptance.

Errors
------

Every error below is logged (see `Registers`_), counted and can raise the
interrupt.

=================  ========================================  =================
Event              Seen on AXI                               Log type
=================  ========================================  =================
Unmapped region    B DECERR, or every R beat DECERR with     UNMAPPED
                   zero data. An atomic gets both.
Refused burst      B SLVERR with the W beats consumed, or    UNSUPPORTED
                   every R beat SLVERR with zero data. An
                   atomic gets both.
Grant error        Line result mapped, line written back     GRANT
                   poisoned.
Grant data poison  Line result SLVERR, line written back     POISON_IN
                   poisoned.
AW poison          B OKAY, line written back poisoned.       POISON_OUT
Read data error    The line's beats mapped, RUSER 0.         READ
Read data poison   RUSER[0] set with OKAY, or SLVERR with    POISON_IN
                   RUSER 0 when ``CTRL.POISON_SLVERR`` is
                   set.
Device write       Line result mapped.                       COMPLETION
error
Clean error        The line's beats mapped.                  READ
Atomic error       B and the R beat mapped.                  READ
Atomic poison      R beat as for read data poison, B OKAY.   POISON_IN
Atomic timeout     B SLVERR, R beat SLVERR with zero data    READ_TIMEOUT
                   and RUSER 0.
Write timeout      Nothing. The write keeps waiting.         WRITE_TIMEOUT
Read timeout       The line's beats SLVERR with zero data    READ_TIMEOUT
                   and RUSER 0.
Protocol error     Nothing directly.                         PROTOCOL
=================  ========================================  =================

A refused burst is one that fails the checks of `Accepted bursts`_. A grant
error is a GRANT or GRANT_DATA with an error code, and a clean error is the
COMPLETION of a CLEAN or INVALIDATE with one. Every error code maps to an AXI
response by the table of `Inbound messages`_.

A line result feeds the burst's B, worst first (DECERR, SLVERR, OKAY). Where
an error code and poison arrive together, the error code sets RRESP, RUSER
is 0 and both are logged. AW poison alone gives OKAY. The R data of a line
with an error code carries no meaning.

A released write discards the data, poison and error code of its grant. The
line result and the poison of its write-back come from the grant in effect at
its commit, and an error code of a discarded grant is still logged.

A replay replaces the data of the READ_DATA before it. An error code or
poison on the replaced READ_DATA is logged and counted when it arrives, and
the line's beats take RRESP and RUSER from the new data only.

Timeouts
~~~~~~~~

The error unit makes a timeout tick every ``TIMEOUT`` x 256 cycles. A value of
0 stops the ticks. The tick phase runs freely from reset, so the first tick
comes ``TIMEOUT`` x 256 cycles after the first cycle after reset. A write to
``TIMEOUT`` applies to the period in progress, and a period already past the
new value ends at the next 256-cycle boundary. A write in the last cycle
before a boundary takes effect one boundary later. Seen at the ports, a tick
and the boundary at which a ``TIMEOUT`` write takes effect may come up to two
cycles before this count.

A tracker waits from the cycle it sends a request that has an answer until
that answer arrives. A RETRY does not end the wait, and the resend after the
credit grant starts a new one. The tracker times out at the third tick after
it started waiting, so between 2 and 3 tick periods later. With ticks
counted as above, an answer that arrives at the port before that tick wins
and there is no timeout, but one that arrives within two cycles of the tick
may win or lose.

* A write tracker (ownership or device write) that times out is
  logged once per wait and keeps waiting. Nothing younger in its stream
  passes it, because dropping it could let a later write be seen first.
* A read tracker (read, device read, CLEAN or INVALIDATE) that times out
  completes its line with SLVERR in its place. It keeps its tracker, finishes
  its fabric transaction (including a retry and resend), and discards the
  late answer without a log entry, as for an atomic. A read line times out
  at most once, so the resend of a read that has already timed out is not
  timed.
* An atomic waits from the cycle its ATOMIC message is sent. At its timeout
  it is logged once as READ_TIMEOUT with its line address and completes as
  if ATOMIC_RESULT had arrived with SLVERR. It returns B SLVERR and an R
  beat SLVERR with zero data and RUSER 0, and it counts as committed from
  then on. Its read tracker is kept until the late ATOMIC_RESULT arrives,
  which is discarded without a log entry.

An atomic counts as committed at its timeout although the home may still
perform it. A home that answers an atomic only after ``TIMEOUT`` could then
perform it after a younger write to the same line, so ``TIMEOUT`` must be
set above the homes' worst atomic latency.

Protocol errors
~~~~~~~~~~~~~~~

The bridge logs PROTOCOL and drops the message, returning its credit, for:

* an inbound opcode not defined for its channel,
* a response or data message whose transaction ID has the read bit set for a
  write answer (GRANT, GRANT_DATA) or clear for READ_DATA or ATOMIC_RESULT,
  or names a tracker index at or above the build's tracker count,
* a response or data message whose transaction ID names a tracker that is
  not waiting for that message (for example GRANT to an OWN_DATA request,
  READ_DATA to an atomic or ATOMIC_RESULT to a read),
* a RETRY of a request sent with ``allow_retry`` low,
* the response of a transaction that gets a data message in the same cycle
  (the data message is taken),
* a credit pulse that would take a counter past 255.

A dropped GRANT_DATA writes nothing. A snoop with an undefined opcode is
logged and answered SNOOP_INVALID with no other effect. A snoop that arrives
while the home holds no snoop credit is logged and dropped without an answer.
A tracker whose answer was dropped waits and times out.

Reset
-----

Reset clears every tracker, queue, credit counter, register and the link
request. While ``rst_n`` is low:

* ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, and
  ``s_axi_bvalid`` and ``s_axi_rvalid`` are low,
* ``s_apb_pready`` is low,
* every ``m_fab_*_valid``, ``m_fab_link_req`` and every credit output is
  low, and ``s_fab_*`` inputs are ignored,
* ``irq`` is low.

The first cycle after reset is the cycle that follows the first rising edge
at which ``rst_n`` is high. From that cycle ``m_fab_link_req`` is high, AW, AR
and APB can complete transfers, and AXI requests are held until the link is
up and credits arrive. The link cannot be up in that cycle, by H1.

A reset abandons every accepted AXI transaction without B or R, so the AXI
master must be reset with the bridge or forget its outstanding transactions.
The home sees the link drop and acts as in H10. Uncommitted writes, whose B
was never sent, are lost. Committed writes are kept by the home, so nothing
that was acknowledged on B is lost.

Registers
---------

Registers are 32 bits wide. Unused bits read as zero and ignore writes.
A read returns the registers as they stand in the cycle of its setup phase.
A write to a read-only register completes without ``s_apb_pslverr`` and is
ignored. A transfer to an offset outside the
map gets ``s_apb_pslverr`` and reads zero.

===========  =============  ======  ==============  ==========================
Offset       Name           Access  Reset           Contents
===========  =============  ======  ==============  ==========================
0x000        ID             RO      ``0x10CB0100``  Block ID.
0x004        BUILD          RO      build           Build parameters.
0x008        CTRL           RW      0               Default type, poison
                                                    reporting.
0x00C        STATUS         RO      0               Bit 0 link up.
0x010        HOME_TABLE_LO  RW      see below       Home entries 0 to 7.
0x014        HOME_TABLE_HI  RW      see below       Home entries 8 to 15.
0x018        TIMEOUT        RW      64              Bits 15:0 tick period in
                                                    units of 256 cycles.
0x020        INT_STATUS     W1C     0               Bit n set on every logged
                                                    error of type n.
0x024        INT_MASK       RW      0               Bit n enables type n onto
                                                    ``irq``.
0x030        ERR_ADDR_LO    RO      0               Logged address bits 31:0.
0x034        ERR_ADDR_HI    RO      0               Bits 15:0 hold logged
                                                    address bits 47:32.
0x038        ERR_INFO       RO      0               Type, ID and valid of the
                                                    logged error. Bit 31 is
                                                    W1C.
0x03C        ERR_TAG        RO      0               Bits 15:0 logged tag.
0x040 + 4n   ERR_COUNT n    RO      0               Count of errors of type n,
                                                    n = 0 to 9.
0x100 + 16n  REGION n       RW      0               Four words per region, n
                                                    below ``REGIONS``.
===========  =============  ======  ==============  ==========================

Offsets 0x01C, 0x028, 0x02C, 0x068 to 0x0FC and region words at or beyond
``REGIONS`` are outside the map.

The BUILD word is laid out as follows.

=====  =========================
Bits   Value
=====  =========================
7:0    ``WRITE_TRACKERS - 1``
15:8   ``READ_TRACKERS - 1``
19:16  ``ID_WIDTH - 1``
23:20  log2(``DATA_WIDTH`` / 64)
31:24  ``REGIONS``
=====  =========================

CTRL has two fields.

====  ========================================================================
Bits  Field
====  ========================================================================
1:0   Default region type for an address that matches no region (0 coherent).
2     POISON_SLVERR. When set, a poisoned read line returns SLVERR with RUSER
      0 instead of OKAY with RUSER poison.
====  ========================================================================

``HOME_TABLE`` holds 16 entries of 4 bits. Entry i is in bits
``4(i mod 8) + 3 : 4(i mod 8)`` of HOME_TABLE_LO for i below 8 and of
HOME_TABLE_HI otherwise. Entry i resets to ``i mod HOMES``, so both words
reset to zero with one home.

The error type numbers the bits of INT_STATUS and INT_MASK, the type field of
ERR_INFO and the ERR_COUNT words.

=  =============  ===================================================
n  Type           Logged for
=  =============  ===================================================
0  UNMAPPED       a burst in an unmapped region
1  UNSUPPORTED    a burst refused by the checks of `Accepted bursts`_
2  GRANT          GRANT or GRANT_DATA with an error code
3  READ           READ_DATA, ATOMIC_RESULT or the COMPLETION of a CLEAN or
                  INVALIDATE with an error code
4  COMPLETION     the COMPLETION of a device write with an error code
5  POISON_IN      READ_DATA, GRANT_DATA or ATOMIC_RESULT with poison
6  POISON_OUT     a line written back poisoned because of AW poison
7  WRITE_TIMEOUT  a write tracker timeout
8  READ_TIMEOUT   a read tracker timeout
9  PROTOCOL       an unexpected inbound message
=  =============  ===================================================

The log holds the first error since it was last cleared. Errors found at
acceptance (unmapped, refused) are logged once per burst with the burst's
start address. AW poison, fabric errors and timeouts are logged once per line
with the line address (bits 5:0 zero). A protocol error is logged with the
message's line address where it carries one, otherwise zero, and with ID and
tag zero.

ERR_INFO holds the type, ID and valid bit of the logged error.

====  =============================================================
Bits  Field
====  =============================================================
3:0   Error type.
23:8  AXI ID, zero extended.
31    Valid. Writing 1 clears the log, so the next error is logged.
====  =============================================================

A clear of the log sets ERR_ADDR_LO, ERR_ADDR_HI, ERR_INFO and ERR_TAG to
zero, and they read zero until the next error is logged.

ERR_COUNT registers hold 16-bit counts that saturate at 0xFFFF and are
cleared only by reset. Several errors in one cycle are all counted and all
set their INT_STATUS bits. The log takes the first of them in the order
front end, write tracker, read tracker, fabric port. The front end reports
at most one error per cycle, so when AW and AR both find a local error in one
cycle the AW error is reported first and the AR error one cycle later. The
order in which errors of different messages reach the error unit, and so
which of them is logged, is free.

INT_STATUS, the log and the counters change two cycles after an error
reaches the error unit, and ``irq`` follows INT_STATUS by one cycle. An error
changes its count, its INT_STATUS bit and, if it is logged, the log in the
same cycle, so an APB read never finds a count that has risen without its
INT_STATUS bit, or a logged error that is not yet counted. An error
that reaches the unit in the cycle of a clear of INT_STATUS or of the log (the
access phase), or in the cycle before, wins. It stays logged and keeps its
INT_STATUS bit.

Each region has four words, starting at 0x100 + 16n.

======  ========  ============================================================
Offset  Word      Contents
======  ========  ============================================================
+0x0    BASE_LO   Bits 31:12 base page bits 31:12, bit 2 enable, bits 1:0
                  type.
+0x4    BASE_HI   Bits 15:0 base bits 47:32.
+0x8    LIMIT_LO  Bits 31:12 limit page bits 31:12.
+0xC    LIMIT_HI  Bits 15:0 limit bits 47:32.
======  ========  ============================================================

A region with base above limit matches nothing.

A change to a region, the default type or ``HOME_TABLE`` applies to every
burst accepted from the second cycle after the APB transfer, and a burst
accepted earlier may see either value. ``CTRL.POISON_SLVERR`` is taken once
per line, in the cycle the line's first R beat is first valid, and applies to
every beat of that line. A change applies in the same way to lines whose
first R beat is first valid from the second cycle after the transfer.

Where requests meet
-------------------

The table lists every place where two requests can meet on one line, tracker,
ID, RAM port or channel.

==============================  ==============================================
Case                            Outcome
==============================  ==============================================
Two writes to one line, one     The younger asks for ownership only after the
stream                          older commits, and its bytes end up over the
                                older's. A partial write after a full write
                                gets the full write's data in GRANT_DATA.
Two writes to one line, two     As in one stream. Writes to one line commit
streams or relaxed              in order of acceptance.
Two writes to two lines, two    Order free.
streams
A read and an older write to    The read is sent after the write commits and
one line, same ID               returns the write's bytes or later data.
A read and an older write to    As for the same ID if the write's line was
one line, other ID              allocated first. Otherwise as for a younger
                                write.
A read and a younger write to   The write asks for ownership only after the
one line                        read has its answer, so that answer holds
                                data from before the write, and a write
                                that may not commit yet waits also until
                                the read is no longer watched. If the write
                                commits before the read's ordering point,
                                the read replays and returns the write's
                                bytes or later data. A read that replays for
                                another reason returns data from before or
                                after the write.
A read and any write of its     The read returns the write's bytes or later
line that commits before the    data, whatever the write's stream and age
read's ordering point           (see `Read ordering point and replay`_).
A read and an older write of    The read may be sent first. Its R data waits
its stream to another line      for the write's commit, and it replays if
                                marked.
Two reads of one line           Both may be outstanding. R order per ID only.
A read, then a write accepted   The write delays no line of the read.     
later, same ID
A snoop and a grant of one      Cannot meet, by H3 and H5.
line
A snoop and a commit of one     Stage-two rule. A write that commits in the
line                            decision cycle, or may commit, holds the
                                snoop or has it answered SNOOP_INVALID at
                                once, and is never released. After the
                                commit the snoop misses.
A snoop and an allocation of    A new write is not granted, so the snoop
one line                        misses. A new read is not watched yet and is
                                not marked.
A snoop and a release of one    A second snoop of the line after a release
line                            misses. Snoops of one line are decided one at
                                a time in arrival order.
A snoop and a read request of   A read sent before the snoop arrived is
one line                        marked by SNP_INVALIDATE. A read sent later
                                may be marked too.
A mark and a read's ordering    The read is still watched in that cycle, so
point in one cycle              it is marked.
A mark and a read's data in     The read is marked and replays.
one cycle
A replay and the READ_DATA it   An error code or poison of the replaced data
replaces                        is logged and counted. The R beats take RRESP
                                and RUSER from the new data.
SNP_SHARE and a line where the  The snoop misses, is answered SNOOP_INVALID
bridge has only reads           and marks nothing. The home does not send it
                                (H8).
A held snoop's answer and the   Free. They leave on different channels
write-back of its write         within the snoop bound, and the home waits
                                for the write-back (H7).
A snoop and an atomic of one    The snoop misses unless a write of the line
line                            is granted. The atomic is not delayed and
                                holds nothing to give back.
An atomic and a read burst      The atomic is allocated only once the burst
waiting for read trackers       has every line allocated.
An atomic and a write or read   A younger write or read waits until the
of its line                     atomic has committed. An older write is
                                written back before the atomic is sent.
A retry and a credit grant      Matched oldest first per home and class. A
                                credit grant ahead of its retry is counted
                                and used by the next retry.
Two retires in one cycle        Cannot happen. One write is unlinked per
                                cycle, and a device completion or atomic
                                result waits for a cycle without a commit.
W data before AW                Up to two W beats can be accepted before
                                their AW or their line's tracker. Later
                                beats wait until the line holds a tracker.
An AR and an AW accepted in     The AW is older.
one cycle
Local errors among tracked      B and R in order of acceptance per ID.
bursts of one ID
Device accesses on AR and AW    One at a time in order of acceptance, the AW
                                first in a shared cycle.
A barrier and writes of other   Every write accepted before the barrier
IDs                             commits first, and every write after it
                                waits.
A fifth barrier and four        The fifth is accepted on AW and waits for one
outstanding ones                of the four to complete. Writes accepted
                                after it wait with it, and reads go on.
Data out channel                Write-backs holding a parked snoop go first,
                                in hold order. Other write-backs, device
                                writes and atomics follow the ordering rules
                                and are otherwise in free order.
Response out channel            Snoop responses go before GRANT_ACK.
A GRANT_ACK and the write-back  Free. The home accepts both orders (H3).
of its line
Read lane, write lane           One message per lane per cycle. Order among
                                new requests, resends and replays on a lane
                                is free.
Ownership buffer write port     Used by W beats only. Grant data has its own
                                RAM, and a re-grant after a release
                                overwrites it.
Read data RAM                   Written only by inbound data and read only by
                                R beats, so there is no arbitration.
A timeout tick and the answer   As stated under `Timeouts`_.
in one cycle
Two errors in one cycle         All are counted. Which one is logged is
                                stated under `Registers`_.
An APB write and an AXI         As stated under `Registers`_.
acceptance
A credit pulse and a message    Both take effect. The pulse's credit is
on one channel in one cycle     usable from the next cycle.
==============================  ==============================================

Targets
-------

Each target is measured in simulation with an AXI master that is always
valid and ready.

=================  ===========================================================
Target             Requirement
=================  ===========================================================
Write bandwidth    Ordered full-line writes from one stream use at least 90%
                   of the W bus (W handshakes per cycle), at the full build
                   with 128 write trackers, a home with a fixed 90-cycle
                   ownership latency and 64 KB streams.
Read bandwidth     Reads use at least 90% of the R bus at a 180-cycle memory
                   latency, with 256 read trackers and 8 IDs, at the full
                   build.
Idle read latency  With the bridge idle, the link up and credits in hand, an
                   AR handshake in cycle 0 to a coherent or non-coherent
                   region gives ``m_fab_rreq_valid`` by cycle 4. Device reads
                   wait for their turn in the device order and are not
                   covered.
Mid build          All three hold at the mid build with 16 write and 32 read
                   trackers, at a 45-cycle ownership latency and a 90-cycle
                   memory latency.
Snoop answer       Every snoop is answered within 24 cycles (snoop valid in
                   cycle t, its response valid by cycle t + 24). The
                   write-back of a write with a parked snoop is valid by the
                   same cycle.
=================  ===========================================================
