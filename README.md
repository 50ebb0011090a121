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
                | 64 banks, fanout        |
                +-------------------------+
   every memory access: one AXI4 manager, 256-bit data, 64-bit address
```

## Features

- Four lanes of 4 bytes per cycle, each testing every literal at all four
  alignments through a bucketed shift-or prefilter on a hashed byte pair,
  whose 16 buckets each ruleset image divides among the length classes.
- A shared literal verifier that takes two literals a cycle per lane, with a
  128 KiB literal store and a rule store in 64 banks each, an index of four
  length classes with a keyed hash and fingerprint, a placement that gives
  every lane at most one read per bank at each position, and fanout of each
  literal to up to eight rule components.
- Rules of up to 16 components: exact, case-insensitive and distance-one
  approximate literals, gaps of up to 4,095 bytes with byte classes, and
  offset, depth and within anchors.
- Gap tracking in counter, bitmap and interval form, with 128 tracker entries
  a lane held as plain storage and updated by one datapath per event slot.
  Re-trigger and overflow are flagged in the completion status, never missed
  silently.
- Per-flow contexts (64-entry cache of 1 KiB contexts) carry history, class
  failures and tracker entries across jobs, with overlap trimming and gap
  reset. A context read is issued at dispatch ahead of payload, and the job
  scans once its header and tail are in. A FLOW_START job reads the header
  alone and scans without waiting for it.
- A second set of approximate matcher states per lane, rebuilt from the next
  job's tail while the current job scans, so a cached flow switch replays
  only 12 bytes on every bank.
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
microarchitecture in [doc/architecture.rst](doc/architecture.rst), the
design review in [doc/design_review.rst](doc/design_review.rst) and the
tests in [doc/test_plan.rst](doc/test_plan.rst). Software uses
[include/ppk_regs.h](include/ppk_regs.h).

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
does not fail the run. CI (`.ci/run`) runs the test command first, then
`make coverage COV_TOP=1 COV_REUSE=1` (line and branch coverage and the cover
points of `doc/test_plan.rst`, from the unit and Verilator smoke runs that
`make test` left), `make formal` (the proofs, side by side), `make mutants`
(the mutation table in `mutants/table.tsv`) and `make planted` (the
deliberate test bugs of `mutants/planted.tsv`, each of which its test must
catch). It goes on after a failed step, prints each step's wall and processor
time, ends with the test command's count again, and fails if any step
failed. A mutant that times out or does not build fails `make mutants`.
In CI the lint and the elaboration run beside `make test`, in one job server
of `nproc` jobs that also holds the C++ builds of the Verilator models, and
`make test` starts its longest jobs first. The Verilator models are compiled
at -O0, because at -O1 their C++ builds took most of the run while each test
runs for seconds. The proofs and the mutants also run at most `nproc` jobs at
once.

On six of the machine's cores (`taskset -c 2-7`, so `nproc` gave 6), on a
clean clone of this release's RTL with an empty HOME, `.ci/run` took 4,004 s
(67 minutes) and passed, while other runs used the remaining two cores.
`make -k -j6 lint elab test` took 3,248 s (18,437 s of processor time),
coverage 12 s, the proofs 445 s (791 s), the mutants 286 s (1,703 s) and the
deliberate test bug 13 s (53 s). A run of `.ci/run` held to two cores
(`taskset -c 0,1`) had finished only the lint, the elaboration, the model
builds and 13 of the unit runs after 48 minutes and was stopped, so CI does
not fit its 120 minutes on a 2-core machine (see the known issues). The
longest single runs in the test step are the Verilator smoke tests of the full
build (up to 1,110 s each beside other work) and the Icarus run of
`approx_abcd` (about 1,060 s).

Outside CI, `make test-all` runs every top-level test in Verilator, and in
Icarus the reduced build's list and every unit test (the full build's
whole pass in Icarus runs with `DV_ICARUS_FULL=1`), `make mutants-equiv` proves the mutants that no test can kill
equivalent to the RTL, `make coverage COV_TOP=all` adds every Verilator test
to the coverage run, `make synth` and `make synth-reduced` synthesize the two
builds, `make synth-track` synthesizes the tracker of one lane alone, `make
pnr` lays out the reduced build, and `make netlist-test` and `make
netlist-reset` run the reduced build's synthesized netlist in the simulator,
the first with one top-level test and the second from unknown state through
reset, checking every output. Every output goes to `build/`.

The full build has four lanes, 128-entry tracker tables and 64 approximate
literals per ruleset. The reduced build (`PPK_REDUCED`, file list
`rtl/ppk_reduced.f`) has one lane, 32-entry tracker tables and 32
approximate literals per ruleset. It is the build that `make pnr` lays out,
because the full design is far past 40,000 cells.

The top-level tests run in the simulator named in `tools/`, in Verilator and
in Icarus. In `make test` the simulator runs every test, and Verilator and
Icarus run a smoke subset, because Verilator simulates the full design at a
few hundred cycles a second and Icarus at 4 to 16. A whole Icarus pass of
the full build takes 5 to 19 hours, and each Icarus run stops and fails
after six hours (`DV_ICARUS_LIMIT`). The tools that run each step, and their versions,
are listed in [tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured on this release's RTL unless its row says
otherwise. Top-level figures are from seed 1 in the simulator.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sustained scan rate (test `perf_scan`), 2,048 random lower-case literals of 8 to 12 bytes, payload of bytes 0x80 to 0xFF | at least 14 bytes per cycle | 15.05 bytes per cycle, counted from the first doorbell's handshake, with 3.86 prefilter candidates per KiB and every lane held by the verifier 2.0% to 2.2% of its cycles. Seeds 2 and 3 were not rerun on this release's RTL | `make -f dv/dv.mk`, target `team/full/perf_scan.result` |
| Sustained scan rate on text (test `perf_scan_text`), the same ruleset on payload of random lower-case letters, one literal planted in every other job | at least 14 bytes per cycle | 14.96 bytes per cycle, with 8.82 prefilter candidates per KiB and every lane held by the verifier 0.6% to 2.4% of its cycles (7.33 bytes per cycle and 527.95 candidates per KiB with the buckets fixed to length classes). In the simulator only; the Verilator and Icarus runs were not finished | `make test` |
| Sustained scan rate on text with literals of 4 to 12 letters (test `perf_scan_mixed`), 2,048 random lower-case literals with lengths drawn evenly from 4 to 12, four draws of the ruleset and its jobs | at least 14 bytes per cycle on every draw | 14.89 to 14.91 bytes per cycle on the four draws of `SEED` 1, with 110.83 to 127.09 prefilter candidates per KiB and every lane held by the verifier 2.5% to 3.5% of its busy cycles. At `SEED` 2 to 4, on the RTL before the latency changes, 14.78 to 14.87. With the earlier split by literal count the draws of `SEED` 1 gave 12.25 to 14.55 with 214 to 289 candidates per KiB. In the simulator only | `make test` |
| Lane floor (test `perf_floor`), one case per per-position ruleset limit, all four lanes at once | at least 0.25 bytes per cycle per lane | lowest lane 0.5352 candidate stream, 0.4593 index rows, 0.3294 literals examined, 0.3293 verifier items, 0.5640 literal store words, 0.3293 rule store words, 0.3294 component events, 0.3293 one payload on all four lanes | `make test` |
| Lane floor, aimed word reads (`perf_floor`), once the case aimed with the image key and now an ordinary case, lanes 0 and 1 reading bank 40 | at least 0.25 bytes per cycle per lane | 0.5414 on the lowest lane | `make test` |
| Lane floor, four lanes at one bank (`perf_floor`) | at least 0.25 bytes per cycle per lane | four payloads aimed at bank 40: 0.2525 to 0.2536, each lane 0.250 of the bank's 7,968 grants in 8,455 cycles. `abc`, `bca` and `cab` in four slots: 0.2514, each lane 0.250 of bank 6. All-`z` payload in four slots: 0.2497 to 0.2500, each lane 0.250 of bank 16's 7,972 grants in 8,554 cycles, below the target (see the known issues) | `make test` |
| Lane floor on 64-byte jobs alternating between two slots (`perf_floor`) | at least 0.25 bytes per cycle per lane | 2.5284 on the lowest lane; 0.270 when its waits for payload, context and table banks are counted, about 210 cycles a job at 180 cycles' memory latency | `make test` |
| Lane floor with six rule matches at every byte (`perf_floor`), `z` to `zzzzzz` on all-`z` jobs of 1,200 bytes, one a lane, result capacity 0 | at least 0.25 bytes per cycle per lane | 0.3295 on every lane, each lane's own bytes over its counted cycles, none of them held by the tracker (0.1660 with one match a cycle to the result writer). With every match written, reported without a target: 0.1662 on the lowest lane, the manager port's bound of four records a cycle for the four lanes | `make -f dv/dv.mk`, target `team/full/perf_floor.result` |
| Lane floor with loads running (test `perf_floor_load`), four lanes at one bank while a 2,048-literal ruleset is loaded again and again | at least 0.25 bytes per cycle per lane, reported beside the floor | 0.2519 on the lowest lane; 32 literal store writes and 3 rule store writes took bank 40 in 8,546 cycles | `make test` |
| Image builder (model unit test `model_verilator`, `model_icarus`, `model_team`) | accepts rulesets within the limits, refuses one past each limit with a message naming it | 205 checks, 0 failures in each simulator, among them the component record's end limit for depth and within alone and together, the link out's gap minimum and its exact gap width, and the prefilter bucket split on five class mixes, with every literal end firing a bucket of its own class, 0.67% to 0.72% of random lower-case positions firing on the `perf_scan_text` ruleset (at most 1% checked) and 101.83 to 127.39 candidates per KiB of lower-case text on four draws of the `perf_scan_mixed` ruleset (at most 150 checked). Accepts 256 `.php` paths of 9 to 40 bytes, the three URIs (3 examined, 2 words), the eight short `.php` names (4 examined, 2 words) and the `perf_scan` mix at 8,192 literals; refuses one past each limit; its placement check, run on every build, finds each broken image of the test | `make test` |
| Both `.php` rulesets under traffic (test `php_ruleset`) | every job matches the model | passes with 432 scoreboard checks. The combined set is refused with 7 literals examined above 6, so the test runs it as two rulesets | `make test` |
| Cached flow switch, `PERF[11]` (test `perf_switch`) | at most 8 cycles | 3 cycles, also on a slot of 32-byte approximate literals | `make test` |
| Cached flow switch, `PERF[11]` (`perf_switch`), jobs of 300 `.` and n `z` against `z` to `zzzzzz`, result capacity 0 | at most 8 cycles | 3 cycles for each n = 8, 24, 40 and 64, and 3 for n = 64 with all 369 matches written (reported without a target); 3, 3, 19 and 40 with one match a cycle to the result writer, and 3, 3, 18 and 36 with matches a group a cycle but the job's last beats waiting for places in the full candidate FIFO | `make -f dv/dv.mk`, target `team/full/perf_switch.result` |
| Uncached flow switch (test `perf_switch`) | at most 230 cycles | 215 cycles: 198 waiting for payload, 14 more for the context, 3 replaying | `make test` |
| Completion latency (test `perf_latency`) | at most 96 cycles | 1,500-byte jobs: 35 worst over the job sets of seeds 1 to 8 (seed 5, job 0), 29.4 mean. Jobs in one to four segments, one at a time on an idle lane with the context cached, worst by size: 64 bytes 40, 128 bytes 45, 256 bytes 33, 320 bytes 30, 384 bytes 31, 448 bytes 33, 512 bytes 33, 1,024 bytes 31, 1,500 bytes 32. 96 jobs of 64 to 1,500 bytes in one to four segments on twelve flows and four lanes: 41 worst, 30.2 mean. Eight jobs of 128 to 1,500 bytes on an idle lane with the context pushed out of the cache: 45 worst, and 55 worst with four 64-byte jobs added and ready bursts of different IDs returned in any order. These cases have run in the simulator only | `make -f dv/dv.mk`, target `team/full/perf_latency.result` |
| Completion latency of new flows (test `perf_latency_first`), twelve new flows of three jobs of 64 to 1,500 bytes on four rings, contexts not cached, 16 rounds, ready bursts of different IDs returned in any order | at most 96 cycles | first jobs 69 worst, 33.4 mean; every job 75 worst, 34.7 mean; jobs of the first four rounds' flows continued after their contexts were pushed out 82 worst. In the simulator only | `make -f dv/dv.mk`, target `team/full/perf_latency_first.result` |
| Completion latency of jobs whose flows carry tracker entries (test `perf_latency_save`) | at most 96 cycles | met at seeds 1 to 3 in both builds. Full build at seed 1, context cached: 91 worst (94 entries clipped to nothing, 1,500 bytes), the flow's next jobs with 25 restored entries up to 86, and 256-byte jobs of 106 `.` and 25 drawn five-letter literals restored as held entries 67 worst over four draws. Not cached: 79 worst. Jobs of 64 to 256 bytes of `.` queued on every lane behind such a job: 84 worst. Seeds 2 and 3 gave up to 93 cached, 91 not cached and 86 queued. Reduced build at seed 1: 77 worst. In the simulator only | `make -f dv/dv.mk`, targets `team/full/perf_latency_save.result` and `team/reduced/perf_latency_save.result`, with `DV_SEED` 1 to 3 |
| Unit and top-level runs | all pass | `make test` in `.ci/run` on this release's RTL: 183 passed, 0 failed, with 1 known issue (`perf_floor`'s all-`z` case). Every top-level test runs in the simulator, every unit test in Verilator and Icarus and all but the context manager's in the simulator, and 16 top-level tests in Verilator and 5 in Icarus | `make test` |
| Every top-level test in Verilator, and the reduced list and unit tests in Icarus | all pass | Verilator on this release's RTL (commit 1a4615d): every one of the full build's 60 tests, the reduced list's 5 and the 9 unit runs, 74 passed and 0 failed, with `perf_floor` on the known-issue list (its all-`z` case at 0.2498; every other case at 0.25 or above, and `perf_scan`, in its earlier form whose literals never occurred in its payload, at 14.99 bytes per cycle). The present `perf_scan` passes in Verilator at 14.63 bytes per cycle, run on the mended candidate path with the compare's window select as one-hot masks, which the multiplexer has since replaced without a change of function; `perf_scan_text` has not run in Verilator. Icarus, on an earlier commit of this release's work (585118f): `reg_reset` of the reduced list passed and the other four failed (see the known issues), and 11 of 12 unit runs passed (`verify_icarus` failed before the lane's fix for Icarus, and passes in `make test` on this release's RTL). The Icarus runs were not repeated on commit 1a4615d | `make test-all DV_ALL_SIMS=verilator`, `make test-all` |
| Line and branch coverage of the RTL | 90% of the lines and 90% of the branches of the RTL as a whole | 98.6% of lines (6,527 of 6,619) and 97.2% of branches (1,998 of 2,056), met, from the unit runs and Verilator smoke runs of `make test` in `.ci/run` on this release's RTL. Files below 90%, which the target on the whole RTL allows, in branches: `ppk_desc_check` 80.0%, `ppk_ctx_pick` 83.3%, `ppk_ring_fetch` 87.5% and `ppk_csr` 88.8%; in lines and branches: `ppk_irq` 84.8% and 78.6%. The only exclusions are the three package files, with their reasons in `dv/coverage_waivers.txt` | `make coverage COV_TOP=1 COV_REUSE=1` |
| Cover points | all hit | 28 of 28 in the same run, `coverage: met` | `make coverage COV_TOP=1 COV_REUSE=1` |
| Mutants | every mutant killed or proved equivalent, at most two waived | 63 rows: 60 killed, 2 proved equivalent (M21, on a crossbar of two banks, and M28, by equivalence checking of the tracker in both builds with its other units as black boxes, proved again on this release's RTL), 1 waived (M27, with its reason in the table), all run in `.ci/run` on this release's RTL. M37 to M58 were written by hand for the tracker's interval counting, restore gate, wait for the job before and save test, M59 to M64 for the report of a job at its save's take, M65 and M66 for a FLOW_START job that commits before its old header lands, M70 to M72 for the tracker's run-ahead and the bitmap's horizon test, and M73 to M75 for the report ahead of a save. Each row names the test that kills it | `make mutants`, `make mutants-equiv` |
| Deliberate test bugs | every one caught | the reverted DR-44 fix is caught by `result_error_formed` | `make planted` |
| Dispatcher ordering, slot reference counts | proved | proved by k-induction at small sizes. The dispatcher's progress proof, at 2 rings, 4-entry windows, 4 tags and 3 flows, bounds an eligible job's wait at 24 cycles with ring weights of 0 or 1 and at 40 cycles with weights of 0 to 3. Weights above 3 are not proved | `make formal`, `make formal-dispatch` |
| Interval runs and OVERFLOW, bounded proof through the tracker's update unit | every start answered as the ends and failing bytes give it, and OVERFLOW set exactly when a fifth interval counts, at the harness's bounds | both pass, OVERFLOW at depth 10 and the answers at depth 8, in 9 min 6 s side by side on 8 cores with other work running, on the RTL with the scheduler's run-ahead of seven positions, which the harness bounds at that distance at an insert (DR-176) | `make formal-interval` |
| Verilator rate on `counter_window` (5,366 cycles) | none | 147 cycles per CPU second, against 126 before the tracker storage change | `make test-all` (its Verilator model) |
| Tracker of one lane alone at the slow corner, 2,780 ps | no negative slack | +62.0 ps with 128 entries (605,696 cells, from the group's end in stage D into `place_gone_d_q`) and +307.9 ps with 32 entries (256,424 cells, the save's scan from its kept-set select into `live_q`), on the RTL with the scheduler's run-ahead of seven positions | `make synth-track` |
| Full design at the slow corner, 2,780 ps | no negative slack | 5,247,653 cells, 295 macros, worst slack −620 ps (dispatcher pick), on the RTL before this release's changes; not rerun since, first because the run ran out of the machine's memory beside other work and then for lack of a time with the machine idle | `make synth` |
| Reduced build at the slow corner, 2,780 ps | no negative slack | met: worst slack +84.1 ps, on the verifier's index read step. The tracker has +172.9 ps (its stages), the fanout read step +193.8 ps, the AXI manager +274.0 ps, the context manager +339.6 ps, the dispatcher +376.1 ps and the lane +407.5 ps. 1,353,107 cells, with the netlist built against 2,450 ps and timed against 2,780 ps (see `tools/README.rst`), run beside a CI run on this release's RTL. The previous release's run of the dispatcher's unchanged RTL missed by 2.8 ps, and runs of logic proved equal have differed by up to 160 ps | `make synth-reduced` |
| Front units, synthesized with the lanes, trackers, verifier, DMA, context manager and result writer as black boxes | no negative slack | ring fetch +94 ps and AXI manager +387 ps with the ring fetch's registered buffer writes (+229 ps and +1,073 ps before), on the reduced build; dispatcher +266 ps, ruleset manager +989 ps and register block +394 ps in the earlier run with the AXI manager also a black box | `make synth-reduced` and `make synth` with `SYNTH_BLACKBOX` |
| Layout of the reduced build | every net routed, no DRC violation, slack met at both corners, routed netlist equivalent | placed and clock tree built (851,809 cells, 184 macros), stopped in the setup repair after clock tree synthesis at −935 ps, on an earlier RTL; no routing. Not run on this release's RTL (see the known issues) | `make pnr` |
| Reduced build's netlist in the simulator | passes one top-level test, every output known after reset from unknown state | `reg_reset` passes (74 s, beside a CI run) and no output is unknown in the 32 cycles after reset, on the netlist of `make synth-reduced` above | `make netlist-test`, `make netlist-reset` |

Per-unit cells, flops, slack and the worst paths are in the implementation
section of [doc/architecture.rst](doc/architecture.rst).

## Known issues

| Issue | Reason |
|---|---|
| The full design has not been synthesized on this release's RTL | The full run was ended by the machine's memory limit while other work ran, and in the last two rounds the machine was not free for it. The full build's four lanes, the DMA and the candidate stream have been timed in the reduced build only, and the full build has not been built against the shorter synthesis period |
| CI does not fit its 120 minutes on a 2-core machine | A `.ci/run` held to two cores had finished only the lint, the elaboration, the model builds and 13 of the unit runs after 48 minutes. A top-level test in the simulator takes about 50 s of one core (`anchor_limits` 51 s on one core, 35 s on two), the unit runs in Icarus up to 21 minutes (`verify_icarus`), and the Verilator smoke tests up to about 18 minutes each, so the whole run would take about three to four hours there. It fits on the machine's 6 to 8 cores (67 minutes on six). Cutting the test step to fit, for example by a smaller list for small machines, was not done |
| `make pnr` has not completed a layout | The reduced build (851,809 cells) reached the setup repair after clock tree synthesis at −935 ps with synthesis at −694 ps; earlier attempts were ended in the floorplan by the machine's memory limit. The reduced build's synthesis met the clock only late in this release's work, and the layout needs the machine to itself for hours, so it was not started. There is no routing, router DRC count or equivalence check |
| The all-`z` case of `perf_floor` runs at the bound, 0.2497 to 0.2500 bytes per cycle against 0.25 (`make test`) | Four lanes share bank 16 at every position, and each lane gets 0.250 of its grants (7,972 grants in 8,554 cycles), so the bank gives four cycles a position and no more. The cycles a job's start and end leave the bank idle are not made up: lane 3 spent 500 cycles scanning, 329 in the end state and 7,180 held by the verifier, 8,009 cycles for 1,993 reads that take 7,972 at four cycles each. That is up to 0.12% below the floor |
| Mutant M27 is waived | M27 keeps an allocation candidate valid in a cycle that picked no free entry. An allocation inside the job's usable entries always finds a picked entry with the reduced build's save limit of 11 (design review DR-113), so no test reaches the difference. The register-paired equivalence check finds it in states that cannot be reached, and no proof over reachable states has been made |
| Icarus has not run the reduced list and unit tests on this release's final RTL | The Icarus runs of `make test-all` were made on an earlier commit of this release's work. `perf_floor` in Verilator and the four perf tests in Icarus stay on the known-issue list of `dv/dv.mk` |
| `result_error_formed` relies on the record being formed exactly five cycles before its write address on an idle port | The specification states at least five cycles, and no port shows the cycle a record is formed |
| The read step's unit test does not reach positions that alternate between two fully contended sets of banks | The case that needs the rebind with no bubble is described in the architecture, but the test's alternating case runs at 1.995 cycles a position against a bound of 4 |
| Icarus fails the tests of the reduced list that run jobs (seen on `reset_alone`, `literal`, `counter_window`, `approx_abcd`, `held_empty_table` and `interval_clip`), which pass in Verilator and in the simulator | At cycle 871 of `literal` the payload DMA's read request (`arid` 0x10) is valid with an unknown address and length, while the DMA's job input is fully known. The simulator in four-state mode and Verilator pass, and the RTL before this release fails the same way, so it looks like an Icarus fault in the one-lane build, but the cause has not been found |
| A tracker entry whose intervals a failing byte has clipped to nothing keeps its place in the table until the tracker is more than 71 positions past that byte (top-level test `held_empty_table`, which passes because it expects the specified OVERFLOW: 48 such entries beside 48 new ends) | Freeing such an entry at once needs a compare of every entry against its class's first failing byte at each advance. The interface specification states how long such an entry is held (Match semantics), and the save leaves such entries out (Flow contexts). The design review gives the case (DR-106) |
| A bitmap-form tracker entry is saved while its newest end lies within the link's horizon of the job's last byte, even when a failing byte leaves the next job no start from it, and such entries count toward the 25 (11) that a save keeps | Flow contexts specifies the horizon rule for bitmaps. The save tests counter and intervals entries exactly at the pick, and the same test for bitmaps was not made (DR-129) |
| A job queued behind a saving job on the same lane that holds more entries than a save keeps is reported only after the whole save of the job ahead, about 6 cycles later than a fitting job was before the report ahead of the save (DR-181, reasoned, not measured) | Its dropped flag needs a second count of its live entries at its tracker done, because the save's scan is in use by the job ahead. That count was not built. A job that fits, or whose save is a discard or drop, is reported ahead of its save (DR-136). No test queues a job that does not fit |
| A job can complete more than 96 cycles after its last payload beat when its context or table bank arrives late and it is read in one beat, or is queued behind a running job (reasoned in DR-153 and DR-154, not measured) | The read of a one-beat job goes out at once, since holding it for the context would take the uncached switch above 230 cycles. The DMA's pacing count stops for a next job's context or bank wait only while no job runs on the lane |
| A failed read of the header that a FLOW_START job's save replaces leaves that copy's slot reference held, so the slot can stay DRAINING until reset (DR-155) | The engine reads that header only to release the reference, and a second read before the entry's write-back was not built. `ERR_STATUS` bit 3 reports the failed read |
| No test's scoreboard sees a run that a failing byte found after the run's write clips to nothing by the gap minimum in stage C | Mutant M58, which stops that clip, is killed only by the bound checker's comparison of stage C's marks with the rule, in `count_random`. The extra OVERFLOW it would cause is checked by no test. Found by a planted bug in a copy during the stage C timing work |
| The image builder refuses an approximate literal that holds bytes at 0x80 or above, with "literals examined at one position: 35 above 6" | Seen while the top-level test `approx_full` was written, which therefore uses bytes below 0x80. Its suffix edit distance may treat every such byte as equal, but the builder was not examined further |
| The store's write ready (`verify_rsm_store_wr_ready`) is unknown from reset until the first load write | It is decoded from the bank of the write address, a data register without reset. The ruleset manager reads it only with a valid write, so nothing behaves differently, and `make netlist-reset` sees no unknown output, but the rule of the Reset section that all control state is reset is not met. Seen with the simulator in four-state mode; the RTL before this release has it too |
