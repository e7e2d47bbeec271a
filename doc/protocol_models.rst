Protocol models
===============

We check the ownership and release protocol in two Murphi models before the
write tracker and snoop engine RTL is written. ``model/iocb_protocol.m``
follows the fabric messages between two bridges, a home node and a core
cache. ``model/iocb_pipeline.m`` follows one bridge cycle by cycle through
the snoop decision, the commit unit and the credits. Both run with rumur
(Debian package ``rumur``) under ``make model``.

Message model
-------------

Each bridge has one ordered stream of two writes, W0 then W1, and one read.
In two of the three start states the read is accepted between the writes,
so it is ordered after W0 and is older than W1. The two streams cross on two
lines (x and y):

- The first bridge writes x (full line), reads y and writes y (partial
  line).
- The second bridge writes y (partial line), reads x and writes x (full
  line).
- W0 is always strict. W1 of the first bridge is strict in one start state
  and relaxed in the other.

In the third start state the first bridge reads x, then writes y and x (both
full lines, W1 strict), and the second bridge is as above. The read has no
older write and is unwatched. Its W1 is younger than the read and waits in
stream order behind W0, so a read held behind W1 would also wait for W0,
which its own order does not require.

The home keeps a directory (owner, bridge sharers, core sharer) and memory
for each line, and serves one transaction per line at a time. The core cache
sits beside the home. It starts with a clean copy of both lines, may make one
read-shared or read-unique request and may write once while it owns a line.
Its snoops and grants take effect at once, so it does not block the home.

Data is a version number per line. A write that becomes visible takes the
next version, and ghost state records the version of each committed write
and, for each read, the version of its line at the moment W0 became visible.

The bridge messages are the ones of the fabric port: own-without-data and
own-with-data, snapshot read watched and unwatched, grant with and without
data, read data, retry, credit grant, completion acknowledgement,
snoop-invalidate, snoop-share, the snoop answers invalid and released, and
the write-back that carries ownership. A write asks for ownership, and asks
again after a release, only when every older read of its line has its read
data and, unless the write may commit, is no longer watched. A retried read
does not count as answered. We assume no ordering on any channel.
Each tracker has at most one request and one response in flight, and each
line and agent at most one snoop, answer, write-back and acknowledgement, so
each message has a dedicated slot and any slot may be delivered next. A second
message into an occupied slot, and any message that its receiver does not
expect in its current state, stops the run with an error.

To keep the run short, a step that only sends is taken at once (initial
requests, the re-request after a release, the replay request), because a
later send looks the same to the home as a slower channel. The home retries
at most one request per run, either W0 or the read, and never in the relaxed
start state.

Pipeline model
--------------

The pipeline model has three write trackers, a snoop queue of depth 2, one
unreserved data-channel credit and one reserved credit per snoop credit. It
runs in two start states: one stream over three lines, which is the smallest
size at which a relaxed write can sit between two granted strict writes, and
two streams over two lines.

One rule is one clock cycle. It works on the tracker state registered at the
start of the cycle and, in this order, selects the commit, takes the stage
two decision, runs stage one on the queue head, issues one ownership request,
applies a release, applies the commit, loads the continuation register and
registers the next full pick. Allocation, grants, snoops from the home,
write-back arrival and data-credit returns happen between clock edges, so
any number of them may fall between two cycles.

The stalls and bypasses are the ones the architecture states:

- Stage one compares the snoop line with all live trackers. Stage two
  qualifies the hits with the registered tracker state and holds, releases
  or misses.
- A write may commit now if it is relaxed or the head of its stream list.
- The commit unit takes a held write first, oldest first, on a reserved
  credit, then the continuation register, then the pick registered in the
  previous cycle. Each path checks that its write is still granted.
- Unlinking a committed write updates its successor in the same cycle.

The home grants a line that the bridge asked for once it does not record
the bridge as owner, takes the grant and its acknowledgement as one step,
snoops a line that the bridge owns whenever it has a snoop credit, and takes
answers in the cycle they are sent.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Property and how it is checked
   * - message
     - Single ownership: at most one granted write or modified core copy per
       line (invariant).
   * - message
     - The home records a bridge as owner only while one of its trackers
       holds the grant, the grant is on its way, or its write-back or
       release is in flight (invariant).
   * - message
     - Data: core copies, granted merge data and unowned memory hold the
       latest version, a write-back does not overwrite newer data, and a
       release does not leave memory stale (invariants and assertions).
   * - message
     - Write order: once the core has seen a strict W1, its copy of the W0
       line is not older than W0 (invariant on a sticky ghost flag).
   * - message
     - Read order with replay: a read returns data at least as new as its
       line was when W0 became visible (assertion at return).
   * - message
     - No snoop reaches a bridge while a grant of that line is on its way
       to it (assertion).
   * - message
     - The home never holds a read of a bridge (H4) behind the grant of a
       younger write of that bridge that may not commit yet. Age is a ghost
       order (invariant on a ghost record of the write whose grant made the
       bridge owner).
   * - message
     - The home makes no grant, read answer or credit grant wait for a
       message about another line (H12). This is checked by inspection,
       because every home rule reads only the directory entry and the
       message slots of its own line, and a credit grant is sent in the
       same step as its retry.
   * - message
     - Deadlock: no reachable state without an enabled rule, except the
       final state. Progress: from every reachable state all bridge
       transactions can still complete (rumur ``liveness``).
   * - pipeline
     - A write never both releases and commits, and commits only while
       granted (assertions).
   * - pipeline
     - Every snoop is answered within 6 cycles of its arrival. The
       architecture bound is 24 cycles at a queue depth of 8, and we scale
       it by depth (assertion on an age counter per snoop).
   * - pipeline
     - The home records the bridge as owner while, and only while, a tracker is
       granted or the write-back is in flight (invariant).
   * - pipeline
     - A held snoop stays on a granted write that may commit and is answered
       only by that write's commit (invariant, and the bound).
   * - pipeline
     - Snoop credits are conserved, and each snoop inside the bridge has a
       reserved data credit (invariants).
   * - pipeline
     - Strict writes commit in stream order and same-line writes in age
       order (assertions). Every write eventually commits (``liveness``).

Each model also carries ``cover`` statements for the events its checks rely
on, such as a hold, a release by snoop-share, a replay, a credit grant ahead
of its retry, a write-back ahead of its acknowledgement, a write that waits
behind another write for an older read of its line, a write that may not
commit waiting while an older read of its line is watched, a snoop that meets the
commit of its write and a continuation commit. A cover that is not hit
fails the run.

Results
-------

``make model`` generates each verifier with ``--threads 2
--deadlock-detection stuck``, compiles it with ``-O2 -mcx16`` and fails on
any error, violated property or missed cover. The run below used rumur
v2025.02.02 on a shared machine with two verifier threads. The full target
took 2 minutes 14 seconds including generation and compilation.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``iocb_protocol.m``
     - 517,676
     - 1,776,028
     - 26 s
     - no error
   * - ``iocb_pipeline.m``
     - 1,514,440
     - 6,168,978
     - 86 s
     - no error

The longest snoop answer in the pipeline model takes 4 cycles at depth 2
(depth plus two). The run still passes with the bound lowered to 4 and fails
at 3.

What the models leave out
-------------------------

Message model:

- W0 and W1 on one line, and streams that do not cross. We dropped these
  start states to keep the run well inside five minutes.
- A write between the read and the younger write of its line. The read's
  ordering point is W0's commit, which also lets W1 commit, so a replay
  held behind a younger write that waits in stream order (design review O7)
  cannot arise. With the watch rule of decision 6 taken out, the model
  still keeps every invariant and fails only on the cover of that rule.
  ``top_younger_replay_*`` and ``top_younger_data_edge_*`` check the rule.
- Retries of W1 and a second retry.
- A read ahead of both writes on the second bridge, or ahead of a relaxed
  W1.
- Device reads and the device turn. The hang that a held read can cause
  through device order is not modelled, and the invariant on held reads
  checks its cause instead.
- Core evictions, more than one core request and more than one core write.
- Device writes, atomics, barriers, clean and invalidate, poison and error
  codes, the no-snoop attribute, several home nodes, ID-based ordering and
  reset.

Pipeline model:

- Read trackers and replay marking, which the message model covers.
- The allocation compare and link stages with their bypass and free masking.
  A write is linked between cycles using the lists after that cycle's commit.
- The ID-and-tag list. Each write is on one list.
- Retries, the response-channel arbitration (answers always leave in the
  cycle they are decided) and W data arrival (data is complete at
  allocation).

Decisions
---------

These are the rules we had to fix to make the models pass. The
specification must state each of them.

Message level:

#. No channel ordering is assumed. Because the protocol does not put two
   messages of one kind in flight for one tracker, or for one line and agent,
   no channel needs FIFO order.
#. A credit grant may arrive before the retry it answers. The bridge keeps
   such a credit per home and class and spends it on the next retry of that
   class, which it re-sends at once marked as credited.
#. The home grants, with or without data, only after all snoop answers have
   arrived and the recorded owner is gone (its write-back has arrived or it
   has released). Memory is therefore current at each grant, and a
   released answer cannot lose data.
#. An invalid answer from the recorded owner means its write-back is on the
   way, and the home waits for it. From a sharer it means nothing is owed.
#. The home holds all requests from the recorded owner, snapshot reads
   included, until that owner's write-back or release arrives.
#. A write asks for ownership, and asks again after a release, only once
   every read of its line accepted before it has its read data. Otherwise
   the home holds that read (H4) until the write-back, which can wait in
   stream order behind a write that is younger than the read. A write that
   may not commit yet also waits until such a read is no longer watched,
   because a mark would send a replay at the read's ordering point that the
   home holds in the same way. A replay can then wait only for the
   write-back of a write that may commit, which follows its grant. The
   bridge checks the read before its writes in each step, so a read that
   settles lets its writes ask in the same step.
#. The home gives GRANT, GRANT_DATA and CREDIT_GRANT, and answers a read
   request that it does not hold by H4, without waiting for a bridge
   message about another line (H12). The rule above relies on it.
#. The home does not snoop the requester. A bridge that asks for ownership of
   a line it watches is dropped from the sharer list without a snoop.
#. Each loss of ownership by the bridge (its own commit, or a release
   caused by either snoop type) and each snoop-invalidate marks the watched
   reads of that line that have not reached their ordering point.
#. A snoop is held when its write is granted and may commit now, and is
   answered invalid once the write-back has been sent. Otherwise a granted
   write releases, drops its grant data and asks again at once with the same
   request type. The specification also lets the answer leave before the
   write-back. Channels here are unordered, so the home already meets both
   arrival orders.
#. Grants of ownership are acknowledged and the home does not snoop the line
   before the acknowledgement arrives. Snapshot reads need no
   acknowledgement, because a snoop-invalidate that overtakes read data
   still finds the read outstanding and marks it. The specification also
   lets the line's write-back end this wait (H3), because the bridge sends
   it only after the grant. The model's home always waits for the
   acknowledgement, so that case is checked only by the top-level tests.

Pipeline level:

#. Stage two decides on the tracker state registered at the start of the
   cycle. A hit whose write commits in the same cycle is answered invalid in
   that cycle and is neither parked nor released. A grant that arrives in the
   stage-two cycle is not seen, and the home does not grant a line while a
   snoop of that line is inside the bridge. A write allocated after stage one
   is not in the hit vector, and a tracker freed and reallocated between the
   stages cannot be granted yet, so its stale hit bit is a miss.
#. May commit now means relaxed, or head of its stream list in the
   registered state. A write whose predecessor commits in the stage-two
   cycle is not yet the head and is released. From the next cycle on it is
   the head and is held.
#. The continuation register is loaded only when the committing write was
   the oldest uncommitted write on the list its successor waits on. Any
   other successor is left to the full picker. The register keeps its entry
   while a held commit or a missing credit stalls it, and drops it when the
   write commits or is found not granted.
#. A held write commits only on the held path and only on a reserved
   credit. The full picker registers the oldest granted write that may
   commit, leaving out the write that commits, the released write, the
   continuation target and held writes.
#. One data-channel credit is reserved per snoop credit. Returned data
   credits refill the reserved pool first, and a held snoop's snoop credit
   goes back to the home only with that refill. A miss or release returns
   its snoop credit when it is answered.
#. A write allocated in the cycle that its predecessor commits is linked
   behind the predecessor's predecessor, so it cannot be a continuation
   target.

Counterexamples
---------------

The first row was found while the model was built and is fixed in the
protocol. The others were found by removing one rule from the passing model
at a time, which showed that each rule is needed and that a check fires
without it. Each row is a directed test for the testbench, which has one
bridge, a home and two cores.

.. list-table::
   :header-rows: 1
   :widths: 4 34 30 32

   * - No.
     - Stimulus
     - Expected outcome
     - Seen without the rule
   * - 1
     - The home retries the oldest write and sends its credit grant at once.
       The credit grant reaches the bridge first.
     - The write is re-sent once, marked credited, when the retry arrives,
       and the home accepts it without a second retry.
     - Credit grant with no retried request. The credit is lost and the
       write waits for a credit that never comes.
   * - 2
     - Stream W0 to Y, read of X, W1 (full) to X. The read is served watched
       and W1 is granted X while W0 waits. Core 0 reads X shared, then
       core 1 takes X unique and writes it, then W0 is granted and commits.
     - W1 releases on the snoop-share, the read is replayed and returns
       core 1's data.
     - The release removes the bridge from the sharer list and marks
       nothing, so the read returns the old data of X.
   * - 3
     - Core 0 holds X modified and writes it. The bridge's W1 (full, behind
       an ungranted W0) is granted own-without-data on X. Core 1 then reads
       X.
     - The home collects core 0's data before the grant. W1 releases, and
       core 1 reads core 0's data.
     - The home drops core 0's copy unread. The release leaves memory stale
       and core 0's write is lost.
   * - 4
     - The bridge is granted X with its acknowledgement delayed. Core 0
       requests X unique during the delay.
     - No snoop of X reaches the bridge before the acknowledgement has
       reached the home.
     - The snoop overtakes the grant, finds no granted write and is answered
       invalid while the bridge is about to own X.
   * - 5
     - W1 to Y is granted and not yet committed. The bridge then sends the
       replay of an older read of Y.
     - The home holds the replay until W1's write-back or release arrives.
     - The home snoops the bridge for its own read.
   * - 6
     - Stream W0 to X, read of Y, relaxed W1 to Y. The read is served
       watched, Y is granted to W1 and W1 commits, then W0 commits.
     - The read is marked by the bridge's own commit, replayed and returns
       W1's data.
     - The read returns the old data of Y although W1 was visible before
       W0.
   * - 7
     - Stream W0 to A, W1 to B. The home grants B first and holds A. Core 0
       holds A modified and requests B.
     - The bridge releases B within 24 cycles, core 0 gets B and gives up
       A, and both writes commit in order.
     - The two bridges of the model, each holding the other's W0 line
       through its W1, deadlock.
   * - 8
     - One granted write to X. The picker selects it in the cycle the snoop
       of X is in stage one, so stage two falls on its commit cycle.
     - The snoop is answered invalid in that cycle and the write-back of X
       is sent.
     - The snoop is parked on the freed tracker and never answered.
   * - 9
     - Stream W0 (strict, X), W1 (relaxed, Y), W2 (strict, Z). Y and Z are
       granted while X waits. W1 commits.
     - W2 does not commit until W0 has committed.
     - The continuation path chains from W1 to W2, and W2 becomes visible
       before W0.
   * - 10
     - The home returns no data credits. Three snoops in a row each hit a
       granted head write.
     - The home does not have more snoops outstanding than reserved credits can
       serve, and each snoop is answered within 24 cycles.
     - The snoop credit comes back with the answer, the third held write
       finds no reserved credit and the snoop waits past the bound.
   * - 11
     - W1 commits with the last free data credit. Its successor W2 is
       granted, becomes the continuation target and is snooped.
     - W2 commits on a reserved credit as a held write, and the snoop is
       answered within 24 cycles.
     - With chains ahead of held writes, W2 waits for a free credit and
       the snoop passes the bound.
   * - 12
     - Two strict writes to X in one stream. The first commits before the
       second has been granted.
     - The second asks for ownership and commits only after its grant.
     - The continuation commits the ungranted write and sends a second
       write-back of X.
   * - 13
     - On one ID, AR of a full line X, then AW of a full line Y, then AW of
       the full line X, with W data at once. The home answers reads after
       30 cycles, grants X at once and grants Y only after 400 cycles.
     - OWN_NODATA for X leaves only after the READ_DATA of X. R of X comes
       after the home's read latency, and all three bursts complete.
     - OWN_NODATA for X leaves with the read, and the home grants X first.
       It then holds the read of X until the write-back of X, which waits
       for Y in stream order.
