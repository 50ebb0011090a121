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
in Verilator and in Icarus, `make mutants-equiv` proves the mutants that no
test can kill equivalent to the RTL in about 25 minutes, `make coverage
COV_TOP=all` adds every Verilator test to the coverage run, `make synth` and
`make synth-reduced` synthesize the two builds, and `make pnr` lays out the
reduced build. Every output goes to `build/`.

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

Every figure below was measured on this release's RTL unless its row says
otherwise. Top-level figures are from seed 1 in the simulator.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained scan rate (test `perf_scan`) | at least 14 bytes per cycle | 9.96 bytes per cycle; each lane scans in 62% of its cycles and is held by the tracker in 34% | `make test` |
| Lane floor (test `perf_floor`) | at least 0.25 bytes per cycle per lane | 0.09 on the literal word read case, 0.24 on the fanout read case; the candidate stream (0.26), index read (0.26) and component event (0.29) cases meet it | `make test` |
| Cached flow switch, `PERF[11]` (test `perf_switch`) | at most 8 cycles | 6 cycles | `make test` |
| Uncached flow switch (test `perf_switch`) | at most 230 cycles | 274 cycles: 190 waiting for payload, 81 for the context, 3 replaying | `make test` |
| Completion latency (test `perf_latency`) | at most 96 cycles | 77 worst, 58 mean | `make test` |
| Unit and top-level runs | all pass | 74 pass; 4 more are known issues below (`perf_scan`, `perf_floor`, `perf_switch` and the verifier unit test in Icarus) | `make test` |
| Every top-level test in Verilator | all pass | 33 of 35 passed on the RTL as it stood before the last merges of this release; the tests added in this release were not run there | `make test-all` |
| Every top-level test in Icarus | all pass | 5 tests run; the others are listed in `DV_SKIP_ICARUS` with their reason | `make test-all` |
| Line and branch coverage of the RTL | 90% | 97.4% lines, 95.2% branches with the smoke tests; 98.5% and 96.8% with every Verilator test, on the RTL before the last merges | `make coverage COV_TOP=1`, `make coverage COV_TOP=all` |
| Cover points | all hit | 10 of 28 with the smoke tests; 22 of 28 with every Verilator test, on the RTL before the last merges | `make coverage COV_TOP=1`, `make coverage COV_TOP=all` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent (M21 and M28 at full size, M27 at the reduced size with a written count for the full size), none waived, none waiting; M14 (does not build in the simulator) and M29 (line gone) left the table | `make mutants`, `make mutants-equiv` |
| Dispatcher ordering, slot reference counts | proved | proved by k-induction at small sizes | `make formal` |
| Interval merge | proved | bounded proof, depth 12 | `make formal` |
| Full design at the slow corner, 2,780 ps | no negative slack | 5,217,481 cells, 295 macros, worst slack −382 ps (tracker) | `make synth` |
| Reduced build at the slow corner, 2,780 ps | no negative slack | 1,013,684 cells, 186 macros, worst slack −270 ps (ruleset manager) | `make synth-reduced` |
| Layout of the reduced build | every net routed, no DRC violation, slack met at both corners, routed netlist equivalent | placed, clock tree built and globally routed; stopped in the repair after global routing, so no detailed routing yet | `make pnr` |

Per-unit cells, flops, slack and the worst paths are in the implementation
section of [doc/architecture.rst](doc/architecture.rst).

## Known issues

| Issue | Reason |
|---|---|
| Scan rate 9.96 against 14 bytes per cycle (`team/full/perf_scan`) | After two attempts the lanes are still held by the tracker in about a third of their cycles; neither the dispatcher, the job tags nor the completion credits limit the rate |
| Lane floor 0.09 against 0.25 bytes per cycle (`team/full/perf_floor`) | The verifier stages take about one cycle per literal examined at a position, so eight long literals that end together cost about eight cycles; the rule store words per position are not bounded either (design review DR-36, DR-37 and DR-39) |
| A cached flow switch stays above 8 cycles on a lane whose bank holds approximate literals of 29 bytes or more | The replay must cover the longest approximate literal, and a second set of matcher states to avoid it would cost about 8,400 flops a lane (design review DR-40) |
| Uncached flow switch 274 against 230 cycles (`team/full/perf_switch`) | The context read is not started before dispatch, the tail is folded serially and the job waits for every tracker entry; the early context load was reviewed (DR-32 to DR-34) but not built |
| The clock of 2,780 ps is missed by 382 ps (full build) and 270 ps (reduced build) | After two attempts eleven units still miss in synthesis, worst the tracker's scheduler into its position register, then the dispatcher's window pick (−350 ps), the slot reference count (−291 ps), the ring fetch (−266 ps), the DMA's address adder (−254 ps) and the verifier's index and word queues (−240 and −226 ps) |
| `make pnr` has not completed a layout | The second attempt (154 macros, 40% utilization, halos of 12 and 4 µm) routed every net globally with 0.1% of the die over capacity, and was stopped in the repair after global routing with −281 ps of setup slack at the slow corner; there is no detailed routing, router DRC count or equivalence check. It ran on the RTL before the RAM mapping and the last timing fixes |
| The approximate matcher takes about 336,000 cells a lane | Its 64 patterns of 32 bytes are held in flops and compared at every step, which makes it a third of the reduced build |
| Icarus runs 5 of the top-level tests | Icarus cannot generate code for the testbench with the reference model linked in; the tests that need the model are listed in `DV_SKIP_ICARUS` |
| The verifier unit test in Icarus stops at its 300 s limit (`unit/verify_icarus`) | Icarus passes its first case and then spends over 15 minutes in the testbench building the second case's lane items |
| `dr13` and `perf_scan` fail in Verilator under `make test-all` | The testbench's image builder refuses their rulesets under Verilator only ("component records per literal"); the simulator builds and runs both |
| 6 of the 28 cover points are not hit with every Verilator test | `match_limit` and `overlap_mismatch` read zero although their conditions occur, so the cover properties may sample the wrong signal; `overflow`, `state_loss`, `result_error` and `cpl_ring_full` were not created by any test in that run |
| The lane state counters never show the verifier state | In the floor tests, cycles in which the verifier holds the lane are counted as tracker cycles, so the breakdown does not separate the two |
| The perf tests read the lane state counters and `PERF[0]` at different times | Their sums differ by up to about 170 cycles in `perf_switch`; the figures above are not affected |
| No directed test drives a stream of malformed jobs against a held job tag | The round-robin release of design review DR-29 is covered only by the release and ordering tests |
