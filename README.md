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
per core. On a clean clone with an empty HOME it took 30 minutes on 8
cores that were also running synthesis and layout jobs (16.5 minutes on a
quiet machine for the previous release): 235 tests passed and 0 failed, 26
mutants were killed, 2 proved equivalent and 2 waived, all 7 proofs passed
with all 15 planted faults caught, and coverage passed.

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
  `syn/config.mk` and `syn/iocb_top.sdc`, at the build chosen in the
  Makefile, and `syn/pnr_report.sh` fails the run on an unrouted net, a DRC
  violation, negative setup or hold slack at the WC and BC corners, or a
  missing report. `make pnr` runs every unit in turn. The block is laid out
  unit by unit because the mid build alone has over 170,000 cells. The seven
  smaller units are laid out at the mid build, and the reorder unit, read
  tracker, ordering table and write tracker at the small build, because at
  the mid build each has 21,000 to 40,000 cells and detailed routing of 4,500
  cells already took over half an hour here.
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
| Ordered full-line writes of one stream, full build (128 write trackers, fixed 90-cycle ownership latency, 64 KB stream) | at least 90% of the W bus | 97.6% | `make test-top_write_bandwidth_full` |
| The same, mid build (16 write trackers, 45 cycles) | at least 90% | 100.0% | `make test-top_write_bandwidth_mid` |
| Reads, full build (256 read trackers, fixed 180-cycle memory latency, 8 IDs) | at least 90% of the R bus | 100.0% | `make test-top_read_bandwidth_full` |
| Reads, mid build (32 read trackers, 90 cycles) | at least 90% | 100.0% | `make test-top_read_bandwidth_mid` |
| Idle latency from AR accept to `m_fab_rreq_valid`, full build | at most 4 cycles | 4 cycles | `make test-top_read_latency_full` |
| The same, mid build | at most 4 cycles | 4 cycles | `make test-top_read_latency_mid` |
| No-snoop full-line writes of one stream, full build (128 write trackers, 90 cycles, 64 KB) | none, the test fails below 90% | 97.6% | `make test-top_no_snoop_rate_full` |
| 256-byte writes starting 32 bytes into a line, full build (90 cycles, 256 bursts) | none, the test fails below 90% | 97.2% | `make test-top_unaligned_rate_full` |
| Snoop answer, every snoop of every top-level test | at most 24 cycles | within 24 cycles in every run (the home model checks each snoop and fails the test otherwise) | `make test` |

The bus figures count W or R handshakes per cycle from the first to the last
handshake of the test.

| Verification | Required | Measured | Measured by |
|---|---|---|---|
| RTL line points hit, all test runs merged | at least 90% | 99.8% (402 of 403) | `make coverage` |
| RTL branch points hit | at least 90% | 99.2% (776 of 782) | `make coverage` |
| Cover points of the test plan | every one hit | all but the two listed in `dv/coverage_exclusions` | `make coverage` |
| Mutants | every row caught, at most two waived | 26 killed, 2 proved equivalent (M04, M12), 2 waived (M06, M07) | `make mutants` |
| Formal proofs at 4 write and 4 read trackers | every proof passes | 8 of 8 pass with all 21 planted faults caught in the last full run; on the registered allocation pipeline of the ordering table, order (unbounded, 126 s) and readorder (depth 8, 264 s) pass and F40 and F43 to F45 are caught, in their own targets | `make formal`, `make formal-proof-order`, `make formal-proof-readorder`, `make formal-fault-<id>` |
| Exclusive ownership and write tracker life, `iocb_write_tracker` with `iocb_snoop_engine` | proved without a bound | unbounded (k-induction, depth 12), 210 s, faults F16 to F21 caught | `make formal-proof-owner` |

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
obligations, and commit order in the ordering table. The read ordering
point (a read reaches it only after every older write of its list has
retired, and a relaxed read at once) is a bounded proof at depth 8, with a
depth-12 run outside CI that has not been run to completion.

| Synthesis, ASAP7 slow corner, 2.222 ns clock, before placement, units kept | Cells | Area | Macros | Worst setup slack | Wall time | Measured by |
|---|---|---|---|---|---|---|
| mid build (ABC speed script) | 171,836 | 28,849 um2 | 27 fakeregfile_64x64 | +225.9 ps | 11 min | `make synth-mid` |
| full build (ABC area script) | 1,206,377 | 158,858 um2 | 37 fakeregfile_128x64 | -4,907.4 ps | 58 min | `make synth-full` |

Both runs shared the machine with tests and layout runs. Cells by unit of
the mid build, from `make synth-mid`: ordering table 39,637, write tracker
35,311, read tracker 22,687, response reorder 21,450, front end 14,119,
fabric port 12,198, error unit 9,626, snoop engine 5,028, APB registers
4,794, address map 4,111, maintenance and atomics 2,850, top glue 25.
Cells by unit of the full build, from `make synth-full`: ordering table
462,583, read tracker 202,406, response reorder 187,289, write tracker
153,372, error unit 55,854, fabric port 44,977, snoop engine 34,603, front
end 28,188, maintenance and atomics 26,789, address map 5,653, APB registers
4,624, top glue 39. The worst path of each unit of both builds is in
`doc/architecture.rst`, with the runs made while the flow was set up.

| Layout, ASAP7, 2.222 ns, WC and BC | Build | Cells | Area | Worst setup (WC) | Worst hold | DRC | Run time | Measured by |
|---|---|---|---|---|---|---|---|---|
| maintenance and atomics | mid | 3,095 | 415.8 um2 | +1,215.7 ps | +10.1 ps | 0 | 26 min | `make pnr-maint_atomic` |
| APB registers | mid | 5,917 | 722.1 um2 | +540.5 ps | +10.3 ps | 0 | 60 min | `make pnr-apb_regs` |
| address map (earlier flow, same RTL) | mid | 4,906 | 500.1 um2 | +193.7 ps | +144.4 ps | 0 | 40 min | `make pnr-addr_map` |
| snoop engine | mid, 20% utilization | 7,601 | 894.9 um2 | +408.4 ps | +10.2 ps | 0 | 62 min | `make pnr-snoop_engine` |
| error unit | mid, 10% utilization | stopped in detailed routing | | | | | | `make pnr-error_unit` |
| front end | mid | fails at clock tree: hold repair stops at its buffer limit, -66.7 ps | | | | | | `make pnr-axi_front` |
| fabric port | mid | fails at clock tree: hold repair stops at its buffer limit, -127.9 ps | | | | | | `make pnr-fabric_port` |
| reorder unit, read tracker, ordering table, write tracker | small | not run | | | | | | `make pnr-<unit>` |
| top | small | not run | | | | | | `make pnr-top` |

The worst hold slack is taken over both corners and fell at WC in each run,
so the BC hold slack is no smaller. Run times are the sums of the flow's step
times with two threads on a machine shared with other jobs.

| Gate-level check, small build netlist | Result | Measured by |
|---|---|---|
| `top_random_small` at seed 3 on the netlist | passes (14,762 cycles) | `make gate-test` |
| From X in Icarus, every control output known after reset | passes (2,121 cycles) | `make gate-reset` |

The gate-level runs used a netlist of the RTL at the start of this release's
timing changes, mapped with the ABC area script.

`make regress` ran all 308 runs of `dv/regress.list` on this release in 13
minutes with 6 jobs on the shared machine, including the full-build
testbench: 308 passed and 0 failed. The four stress seeds that missed their
own stimulus goals before now fill every tracker and retry on both lanes.

## Known issues

Each line is a missing feature, a gap in the tests, a weakness found by
reading, or a point that is not met. No test of `make test` fails and
`dv/known_issues.list` lists no test.

- Timing. Both builds fall short of the 333 ps of setup slack we aim for
  before placement, and the full build misses the clock. This was the second
  attempt at the ordering table and the first at the other units, and the
  figures stand as the best so far (table above).
  - mid build: +225.9 ps, from the ordering table's link register into the
    read tracker's ready flag, with the ordering table at +248.7 ps
    (`make synth-mid`).
  - full build: -4,907.4 ps (`make synth-full`). The worst paths run from
    the AR splitter through the ordering table's decision to take a new line,
    which compares it against every row in the cycle it is offered, into a
    write entry (-4,907.4 ps) and back into the splitter as the line ready
    (-4,022.5 ps). Registering that decision is the next step and was not
    done. The write tracker's error counts (-1,747.2 ps), the read tracker's
    atomic allocation (-1,677.5 ps), and the ordering table's pending unlink
    into the snoop engine (-1,442.4 ps) and maintenance unit (-1,276.3 ps)
    are also negative. The front end, maintenance unit, write tracker
    and read tracker each meet the aim when synthesized alone at both builds
    with their ports budgeted 600 ps (`make synth-unit-<build>-<unit>`), so
    these are paths between units. The ordering table alone reached +265.0
    ps at the mid build, and the full ordering table and reorder unit were
    not synthesized alone.
  - The kept unit boundaries cost slack on paths between units, because ABC
    maps each kept module without the timing of its inputs. A flat run of an
    earlier mid RTL had 844 ps more worst slack than the hierarchical one,
    but it gives no figures by unit, and the full build has not been run
    flat.
  - The full build is mapped with the ABC area script, because its speed
    run was still in ABC after 53 minutes. The mid and small builds use the
    speed script.
  - An atomic's read allocation in the cycle of its transfer still runs from
    the AW splitter through the ordering table into the read tracker's
    entry state. Moving it to the link stage changes the read tracker's
    ports and was not done.
- Layout, so there is no release 1.0. Only the maintenance unit, the APB
  registers, the snoop engine and the address map are laid out clean, the
  address map with the flow of the previous release on the same RTL. The
  error unit, laid out at 10% utilization for its 3,563 pins, was still in
  its first detailed routing pass (3,052 violations) after about 80 minutes
  and was stopped. The front end and the fabric port fail at the clock tree
  step. After the clock tree is built, 1,278 and 1,695 of
  their flops fed from input ports violate hold by up to 66.7 and 127.9 ps,
  because a port's minimum input delay of 50 ps is taken from the ideal
  clock edge while the flops see the clock tree's insertion delay, and the
  hold repair stops at the resizer's buffer limit. Budgeting the minimum
  input delay for the launching unit's own clock tree, or registering these
  inputs, is the next attempt. The reorder unit, read tracker, ordering
  table and write tracker have not been run at the small build. The top is
  not laid out: the small build has about 115,000 cells, over the 60,000
  cells we allow a run, and the route that
  places laid-out units as blocks in the top was not tried. `iocb_top.v`
  holds no logic of its own besides one assignment, so its glue is wiring.
  The router's first pass leaves over 1,300 violations on M2 even in a unit
  of 4,500 cells, and its repair sets the run time. The flow warns that the
  BC Liberty files lack the XOR, XNOR and half adder timing groups, and how
  OpenSTA times those arcs at BC was not checked.
- `make gate` was run on a small-build netlist mapped with the area script,
  before the RAM wrapper placed arrays of 256 bits a macro or more in
  macros; it has not been rerun with the speed script or on this RTL.
- `iocb_top.v` (1,331 lines) is not split, because it holds only the wiring
  of the eleven units. Five other files have 580 to 770 lines, but none has
  more than about 380 lines of statements and instances once its port list
  and declarations are left out, so they are not split further.
- Formal reach. The read ordering proof is bounded at depth 8 in CI, which
  does not reach the ordering point of a read behind a write tracker
  allocated again, because induction with our helper assertions did not
  finish and each bounded step past 7 takes minutes. The depth-12 run (`make formal-deep-readorder`) has not been run
  to completion. The life of a read tracker is checked in simulation only.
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
  its line. Read lines with an error response are not checked against the
  ordering point. An INVALIDATE with NOSNOOP or to a non-coherent region is
  not checked for the CPU copies it leaves. Most directed tests run at the
  small and mid builds only. No directed test expects a clean ATOMIC_RESULT
  for a poisoned AW to a clean line. The Murphi message model's home always
  waits for GRANT_ACK before a snoop, so the case where the write-back ends
  that wait (H3) is checked only at the top level.
- The read tracker and the reorder unit have no unit testbench, and the
  common round-robin picker is exercised only through the units that use it.
- Each mutant copy still builds its testbench from the start, which is most
  of the time of `make mutants`.
