# Friarbird-IOCB

Friarbird-IOCB is an I/O-coherent bridge. It takes AXI4 traffic from one PCIe
root port and makes it coherent on our mesh. A write becomes globally visible
by taking unique ownership of its 64-byte line from the home node and writing
the line back, so ordered writes of one stream stay in order for every
observer. A read is a snapshot read that may leave ahead of older writes and
is replayed if its line changes before its ordering point. One Verilog design
covers every build, from 64 bits with 8 trackers to 512 bits with 128 write
and 256 read trackers.

```
               +-------------------------------------------------------------+
  AXI4 slave   |  iocb_axi_front ---> iocb_order_table ---> iocb_write_tracker |  fabric port
  AW W AR ---->|  skid buffers,       allocation CAM,       ownership buffer,   |  request (2 lanes)
  <---- B R    |  burst split,        stream lists,         grants, commit,  ---+--> data out
               |  W lane placement    ordering points       write-back          |  --> response out
               |        |                  |                     ^    |         |
               |        v                  v                     |    v         |
               |  iocb_addr_map      iocb_read_tracker     iocb_snoop_engine <--+--- snoop in
               |                     snapshot reads,       hold, release, miss  |
               |  iocb_resp_rob <--- read data RAM, replay                      |
               |  B and R order                |                                |
               |                               +-------> iocb_fabric_port <-----+--- response in
               |  iocb_maint_atomic   iocb_error_unit    credits, retry lists   |<-- data in
  APB slave -->|  device order,       error log, irq     link, dispatch         |
               |  barriers            iocb_apb_regs                             |
               +-------------------------------------------------------------+
```

## Builds

| Build | `DATA_WIDTH` | `ID_WIDTH` | Write trackers | Read trackers | File list |
|---|---|---|---|---|---|
| small | 64 | 4 | 8 | 8 | `rtl/iocb_small.f` |
| mid | 128 | 6 | 16 | 32 | `rtl/iocb_mid.f` |
| full | 512 | 8 | 128 | 256 | `rtl/iocb_full.f` |

`rtl/iocb_asap7.f` swaps the behavioral RAM model for the ASAP7 register-file
tiling. The top module is `iocb_top`. Software sees the block through
`sw/iocb_regs.h`.

## What works

- Coherent, non-coherent and no-snoop writes through ownership requests for
  every waiting write in parallel, grants with and without data, the grant
  acknowledgement, merge of returned data by byte mask, in-order commit with
  the continuation path, and write-back at one line per cycle. A normal write
  commits only with an unreserved data credit for its write-back, and its
  tracker is freed only after the write-back has left.
- Snoops with hold, release and miss, parked held snoops (several on one
  write, answered oldest first), reserved data and response credits, and
  replay marks on watched reads.
- Speculative snapshot reads ahead of older writes, watch and replay (on a
  snoop-invalidate and on the bridge's own commit to the line), per-ID R
  order, R beats for INCR and WRAP bursts of every size and alignment.
- Far atomics (add, swap, compare-and-swap) sent at their ordering point as
  ATOMIC data messages, with B and the old value on R in the order of their
  ID.
- Ordering by ID and by ID and tag, relaxed ordering, same-line chaining,
  acceptance order across AW and AR, barriers, and strict device order.
- CLEAN and INVALIDATE, device and non-coherent regions, the default type.
- Retry and credit grant on both request lanes, several homes through the
  home table, link activation and credits.
- Local errors (unmapped, FIXED, bad WRAP length, 4 KB crossing, unsupported
  opcode, broken atomic form), fabric error codes, poison in both directions,
  write and read timeouts, the error log and counters (every error counted,
  and a count, its INT_STATUS bit and the log entry change in one cycle) and
  the interrupt.
- Reset in mid-traffic and AW, AR and APB accesses in the first cycle after
  reset.
- AW and AR stall while `WRITE_TRACKERS` write bursts or `READ_TRACKERS` read
  bursts wait for their B or last R.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, Python 3, and rumur for the protocol models. Synthesis and layout use
the OpenROAD flow scripts for ASAP7, and the check from X uses Icarus
Verilog. The test command is

```
make -j$(nproc) mutants test lint elab coverage formal
```

- `lint` runs Verilator `-Wall` and slang on each build (waivers with their
  reasons are in `rtl/iocb_waivers.vlt`).
- `test` runs every test in `dv/tests.list` and ends with a line
  `N passed, N failed`. Tests listed in `dv/known_issues.list` are reported
  as KNOWN and do not fail the target. Every test binary is built with line,
  branch and user coverage.
- `elab` has Yosys read each build and fails on any latch, combinational
  loop, undriven or multiply driven net.
- `mutants` applies each planted fault of `dv/mutants.tsv` (deliberate test
  bugs) to its own copy of the tree and fails unless the test named in its
  row catches it, or the row is proved equivalent or waived with a reason.
- `coverage` merges the coverage data of the test runs and fails below 90%
  of the RTL's line or branch points, or on a cover point of the test plan
  that no run hits and `dv/coverage_exclusions` does not list.
- `formal` runs the SymbiYosys proofs of `dv/formal/proofs.tsv` at 4 write
  and 4 read trackers, and each planted fault of `dv/formal/faults.tsv`
  (deliberate test bugs) against its proof. A failed, undecided or timed-out
  proof fails the target, and so does a planted fault that its proof misses.

`.ci/run` installs what is missing and runs these six targets with one job
per core. On a clean clone of commit a6fbe42 with an empty HOME it passed
in 23 minutes on 8 cores that were also running synthesis: 288 tests passed
and 0 failed with 26 reported as KNOWN, 26 mutants were killed, 1 proved
equivalent and 2 waived, all 10 proofs passed with all 29 planted faults
caught, and coverage passed. Of the commits after it, only the one that
adds mutant M37 changes what these targets run, and M37 was run on its own.

These targets run outside CI:

- `make model` checks the two Murphi protocol models (about four minutes, see
  `doc/protocol_models.rst`).
- `make regress` runs the seed list `dv/regress.list` (308 runs of the
  random, stress, litmus, atomic, CPU writer, observer, home snoop and
  port meeting tests at every build) and ends with `N passed, N failed`.
- `make synth-mid` and `make synth-full` run the synthesis step of the stock
  OpenROAD flow for ASAP7 hierarchically, with Yosys's own Verilog reader,
  and time the netlist with OpenSTA at the slow corner (report in
  `build/synth/<build>/report.txt`, with cells, flops and macros of each unit
  and the worst path of each unit). `make synth-small` does the same for the
  small build, and `SYNTH_HIERARCHICAL=0` on the command line gives a flat
  netlist. `make synth-unit-<build>-<unit>` synthesizes one unit alone with
  every port budgeted 600 ps in and out.
- `make pnr-<unit>` lays out one unit with the stock flow from
  `syn/config.mk` and `syn/iocb_top.sdc`, at the size given by its row in
  the Makefile, and `syn/pnr_report.sh` fails the run on an unrouted net, a
  DRC violation, negative setup or hold slack at the WC and BC corners, or a
  missing or stale report, section or figure. `make pnr` runs every unit in
  turn. The block is laid out unit by unit because the mid build alone has
  over 170,000 cells. Every unit is laid out at the mid build, the largest
  build at which each unit stays under the 60,000 cells we allow a run (the
  ordering table has 44,330 cells there and 532,098 at the full build). The
  top has no run of its own, because it holds no logic, only the wiring
  between the units.
- `make gate` runs `top_random_small` on the synthesized small-build netlist
  (`gate-test`) and checks in Icarus that the netlist, started from X, leaves
  reset with every control output known (`gate-reset`).

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/architecture.rst`: the microarchitecture as built, with the synthesis
  and layout figures.
- `doc/protocol_models.rst`: the protocol models and what they found.
- `doc/design_review.rst`: review findings, their fixes and the tests that
  cover them.
- `doc/test_plan.rst`: the verification plan, with the coverage figures per
  unit, the formal proofs and their assumptions.

## Measured results

Each bus and latency figure is printed by the named test as a `MEASURED` line
and checked against its target. Run a single test with `make test-<name>`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Ordered full-line writes of one stream, full build (128 write trackers, fixed 90-cycle ownership latency, 64 KB stream) | at least 90% of the W bus | 98.3% | `make test-top_write_bandwidth_full` |
| The same, mid build (16 write trackers, 45 cycles) | at least 90% | 100.0% | `make test-top_write_bandwidth_mid` |
| Reads, full build (256 read trackers, fixed 180-cycle memory latency, 8 IDs) | at least 90% of the R bus | 100.0% | `make test-top_read_bandwidth_full` |
| Reads, mid build (32 read trackers, 90 cycles) | at least 90% | 100.0% | `make test-top_read_bandwidth_mid` |
| Idle latency from AR accept to `m_fab_rreq_valid`, full build | at most 4 cycles | 4 cycles | `make test-top_read_latency_full` |
| The same, mid build | at most 4 cycles | 4 cycles | `make test-top_read_latency_mid` |
| No-snoop full-line writes of one stream, full build (128 write trackers, 90 cycles, 64 KB) | none, the test fails below 90% | 98.3% | `make test-top_no_snoop_rate_full` |
| 256-byte writes starting 32 bytes into a line, full build (90 cycles, 256 bursts) | none, the test fails below 90% | 97.0% | `make test-top_unaligned_rate_full` |
| Snoop answer, every snoop of every top-level test | at most 24 cycles | within 24 cycles in every run (the home model checks each snoop and fails the test otherwise) | `make test` |

The bus figures count W or R handshakes per cycle from the first to the last
handshake of the test. They were read from the test logs of a `.ci/run` of
this release.

| Verification | Required | Measured | Measured by |
|---|---|---|---|
| RTL line points hit, all test runs merged | at least 90% | 99.8% (430 of 431) | `make coverage` |
| RTL branch points hit | at least 90% | 99.1% (848 of 856) | `make coverage` |
| Cover points of the test plan | every one hit | all but the two listed in `dv/coverage_exclusions` | `make coverage` |
| Mutants, 30 rows | every row caught, at most two waived | 26 killed, 1 proved equivalent (M12), 2 waived (M06, M07), and M37, drawn after that run, killed by `top_random_small` | `make mutants`, and for M37 `scripts/mutants.py run M37` with the variables of that target |
| Formal proofs at 4 write and 4 read trackers | every proof passes | 10 of 10 pass and all 29 planted faults are caught; readorder is bounded at depth 8 and the other nine are unbounded | `make formal` |
| Exclusive ownership and write tracker life, `iocb_write_tracker` with `iocb_snoop_engine` | proved without a bound | unbounded (k-induction, depth 12), 104 s, faults F16 to F21 caught | `make formal-proof-owner` |
| Read tracker life, `iocb_read_tracker` alone | proved without a bound | unbounded (k-induction, depth 12), 8 s, faults F30 to F34 caught | `make formal-proof-read` |

The proofs and their reach are in the test plan. Credit counters, snoop
credit conservation with the 24-cycle snoop answer bound and the oldest-first
answer of parked snoops, one hold per write, commit selection (a write
commits only while granted, is never released while it may commit, and
commits within a stated bound), the B order and count of the B table, and
the R beats of a burst (each beat of a started burst with its ID, RLAST on
exactly beat AxLEN + 1) are proved without a bound by k-induction. So are
exclusive ownership on the whole write tracker with the snoop engine (no two
trackers hold one line, a tracker holds its line only from a grant until its
write-back or release, and a write-back, reserved write-back or release goes
only with a held line), the life of a write tracker (allocated only when
unused, retired at most once, freed only after its retire, one B
contribution per retire), against a home model that follows the home
obligations, commit order in the ordering table, and the life of a read
tracker (allocated only when unused, by the entry the allocation names, in
exactly one of the free list, its head and use, freed at most once per
allocation and only after its release). The read ordering
point (a read reaches it only after every older write of its list has
retired, and a relaxed read at once) is a bounded proof at depth 8, with a
depth-12 run outside CI that has not been run to completion.

| Synthesis, ASAP7 slow corner, 2.222 ns clock, before placement, units kept | Cells | Area | Macros | Worst setup slack | Wall time | Measured by |
|---|---|---|---|---|---|---|
| mid build (ABC speed script) | 177,884 | 30,098 um2 | 27 fakeregfile_64x64 | +425.8 ps | 12 min | `make synth-mid` |
| full build (ABC area script) | 1,305,589 | 173,525 um2 | 37 fakeregfile_128x64 | +328.3 ps | 35 min | `make synth-full` |

Both builds were synthesized at commit a6fbe42, side by side on a machine
shared with a test run. Cells by unit of the mid build: ordering table
44,330, write tracker 37,824, read tracker 27,966, response reorder 21,568,
front end 14,061, fabric port 12,214, snoop engine 5,028, APB registers
4,794, address map 4,111, error unit 3,034, maintenance and atomics 2,929,
top glue 25. The full build meets the clock and falls 4.7 ps short of the
333 ps aim, on a path from the write tracker's device turn through its
commit decision into the maintenance unit. The units alone at the full
build, each with the speed script and every port budgeted 600 ps (`make
synth-unit-full-<unit>`), are listed with their worst paths in
`doc/architecture.rst` and summed up under Known issues.

| Layout, ASAP7, 2.222 ns, WC and BC | Build and size | RTL and SDC | Cells | Area | Macros | Worst setup (WC) | Worst hold (BC) | DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| maintenance and atomics | mid, 40%, padding | 22c6362, RTL before the device queue copies | 2,865 | 410.5 um2 | 0 | +1,131.5 ps | +32.8 ps (WC) | 0 | 14 min | `make pnr-maint_atomic` |
| APB registers | mid, 40%, padding | 22c6362 | 5,913 | 723.1 um2 | 0 | +566.6 ps | +51.7 ps | 0 | 22 min | `make pnr-apb_regs` |
| address map | mid, 40%, padding | 22c6362 | 4,922 | 503.8 um2 | 0 | +171.4 ps | +147.0 ps | 0 | 8 min | `make pnr-addr_map` |
| snoop engine | mid, 20%, padding | 22c6362 | 7,577 | 894.4 um2 | 0 | +381.4 ps | +47.7 ps | 0 | 19 min | `make pnr-snoop_engine` |
| error unit | mid, 40%, padding | 22c6362 | 3,726 | 462.0 um2 | 0 | +945.1 ps | +47.4 ps | 0 | 8 min | `make pnr-error_unit` |
| fabric port | mid, 20%, padding | adcc1ef, outputs on the ideal edge | 15,705 | 2,057.3 um2 | 0 | +503.1 ps | +47.8 ps | 0 | 54 min | `make pnr-fabric_port` |
| front end | mid, 40%, padding | adcc1ef, outputs on the ideal edge | 15,062 | 1,934.7 um2 | 0 | +51.3 ps | +48.2 ps | 0 | 58 min | `make pnr-axi_front` |
| reorder unit | mid, 40%, padding | 22c6362 | 21,484 | 3,173.1 um2 | 1 | +588.0 ps | +16.1 ps | 0 | 55 min | `make pnr-resp_rob` |
| write tracker | mid, 40% | 22c6362 with the tracker RTL of 8dcd7d7 | stopped in its first detailed routing pass (2,900 violations at 30%) when its router reached 11.8 GB; after global routing -4.2 ps hold (BC) on a macro's write data and +277.6 ps setup |  | 17 |  |  |  |  | `make pnr-write_tracker` |
| read tracker | mid, 40% | 22c6362 with the tracker RTL of 8dcd7d7 | stopped in its first detailed routing pass (2,479 violations at 50%) at the time limit of these runs; after global routing +253.2 ps setup and +14.8 ps hold (BC) |  | 9 |  |  |  |  | `make pnr-read_tracker` |
| ordering table | mid, 40% |  | not run |  |  |  |  |  |  | `make pnr-order_table` |

Every run with figures passed `syn/pnr_report.sh`: every net routed, no
router DRC violation, and no negative setup or hold slack at WC or BC. The
worst hold slack is the worst over both corners, marked (WC) where it fell
at WC. Run times are the sums of the flow's step times with two threads, on
a machine shared with synthesis, tests and other layout runs. 22c6362 is
the SDC of this release, in which every port delay is taken from the clock
arrival at one flop of the unit (see Known issues). The fabric port and the
front end were laid out with the step before it (adcc1ef), whose outputs
were still timed from the ideal edge. Timed with OpenSTA on those routed
layouts under the present SDC, they have +571.3 and +232.7 ps of setup and
the same worst hold, so they were not run again. The maintenance unit's RTL
gained its kept device queue copies after its run. The tracker runs were
made on a merge of the layout commit with the tracker RTL that is in this
release.

| Gate-level check, small build netlist | Result | Measured by |
|---|---|---|
| `top_random_small` at seed 3 on the netlist | passes (11,335 cycles) | `make gate-test` |
| From X in Icarus, every control output known after reset | passes (2,121 cycles) | `make gate-reset` |

The gate-level runs used the small-build netlist of commit a6fbe42 from `make
synth-small` (106,212 cells and 26 register-file macros, ABC speed script,
+496.7 ps before placement), with the project's own models of the macros.
The RTL has not changed since.

`make regress` was not run on this release. Its last run, on the previous
release, passed all 308 runs of `dv/regress.list`.

## Known issues

Each line is a missing feature, a gap in the tests, a weakness found by
reading, or a point that is not met. The tests that fail are listed in
`dv/known_issues.list` and reported as KNOWN by `make test`.

- A read can wait for a write accepted after it, against the specification
  (Read ordering point and replay, and the table of requests that meet).
  An ID reads line X, then writes line Y and then line X. The write of X
  asks for ownership while the read of X is still at the home, the home
  grants it and then holds the read by H4 until the bridge writes X back,
  and that write-back waits in stream order behind the write of Y. So the
  read completes only after the home answers the write of Y. The
  `top_read_younger_grant_*` and `top_hold_*` tests and every
  `top_younger_*` test but `_write_rate` and `_reset` fail on it, and
  `top_sweep_frontier_full` failed on it once.
  A fix that keeps a write's ownership request back while an older read of
  its ID and line has no final data was built and taken out again before
  this release. To have the older reads reach the ordering table first it
  let a write burst wait at the AW head for older read bursts of its ID,
  which deadlocked a store-and-forward master whose read burst has more
  lines than there are free read trackers (`top_periph_store_forward_*`).
  Without that wait, `top_litmus_share_*` and `top_case_p6_*` still failed
  with the hold, and the cause was not found in time. A posted write must
  never wait for a read at the AW head, so a rework has to hold the
  ownership request rather than the AW.
- Timing. Every unit meets the clock alone at the full build with the ABC
  speed script (`make synth-unit-full-<unit>`, every port budgeted 600 ps).
  The ordering table is at +276.2 ps, from -3,972.5 ps: the unlink of a
  retired write now takes two steps, with the leaving row's fields
  registered per group of 16 rows, each group steps the link answer from
  its own copies, and `rt_alloc_order_point` leaves registers. The read
  tracker is at +131.6 ps with the own-commit and ATOMIC lines copied per
  group of 16 entries, the write tracker at +336.6 ps with its commit picker
  run twice, and the maintenance unit at +1,065.8 ps. The others are
  unchanged: front end +363.7, fabric port +589.4, snoop engine +339.2,
  address map +402.0, APB registers +635.0, error unit +1,048.5 and reorder
  unit +394.7 ps. The ordering table and the read tracker stay below the
  333 ps aim. The read tracker's worst path takes the device turn
  (`dev_go_index`) through an entry's request, the request picker and its
  encoder, and a per-group copy of the device turn would change the ports
  with the maintenance unit, which was not tried. The whole builds meet the
  clock: the mid build has +425.8 ps (`make synth-mid`) and the full build
  +328.3 ps with the ABC area script (`make synth-full`), 4.7 ps short of
  the aim, on a path from the write tracker's device turn through its commit
  decision into the maintenance unit's go index.
  - The kept unit boundaries cost slack on paths between units, because ABC
    maps each kept module without the timing of its inputs. A flat run of an
    earlier mid RTL had 844 ps more worst slack than the hierarchical one,
    but it gives no figures by unit, and the full build has not been run
    flat.
  - The whole full build is mapped with the ABC area script, because its
    speed run was still in ABC after 53 minutes. The mid and small builds use
    the speed script, and so does a unit synthesized alone at any build
    (`make synth-unit-<build>-<unit>`).
  - Every per-group copy of a broadcast is an instance of `iocb_copy_reg`,
    which keeps its boundary, because Yosys merged plain copies inside one
    module back into one register. The netlists of the units alone keep all
    148 copy instances of the ordering table (3,788 flops), 16 groups of 174
    flops in the read tracker, 8 groups of 25 in the write tracker and 24
    groups of 17 in the maintenance unit.
- Layout, so there is no release 1.0. Eight of the eleven units pass `make
  pnr-<unit>` at the mid build: the maintenance unit (on RTL before its last
  change), APB registers, address map, snoop engine, error unit, fabric
  port, front end and reorder unit. The write and read trackers passed the
  clock tree step and global routing and were stopped in their first
  detailed routing pass, the write tracker when its router reached 11.8 GB
  of the machine's 24 GB, the read tracker at the end of the time given to
  the runs. The ordering table, 42,000 cells at the mid build, has not been
  laid out. These are the second attempts of the units that had failed, so
  the misses are listed here with their best figures, those of the table.
  - Hold at the clock tree step is fixed in the SDC. The earlier minimum
    input delay of 150 ps from the ideal edge did not follow a unit's own
    clock tree, and hold repair ran out of buffers on the front end and the
    write tracker. Every port delay is now taken from the clock arrival at
    one flop of the unit (`set_input_delay -reference_pin`, the first flop
    by name), with 600 ps maximum and 50 ps minimum, for inputs, reset and
    outputs alike. That arrival follows the unit's tree at WC and at BC.
    No unit without macros then needed hold repair at the clock tree step,
    and the fabric port, which took 1,928 hold buffers there before, took
    none. The read tracker repaired 391 endpoints there with 644 buffers. Skew between the trees of
    two units is not seen this way and must be kept small by the assembly.
  - On the write tracker, hold repair after the clock tree step added 3,410
    buffers to the write data pins of its register-file macros, whose
    library hold time is 50 ps, and after global routing one such pin was
    still at -4.2 ps at BC, where the macro clock has a 277 ps slew.
  - Detailed routing sets the run time, 48 of the front end's 58 minutes.
    A tracker or the ordering table at the mid build needs several hours and
    10 GB or more, which was not available beside the other runs.
  - The top is not laid out. It holds no logic, and the wiring between the
    units would be placed by an assembly of the laid-out units as
    blocks, which has not been tried.
  - The flow warns that the BC Liberty files lack the XOR, XNOR and half adder
    timing groups, and how OpenSTA times those arcs at BC was not checked.
- Mixed read and write traffic of one ID runs below line rate on R. With
  AR and AW bursts of one ID alternating, the full build moves 98% of the W
  bus but 74 to 75% of the R bus (`top_mixed_one_id_*`), because a read is
  not allocated while an earlier write burst of its ID still has lines to
  allocate, so each read burst starts its memory latency late. With relaxed
  writes the full build's R falls to 55 to 61% (`top_mixed_relaxed_*_full`):
  the data-out channel is nearly full of write-backs, some granted relaxed
  writes wait over 300 cycles for theirs while the median is 99, and the
  reads of their list wait for them at their ordering point. With reads and
  writes on two IDs both buses run at 98 to 100% (`top_mixed_two_ids_*`).
  The requirements give no figure for mixed traffic. These tests fail below
  90% on either bus and are listed as known issues.
- Test checks looser than the specification. The scoreboard accepts for a
  read any write accepted before its first R beat, where the specification
  bounds it by the arrival of the read's final data or its ordering point,
  and the reference model accepts a snoop release up to four cycles after
  the older commit, where the specification allows none once the write may
  commit. The tests of those cases (`top_younger_*`, `top_chain_snoop_*`)
  check the exact rule themselves, and the others were not tightened. The
  leave stage case in which a new write is linked behind a row whose
  successor leaves in the same cycle has no directed test, and is covered
  by the commit order proof.
- `iocb_top.v` (1,395 lines) is not split, because it holds only the wiring
  of the eleven units. Several other files have 580 to 850 lines, but by a
  rough count that leaves out port lists, declarations and port connections
  none has more than about 320 lines of logic, so they are not split
  further.
- Formal reach. The read ordering proof is bounded at depth 8 in CI, which
  does not reach the ordering point of a read behind a write tracker
  allocated again, because induction with our helper assertions did not
  finish and each bounded step past 7 takes minutes. The depth-12 run
  (`make formal-deep-readorder`) passed steps 0 to 7 and was stopped after
  step 8 had run for more than 30 minutes. The read
  tracker proof shows that a read tracker is freed at most once, not that
  it is freed at all.
  The ownership proof shows that a write tracker retires at most once and is
  freed only after its retire, not that it retires at all, and it does not
  prove that each line of a burst has its own tracker. The port proof
  assumes that a held write commits within 12 cycles, which the commit proof
  shows only while the reserved write-back path is free. The slot-order wait
  that the old snoop engine allowed (a parked snoop answered after 24
  cycles) was found by a deeper bounded proof and is reproduced by a unit
  test, not a top-level test.
- A device access gets its turn two cycles after it is allocated into an
  idle queue, and a device write issues one cycle later again, because the
  write tracker registers its turn once more. No target covers device
  latency.
- The write-back RAMs are read in every cycle, which takes the commit
  decision off their read enables at the cost of read power.
- An atomic AW stalls while `READ_TRACKERS - 1` read bursts wait, one earlier
  than an AR, because both may be taken in one cycle.
- In the snoop and grant meeting test, the home's rules H3 and H5 keep a
  snoop and a grant of one line apart, so targets 0 to +4 cycles after a
  GRANT all land at +5, and a hold is seen only while the bridge is down to
  its reserved data credits. Two write-backs never share a cycle, so a
  read's ordering point and another write's commit are at least one cycle
  apart. Near the commit, the test accepts a hold or a release.
- Mutants M06 and M07 are waived with their reasons in `dv/mutants.tsv`.
- 18 of the 30 mutants are in control logic, not the half of the
  requirements. A draw of one row always takes a control line, and most rows
  that replaced lines which had gone were drawn one at a time.
- Two cover points are listed in `dv/coverage_exclusions`: `snoop_miss_drain`
  is masked by the busy flag and can never count, and no test fills the
  normal write-back queue (`writeback_queue_full`).
- An atomic counts as committed at its timeout, so a home that answers after
  TIMEOUT may perform it after a younger write to the same line. TIMEOUT must
  be set above every home's atomic latency.
- A locally completed atomic holds the AW channel until its own B handshake,
  and while an atomic waits for its trackers no new read burst starts.
- A timed-out read returns SLVERR only at its ordering point, so a read behind
  a write that never commits never returns R.
- A replay waits until the error report of the answer it replaces has gone,
  which can add latency while many reports are queued.
- Test gaps: the stress fill phases leave out barriers, narrow and WRAP
  bursts and AXI backpressure, which the other phases carry. The CLEAN and
  INVALIDATE order check matches a request to the oldest waiting burst of
  its line. Most directed tests run at the small and mid builds only. The
  Murphi message model's home always waits for GRANT_ACK before a snoop, so
  the case where the write-back ends that wait (H3) is checked only at the
  top level.
- The read tracker and the reorder unit have no unit testbench, and the
  common round-robin picker is exercised only through the units that use it.
- Each mutant copy still builds its testbench from the start, which is most
  of the time of `make mutants`.
