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
  the continuation path, and write-back at one line per cycle.
- Snoops with hold, release and miss, parked held snoops, reserved data and
  response credits, and replay marks on watched reads.
- Speculative snapshot reads ahead of older writes, per-ID R order, R beats
  for INCR and WRAP bursts of every size and alignment. Watch and replay are
  built, and their directed tests are listed below as not written yet.
- Ordering by ID and by ID and tag, relaxed ordering, same-line chaining,
  acceptance order across AW and AR, barriers, and strict device order in
  the ordering table.
- Retry and credit grant on both request lanes, several homes through the
  home table, link activation and credits.
- Local errors (unmapped, FIXED, bad WRAP length, 4 KB crossing, unsupported
  opcode), fabric error codes, poison in both directions and write timeouts.
- Reset in mid-traffic and a request in the first cycle after reset.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3, and
rumur for the protocol models. The test command is

```
make -j$(nproc) lint test elab mutants
```

`lint` runs Verilator `-Wall` and slang on each build (waivers with their
reasons are in `rtl/iocb_waivers.vlt`). `test` runs every test in
`dv/tests.list` and ends with a line `N passed, N failed`. Tests listed in
`dv/known_issues.list` are reported as KNOWN and do not fail the target.
`elab` has Yosys read each build and fails on any latch, combinational loop,
undriven or multiply driven net. `mutants` applies each planted fault of
`dv/mutants.tsv` (deliberate test bugs) to its own copy of the tree and fails
unless the test named in its row catches it, or the row is proved equivalent
or waived with a reason. `.ci/run` installs what is missing and runs
`make lint test elab mutants` with one job per core.

`make model` checks the two Murphi protocol models and runs outside CI (about
four minutes, see `doc/protocol_models.rst`).

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/architecture.rst`: the microarchitecture as built.
- `doc/protocol_models.rst`: the protocol models and what they found.
- `doc/design_review.rst`: review findings, their fixes and the tests that
  cover them.
- `doc/test_plan.rst`: the verification plan.

## Measured results

Each figure is printed by the named test as a `MEASURED` line and checked
against its target. Run a single test with `make test-<name>`.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Ordered full-line writes of one stream, full build (128 write trackers, fixed 90-cycle ownership latency, 64 KB stream) | at least 90% of the W bus | 99.9% | `make test-top_write_bandwidth_full` |
| The same, mid build (16 write trackers, 45 cycles) | at least 90% | 100.0% | `make test-top_write_bandwidth_mid` |
| Reads, full build (256 read trackers, fixed 180-cycle memory latency, 8 IDs) | at least 90% of the R bus | 100.0% | `make test-top_read_bandwidth_full` |
| Reads, mid build (32 read trackers, 90 cycles) | at least 90% | 100.0% | `make test-top_read_bandwidth_mid` |
| Idle latency from AR accept to `m_fab_rreq_valid`, full build | at most 4 cycles | 4 cycles | `make test-top_read_latency_full` |
| The same, mid build | at most 4 cycles | 4 cycles | `make test-top_read_latency_mid` |
| No-snoop full-line writes of one stream, full build (128 write trackers, 90 cycles, 64 KB) | none, the test fails below 90% | 99.9% | `make test-top_no_snoop_rate_full` |
| 256-byte writes starting 32 bytes into a line, full build (90 cycles, 256 bursts) | none, the test fails below 90% | 99.9% | `make test-top_unaligned_rate_full` |
| Snoop answer, every snoop of every top-level test | at most 24 cycles | 4 cycles worst | `make test` (the home model checks each snoop) |

The bus figures count W or R handshakes per cycle from the first to the last
handshake of the test. No synthesis or layout has been run on the whole block,
so nothing is claimed about timing at 450 MHz.

## Known issues

Each line is a missing feature, a gap in the tests or a weakness found by
reading. None of them makes a test of `make test` fail.

- Far atomics are not built. The front end completes AW requests with an
  atomic opcode locally with SLVERR and returns no R beat, where the
  specification sends a far atomic and returns the old value on R. The rule
  that atomics take read trackers only between AR bursts is therefore not
  built yet either.
- CLEAN and INVALIDATE are built in the read tracker, but no top-level test
  covers them. Device regions, link drop, timeouts and the error registers
  with the interrupt have no top-level test yet.
- Several protocol errors in one cycle are logged as one event, and a second
  error of one type on one write tracker before the first has been reported
  is counted once. The specification counts every error.
- The acceptance stamp compare is exact unless about 1,024 bursts pass with
  no line operation (local errors only) while a read waits. The read may then
  wait for a younger write, and a store-and-forward master that sends W only
  after its read completes could hang.
- Tests not written yet: the protocol-model counterexamples P1, P6, P10 and
  P12 at the top level, the 64-line burst of R1, the read timeout of R4, the
  mark by the bridge's own commit of R7, the read replay cases (snoop-invalidate
  with data in flight and after it arrived, snoop-share without replay, a
  relaxed read that is never watched), and review cases S3, S5 and S6 at the
  top level.
- The planted-fault table holds 16 of its 30 rows. Only the ordering table,
  write tracker, snoop engine and common blocks have tests of their own, so
  the other units' shares are not drawn yet. Row M07 is waived with its reason
  in the table.
- Coverage, formal proofs, synthesis and layout have not been run. The only
  timing figure is an estimate for the fabric port alone (1.61 ns against
  2.22 ns at the ASAP7 slow corner, Yosys and OpenSTA without wires).
