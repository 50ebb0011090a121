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
  8-descriptor look-ahead per ring, one dispatch pick a cycle (lane jobs
  start at most one every two to three cycles), match limits and a cycle
  budget per job.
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
few hundred cycles a second and Icarus at 4 to 16. A whole Icarus pass of
`make test-all` takes 5 to 19 hours, and each Icarus run stops and fails
after six hours (`DV_ICARUS_LIMIT`). The tools that run each
step, and their versions, are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured on this release's RTL unless its row says
otherwise. Top-level figures are from seed 1 in the simulator.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained scan rate (test `perf_scan`) | at least 14 bytes per cycle | 9.95 bytes per cycle; each lane scans in 62% of its cycles and is held by the verifier in 33% and by the tracker in 1% | `make test` |
| Lane floor (test `perf_floor`) | at least 0.25 bytes per cycle per lane | 0.03 on the literal word read case, whose 64 long literals all start a word in bank 0 under the image key, and 0.24 on the fanout read case; the candidate stream (0.26), index read (0.26) and component event (0.29) cases meet it | `make test` |
| Cached flow switch, `PERF[11]` (test `perf_switch`) | at most 8 cycles | 6 cycles | `make test` |
| Uncached flow switch (test `perf_switch`) | at most 230 cycles | 274 cycles: 190 waiting for payload, 81 for the context, 3 replaying | `make test` |
| Completion latency (test `perf_latency`) | at most 96 cycles | 93 worst, 65 mean at seed 1; worst 75, 98, 71, 88 and 85 at seeds 2 to 6 (`SEED=n`, measured before the last merges of the testbench), and 111 in Verilator at seed 1 | `make test`, `make test-all` |
| Unit and top-level runs | all pass | 85 pass; 3 more are known issues below (`perf_scan`, `perf_floor`, `perf_switch`) | `make test` |
| Every top-level test in Verilator | all pass | 41 of 46 passed before the last merges of this release (result writer, lane state counters, tracker and context manager split); perf_scan, perf_floor, perf_switch and perf_latency miss their targets, and result_error failed on the error address fixed since. malformed_stream, dr23, dr24 and dr27 have not run in Verilator | `make test-all` |
| Every top-level test in Icarus | all pass | 28 of 50 tests have passed and none has failed. On this release's RTL: `reg_reset`, `reset_first_cycle`, `malformed` and `approx_abcd` (the smoke subset of `make test`), `malformed_stream`, `dr24`, `result_error`, `cpl_ring_full` and `overflow_loss`. On the RTL before this release's design changes: 23 more of the older tests. The other 22, the perf tests among them, have not run in Icarus, because a whole pass takes 5 to 19 hours | `make test-all` |
| Line and branch coverage of the RTL | 90% | 97.4% lines, 95.2% branches with the smoke tests; 98.7% and 97.2% with every Verilator test, before the last merges | `make coverage COV_TOP=1`, `make coverage COV_TOP=all` |
| Cover points | all hit | 10 of 28 with the smoke tests; 28 of 28 with every Verilator test, before the last merges | `make coverage COV_TOP=1`, `make coverage COV_TOP=all` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 25 killed, 3 proved equivalent (M21 and M28 at full size, M27 at the reduced size with a written count for the full size), none waived, none waiting; M14 (does not build in the simulator) and M29 (line gone) left the table. | `make mutants`, `make mutants-equiv` |
| Dispatcher ordering, slot reference counts | proved | proved by k-induction at small sizes | `make formal` |
| Interval merge | proved | bounded proof, depth 12 | `make formal` |
| Full design at the slow corner, 2,780 ps | no negative slack | 5,217,481 cells, 295 macros, worst slack −382 ps (tracker), on the previous release's RTL | `make synth` |
| Reduced build at the slow corner, 2,780 ps | no negative slack | 1,013,684 cells, 186 macros, worst slack −270 ps (ruleset manager), on the previous release's RTL | `make synth-reduced` |
| Layout of the reduced build | every net routed, no DRC violation, slack met at both corners, routed netlist equivalent | placed, clock tree built and globally routed, on an earlier RTL; stopped in the repair after global routing, so no detailed routing yet | `make pnr` |

Per-unit cells, flops, slack and the worst paths of the previous release are
in the implementation section of [doc/architecture.rst](doc/architecture.rst).
Synthesis has not been rerun since the result writer's address table, the
lane state counter flops and the split of the tracker and the context
manager into modules.

## Known issues

| Issue | Reason |
|---|---|
| Scan rate 9.95 against 14 bytes per cycle (`team/full/perf_scan`) | After two attempts the lanes are held in about a third of their cycles, almost all of them by the verifier, whose watermark the tracker waits for; neither the dispatcher, the job tags nor the completion credits limit the rate |
| Lane floor 0.03 against 0.25 bytes per cycle (`team/full/perf_floor`) | The verifier stages take about one cycle per literal examined at a position, and literal word reads that all meet in one bank cost a cycle each, so 32 long literals of four lanes that end together and start in one bank cost about 32 cycles; the rule store words per position are not bounded either (design review DR-14, DR-36, DR-37 and DR-39) |
| A cached flow switch stays above 8 cycles on a lane whose bank holds approximate literals of 29 bytes or more | The replay must cover the longest approximate literal, and a second set of matcher states to avoid it would cost about 8,400 flops a lane (design review DR-40) |
| Uncached flow switch 274 against 230 cycles (`team/full/perf_switch`) | The context read is not started before dispatch, the tail is folded serially and the job waits for every tracker entry; the early context load was reviewed (DR-32 to DR-34) but not built |
| Completion latency above 96 cycles at seed 3 (98) and in Verilator at seed 1 (111, `verilator/full/perf_latency`) | The DMA issues a job's last beat as a read of its own once the beats in flight are at most two above what the lane consumed in the last 176 cycles. When the lane slows during that read, up to five beats are left to scan after the last one arrives. A slack of one beat gave 81 cycles worst at seeds 1 to 6 and 9.93 bytes per cycle in a trial, but that change to the pacing was not made in this release |
| The clock of 2,780 ps is missed by 382 ps (full build) and 270 ps (reduced build) on the previous release's RTL | After two attempts eleven units still miss in synthesis, worst the tracker's scheduler into its position register, then the dispatcher's window pick (−350 ps), the slot reference count (−291 ps), the ring fetch (−266 ps), the DMA's address adder (−254 ps) and the verifier's index and word queues (−240 and −226 ps) |
| `make pnr` has not completed a layout | The second attempt (154 macros, 40% utilization, halos of 12 and 4 µm) routed every net globally with 0.1% of the die over capacity, and was stopped in the repair after global routing with −281 ps of setup slack at the slow corner; there is no detailed routing, router DRC count or equivalence check. It ran on the RTL before the RAM mapping and the last timing fixes |
| The approximate matcher takes about 336,000 cells a lane | Its 64 patterns of 32 bytes are held in flops and compared at every step, which makes it a third of the reduced build |
| 22 of the 50 top-level tests have not run in Icarus, and 19 of those that passed there ran on the RTL before this release's design changes | Icarus simulates the full build at 4 to 16 cycles a second, so a whole pass of `make test-all` takes 5 to 19 hours; the runs that finished are listed in the results above, and each run stops and fails after six hours |
| The three perf tests fail in Verilator and Icarus as in the simulator (`verilator/full/perf_*`, `icarus/full/perf_*`) | They measure the same design shortfalls as above; none of the three has run in Icarus yet |
| The tracker split into modules has no equivalence proof | The context manager's split was proved equal to the old RTL by Yosys's equivalence checking at both sizes; for the tracker the same flow did not finish in an hour, so it rests on the unit and top-level tests |
| The bank placement has no independent model | The aimed case of `perf_floor` takes the placement function from the design's package, because the specification states only that placement is keyed; the test shows that its reads are aimed, not that the placement is right |
| No directed test puts a result write error in the exact cycle its record is formed | A scratch sweep hit that cycle once in 240 jobs and the record carried RESULT_ERROR, but the sweep is not a committed test (design review DR-44) |
| `malformed_stream` cannot tell round-robin release from lowest-tag-first | The engine takes malformed records at two in three cycles with the memory always ready, so either order frees the held tag within a few cycles (design review DR-29) |
