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
- A write asks for ownership of a line only after every read of that line
  accepted or allocated before it has its answer, checked by a probe of the
  read trackers, so the home never holds an older read behind a younger
  write's grant. A write that may not commit yet also waits while such a
  read is still watched, so a replay never waits at the home for a write
  that waits in stream order.
- Snoops with hold, release and miss, parked held snoops (several on one
  write, answered oldest first), reserved data and response credits, and
  replay marks on watched reads.
- Speculative snapshot reads ahead of older writes, watch and replay (on a
  snoop-invalidate and on the bridge's own commit to the line), per-ID R
  order, R beats for INCR and WRAP bursts of every size and alignment. A read
  request takes its opcode and starts its watch in the cycle it leaves.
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
  the interrupt. `CTRL.POISON_SLVERR` is taken once per line at the R port.
- B of every burst, including barriers and locally completed bursts and
  atomics, only after the burst's last W beat.
- Reset in mid-traffic and AW, AR and APB accesses in the first cycle after
  reset.
- AW and AR stall while `WRITE_TRACKERS` write bursts or `READ_TRACKERS` read
  bursts wait for their B or last R.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, Python 3, and rumur for the protocol models. Synthesis
and layout use the OpenROAD flow scripts for ASAP7, and the check from X uses
Icarus Verilog. The test command is

```
make -j$(nproc) mutants test lint elab coverage formal
```

- `lint` runs Verilator `-Wall` and slang on each build. Its waivers are the
  file-wide UNUSEDPARAM waiver in `rtl/iocb_waivers.vlt` and eight inline
  UNUSEDSIGNAL waivers in the RTL, each with its reason beside it.
- `test` runs every test in `dv/tests.list`, with line, branch and user
  coverage, and ends with a line `N passed, N failed`. Tests listed in
  `dv/known_issues.list` are reported as KNOWN and do not fail the target.
- `elab` has Yosys read each build and fails on any latch, combinational
  loop, undriven or multiply driven net.
- `mutants` runs each row of `dv/mutants.tsv` (one-line faults planted in a
  copy of the RTL) and fails unless the test named in the row catches it, or
  the row is proved equivalent or waived with a reason.
- `coverage` merges the coverage data of the test runs and fails below 90%
  of the RTL's line or branch points, or on a cover point of the test plan
  that no run hits and `dv/coverage_exclusions` does not list.
- `formal` runs the SymbiYosys proofs of `dv/formal/proofs.tsv` at 4 write
  and 4 read trackers, and each planted fault of `dv/formal/faults.tsv`
  (one-line faults planted in a copy of the RTL) against its proof. A
  failed, undecided or timed-out proof fails the target, and so does a
  planted fault that its proof misses.

`.ci/run` installs make, g++, coreutils, Python 3, Verilator, Yosys and yices
from Debian packages when they are missing (as root or through sudo). It
stops with an error when slang, bitwuzla or sby is not on the PATH, when
Yosys has no `read_slang` command or when Verilator is older than 5, and
then runs these six targets with one job per core. On a clean clone of
commit 0468793 with an empty HOME it passed in 22 minutes with 8 jobs on 8
cores and nothing else running: 350 tests passed and 0 failed with 8 reported
as KNOWN, 27 mutants were killed, 1 proved equivalent and 2 waived, all 12
proofs passed with all 31 planted faults caught, and coverage passed
(99.8% of lines, 99.0% of branches). The commit after it changes only this
paragraph.

These targets run outside CI:

- `make model` checks the two Murphi protocol models in about two minutes
  (see Protocol models, section Results).
- `make regress` runs the 324 runs of `dv/regress.list` and ends with
  `N passed, N failed`. The stress, random, litmus, atomic random, CPU
  writer, observer and home snoop tests run at every build, the litmus
  share, mixed fill stress and six port meeting tests at the small and mid
  builds, and the shared-window random test at the small build only.
- `make synth-<build>` synthesizes a build for ASAP7 with its units kept and
  times it with OpenSTA at the slow corner, and writes the cells, flops,
  macros and worst path of each unit to `build/synth/<build>/report.txt`.
  `make synth-unit-<build>-<unit>` synthesizes one unit alone with the port
  budgets of `syn/budgets`, which `make budgets` derives from the mid
  netlist so that the two units on every path between units leave room for
  the wire and the skew between their clock trees (see Microarchitecture,
  section Budgets between units).
- `make sta-mid` times the units-kept mid netlist with that wire and skew
  allowance, setup at WC and hold at BC, and writes the worst paths between
  units to `build/sta/mid/report.txt`.
- `make pnr-<unit>` lays out one unit at the build and utilization of its
  row in the Makefile, and `make pnr` lays out every unit in turn. The block
  is laid out unit by unit, every unit at the mid build with its full
  tracker counts, because the mid build alone has about 180,000 cells and
  each unit is a fraction of that (`make synth-mid`). Each run uses the
  unit's port budgets. The top holds only the wiring between the units and
  has no run of its own.
  `syn/pnr_report.sh` fails a run on an unrouted net, a DRC violation,
  negative setup or hold slack at WC or BC, or a missing or stale report
  (see Microarchitecture, section Layout). Each run uses `PNR_CORES`
  threads, two unless given. The write tracker's run peaked at 20.2 GB
  with six threads, so `make pnr` runs the units one after the other.
  Smaller units can be laid out side by side with `make -jN pnr-<unit>
  pnr-<unit>`.
- `make gate` runs `top_random_small` on the synthesized small-build netlist
  (`gate-test`) and checks in Icarus that the netlist, started from X, leaves
  reset with every control output known (`gate-reset`).

## Documents

- Interface specification (`doc/interface.rst`), everything seen at the
  ports and registers.
- Microarchitecture (`doc/architecture.rst`), the design as built, with the
  synthesis and layout figures and the known limitations.
- Protocol models (`doc/protocol_models.rst`) and what they found.
- Design review (`doc/design_review.rst`), its findings, fixes and tests.
- Verification plan (`doc/test_plan.rst`), with the tests, coverage by unit,
  formal proofs and what is not covered yet.

## Measured results

Each bus and latency figure is printed by the named test as a `MEASURED` line
and checked against its target. Run a single test with `make test-<name>`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Ordered full-line writes of one stream, full build (128 write trackers, fixed 90-cycle ownership latency, 64 KB stream) | at least 90% of the W bus | 97.7% | `make test-top_write_bandwidth_full` |
| The same, mid build (16 write trackers, 45 cycles) | at least 90% | 98.5% | `make test-top_write_bandwidth_mid` |
| Reads, full build (256 read trackers, fixed 180-cycle memory latency, 8 IDs) | at least 90% of the R bus | 100.0% | `make test-top_read_bandwidth_full` |
| Reads, mid build (32 read trackers, 90 cycles) | at least 90% | 100.0% | `make test-top_read_bandwidth_mid` |
| Idle latency from AR accept to `m_fab_rreq_valid`, full build | at most 4 cycles | 4 cycles | `make test-top_read_latency_full` |
| The same, mid build | at most 4 cycles | 4 cycles | `make test-top_read_latency_mid` |
| No-snoop full-line writes of one stream, full build (128 write trackers, 90 cycles, 64 KB) | none, the test fails below 90% | 97.7% | `make test-top_no_snoop_rate_full` |
| 256-byte writes starting 32 bytes into a line, full build (90 cycles, 256 bursts) | none, the test fails below 90% | 96.7% | `make test-top_unaligned_rate_full` |
| Snoop answer, every snoop of every top-level test | at most 24 cycles | within 24 cycles in every run (the home model checks each snoop and fails the test otherwise) | `make test` |

The bus figures count W or R handshakes per cycle from the first to the last
handshake of the test. They were read from the test logs of the `.ci/run`
at commit 3b4f3b2.

| Verification | Required | Measured | Measured by |
|---|---|---|---|
| RTL line points hit, all test runs merged | at least 90% | 99.8% (455 of 456) | `make coverage` |
| RTL branch points hit | at least 90% | 99.0% (881 of 890) | `make coverage` |
| Cover points of the test plan | every one hit | all but the three listed in `dv/coverage_exclusions` | `make coverage` |
| Mutants, 30 rows | every row caught, at most two waived | 27 killed, 1 proved equivalent (M12), 2 waived (M06, M07) | `make mutants` |
| Formal proofs at 4 write and 4 read trackers | every proof passes | 12 of 12 pass and all 31 planted faults are caught, readorder bounded at depth 8 and the other eleven unbounded | `make formal` |
| Exclusive ownership and write tracker life, `iocb_write_tracker` with `iocb_snoop_engine` | proved without a bound | unbounded (k-induction, depth 12), 113 s in the `.ci/run`, faults F16 to F21 caught | `make formal-proof-owner` |
| Read tracker life, `iocb_read_tracker` alone | proved without a bound | unbounded (k-induction, depth 12), 8 s in the `.ci/run`, faults F30 to F34 caught | `make formal-proof-read` |
| Read tracker progress, `iocb_read_tracker` alone | proved without a bound | freed within 26 cycles of allocation under a timely environment without error answers, k-induction depth 29, 50 s in the `.ci/run`, F50 caught | `make formal-proof-readprogress` |
| Write tracker progress, `iocb_write_tracker` with `iocb_snoop_engine` | proved without a bound | an ordinary write retires within 49 cycles once its data is in and the ordering table lets it request and commit, k-induction depth 15, 363 s in the `.ci/run`, F51 caught | `make formal-proof-ownerprogress` |

The proofs, their assumptions and their reach are described in the
Verification plan, section Formal proofs.

| Synthesis, ASAP7 slow corner, 2.222 ns clock, before placement, units kept | Commit | Cells | Area | Macros | Worst setup slack | Measured by |
|---|---|---|---|---|---|---|
| mid build (ABC speed script) | 3b7e130 | 183,398 | 30,878 um2 | 27 fakeregfile_64x64 | +530.2 ps | `make synth-mid` |
| small build (ABC speed script) | 3b7e130 | 108,865 | 20,716 um2 | 26 fakeregfile_64x64 | +430.4 ps | `make synth-small` |
| full build (ABC area script) | 029fd95 | 1,329,900 | 176,701 um2 | 37 fakeregfile_128x64 | +389.8 ps | `make synth-full` |

The full build's worst path runs inside the write tracker, from its device
turn into the held queue of its commit unit. The cells, flops and worst
path of each unit are in `build/synth/<build>/report.txt`.

| Timing between units, wire and skew allowance, before placement | Commit | Worst setup (WC) | Worst hold (BC) | Measured by |
|---|---|---|---|---|
| units-kept mid netlist of the `make synth-mid` row | 3b7e130 | +254.4 ps, address map to front end | -41.0 ps, front end to write tracker | `make sta-mid` |

| Layout, ASAP7, 2.222 ns, WC and BC | Build and size | Commit | Cells | Area | Macros | Worst setup (WC) | Worst hold (BC) | DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| error unit | mid, 40%, padded | dc06f59 | 3,854 | 474.1 um2 | 0 | +300.0 ps | +31.7 ps | 0 | 21 min | `make pnr-error_unit` |
| fabric port | mid, 20%, padded | 6b8029c | 15,814 | 2,062.8 um2 | 0 | +64.4 ps | +31.7 ps | 0 | 66 min | `make pnr-fabric_port` |
| reorder unit | mid, 40%, padded | 6b8029c | 21,810 | 3,203.5 um2 | 1 | +196.2 ps | +16.3 ps | 0 | 79 min | `make pnr-resp_rob` |
| front end | mid, 40%, padded | 6b8029c | 15,185 | 1,957.2 um2 | 0 | +4.0 ps | +26.3 ps | 0 | 80 min | `make pnr-axi_front` |
| address map | mid, 40%, padded | dc06f59 | 5,084 | 519.5 um2 | 0 | +12.8 ps | +66.3 ps | 0 | 24 min | `make pnr-addr_map` |
| maintenance and atomics | mid, 40%, padded | dc06f59 | 3,016 | 429.0 um2 | 0 | +214.8 ps | +32.0 ps | 0 | 36 min | `make pnr-maint_atomic` |
| snoop engine | mid, 20%, padded | dc06f59 | 7,597 | 897.5 um2 | 0 | +24.7 ps | +39.1 ps | 0 | 41 min | `make pnr-snoop_engine` |
| APB registers | mid, 40%, padded | dc06f59 | 5,939 | 726.3 um2 | 0 | +215.4 ps | +30.6 ps | 0 | 46 min | `make pnr-apb_regs` |
| ordering table | mid, 40%, padded | 029fd95 | 47,133 | 5,885.1 um2 | 0 | +56.1 ps | +21.5 ps | 0 | 94 min | `make pnr-order_table PNR_CORES=4` |
| read tracker | mid, 30%, unpadded | 029fd95 | 36,449 | 6,875.5 um2 | 9 | +19.6 ps | +17.6 ps (WC) | 0 | 73 min | `make pnr-read_tracker PNR_CORES=6` |
| write tracker | mid, 30%, 8 um macro halo | 3b7e130 | 52,660 | 10,163.8 um2 | 17 | +32.9 ps | +29.2 ps | 0 | 80 min | `make pnr-write_tracker PNR_CORES=6` |

Every row is a run of `make pnr-<unit>` at the mid build (16 write and 32
read trackers) with the unit budgets of `syn/budgets` as committed in
f7abd4b, and passed `syn/pnr_report.sh`, so every unit of the block has a
passing layout. The RTL, SDC and flow settings of each unit have not
changed since the commit given. The five rows at dc06f59 ran together
under one `make -j5`. The fabric port, reorder unit and front end were not
run again after the last RTL change, which touched only the write
tracker. The hold figure is the worst over both corners. Run times are the
flow's own, with two threads unless the command gives `PNR_CORES`, on a
machine shared with test runs and the other layout runs. The laid-out
units have not been timed together (see Known issues).

| Gate-level check, small build netlist | Commit | Result | Measured by |
|---|---|---|---|
| `top_random_small` at seed 3 on the netlist | 3b7e130 | passes (17,451 cycles) | `make gate-test` |
| From X in Icarus, every control output known after reset | 3b7e130 | passes (2,121 cycles) | `make gate-reset` |

The gate-level runs used the netlist of the `make synth-small` row above,
with the project's own models of the macros. Every output is gated with
`rst_n`, so the reset check raises `rst_n` for the first time step, before
any clock edge, to see that the flops start unknown through the gates, and
then requires `irq` low with `rst_n` low.

`make regress` ran its 324 runs at 9de6514 in 28 minutes with three jobs,
and all 324 passed.

## Known issues

Each line is a missing feature, a gap in the tests, a weakness found by
reading, or a point that is not met. The tests that fail are listed in
`dv/known_issues.list` and reported as KNOWN by `make test`.

- The read probe adds six cycles to a write's ownership request when the
  write's data is already complete. The ordered write rate still meets its
  target (97.7% of the W bus at the full build,
  `make test-top_write_bandwidth_full`).
- The ordering table (+276.2 ps) and the read tracker (+131.6 ps) alone
  stay below the 333 ps aim at the full build, on paths from the link stage
  and from the device turn (see Microarchitecture, section Known
  limitations). These figures are from the RTL before the read probe, the B
  wait for the last W beat and the R port's poison choice, and the units
  have not been synthesized alone at the full build since. The whole full
  build meets the aim with +389.8 ps (`make synth-full` at 029fd95).
- There is no release 1.0. Every unit passes `make pnr-<unit>`, but the
  laid-out units have not been assembled, so the paths between units have
  not been timed after layout (see Microarchitecture, section Known
  limitations), and hold between units is not met at the register-file
  macros (below).
- The probe's `wt_probe_free` port came after the budgets and takes the
  default 600 ps in and out in the unit runs. `make sta-mid` times its path
  in the whole mid netlist with the wire and skew allowance.
- With the unit budgets one unit misses the clock alone before placement
  at the mid build: the front end by 63.2 ps, into `m_rline_hold`, whose
  logic came after the budgets. Every other unit meets it, the snoop engine
  with +13.3 ps (`make synth-unit-mid-<unit>` at 43b09bb, the write tracker
  at 3b7e130; see Microarchitecture, section Budgets between units). The
  front end's layout with these budgets met setup.
- Hold between units is not met at the register-file macros. A unit run
  does not see the skew between unit trees, and `make sta-mid` finds the
  macro write data of the write tracker, read tracker and reorder unit up
  to 41.0 ps short of hold at BC before any repair, so such a path can
  still miss by up to 50 ps after assembly (see Microarchitecture, section
  Budgets between units).
- Mixed reads and writes of one ID reach only 74 to 75% of the R bus at the
  full build, because a read is not allocated while an earlier write burst
  of its ID still has lines to allocate (see Microarchitecture, section
  Known limitations).
- The scoreboard and the reference model accept some read data and snoop
  releases that the specification forbids, because only the tests of those
  cases check the exact rule and the other checks were not tightened (see
  Verification plan, section Not covered yet).
- `iocb_top.v` (1,393 lines) and eight files of 608 to 1,116 lines are not
  split, because the top is only wiring and a rough count, not repeated
  since the ordering table grew, found about 320 lines of logic at most in
  the others (see Microarchitecture, section Known limitations).
- Formal reach is limited. The read ordering proof is bounded at depth 8,
  because its induction did not finish, and the progress proofs bound a
  tracker's life only under timely environments, for reads without error
  answers and for ordinary writes (see Verification plan, section Not
  covered yet).
- The read tracker picks error reports lowest tracker first, so under a
  stream of error answers a higher tracker's report may wait. An induction
  counterexample held one for 12 cycles, and whether the wait is bounded
  was not shown (see Verification plan, section Progress).
- A device access gets its turn two cycles after its allocation into an
  idle queue, and a device write issues one cycle later again, because the
  write tracker registers its turn once more. No target covers device
  latency.
- The write-back RAMs are read in every cycle, which takes the commit
  decision off their read enables at the cost of read power.
- An atomic AW stalls while `READ_TRACKERS - 1` read bursts wait, one earlier
  than an AR, because both may be taken in one cycle.
- The port meeting tests cannot place every meeting, because H3, H5 and one
  write-back per cycle keep some events apart (see Verification plan,
  section Not covered yet).
- Mutants M06 and M07 are waived with their reasons in `dv/mutants.tsv`.
- 18 of the 30 mutants are in control logic, not half, because a draw of one
  row always takes a control line (see Verification plan, section Not
  covered yet).
- Three cover points are listed in `dv/coverage_exclusions`, because
  `snoop_miss_drain` is masked by the busy flag and can never count, no
  test fills the normal write-back queue (`writeback_queue_full`), and no
  watched read of a released write's line can exist, since such a write asks
  for ownership only after those reads' ordering points (`mark_by_release`).
- An atomic counts as committed at its timeout, so a home that answers after
  TIMEOUT may perform it after a younger write to the same line. TIMEOUT must
  be set above every home's atomic latency.
- A locally completed atomic holds the AW channel until its own B handshake,
  and no read burst accepted after an atomic starts while the atomic waits
  for its trackers (see
  Microarchitecture, section Far atomics).
- A timed-out read returns SLVERR only at its ordering point, so a read
  behind a write that never commits never returns R.
- A replay waits until the error report of the answer it replaces has gone,
  which can add latency while many reports are queued.
- Some cases are not checked, among them the full build in most directed
  tests and in the mixed fill stress test (see Verification plan, section
  Not covered yet).
- The read tracker and the reorder unit have no unit testbench, and the
  common round-robin picker is exercised only through the units that use it.
- Each mutant copy still builds its testbench from the start, which is most
  of the time of `make mutants`.
