# Pupuke-DPI

Pupuke-DPI is a signature scan engine for a dual-100G DPU. One instance scans
16 payload bytes per cycle in four lanes, holds eight rulesets, keeps per-flow
state across jobs and matches literals exactly and at edit distance one. It is
written in SystemVerilog for one clock of 2.78 ns (about 360 MHz) on ASAP7.

```
            AXI4-Lite                                         irq[7:0]
               |                                                 ^
         +-----v------+   +-------------+   +-----------+   +----+-----+
         | registers  |-->| ring fetch, |-->| dispatcher|-->| result   |
         | and rings  |   | desc check  |   | 16 x 8    |   | writer   |
         +------------+   +-------------+   +--+--+--+--+   +----^-----+
                                               |  |  |           |
   +-----------+   +-------------+             |  |  |           |
   | ruleset   |   | context     |<------------+  |  |           |
   | manager   |   | cache (64)  |<---------+     |  |           |
   +--+-----+--+   +------^------+          |     |  |           |
      |     |             |            +----v-----v--v---------+ |
      |     |   +---------+---------+  | lane 0..3: aligner,   | |
      |     +-->| payload DMA       |->| history, decoder,     |-+
      |         | 32 reads in flight|  | prefilter, approximate|
      |         +-------------------+  | matcher, tracker      |
      |                                +----------^------------+
      |         +-------------------------+        |
      +-------->| literal verifier, stores|--------+
                | 16 banks, fanout        |
                +-------------------------+
   every memory access: one AXI4 manager, 256-bit data, 64-bit address
```

## Features

- Four lanes of 4 bytes per cycle, each testing every literal at all four
  alignments through a bucketed shift-or prefilter on a hashed byte pair.
- A shared literal verifier with a 128 KiB banked literal store, an index
  hash and bank placement keyed by the image key, and fanout of each literal
  to up to eight rule components.
- Rules of up to 16 components: exact, case-insensitive and distance-one
  approximate literals, gaps of up to 4,095 bytes with byte classes, and
  offset, depth and within anchors.
- Gap tracking in counter, bitmap and interval form, with re-trigger and
  overflow flagged in the completion status, never missed silently.
- Per-flow contexts (64-entry cache of 1 KiB contexts) carry history, class
  failures and tracker entries across jobs, with overlap trimming and gap
  reset.
- Eight ruleset slots with epochs and reference counts, loaded while the
  other slots scan.
- 16 job rings and 16 completion rings with weighted round-robin, an
  8-descriptor look-ahead per ring, one dispatch a cycle, match limits and a
  cycle budget per job.
- Performance counters, among them the cycles of each lane in each of nine
  states and the manager port's data beats by source.

Rules without a literal are outside this engine. The interface, registers
and formats are specified in [doc/interface.rst](doc/interface.rst), the
microarchitecture in [doc/architecture.rst](doc/architecture.rst) and the
design review in [doc/design_review.rst](doc/design_review.rst). Software
uses [include/ppk_regs.h](include/ppk_regs.h).

## Building and testing

The test command is:

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the full and the reduced
build, `make elab` reads the whole design as synthesis does and refuses
latches, combinational loops, undriven and multiply driven nets, and `make
test` runs the unit tests and the top-level tests and ends with one line
`N passed, N failed`. A test on the known-issues list below is reported and
does not fail the run. CI (`.ci/run`) runs these together with `make formal`
(the proofs), `make mutants` (the mutation table in `mutants/table.tsv`) and
`make coverage COV_TOP=1` (line and branch coverage and the cover points of
`doc/test_plan.rst`). Outside CI, `make test-all` runs every top-level test
in Verilator and in Icarus, `make coverage COV_TOP=all` adds every Verilator
test to the coverage run, `make synth` and `make synth-reduced` synthesize
the two builds, and `make pnr` lays out the reduced build. Every output goes
to `build/`.

The full build has four lanes and 128-entry tracker tables. The reduced build
(`PPK_REDUCED`, file list `rtl/ppk_reduced.f`) has one lane and 32-entry
tables. It is the build that `make pnr` lays out, because the full design is
far past 40,000 cells.

The top-level tests run in the simulator named in `tools/`, in Verilator and
in Icarus. In `make test` the simulator runs every test, and Verilator and
Icarus run a smoke subset, because Verilator simulates the full design at a
few hundred cycles a second and Icarus at about ten. The tools that run each
step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained scan rate (test `perf_scan`) | at least 14 bytes per cycle | 9.93 bytes per cycle | `make test` |
| Lane floor (test `perf_floor`) | at least 0.25 bytes per cycle per lane | 0.22 (lowest lane) | `make test` |
| Cached flow switch, `PERF[11]` (test `perf_switch`) | at most 8 cycles | 11 cycles | `make test` |
| Uncached flow switch (test `perf_switch`, upper bound seen at the ports) | at most 230 cycles | 253 cycles or less | `make test` |
| Completion latency (test `perf_latency`) | at most 96 cycles | 177 worst, 147 mean | `make test` |
| Top-level and unit runs | all pass | 65 runs pass; one more, the tracker unit test in Icarus, is a known issue | `make test` |
| Line and branch coverage of the RTL | 90% | 97.5% lines, 95.5% branches | `make coverage COV_TOP=1` |
| Cover points | all hit | 9 of 28 | `make coverage COV_TOP=1` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 12 killed, 1 proved equivalent, 2 equivalent by argument only, 2 waived, 13 waiting | `make mutants`, `make mutants-equiv` |
| Dispatcher ordering, slot reference counts | proved | proved by k-induction at small sizes | `make formal` |
| Interval merge | proved | bounded proof, depth 12 | `make formal` |
| Full design at the slow corner, 2,780 ps | no negative slack | 4.92 million cells, worst slack −1,598 ps (tracker) | `make synth` |

The synthesis figure was measured on the RTL as it stood before the last
tracker and lane fixes of this release, and has not been rerun since.

## Known issues

| Issue | Reason |
|---|---|
| Scan rate, lane floor, flow switches and completion latency miss their targets | Measured as above; the lane's per-job overhead and the verifier's work per position have not been tuned yet |
| The design misses 2,780 ps at the slow corner by about 1.6 ns | The tracker's entry update across four positions and four events is one stage; it needs another pipeline stage |
| `make pnr` has not completed a layout | On the reduced build (990,315 cells, 154 macros, 60% utilization) global routing failed on congestion beside the verifier's store macros; after clock tree synthesis the slow corner missed setup by 907 ps on the tracker and hold was met at both corners. No routed netlist, so no router DRC count and no equivalence check |
| Store banks are not keyed by the image key | Only the index hash is keyed; the bank is a fixed fold of the word address, so the exposure of the design review's DR-14 case is larger than specified |
| A context miss with every cache entry pinned or failing its write-back waits | The specification asks for a CTX_ERROR completion instead; a memory that keeps failing write-backs can hold a job |
| The dispatcher dispatches at most one job every two cycles | The specification of the unit rate is one job per cycle; the rates needed by the scan targets are far lower |
| The tracker unit test fails four checks in Icarus | Verilator and the simulator pass the same test; the cause is not found (run `unit/track_icarus`) |
| The verifier unit test is not run in Icarus, the lane unit test neither | The verifier testbench crashes Icarus at time zero, and the lane test runs past 20 minutes in Icarus |
| 19 of the 28 cover points are not hit | The coverage run uses the unit tests and the Verilator smoke tests only |
| 13 mutants wait for a catching test, and M27 and M28 are equivalent by argument but not proved | The waiting rows' units have no unit test and the top-level tests are not yet wired into the mutation runner; eqy did not decide M27 and M28 in the time tried, so the runner accepts them on their written argument |
| A queued approximate hit reads its fanout from a bank that may have been refilled | A narrow hazard when a lane's shadow bank is refilled before its hit queue drains |
| A literal made of zero bytes can match the zero bytes that the history returns before a flow's restart point | The history window does not mark bytes before the restart point |
| No directed test yet for the design review's DR-17, DR-18 and DR-21 cases, or a hitless replacement at the largest sizes | The scoreboard and the tracker unit test cover parts of them |
| `ppk_ctx_mgr.sv` is about 860 lines of logic | It is over the 600-line split guide; the command state machine can move out |
