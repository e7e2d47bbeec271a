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
- Snoops with hold, release and miss, parked held snoops, reserved data and
  response credits, and replay marks on watched reads.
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
  write and read timeouts, the error log and counters (every error counted)
  and the interrupt.
- Reset in mid-traffic and AW, AR and APB accesses in the first cycle after
  reset.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3, and
rumur for the protocol models. The test command is

```
make -j$(nproc) mutants test lint elab
```

`lint` runs Verilator `-Wall` and slang on each build (waivers with their
reasons are in `rtl/iocb_waivers.vlt`). `test` runs every test in
`dv/tests.list` and ends with a line `N passed, N failed`. Tests listed in
`dv/known_issues.list` are reported as KNOWN and do not fail the target.
`elab` has Yosys read each build and fails on any latch, combinational loop,
undriven or multiply driven net. `mutants` applies each planted fault of
`dv/mutants.tsv` (deliberate test bugs) to its own copy of the tree and fails
unless the test named in its row catches it, or the row is proved equivalent
or waived with a reason. `.ci/run` installs what is missing and runs these
four targets with one job per core.

Three targets run outside CI:

- `make model` checks the two Murphi protocol models (about four minutes, see
  `doc/protocol_models.rst`).
- `make regress` runs the seed list `dv/regress.list` (204 runs of the random,
  stress and litmus tests at every build) and ends with `N passed, N failed`.
- `make synth` runs the synthesis step of the stock OpenROAD flow for ASAP7
  on the mid and full builds and times the netlists with OpenSTA at the slow
  corner (`syn/`, report in `build/synth/<build>/report.txt`). The mid build
  alone has over 250,000 cells, so `make pnr`, when it is added, will take
  the block unit by unit or at reduced sizes.

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/architecture.rst`: the microarchitecture as built, with the synthesis
  figures.
- `doc/protocol_models.rst`: the protocol models and what they found.
- `doc/design_review.rst`: review findings, their fixes and the tests that
  cover them.
- `doc/test_plan.rst`: the verification plan.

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
| Snoop answer, every snoop of every top-level test | at most 24 cycles | 5 cycles worst | `make test` (the home model checks each snoop) |

The bus figures count W or R handshakes per cycle from the first to the last
handshake of the test.

| Synthesis, ASAP7 slow corner, 2.222 ns clock | Cells | Area | Worst setup slack | Measured by |
|---|---|---|---|---|
| mid build | 266,528 | 39,341 um2 | +644.3 ps | `make synth-mid` |
| full build | not finished | | | `make synth-full` |

The synthesis figures are from before placement, with ideal wires and
clocks, on the RTL before far atomics and the write-back credit changes.
No layout has been run.

The last full `make regress` ran before the write-back credit fix: 204 runs, 154 passed and 50 failed, and every failure was a stress run short of data credits that hit the write-back fault fixed since.

## Known issues

Each line is a missing feature, a gap in the tests, a weakness found by
reading, or a point the specification leaves open. Only the tests in
`dv/known_issues.list` fail, and they do not fail `make test`.

- `top_stress_full` fails its own occupancy goal. The stress stimulus reached
  at most 121 of 128 write trackers and 145 of 256 read trackers at once at
  the full build.
- `make synth-full` has not finished. With the speed script its ABC mapping
  ran for more than an hour, and the run with the area script was stopped in
  ABC mapping after about 100 minutes. No full-build cell count or slack exists, and the
  mid figures predate far atomics. Place and route (`make pnr`), the
  gate-level test and the check from X are not built.
- `.ci/run` took about 19 minutes on 8 cores (with a synthesis run beside
  it), against the aim of about ten.
- Coverage collection and the SymbiYosys proofs of ordering and exclusive
  ownership are not set up, so CI runs only lint, test, elab and mutants.
- An atomic counts as committed at its timeout, so a home that answers after
  TIMEOUT may perform it after a younger write to the same line. TIMEOUT must
  be set above every home's atomic latency.
- A locally completed atomic holds the AW channel until its own B handshake,
  and while an atomic waits for its trackers no new read burst starts.
- The write tracker unit testbench has no atomic case. The reference model
  fixes an atomic's old value at acceptance, so no test mixes CPU writes with
  atomics to one line.
- The specification leaves these open, and the tests accept either reading:
  whether a held snoop's answer may leave before its write-back (the snoop
  credit rule allows it, the hold outcome says after the commit), whether
  GRANT_ACK may follow the write-back, whether a home may send SNP_SHARE to a
  line where the bridge is only a sharer, whether the error code of READ_DATA
  that a replay replaces is counted, whether the AW of a fifth barrier
  stalls, and whether ERR_INFO reads as zero after the log is cleared.
- The tests read one rule more strictly than the table of meeting requests
  states: a read must see a newer write that committed before its ordering
  point.
- Test gaps: INVALIDATE removing CPU copies is seen only as the request and
  the home's sharer list, the window where a new error meets a clear of
  INT_STATUS or the log has no directed test, CLEAN and INVALIDATE order
  against older writes is checked only to within 4 cycles on the data
  channel, the reset tests do not confirm that a held snoop was in flight,
  the ordering-point check skips reads behind an older device write, lines of
  one burst are not checked for commit order among themselves, and the read
  path and review case tests run at the small and mid builds only.
- With write reports backed up, a write tracker error counter can rise before
  its INT_STATUS bit and log entry.
- Mutant M17 is waived with its reason in `dv/mutants.tsv`, and so is M07.
