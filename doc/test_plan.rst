Pupuke-DPI test plan
====================

The engine is verified at two levels. Unit testbenches drive the hardest
units alone with their checkers bound in, and the top-level testbench
(``ppk_tb_top``) runs whole jobs from doorbell to completion against the
reference model. Expected matches always come from the model.
Concurrent assertions on handshakes, FIFOs and invariants sit in checkers
under ``rtl/check``, bound to 22 units and to the FIFO and skid primitives.
The submodules without a checker of their own are checked only through
their parent's assertions and the tests: the tracker's entry, interval,
link and class stages, the lane's decoder, prefilter, history,
candidate, scan, context and save stages, the context manager's command,
bank, pick, fill, load, save and write-back modules, the ruleset manager's
load and fill, the verifier's top with its fanout and literal store, and
the descriptor check.

Tests
-----

Unit testbenches are run by ``make unit``. Each one has a make fragment in
``dv/unit/<unit>/unit.mk`` and is run in Verilator and, where it builds, in
Icarus. The matcher's testbench runs in Verilator from random initial values.

Write each testbench input at most once per time step, and sample a
handshake on the falling edge. Verilator keeps the first of two nonblocking
writes to one signal in one time step when the process waits on the clock,
so a valid that is lowered and raised again at one edge stays low.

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
     - ``ppk_rsm`` with its slots, image load and table fill, and in the
       simulator also in the reduced build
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
       reduced build, and the next flow's restore beside a held save also in
       the full build
   * - lane
     - ``tb_lane``
     - ``ppk_lane`` with input, decoder, prefilter, history, candidates,
       context assembly and the approximate matcher, whose hits are compared
       with every distance-one match and checked for order against the other
       items and the watermark
   * - store
     - ``tb_ppk_store``
     - ``ppk_store_xbar`` at both store sizes, with its checker
   * - verify_read
     - ``tb_verify_read``
     - ``ppk_verify_read`` at the index, word and fanout step sizes
   * - model
     - ``tb`` in ``dv/model``
     - the reference model, the scoreboard and the image builder, no RTL

The model's fragment is ``dv/model/model.mk``, and ``make test`` runs it as
``model_verilator``, ``model_icarus`` and ``model_team``.

Top-level tests are run by ``make top``. The simulator runs every test of
``DV_TESTS`` in ``dv/dv.mk`` on the full build and, on the reduced build,
a smoke subset with the cases that its sizes change and the tracker's
interval cases. In ``make test`` Verilator and Icarus run smoke subsets,
because Verilator simulates the full build at a few hundred cycles a second
and Icarus at 4 to 16. ``make test-all`` runs every test of ``DV_TESTS`` in
Verilator, less the tests listed with their reason in ``DV_SKIP_VERILATOR``
(empty), and in Icarus the reduced build's list and every unit test. It
names each run it leaves out with its reason. Icarus runs the full build's
tests only with ``DV_ICARUS_FULL=1``, because a whole Icarus pass simulates
about 830,000 cycles, which takes 5 to 19 hours of wall time with three runs
at once. Each Icarus run is stopped after ``DV_ICARUS_LIMIT`` seconds (six
hours) and then fails.

Every image that the testbench builds goes through the image builder's
placement check, and a violation fails the test. A refused ruleset fails the
test with the builder's message in the log, unless the test expects that
refusal. The testbench places each literal and rule region at a base that is
not a multiple of 64, so that region word w and store word w sit in
different banks. An image too large for such a base takes the first free
word, and the log says so.

The simulator starts the design from a random two-state state drawn from
``SEED``. The engine's internal reset can then start asserted, and the fall
of ``rst_n`` at power-on is no edge for its flops, which keep their start
value until the first clock edge. The testbench's reset check and the
design's assertions therefore start after that edge. Resets asserted later
in a test are checked from their first clock edge.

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
     - dispatch (the arbiter alone and two busy rings with weights 2 and 1,
       and 1 and 3)
     - ``wrr_rings``
   * - Dispatch to four lanes with the flow-busy table
     - dispatch
     - ``lanes_busy``, ``dr07``, ``release_order``
   * - Payload DMA, AXI manager and AXI error status
     - none
     - ``dma_error``, ``job_smoke``
   * - Descriptor read errors, ring stop and resume
     - none
     - ``desc_error``
   * - Context cache hit, miss and write-back
     - ctx
     - ``dr03``, ``dr10``, ``perf_switch``, ``ctx_no_victim``
   * - Overlap trim, gap reset and restart points
     - lane
     - ``gap_overlap``, ``restart_prefix``
   * - Exact literals and case folding
     - verify, lane
     - ``literal``, ``nocase``
   * - Index length classes, fingerprints, read queues and bank placement
     - verify, verify_read, store, model
     - ``php_ruleset``, ``slot_change``, ``approx_one_byte``, ``perf_floor``,
       ``perf_floor_load``
   * - Literal split across jobs at each lane alignment
     - verify
     - ``split_align``
   * - Approximate literals at distance one
     - approx
     - ``approx_abcd``, ``approx_offset``, ``dr04``, ``approx_refill``
   * - Gap forms, classes and anchors
     - track
     - ``multi_component``, ``counter_window``, ``dr01``, ``dr02``, ``split_class``
   * - Tracker state across jobs, loss flags and table overflow
     - track
     - ``loss_carry``, ``two_flow_tracker``, ``overflow_loss``, ``dr24``, ``dr52``
   * - Result write errors, RESULT_ERROR and ``ERR_ADDR``
     - none
     - ``result_error``, ``result_error_formed``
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
     - ``perf_scan``, ``perf_scan_text``, ``perf_scan_mixed``, ``perf_floor``,
       ``perf_switch``, ``perf_latency``, ``perf_latency_save``,
       ``perf_latency_first``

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
       read log). Then, with reads at 180 cycles, a 1,500-byte job that
       fails on its first beat with a 64-byte job of two aligned beats
       queued on its lane, whose last read must be accepted at most 16
       cycles after the failed job's last beat
     - ``dma_error``
   * - A LOAD of 32 approximate literals, the reduced build's whole table,
       with SL_STATE read back to back: ACTIVE only after the last image
       read beat, then each literal with one edit and the exact rules clean
       (run in both builds)
     - ``approx_full``
   * - A job whose last byte is at stream offset 0xFFFFFFFF, with 'end' at
       its end, then four jobs of other flows: every record clean and the
       match at 0xFFFFFFFF
     - ``offset_top``
   * - Class failures of job 1 through a context fill whose four bursts the
       memory model holds and returns together with the read IDs
       alternating, jobs 2 and 3 back to back: no match in job 3 and the
       failure bits of offset 16 in every class after FLUSH
     - ``class_restore``
   * - Intervals clipped to nothing by a failing byte: 'ab.' eight times,
       then 'ab', 40 'x' and 'cd', gap 20 to 200 and class 3, clean with one
       match, and the flow's next job clean with rule 1 at 73, without
       STATE_LOSS (run in both builds)
     - ``interval_clip``
   * - Intervals clipped by failing bytes for gap minimums 0, 1, 2, 5, 20, 63,
       64, 100 and 1,000, each with gap maximums of the minimum, the minimum
       plus 2 and the minimum plus 200 (and 4,095 for minimum 5): eight ends
       emptied by a '.' at or before the end plus the minimum, then one to
       five live ends, and ends that keep starts among emptied ones. The test
       counts the disjoint non-empty intervals from the rule and the payload
       and expects OVERFLOW where five are held and a clean job with the
       reference's matches where at most four are. It takes two bounds on
       that count, the intervals whose starts a 'cd' ending after the new
       end can still use and those of every end within the link's horizon,
       and each case is built so that both give the same answer. The 'c' of
       'cd' lacks the class, so the match of each job checks that a failing
       byte exactly at the end plus one plus the minimum keeps that one
       start (run in both builds)
     - ``clip_gap_sweep``
   * - Ends whose intervals are kept, emptied, emptied and kept in order,
       then two more kept ends, and then a live end once the first has
       passed its horizon, for gap minimums 4, 5, 20 and 63: clean, because
       at most four intervals are non-empty, and the same without the two
       emptied ends (run in both builds)
     - ``clip_middle``
   * - A counter-form link whose first end a failing byte clips to nothing,
       then a second end within the link's span, for gap minimums 1, 5, 20
       and 63: clean with the reference's match, because the emptied entry
       holds no allowed start. With the first end left live, the second
       sets RETRIGGER (run in both builds)
     - ``clip_counter``
   * - The patterns of ``clip_gap_sweep`` split into two jobs of one flow at
       up to 80 points near the last ends, so that the second job restores
       the first job's clipped intervals: each job's status follows the
       count of its own ends against the state carried over, with OVERFLOW
       on the job that adds a fifth interval and STATE_LOSS on the job
       after it (run in both builds)
     - ``clip_save``
   * - A job using 92 of its 94 tracker entries (13 of 15 in the reduced
       build) while the next flow's 20 (10) saved entries are restored, in
       the lane that ran the saving job and holds the slot's tables, with
       the next job started from a cached switch: both jobs clean (run in
       both builds)
     - ``restore_reserve``
   * - Ring fetch order with weights 3, 3 and 1 and the descriptor read
       data held: bursts in ring order 0 0 1 1 2 2
     - ``wrr_fetch_order``
   * - Dispatch with weights 2 and 1, then 1 and 3, 16 flows a ring and one
       job a flow, lanes saturated: ring 1's share of the first 180
       completions within 0.1 of its weight share and at most 16
       completions of one ring in a row (run in both builds)
     - ``wrr_dispatch_share``
   * - Links in intervals form of gap 0 to 3,000, 500 to 4,095, 0 to 1,024,
       0 to 1,023, 0 to 4,095, 3,065 to 4,095 and 3,000 to 3,100, with ends
       that overlap, abut (gap width + 1 apart) or lie apart (width + 2), and
       the next literal at the gap limits and in the holes: OVERFLOW exactly
       when the intervals held at once, counted by the test from the Match
       semantics, exceed four, and every clean job's matches equal to both
       the test's count and the model's (run in both builds)
     - ``wide_merge``
   * - Anchors at their limits: depth alone, within alone, within below and
       above offset + depth, offset + depth of 69,999 and 131,069, offset
       alone and depth 1, each literal at its first allowed start and last
       allowed end and one byte past them, one job each and in one flow from
       offset 0 to 70,100, each literal at offsets above 65,535 whose low 16
       or 17 bits lie inside its limits, and anchored second components
       across a job boundary: matches equal to both the test's count and the
       model's (run in both builds)
     - ``anchor_limits``
   * - Interval state saved at a job's end and completed by the flow's next
       job: merged intervals of widths 3,000 and 4,095, a one-byte hole at gap
       500 to 4,095, gap minimums of 20 and 500 with class failures before and
       after the boundary, 'Mn.' five times on each side of it, and a fifth
       end that abuts or lies apart from four restored intervals, checked as
       ``wide_merge`` is (run in both builds)
     - ``wide_save``
   * - A LOAD of an otherwise valid image whose header says version 2, and
       then 3: BAD_MAGIC with the slot FREE, then the same image as version 4
       loads. On it, anchored literals ending at the last position below
       the end limit match and ones at the limit or starting before the
       offset do not, for depth alone, within alone, within below and above
       offset plus depth, and offset plus depth above 65,535. Gaps of 19
       and 20 on a link of 20 to 200, and a link of 0 to 3,000 with ends
       1,500 apart (run in both builds)
     - ``image_version``
   * - A run of 'ab' ends every 400 bytes from offset 0 to 16,000, gap 10 to
       1,000, and 'cd' at 16,386: clean with rule 1 at 16,387, in one job and
       cut into two jobs of one flow, and the same with 'ab' every 4,000 and
       gap 10 to 4,010, and from offset 400 (run in both builds)
     - ``run_wrap``
   * - Abutting intervals whose end bytes fail the class: 'a.' then 'cd',
       gap 0 to 200, 'a.' 5, 12 and 40 times, then 'xxcd': clean with one
       match (run in both builds)
     - ``run_adjacent``
   * - Gap 0 to 10 into a 60-byte literal, with capped ends at 140, 150 and
       160, an open end at 188 and a new end at 200 whose failing byte at
       202 follows it: OVERFLOW. Without the end at 140: clean with the
       match at 258 (run in both builds)
     - ``run_cap_after``
   * - A run of ends 1, 3 and 5 of which the '.' at 6 leaves only end 1,
       with three capped runs and a new end at 62, gap 4 to 56: clean with
       one match, because the run's age is taken from end 1, as on the same
       payload with end 1 alone (run in both builds)
     - ``run_trim``
   * - 48 entries (8 in the reduced build) clipped to nothing by a '.' and
       48 (8) new ends right after it: OVERFLOW. The same with the new ends
       76 positions after the '.': clean. 48 (8) bitmap entries of horizon 5
       to 6 and 48 (8) new ends 40 letters later: clean, because a bitmap is
       freed by its horizon (run in both builds)
     - ``held_empty_table``
   * - 26 entries (12 in the reduced build), one more than a save keeps,
       clipped to nothing by a '.' as the job's last byte: clean with none
       saved and a clean next job. The same with 63 bytes after the '.',
       where the scan already leaves the entries out: clean with none saved
       (run in both builds)
     - ``held_empty_save``
   * - Seeded rounds of two to four flows of two or three jobs on one lane,
       with two jobs outstanding so that each job waits in the lane while
       the job before it runs. A job completes some of its restored links,
       opens new ends in intervals form up to its usable entries (94, or
       15 in the reduced build) counted with its restored ones, and carries
       up to 25 ends to the flow's next job (11 in the reduced build), or
       ends its flow with its new ends live. Edge rounds put a job at its
       usable entries beside a restore of that carry, at its usable entries
       from its first byte while the job before saves that carry, and at 6
       live ends beside a
       restore of 10: every job clean with the model's matches, one lane
       and a cached switch in each round, and each saved context holding
       the ends carried (run in both builds)
     - ``restore_random``
   * - Gap 0 to 10 into a 60-byte literal, with capped ends at 140, 150 and
       160, an open end at 188 and a new end at 200 or 201, for one rule and
       for four rules written by one group: OVERFLOW at 200, and clean at
       201, where the cap at 141 is 60 positions back
     - ``count_cap_reach``
   * - A counter end whose starts a '.' clips to 4 to 6, then a second end 2
       to 5 positions after the '.', into an exact and an approximate 4-byte
       literal: RETRIGGER while a next literal starting at 6 can end at or
       after the second end, clean with the reference's match after that
     - ``count_counter``
   * - Gap 0 to 0 into a 60-byte literal, open ends at 100, 110 and 120,
       then 'abab' whose ends are written by groups in consecutive cycles:
       OVERFLOW when the last end is 60 after 100, clean at 61
     - ``count_forward``
   * - 60 random rulesets of one or two links from 'ab' (intervals, counter
       or bitmap form, gap minimums up to 40 and widths up to 60, exact or
       approximate next literals, some starting with 'ab'), each with 12
       random flows of ends, failing bytes and next literals, cut into one
       to three jobs at offsets that often wrap 2^14. Each job up to a
       flow's first flagged one must carry exactly the OVERFLOW and
       RETRIGGER that the test counts from Match semantics at every end,
       and a clean job the reference's matches. ``count_random_wide``
       does the same on 10 rulesets with gaps up to 4,095 and streams of up
       to 12,000 bytes
     - ``count_random``, ``count_random_wide``
   * - 26 entries (15 in the reduced build) of links into 2-byte literals,
       whose latest allowed start a '.' puts 4 bytes before the job's last
       byte: clean with none saved, because no component of the next job
       can use them. The same with a 7-byte next literal from the '.' for
       the middle rule: clean with that one entry saved, and its match in
       the flow's next job (run in both builds)
     - ``save_unusable``
   * - The stream of ``interval_clip`` cut into two jobs of one flow at 10,
       11, 12, 24 and 25, run with the second job's context from the cache
       and, after jobs of three times as many other flows as the cache holds
       and a FLUSH, from memory with one context miss for each second job.
       Only the cut at 11 ends the first job on an 'ab' that no '.' has
       emptied, so its context holds that one entry, which the second job's
       first byte empties, and the other contexts hold none. Every job
       clean, no match in the first job and rule 1 at 67 in the second and at
       73 in the flow's next job (run in both builds)
     - ``clip_restore``
   * - A job of 94 live entries (15 in the reduced build) whose context save
       waits for a FLUSH that the held write data channel stops in the
       middle of its context, while the current flow's 25 (11) restored
       entries are in the table and the next flow continues from 25 (11)
       saved entries: the current and the next job clean with 25 (11)
       matches each, and the job before OVERFLOW for the entries its save
       drops (run in both builds)
     - ``restore_gate``
   * - A job before of 94 live entries (15 in the reduced build) whose save
       the lane has not asked for yet, because a FLUSH that the held write
       data channel stops holds up the save of the job before it. The
       current job restores 15 (5) entries and opens 10 (5) more: clean
       with its 15 (5) matches, and the job before OVERFLOW for the entries
       its save drops (run in both builds)
     - ``restore_wait``
   * - 40 single-literal rules of 2, 4, 5, 7 and 8 to 19 bytes, so that
       classes 0, 2 and 3 have buckets and class 1 has none. Seven LOADs of
       its image with the split fields broken (f_1 above f_2, f_2 above f_3,
       f_3 of 17, all three at 20, and class 0, 2 or 3 present without a
       bucket): BAD_COUNT with the slot FREE each time. Then the image as
       built loads, and 12 jobs of 1,500 bytes on four flows each hold all 40
       literals in a new order, one at the flow's first byte: matches equal to
       the model's and at least the planted ones (run in both builds)
     - ``bucket_split``

Performance tests
-----------------

The performance tests assert the targets of the specification (Performance
targets) and fail when one is missed. Each one clears ``PERF[0]``, the nine
``LANE_PERF`` counters of every lane and the six ``CHAN_PERF`` counters
before its measurement, reads them after it and prints each lane's cycles per
state and the manager port beats per source. A test fails when every lane
counter reads zero.

The counters are cleared and read only while ``STATUS.IDLE`` is set, with
``PERF[0]`` cleared first and read last. Every lane then counts only its
idle state while the registers are accessed, so a lane's nine counters add
up to exactly ``PERF[0]`` less two offsets: the cycles from the ``PERF[0]``
clear to the lane's idle counter clear, and from the idle counter read to the
``PERF[0]`` read. The testbench takes both offsets from the register port
handshakes (the cycle a write's address and data have both been accepted, and
the cycle a read address is accepted) and fails a lane whose sum differs by
any cycle. The check does not depend on how a lane's busy cycles are split
between the states. It assumes that the engine applies a write and samples a
read of every counter register at the same delay after the handshake.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Test
     - Measurement
   * - ``perf_scan``
     - 768 jobs of 1,500 bytes of random bytes 0x80 to 0xFF, each with
       FLOW_START in one or two segments, over 256 flows on four rings of
       weight 1. A ruleset of 1,024 rules of two random lower-case literals
       of 8 to 12 bytes (2,048 distinct literals), linked as intervals with
       a gap of 0 to 200. Every other job holds one rule's two literals, and
       reads return at 180 cycles. Every prefilter candidate outside the
       planted literals is a false positive of the buckets. Bytes scanned over cycles from
       the handshake of the first doorbell write to the last completion
       record's write address, at least 14. The test also fails when the
       start (that handshake to the first payload beat) and the drain (last
       payload beat to the last record) take 2 % or more of that time, or
       when there is more than one match per KiB. The test prints the
       prefilter candidates per KiB (``PERF[3]``) and each lane's share of
       its busy cycles (every state but idle) in the verifier state
       (``LANE_PERF`` state 7). It also prints the steady-state rate, which
       has no target. This is the bytes of the jobs that complete after the
       first quarter of them and up to three quarters, over the cycles
       between those two completions.
   * - ``perf_scan_text``
     - ``perf_scan`` on payload of random lower-case letters, in which the
       literals' bytes occur, with the same ruleset, target and checks. Every
       other job holds one literal drawn from the 2,048 instead of a rule's
       two, so the jobs hold almost no match.
   * - ``perf_scan_mixed``
     - ``perf_scan_text`` with literal lengths drawn evenly from 4 to 12
       letters, so that four ninths of the literals fall in length class 2.
       The jobs, target and checks are the same. The test runs four draws of
       the ruleset and its jobs in turn on slot 0, restarted from seeds
       4n − 3 to 4n at ``SEED`` n, and holds each draw to the target.
       Between draws the slot is retired and the 256 flows are invalidated,
       because their saved contexts hold the slot. The test prints every
       draw's figures and the lowest rate.
   * - ``perf_floor``
     - Before the cases, a ruleset one past each per-position limit must be
       refused with the limit's name. Then fourteen cases run, each with
       every job queued before the doorbells so that all four lanes scan at
       once. Before each case, short jobs of the case's slots fill every
       lane's table banks, because the lanes take bank fills of about 320
       cycles in turn and lane 3 would otherwise start some 900 cycles after
       lane 0.

       Eight cases run two jobs of 1,000 bytes per lane on one slot, each
       lane on its own pair of alternating letters, and each drives one
       per-position limit to its bound: the candidate stream (every length
       class fires at every position), index reads (each class fires with a
       target and four decoys tied to its row under every key, so each
       lookup reads its row and the next, which the test checks from the
       image), literals examined (6), verifier items (3), literal words (a
       64-byte and a 40-byte literal that share a fingerprint, 13 granules
       in four words), rule words (6), component events (12), and the rule
       word case with one payload on all four lanes. The aimed word case
       places its region so that the column holding most of its 32-byte
       literals lands on bank 40.

       Three cases run one job of 2,000 bytes per lane, each lane on a slot
       of its own. The one-bank case loads four rulesets of one 9-byte
       literal each (``q``, ``w``, ``j`` or ``v`` repeated), with bases that
       put each literal's word and record on bank 40 of their stores, and
       runs each lane on its own letter, so that every position of every
       lane reads bank 40. Two cases load one ruleset into four slots whose
       literal and rule bases are equal mod 64: ``abc``, ``bca`` and ``cab``
       with ``abcabc...`` on every lane, probed at the bank of the index row
       of ``abc``, and ``z``, ``zz``, ``zzz``, ``zzzz``, ``zzzzz`` and
       ``zzzzzzzz`` with all-``z`` payload, probed at the bank of the word of
       ``zzzzzzzz``. In these three cases the test fails when a lane does
       not read exactly one word at the probed bank or two lanes read the
       same word there, so each lane must read a row of its own. The last
       case runs sixteen 64-byte jobs per lane that alternate between two
       slots, with slot B's index row on slot A's word column at bank 40,
       and prints its loss against 0.25 and each lane's waits for payload,
       context and table banks per job.

       The match case loads ``z`` to ``zzzzzz`` as one-component rules into
       four slots 16 banks apart and runs one all-``z`` job of 1,200 bytes
       per lane, so that every byte ends six rule matches. Each lane's rate is
       its own job's bytes over its counted cycles, held to 0.25 at a result
       capacity of 0, and only printed when every match is written. Both
       runs fail when a job's match count or written count is wrong.

       Each lane's bytes are the bytes scanned shared out by its scan
       cycles, and its rate is those bytes over its cycles in the scan,
       replay, end, verifier and tracker states, at least 0.25 in every
       case. A lane that scans nothing fails the case. The test prints
       every lane's rate and each case's lowest, and for every case probed
       at a bank each lane's share of that bank's grants and the words it
       read there. Such a case also fails when the bank grants two rows in
       one cycle. The share is read from the literal store's grant bits,
       which ``DV_LIT_GRANT`` in ``dv/dv.mk`` names
       (``u_dut.u_verify.u_store.lit_bank_grant``), and the rows and load
       writes from the store's ports, which ``DV_LIT_STORE`` names. Without
       them those cases fail.
   * - ``perf_floor_load``
     - The one-bank case of ``perf_floor``, one job of 2,000 bytes per lane,
       while slot 7 is loaded again and again with a ruleset of 2,048 spread
       8-byte literals, so that the loads write bank 40 for most of the run.
       Every lane is held to 0.25. The test prints the literal and rule
       store writes that took bank 40 while the lanes scanned, and fails
       when there were none.
   * - ``perf_switch``
     - ``PERF[11]`` after 160 jobs of 8 flows on four lanes, every job
       leaving tracker entries live, at most 8. ``PERF[11]`` is cleared and
       measured again over 160 jobs of 8 flows on a second slot whose
       ruleset holds eight approximate literals of 32 bytes. Each job
       completes an approximate literal begun at the end of the flow's
       previous job, most often an insertion of 33 bytes, so that the next
       flow's history must be replayed before its first byte. The test also
       fails when these jobs find fewer than 320 matches. Then 8 flows whose
       saved contexts hold about 22 entries are pushed out of the cache, and a job
       of one payload beat of each runs on an idle lane with reads at 180
       cycles. The lane's ``LANE_PERF`` cycles in the payload, context, bank
       and replay states, at most 230. Last, ``PERF[11]`` after 160 jobs of
       8 flows on a bank of eight 32-byte approximate literals, each literal
       split across two jobs of its flow with one byte inserted after the
       split, at most 8. Then ``PERF[11]`` after 64 jobs of 8 flows on
       ``z`` to ``zzzzzz``, each job 300 ``.`` and a run of n ``z`` at a
       result capacity of 0 with reads at 20 to 40 cycles, at most 8 for
       n = 8, 24, 40 and 64, and printed for n = 64 with every match
       written.
   * - ``perf_latency``
     - 12 jobs of 1,500 bytes, one at a time, reads at 180 cycles, for each
       of the job sets of seeds 1 to 8 in one run. The random draws of the
       test and of the submission process are restarted from each seed, so
       a job set does not depend on the run's ``SEED``, while the engine's
       start state does. Cycles from the job's last payload read beat to its
       completion record's write address, at most 96 for the worst job of
       all eight sets. Each job prints the last result write and the lanes'
       end state cycles, each set prints its worst and mean, and the test
       reports the worst with its seed and job. Then, with write responses
       after 4 cycles and payload of dots, which fires no prefilter bucket,
       a warm-up job on each of 12 flows puts the slot's tables in every
       lane. Jobs of 64, 128, 256, 320, 384, 448, 512, 1,024 and 1,500
       bytes, each in one, two, three and four segments, run one at a time
       on an idle lane with the flow's context cached. Then 96 jobs of 64 to
       1,500 bytes in one to four segments run on the 12 flows at once. Last,
       twice, 192 jobs of other flows push the contexts out of the cache, and
       jobs of four sizes from 128 to 1,500 bytes run one at a time on an
       idle lane, each of which must miss in the cache. Then the memory
       returns ready read bursts of different IDs in any order, and the
       contexts are pushed out three more times, with four jobs of 64 bytes
       in one to four segments after the first time and eight jobs of the
       same sizes as before after the other two. Each of these jobs' read
       bursts is checked as in ``perf_latency_first``. Every job must
       complete at most 96 cycles after its last payload beat, and the test
       fails if the prefilter reports a candidate or if no read burst was
       returned ahead of an older one. These job sets are drawn from the
       run's ``SEED``.
   * - ``perf_latency_save``
     - Completion latency of jobs that save tracker entries, each alone on an
       idle lane with reads and writes at 180 cycles, after a warm-up that
       puts both slots' tables in every lane. Every job is timed from its last
       payload read beat to its completion record's write address and held
       to 96 cycles, whether or not it is clean, because the target names no
       exception. Slot 0 holds 26 rules of a 2-byte literal linked as
       intervals with a gap of 0 to 3,000 and no class. A job of 256 bytes
       with the ends 8 bytes apart from its start, and jobs of 1,500 bytes
       with them at the start and ending 5 bytes before the last byte, leave
       0, 1, 12, 25 and 26 live entries. Each must save up to 25 of them, and
       the one with 26 must set OVERFLOW alone. The flow's next job of 128
       bytes holds the next literals and is timed too. It must match every
       saved entry, or carry STATE_LOSS after the OVERFLOW. Slot 1 holds 94
       rules whose first literals are the twelve 4-byte windows of
       ``ABCDEFGHIJKLMNO``, eight rules a window, linked with a gap of 20 to
       200 and a class that '.' fails. Runs of 3, 6 and 12 windows (24, 48
       and 94 entries) are followed by a '.', which clips every entry to
       nothing, and lies 4, 48 or 66 bytes before the last byte of a job of
       256 or 1,500 bytes. The status and the saved entry count are printed.
       Every case runs with the flow's context cached and, after 192 jobs of
       other flows and a FLUSH, the live cases and those with 94 clipped
       entries again with it not cached, each of which must miss once. Each
       job prints its lane's end, verifier, tracker, bank and context
       cycles.

       Last, with write responses after 4 cycles, slot 2 holds 25 rules (11
       in the reduced build, its save limit) of a 5-letter upper-case
       literal (``AAAAA`` to ``YYYYY``) linked as intervals with a gap of 0 to 3,000 and
       no class to ``zq`` and a lower-case letter. Twelve one-job flows of
       300 '.' put its tables in every lane. Four flows start with a job of
       every first literal, each followed by '.', then 300 '.', and go on
       with a job of 300 '.'. Each of these jobs must save an entry per
       rule. Then jobs of the four flows run one at a time on an idle lane
       with the context cached: 256 bytes with the first literals, each
       followed by '.', at the start, 256 bytes with them at the end, 512
       bytes with them at the end, and 256 bytes of '.' alone. Each runs in
       one, two, three and four segments and must leave an entry per rule
       saved for the next. Each job is held to 96 cycles, and each case
       prints its worst and mean.

       Next, a job of 256 bytes with the first literals at the end is
       placed for every lane, and behind them a job of '.' for every lane
       on flows of the same slot that hold no entries. All are placed
       before the doorbell, so the lane choice gives each lane one job of
       each, the job of '.' queued behind the other. This runs with jobs of
       '.' of 64, 128 and 256 bytes, and both jobs of every lane are held to
       96 cycles. Then the first literals are drawn four times as distinct
       random 5-letter upper-case literals, each draw loaded in a slot of
       its own (slots 3 to 6), with its own warm-up and four flows started
       as above. Jobs of 256 bytes with the first literals at the end and at
       the start run in one to four segments, and each is held to 96
       cycles. The drawn literals are printed. The test runs in the full and
       the reduced build. It is on the known-issue list only for Verilator
       and Icarus, which have not run it on the present RTL.
   * - ``perf_latency_first``
     - Completion latency of the first jobs of new flows, whose context fill
       is read beside the payload of other lanes, with reads at 180 cycles
       and write responses after 4. The memory returns ready read bursts of
       different IDs in any order, as AXI allows, while the beats of a burst
       stay together and bursts of one ID and write responses stay in
       order. Slot 0 holds the one-component rules
       ``abcd``, ``wxyz1234`` and ``mn``, and twelve jobs of 300 '.' with
       FLOW_START and FLOW_END put its tables in every lane. Each of 16
       rounds then starts twelve flows that were never used, so that no
       context is cached, on four rings of weight 1. Every flow has three
       jobs in a row on its ring, the first with FLOW_START, and every
       doorbell is written once all 36 descriptors are in place. Each job
       is 64 to 1,500 bytes of '.' in one to four segments, with a random
       literal placed in each KiB with the chance of that KiB's share of
       the job. Lengths, segment counts and literals are drawn from the
       run's ``SEED``. After the 16 rounds, the flows of the first four
       rounds are continued in four more rounds of three jobs each, without
       FLOW_START, each round after 192 jobs of other flows and a FLUSH have
       pushed every context out of the cache. Every job's matches are
       checked against the model, and every job is held to 96 cycles from
       its last payload read beat to its completion record's write address.
       Every round must miss in the cache at least once a flow.

       Each round's read bursts are checked against the memory's rules from
       the memory's log: no first beat is taken earlier than a cycle after
       the data is due (181 cycles after the address), no burst starts
       inside another, and no burst starts before an older burst of its ID
       has ended. Each round prints how many bursts were returned ahead of
       an older one, and the test fails if none was. The test prints every
       job's latency, with the accept, first beat and last beat cycles of
       its payload and context bursts for every first job and every job
       above the target. Each round prints its worst and mean, and the test
       reports the worst and mean of the first jobs, of every job of the new
       flows and of the continued flows. First jobs whose context lands
       after their payload miss the target (a known issue, see
       ``DV_KNOWN_ISSUES``).

Design review cases
-------------------

Each row of the design review record names the tests that exercise it
below. A row whose case has no test yet says so, with the reason.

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
   * - DR-23
     - none
     - ``dr23``, and the result writer's checker asserts release within 16
       cycles in every top-level test
   * - DR-24
     - none
     - ``dr24``
   * - DR-25
     - lane
     - none
   * - DR-26
     - dispatch
     - none; the dispatcher ordering proof and the unit test ``rate``
   * - DR-27
     - none
     - ``dr27``
   * - DR-28
     - none
     - ``perf_latency``
   * - DR-29
     - none
     - ``malformed_stream``, ``release_order``, ``release_pair``, ``dr07``,
       ``malformed``, ``wrr_rings``
   * - DR-30
     - track
     - not written
   * - DR-31
     - track
     - the tracker checker in every test that contains the tracker
   * - DR-32, DR-33, DR-34
     - none
     - none, because the early context load is not built
   * - DR-35
     - none
     - ``perf_scan``, ``perf_latency``, ``perf_switch``
   * - DR-36, DR-37
     - none
     - ``perf_floor``
   * - DR-38
     - none
     - ``hitless_replace``
   * - DR-39
     - none
     - none, because the bound is not built
   * - DR-40
     - lane
     - ``perf_switch``
   * - DR-41
     - lane
     - none
   * - DR-44
     - none
     - ``result_error_formed``
   * - DR-52
     - none
     - ``dr52``
   * - DR-53
     - model
     - ``php_ruleset``
   * - DR-54
     - store
     - the rule word case of ``perf_floor`` with one payload on four lanes
   * - DR-55
     - store, verify_read
     - the cases of ``perf_floor`` probed at a bank
   * - DR-56
     - none
     - the component event case of ``perf_floor``
   * - DR-71, DR-82
     - store
     - ``slot_change``
   * - DR-72, DR-73, DR-74, DR-81, DR-83
     - model
     - none
   * - DR-75, DR-76
     - none
     - the four-slot cases of ``perf_floor``
   * - DR-77
     - model
     - the placement check of every image the testbench builds
   * - DR-78, DR-87
     - none
     - ``perf_floor_load``
   * - DR-79
     - none
     - synthesis flop count only
   * - DR-80
     - none
     - every top-level test, whose regions start off a multiple of 64
   * - DR-84
     - model
     - ``approx_one_byte``
   * - DR-85
     - none
     - the alternating case of ``perf_floor``
   * - DR-86
     - none
     - none

``malformed_stream`` holds tags 0 to 14 with malformed jobs behind a closed
write address channel, so that a lane job of 4,096 bytes on ring 15 takes tag
15. The next job of that flow and 160 malformed jobs on eight rings are
queued behind it, and the channel is opened shortly before the long job ends.
The long job's save is reported after its record, so its tag falls due while
malformed records of lower tags are taken as fast as the engine takes them.
The test measures the cycles from the long job's record to the first payload
read of the next job of its flow. It allows the same path on an idle engine
plus 16 cycles of release wait, one grant to each of the eight streaming
rings and one to each of the other three read clients. It also fails when
the held job does not have tag 15, or when the stream leaves two cycles in a
row without a record of a lower tag while the flow waits.

Note that the engine takes malformed records at two in three cycles with the
memory always ready. Release by lowest tag would then also let the held tag
go within a few cycles, so the test checks the bound but cannot tell the two
release orders apart.

``dr23`` mixes short lane jobs with malformed jobs of the same twelve flows,
in bursts and at random spacing, with the write channel between 15 and 100
percent ready. A lane job's save is reported after its record and a
malformed job's record closes its tag at once, so the two can fall due in
one cycle. A tag that is never released holds its flow and its slot
reference, so every job must complete, ``SL_COUNT`` must equal the saved
contexts at each IDLE and reach zero after FLOW_END, and the slot must become
FREE after RETIRE. Before and after the traffic, 24 malformed jobs wait
behind a closed write channel, and their records must carry all 16 tags.
The cycle of a save report cannot be seen at the ports, so the test cannot
tell how often the two events met.

``dr24`` ends jobs with 24 to 48 live tracker entries, the last one opened
up to 40 bytes before the end of the job. Above 25 entries the job's own
record must carry OVERFLOW, and after a FLUSH its header in memory must
hold 25 entries, with loss_valid set and loss_offset at the job's last
byte. At 24 and 25 entries the record has no OVERFLOW, and the next job of
the flow is clean and finds every match.

``dr52`` runs ten flows of three jobs on rules whose second component
follows the first over a gap of up to 3,000 bytes of a class that excludes
``z``. Each first job opens 20 entries and ends with one ``z`` after their
ends, 64 to 71 bytes before the job's last byte on eight flows (one for each
distance), so that every one of the 20 saved entries has its only run capped
outside the 64 positions of class history that the context holds. On the
other two flows the ``z`` lies 72 and 80 bytes before the end, just past
and well past that range. The second job opens 10 entries that stay live,
so wherever the capped entries are still held, the 30 entries at its end
exceed the 25 that a context holds only because of them. Every
second job must be clean with its one match, its saved context must have no
loss_valid, and the third job, which completes the 10 live rules and the
second components of four capped ones, must be clean with the model's 11
matches. The test prints, per flow, the entries saved after the first and
the second job (read from memory after a FLUSH), the cycle of the second
job's record and each job's status.

``dr27`` runs 40 single jobs over six flows, some with FLOW_END. While each
job runs, ``SL_COUNT`` and ``STATUS`` are read in turn, about every 7
cycles. Once IDLE is read, ``SL_COUNT`` must equal the number of saved
contexts, and after a FLUSH the flow's header and history tail in memory
must match the stream. At seeds 1 to 3 no read counted a job after its
record write, so the test shows the state at IDLE but did not see a save
that trailed its record.

``desc_error`` runs jobs on four rings throughout and stops two other rings
with descriptor read errors. On ring 6 the memory model gives SLVERR on the
second beat of descriptor 6 alone, so the failed burst also holds OKAY
beats. On ring 11, DECERR on every beat of descriptor 1 fails the first
fetch and the refetch after the first resume. The failed burst is found in
the read log, and its first descriptor gives the expected ``JR_HEAD`` and
``ERR_ADDR``. Once the ring has stopped, ``ERR_STATUS`` must read 1 with
that address. After 3,000 more cycles the test requires
``JR_ERROR.STOPPED``, an unchanged ``JR_HEAD``, no descriptor read of the
ring accepted more than 100 cycles after the stop was seen, no payload read
or completion of any descriptor from ``JR_HEAD`` on (including three
submitted during the stop) and the completion of every descriptor before
it, while the other rings complete jobs. ``irq`` must stay zero through those
cycles while ``ERR_MASK`` is clear. The error line must rise within 16 cycles
once unmasked, follow ``ERR_LINE``, stay high across a resume, and fall
within 16 cycles of the W1C clear. The second error, taken while ``ERR_STATUS`` is still
set, must leave ``ERR_ADDR`` at the first failure, and the third, after a
clear, must load its own address. After each resume the first descriptor
read must start at ``JR_HEAD`` and every descriptor of the ring must
complete exactly once, in order, with the model's results. A write of 1 to
``JR_ERROR`` of a running ring must have no effect.

``result_error_formed`` runs single jobs of 1,024 bytes whose 48 matches lie
in the first 600 bytes and fill two result bursts exactly, so that no result
data is ahead of the record on the write channel when the job ends. The
memory model holds the write response of one result burst and gives it, with
SLVERR, at a chosen cycle relative to the record's write address. Every job
has the same payload and result buffer alignment, so the record's address
follows the last payload beat by the same number of cycles, and the test aims
each response from the job before and retries until the offset is hit. It
sweeps every offset from 20 cycles before the record's write address to 2
cycles after, first on the first result burst and then on the last, and
prints per case the offset at which the response was accepted. With the
address channel always ready the test takes the record to be formed five
cycles before its address, the figure of the specification. An error
accepted 7 or more cycles before the address must then set RESULT_ERROR, and
a later one must not. The error accepted 7 cycles before the address is the
case of DR-44, an error in the response register in the cycle the record is
formed. A response given as soon as its burst is written, before the swept
window, must set RESULT_ERROR too. Every case must set ``ERR_STATUS`` bit 2
with ``ERR_ADDR`` in the failed burst, and the records must change from set
to clear at exactly one offset. At seeds 1 to 3 every offset was hit at the
first try, and RESULT_ERROR was set up to 7 cycles before the address and
clear from 6 on both bursts.

``release_order`` holds a job on each of eight rings, lane jobs on two and
malformed jobs on six, behind a closed write address channel, with a lane
job of the same flow queued behind each. It opens the channel first with
write responses after 4 cycles and then after 400. In the second round the
records of tags reused from the first wait for the response of the tag's
last record, so several tags are held at once and are released as their
responses return. Each next job must read its payload within the idle path
plus 16 cycles of release wait, one grant to each of the eight rings and one
to each other read client, after its held record's address is first
presented. A flow freed while the channel was still closed must start its
next job before the channel opens. The test prints, for every flow, the tag
of its held record, the cycle the record's address was presented and the
wait of its next job. The specification leaves the release order free among flows whose
records are issued in the same window, so the test checks only each flow's
bound and prints the number of pairs of flows whose next jobs read their
payload in the other order than their records. It cannot make two tags fall
due in one cycle, which is where round-robin release and lowest-tag-first
release differ. At seeds 1 to 3 four records waited about 412 cycles for
their tag's write response in the second round, and in each round two next
jobs read their payload before the held record's address was presented,
because the engine had taken those records while the channel was closed.

Verifier tests
--------------

The store unit test (``tb_ppk_store``) runs the crossbar at the literal and
the rule store size with every port driven from queues, and checks every
returned word against a model of the banks. Case (a) has every port of
every lane ask one bank, first alone and then with load writes, and checks
each lane's share of the bank, a wait of at most 4 cycles for a lane, or 5
with a forced write, and that the writes were forced. Case (b) has every
lane read three banks at every position with rows of its own and requires
at least one position every four cycles on every lane. Case (c) puts a
lane's word port and index port on one bank while the other lanes ask the
bank every cycle. The word port is left empty for one cycle after a grant
and then given two more reads, and both ports are held to 4 cycles from
their presentation (DR-82). Case (d) has two lanes read the same rows and requires grants by a
shared row, and case (e) runs random reads and writes over every bank.

The read step unit test (``tb_verify_read``) runs the index, word and
fanout step sizes, four lanes each, in front of a round-robin model of the
store banks, and checks every word of every item in order. Its cases are one
bank shared by every lane, three banks shared by every lane, two disjoint
sets of banks in turn, and for the fanout step three items a position on
shared banks, each held to four cycles a position, then four fanout items a
position, which is past the limits and reported without a bound, random
reads with backpressure, and a reset in traffic after which every step
must be empty. A cycle in which one lane asks one bank on two ports, or a
port asks a bank other than its read's, fails the test. A second build
with images outside the limits sends every read of an item to one bank and
requires all of them in order. Icarus runs half the items of each case.

Besides the reference model's own cases, the model unit test checks the
builder's hash, fingerprint and tie classes against the design package and
against rows under many keys, and then builds rulesets that it must accept
or refuse:

* accepted: 256 ``.php`` paths of 9 to 40 bytes, the three URIs (3
  examined, 2 words), the eight short ``.php`` names (4 examined, 2
  words), both slots of ``php_ruleset``, ten padding literals, the
  ``perf_scan`` mix at 8,192 literals in 64 lines, the mixed rulesets of
  the Store regions examples, 4,096 rules of four components, eight
  ``.php`` and four ``/php`` names on adjacent rows, six examined literals
  and twelve component events at one position;
* refused, one past each limit, with the whole message: 7 examined above 6
  (also the whole ``.php`` set), 4 verifier items above 3, 5 literal store
  words at one position above 4, 7 rule store words at one position above
  6, 9 literals tied to one row above 8, 13 and 16 on two adjacent rows
  above 12, 16,385 rule store words of an image above 16,384, 4,160
  literal store words of an image above 4,096, index rows of a present
  class at 2^12, a hash that needs a third row, and a rule placement that
  no key can fix.

It then breaks built images on purpose (records of two co-matching
literals on one bank, a read set on one bank, overlapping shares, class-2
and class-3 words on one column), and the placement check must name each
fault. Random small rulesets that the builder accepts must pass the
placement check. ``make test`` runs the model test in Verilator, Icarus and
the simulator.

``php_ruleset`` first builds the whole ``.php`` ruleset: 256 paths of 9 to
40 bytes ending in ``.php`` with distinct last eight bytes, the names
``.php``, ``x.php``, ``up.php``, ``sh.php``, ``c99.php``, ``r57.php``,
``wso.php`` and ``cmd.php``, and the URIs ``/admin/index.php``,
``/wp-admin/index.php`` and ``/phpmyadmin/index.php``. By the count of the
Ruleset limits the eight names give a bound of 4 examined literals and the
three URIs share one fingerprint, so a position ending in ``ndex.php``
counts 7, and the builder must refuse the set with ``literals examined at
one position: 7 above 6``. The test then loads the 256 paths with the eight
names into slot 0 and the 256 paths with the three URIs into slot 1, and
runs 24 jobs of 200 to 1,200 bytes on each slot at once. The payload is
made of the set's literals back to back, near misses with one byte
changed, ``.phq``, ``index.ph`` and a little filler, and every job is
checked against the model.

``slot_change`` builds two rulesets of six 8-byte literals and reads from
the images the word column of each literal of slot A and the index column of
each literal of slot B. It places slot A at literal word 5 and slot B so
that one of its literals' index rows falls on the bank of one of slot A's
literal words, and fails when the chosen bank is not on slot B's index
columns. Eight flows run six jobs each, alternating between the slots, so
that consecutive jobs of a lane change slot. A job begins with the rest of a
literal whose first 1 to 7 bytes ended the flow's previous job on the other
slot, continues with its own slot's target back to back, and ends with three
sparse matches of that target 9 bytes apart, one old word read between two
others. The lanes in the middle of a job therefore keep the shared bank busy
while another lane changes slot. Every job is checked against the model, which sets STATE_RESET on
each slot change of a flow.

``approx_one_byte`` runs the approximate literal ``abcd`` and the one-byte
literal ``x``, three rules each, over 40 jobs of ``abcx`` repeated with
``abcdx``, ``abxd`` and ``ax`` mixed in, checked against the model, and
requires the first six jobs to match cleanly. Every approximate literal
co-matches every one-byte literal, so the test first requires the builder
to refuse the pair with 7 and 5 records by the rule store words limit. Its
12 events are within their limit, so only the co-match gives the refusal.

Cover points
------------

The cover points are ``cover property`` statements in ``ppk_cover``, which
is bound to ``ppk_top`` by ``ppk_cover_bind`` and listed in
``rtl/ppk_check.f``. They are counted only in top-level runs, because no
unit testbench contains ``ppk_top``. The coverage run reports the count of
each one. With ``COV_TOP=1`` Verilator runs only the smoke lists of
``make test``, which were chosen so that every point is hit. The last column
names the tests of those lists that hit each point in Verilator at seed 1.
``gap_overlap`` hits the overlap mismatch at every seed with retransmissions
whose bytes differ from the kept history tail at fixed offsets, and
``loss_carry`` provokes its DMA error, re-trigger and state loss on purpose.
``COV_TOP=all`` runs every test.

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
     - ``malformed``, ``loss_carry``, ``gap_overlap``, ``slot_change``,
       ``overflow_loss``, ``match_limit``, ``cycle_budget``, ``dr10``,
       ``result_error``
   * - Each descriptor check reason (length, segments, slot, epoch, offset,
       flow)
     - ``cover_reason_<reason>``
     - ``malformed``, and ``dr07`` for the epoch
   * - Each link form into a later component (counter, bitmap, interval)
     - ``cover_link_<form>``
     - ``loss_carry`` for the counter, ``cycle_budget`` for the bitmap
       and interval
   * - Job ring wrap
     - ``cover_job_ring_wrap``
     - ``malformed``, ``approx_abcd``
   * - Completion ring full (a record leaves one entry free below the
       software head)
     - ``cover_cpl_ring_full``
     - ``cpl_ring_full``
   * - Context hit, miss and write-back
     - ``cover_ctx_hit``, ``cover_ctx_miss``, ``cover_ctx_write_back``
     - ``gap_overlap``, ``dr10``
   * - Slot load while payload flows to a lane
     - ``cover_load_in_traffic``
     - ``approx_abcd``, ``dr10``

The following cover points are not implemented. Their tests check them
directly instead.

* A literal split across jobs at each of the four lane alignments
  (``split_align``). The checker cannot see a job's start position without
  a copy of the lane's job state.
* A ruleset retired while a flow's context holds its epoch
  (``retire_saved``).
* An AXI error in mid-job while other lanes scan (``dma_error``).
* A lane whose word read of one slot and index read of the next slot meet
  at one bank (``slot_change``). The test places the two slots from their
  images so that such reads share a bank, but it cannot see them meet.
* A bank read by all four lanes at every position (the cases of
  ``perf_floor`` probed at a bank, which print each lane's grant share).
* A forced load write on a bank that four lanes share (``perf_floor_load``).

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
   * - ``COV_REUSE=1``
     - Keeps the unit and top-level runs that ``make test`` or ``make
       test-all`` already made, with their data, instead of running them
       again. CI runs ``make coverage COV_TOP=1 COV_REUSE=1`` right after
       ``make test``.
   * - ``COV_TOP_TESTS``
     - Top-level tests to run with ``COV_TOP=1``
   * - ``COV_SEED``
     - Seed of every run, ``SEED`` by default
   * - ``COV_TARGET``
     - Target in percent, 90 by default

The target applies to the RTL as a whole. The merged data of every run must
reach 90 % of the lines and 90 % of the branches of ``rtl/core`` and
``rtl/prim`` together, and every cover point of the table above must be hit.
The rows of each run and the list of files below 90 % show where tests are
short, but they do not decide the verdict. The summary ends with ``coverage:
met``, or with ``coverage: MISS`` and every reason, and the step then fails.
It misses when the total is below the target, when an RTL file with logic
has no data, when a run fails, leaves no data or has no verdict, and when a
cover point is not hit. A run on the known-issue list of ``dv/dv.mk`` keeps
its data and is listed apart. The step also fails when a tool is missing, a
build fails, a waiver has no reason or a data file holds a line that is not
a coverage point. Without ``COV_TOP`` no run contains the cover points, so
the step fails.

Exclusions are listed in ``dv/coverage_waivers.txt``, one a line, as the
file, the first and last line of the excluded points (or ``*`` for the whole
file) and the reason. They are applied to the merged data before
``verilator_coverage`` writes its figures, so the RTL carries no coverage
pragmas. A waiver that no longer matches any point is reported, and you
should then remove it or move it with the code.

Mutants and deliberate test bugs
--------------------------------

``make mutants`` applies each row of ``mutants/table.tsv`` to a copy of the
RTL and runs the test the row names. The rows up to M36 come from
``mutants/draw.sh``, which draws from a fixed list of operators, and a later
draw only adds rows: when a design change removes a row's line, the row leaves
the table and a draw restricted to the changed units (``-q``) brings it back
to 30 rows. Rows M37 to M47 are written by hand and cover the tracker's
interval counting: the push that drops the first run that no longer counts,
OVERFLOW, the merge of abutting intervals, the bound on a merged run's first
end, the run marks of stage C and of the update, the anchors' end limit and
the gap minimum in the entry key. Rows M48 to M57 are also written by hand
and cover the sharing of the tracker table between jobs: the hold of the next
flow's restore while the table holds more than the usable entries, the wait
for the entries of the job before, the save's entry count and last beat,
and the save limit of the reduced build. Row M58 swaps the operands of stage C's test of a lazy cap against a
run's first end, so that a failing byte found after a run's write never clips
the run to nothing by the gap minimum. Only the checker's comparison of stage
C's marks with the rule kills it, in ``count_random``, because no test checks
the extra OVERFLOW that it would cause. Rows M59 to M64 are written by hand
for the report of a job ahead of its save: the save's whole test in the
scan, the next expected offset it tests at, the dropped flag and the cycle
it is decided, the ``fits`` count and the report at the take. The save
checker kills M59 to M62 in the tracker unit test, and ``dr24`` kills M63
and M64. Rows M65 and M66 cover a FLOW_START job that
commits before its old header lands: the release of that header's slot
reference and the mute of a late header after a write. The context manager
unit test kills both, by its slot reference count and by the context
checker.
Rows M70 to M72 cover the scheduler's run-ahead and the bitmap's
horizon test: a run-ahead of nine positions, which the checker's bounds on
the positions past an end in flight kill in the tracker unit test, a
run-ahead one position short, which its case of one class beat a cycle
kills, and a bitmap freed only past its last bit, which the bitmap case of
``held_empty_table`` kills. A row that survives must be killed by a new test or proved equivalent
(``make mutants-equiv``), and at most two rows may be waived with a reason in
the table.

The proofs of ``make mutants-equiv`` pair the registers of the two sides. The
crossbar row M21 is proved on a crossbar of two banks. M28 is proved on the
tracker of each build with its other units as black boxes, so the stages that
it changes are read with the parameters the tracker gives them.

Each row names the shortest test known to kill it, and a row moved to a
shorter test was run once against it and killed there. The lane, tracker and
matcher rows run their unit testbench in the simulator, which builds a unit
far sooner than Verilator does. The verifier rows run the verifier unit test
in Verilator. The crossbar row, which is proved equivalent, runs the store
unit test. The front, memory and result rows, and the context manager's row,
run a short top-level test in the simulator, and so does the tracker row M46
(``clip_gap_sweep``), which the tracker unit test does not kill. A row that a
shorter test did not kill keeps the test it was drawn with, as the ruleset
manager's row does, and so does every other row that survives. A run that
times out or fails to build gives no verdict, so it fails ``make mutants``.

``mutants/planted.tsv`` holds deliberate test bugs in the same form. Each
reverts a design fix whose directed test must catch it, and ``make planted``
fails unless every one is caught. The one row reverts the take of a late
result error into the completion record (DR-44), which
``result_error_formed`` must catch.
