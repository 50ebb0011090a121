Pupuke-DPI test plan
====================

The engine is verified at two levels. Unit testbenches drive the hardest
units alone with their checkers bound in, and the top-level testbench
(``ppk_tb_top``) runs whole jobs from doorbell to completion against the
reference model. Expected matches always come from the model, and every
handshake, FIFO and invariant carries a concurrent assertion in a bound
checker under ``rtl/check``.

Tests
-----

Unit testbenches are run by ``make unit``. Each one has a make fragment in
``dv/unit/<unit>/unit.mk`` and is run in Verilator and, where it builds, in
Icarus.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Testbench
     - RTL under test
   * - dispatch
     - ``tb_ppk_dispatch``
     - ``ppk_dispatch``, ``ppk_dispatch_window`` and the arbiters
   * - rsm
     - ``tb_ppk_rsm``
     - ``ppk_rsm`` with its slots, image load and table fill
   * - ctx
     - ``tb_ppk_ctx_mgr``
     - ``ppk_ctx_mgr`` with the cache banks, fill, write-back, load and save
   * - verify
     - ``tb_verify``
     - ``ppk_verify``, literal store, store crossbar and fanout
   * - approx
     - ``tb_approx``
     - ``ppk_approx``
   * - track
     - ``tb_ppk_track``
     - ``ppk_track`` with entries, intervals, links, classes and save, in the
       reduced build
   * - lane
     - ``tb_lane``
     - ``ppk_lane`` with input, decoder, prefilter, history, candidates,
       context assembly and the approximate matcher, whose hits are compared
       with every distance-one match and checked for order against the other
       items and the watermark

Top-level tests are run by ``make top``. The simulator runs every test of
``DV_TESTS`` in ``dv/dv.mk`` on the full build and a smoke subset on the
reduced build. In ``make test`` Verilator and Icarus run smoke subsets,
because Verilator simulates the full build at a few hundred cycles a second
and Icarus at about ten. ``make test-all`` runs every test of ``DV_TESTS`` in
Verilator and in Icarus, less the tests listed with their reason in
``DV_SKIP_VERILATOR`` and ``DV_SKIP_ICARUS``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Feature
     - Unit
     - Top-level tests
   * - Register block, reset values and access
     - none
     - ``reg_reset``, ``reg_access``, ``reset_first_cycle``
   * - Reset alone, under traffic, STOP and IDLE
     - none
     - ``reset_alone``, ``reset_traffic``, ``stop_idle``
   * - Descriptor checks and malformed completions
     - none
     - ``malformed``
   * - Job rings, weighted round-robin and interrupts
     - none
     - ``wrr_rings``
   * - Dispatch to four lanes with the flow-busy table
     - dispatch
     - ``lanes_busy``, ``dr07``
   * - Payload DMA, AXI manager and AXI error status
     - none
     - ``dma_error``
   * - Context cache hit, miss and write-back
     - ctx
     - ``dr03``, ``dr10``, ``perf_switch``, ``ctx_no_victim``
   * - Overlap trim, gap reset and restart points
     - lane
     - ``gap_overlap``, ``restart_prefix``
   * - Exact literals and case folding
     - verify, lane
     - ``literal``, ``nocase``
   * - Literal split across jobs at each lane alignment
     - verify
     - ``split_align``
   * - Approximate literals at distance one
     - approx
     - ``approx_abcd``, ``dr04``, ``approx_refill``
   * - Gap forms, classes and anchors
     - track
     - ``multi_component``, ``counter_window``, ``dr01``, ``dr02``, ``split_class``
   * - Tracker state across jobs, loss flags and table overflow
     - track
     - ``loss_carry``, ``two_flow_tracker``, ``overflow_loss``
   * - Result write errors, RESULT_ERROR and ``ERR_ADDR``
     - none
     - ``result_error``
   * - Completion ring held full by software, then drained
     - none
     - ``cpl_ring_full``
   * - Ruleset load while scanning, retire and drain
     - rsm
     - ``load_while_scan``, ``retire_saved``, ``dr06``, ``dr13``, ``hitless_replace``
   * - Match limit and cycle budget
     - none
     - ``match_limit``, ``cycle_budget``
   * - Scan rate, lane floor, flow switch and completion latency
     - none
     - ``perf_scan``, ``perf_floor``, ``perf_switch``, ``perf_latency``

Corner cases of the requirements
--------------------------------

Each corner case of the requirements has a directed top-level test. Where a
rule must match, the test also requires the job to complete clean with at
least one match, so that a job flagged for no reason cannot pass on the
model's don't-care flags.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Test
   * - Rule 'ababa' then 'cde' over 'abababacde', and 'ab' then 'cde' over
       'ababacde', in counter form (RETRIGGER required) and in bitmap and
       interval form (clean match required)
     - ``counter_window``
   * - The 'abcd' approximate rule against 'acd', 'abd', 'axcd', 'abxd',
       'aybcd' and 'abycd', each alone, between filler and twice
     - ``approx_abcd``
   * - A literal split across two jobs at every split point, with the
       literal and the second job starting at each of the four lane
       positions
     - ``split_align``
   * - A ruleset retired while flows' contexts hold its epoch, drained by a
       move to another slot, a restart and INVALIDATE
     - ``retire_saved``
   * - Payload read errors (SLVERR and DECERR) in mid-job, each while a
       job of another flow reads its payload (the test checks this from the
       read log)
     - ``dma_error``

Performance tests
-----------------

The performance tests assert the targets of the specification (Performance
targets) and fail when one is missed. Each one clears ``PERF[0]``, the nine
``LANE_PERF`` counters of every lane and the six ``CHAN_PERF`` counters
before its measurement, reads them after it and prints each lane's cycles per
state and the manager port beats per source. A test fails when every lane
counter reads zero, or when a lane's nine counters do not add up to
``PERF[0]`` within the cycles that the clearing and reading took.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Measurement
   * - ``perf_scan``
     - 768 jobs of 1,500 bytes over 256 flows on 16 rings, a ruleset of
       1,024 rules of two 8-byte literals (2,048 literals), one match in
       every other job, reads at 180 cycles. Bytes scanned over cycles from
       the doorbells to the last completion record's write address, at
       least 14. The test also fails when the start (doorbells to the first
       payload beat) and the drain (last payload beat to the last record)
       take 2 % or more of that time, or when there is more than one match
       per KiB.
   * - ``perf_floor``
     - Five cases, each with two jobs of 1,000 bytes per lane queued at
       once, so that every lane scans, each job on one of four alternating
       pairs of letters: the candidate stream (every length class fires at
       every position), verifier index reads (each class reads a full row
       and the next), literal word reads (eight 64-byte literals are examined
       at each position, every one starting a word in bank 0, so all lanes
       collide in two banks), fanout reads (12 records at each position,
       starting at odd records) and component events (12 events at each
       position, each adding an end to a live bitmap or interval entry).
       Each lane's bytes are the bytes scanned shared out by its scan
       cycles, and its rate is those bytes over its cycles in the scan,
       replay, end, verifier and tracker states, at least 0.25. A lane that
       scans nothing fails the case.
   * - ``perf_switch``
     - ``PERF[11]`` after 160 jobs of 8 flows on four lanes, every job
       leaving tracker entries live, at most 8. Then 8 flows whose saved
       contexts hold about 22 entries are pushed out of the cache, and a job
       of one payload beat of each runs on an idle lane with reads at 180
       cycles. The lane's ``LANE_PERF`` cycles in the payload, context, bank
       and replay states, at most 230.
   * - ``perf_latency``
     - 12 jobs of 1,500 bytes, one at a time, reads at 180 cycles. Cycles
       from the job's last payload read beat to its completion record's
       write address, at most 96. Each job prints the last result write
       and the lanes' end state cycles.

Design review cases
-------------------

Each row of the design review record is covered by the tests below. A test
named in the record but missing from ``DV_TESTS`` is marked as not written.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Case
     - Unit
     - Top-level test
   * - DR-01
     - track
     - ``dr01``
   * - DR-02
     - track
     - ``dr02``
   * - DR-03
     - ctx
     - ``dr03``
   * - DR-04
     - approx, track
     - ``dr04``
   * - DR-05
     - none
     - ``perf_switch``
   * - DR-06
     - rsm
     - ``dr06``
   * - DR-07
     - dispatch
     - ``dr07``
   * - DR-08
     - none
     - ``reset_traffic``, ``stop_idle``
   * - DR-09
     - none
     - ``dr09``
   * - DR-10
     - ctx
     - ``dr10``
   * - DR-11
     - none
     - ``perf_scan``, and the candidate stream case of ``perf_floor``
   * - DR-12
     - none
     - ``perf_latency``
   * - DR-13
     - none
     - ``dr13``, ``hitless_replace``
   * - DR-14
     - none
     - ``perf_floor``
   * - DR-15
     - none
     - ``perf_switch``
   * - DR-16
     - none
     - synthesis area only
   * - DR-17
     - none
     - ``loss_carry``
   * - DR-18
     - track
     - ``two_flow_tracker``
   * - DR-19
     - track
     - none, and the interval proof
   * - DR-20
     - ctx
     - ``ctx_no_victim``
   * - DR-21
     - track
     - ``split_class``
   * - DR-22
     - dispatch
     - ``dr07``

Cover points
------------

The cover points are ``cover property`` statements in ``ppk_cover``, which
is bound to ``ppk_top`` by ``ppk_cover_bind`` and listed in
``rtl/ppk_check.f``. They are counted only in top-level runs, because no
unit testbench contains ``ppk_top``. The coverage run reports the count of
each one. With ``COV_TOP=1`` Verilator runs only the smoke subset, so many of
them stay at zero there, and the last column names the tests that must hit
them. ``COV_TOP=all`` runs every test.

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Cover point
     - Name
     - Expected from
   * - Each completion status flag in a record written to a completion
       ring (malformed, DMA error, gap, overlap, overlap mismatch, state
       reset, re-trigger, overflow, match limit, budget, context error,
       state loss, result error)
     - ``cover_status_<flag>``
     - ``malformed``, ``dma_error``, ``gap_overlap``, ``counter_window``,
       ``match_limit``, ``cycle_budget``, ``dr10``, ``loss_carry``,
       ``two_flow_tracker``, ``overflow_loss``, ``result_error``
   * - Each descriptor check reason (length, segments, slot, epoch, offset,
       flow)
     - ``cover_reason_<reason>``
     - ``malformed``
   * - Each link form into a later component (counter, bitmap, interval)
     - ``cover_link_<form>``
     - ``counter_window``, ``multi_component``, ``dr02``
   * - Job ring wrap
     - ``cover_job_ring_wrap``
     - ``wrr_rings``
   * - Completion ring full (a record leaves one entry free below the
       software head)
     - ``cover_cpl_ring_full``
     - ``cpl_ring_full``
   * - Context hit, miss and write-back
     - ``cover_ctx_hit``, ``cover_ctx_miss``, ``cover_ctx_write_back``
     - ``dr03``, ``perf_switch``
   * - Slot load while payload flows to a lane
     - ``cover_load_in_traffic``
     - ``load_while_scan``

The following cover points are not implemented. Their tests check them
directly instead.

* A literal split across jobs at each of the four lane alignments
  (``split_align``). The checker cannot see a job's start position without
  a copy of the lane's job state.
* A ruleset retired while a flow's context holds its epoch
  (``retire_saved``).
* An AXI error in mid-job while other lanes scan (``dma_error``).

Coverage
--------

You run the coverage step with ``make coverage``. It builds every unit
testbench in Verilator with line and branch coverage and user cover points,
runs them in parallel, merges the data with ``verilator_coverage`` and prints
line and branch coverage of ``rtl/core`` and ``rtl/prim`` per unit and in
total against the 90 % target. Testbenches and checkers are not counted.
The output is placed in ``$(BUILD)/coverage``, and the summary is kept in
``report/summary.txt`` there.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Effect
   * - ``COV_TOP=1``
     - Adds the Verilator smoke tests of the full build (``DV_TESTS_VERILATOR``)
       and the cover points. The full build takes about ten minutes to
       compile on eight cores and is kept for the next run.
   * - ``COV_TOP=all``
     - Adds every Verilator test of ``make test-all`` and the cover points.
       ``COV_REUSE=1`` keeps the runs that ``make test-all`` already made.
   * - ``COV_TOP_TESTS``
     - Top-level tests to run with ``COV_TOP=1``
   * - ``COV_SEED``
     - Seed of every run, ``SEED`` by default
   * - ``COV_TARGET``
     - Target in percent, 90 by default

The step fails only when it cannot run: a missing tool, a build that fails or
a run that leaves no data. A figure below the target is printed as a miss,
and an RTL file that no run compiles is listed and also counts as a miss. A
unit whose testbench reports failures keeps its data and is marked as failed
in the table.

Exclusions are listed in ``dv/coverage_waivers.txt``, one a line, as the
file, the first and last line of the excluded points (or ``*`` for the whole
file) and the reason. They are applied to the merged data before
``verilator_coverage`` writes its figures, so the RTL carries no coverage
pragmas. A waiver that no longer matches any point is reported, and you
should then remove it or move it with the code.
