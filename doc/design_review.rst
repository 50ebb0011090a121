Design review record
====================

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each row is a failing case that held for
the plan, the fix that the design carries, and the test or run that covers
it. The last column says plainly where that test does not exist yet or has
not passed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - Rule 'ab', gap 0 to 4 of digits, then 'cd', over 'ab12cd'. A kill on
       the failing byte 'c' clears the entry before the 'cd' event, so the
       match at 5 is lost on a clean job.
     - serious
     - The class is tested at the event of the next component against the
       gap its start defines, with per-class fail positions of the last 128
       positions.
     - tracker unit test, top-level test ``dr01`` (passes)
   * - DR-02
     - 'abc', gap 0 to 62 in bitmap form, then 'xyz' with 62 bytes between.
       The end slides out of the bitmap before it is needed.
     - serious
     - Bitmap form only where the horizon (gap maximum plus the longest
       match of the next component) is at most 63; the image builder
       enforces it.
     - tracker unit test (``test_bitmap_limit``), top-level test ``dr02`` (passes)
   * - DR-03
     - 256 flows over 64 cache entries: a flow's next job misses and reads
       memory before the write-back of its last save lands.
     - serious
     - An entry under write-back stays valid and can be hit until its write
       response returns; dirty entries are written back ahead of need.
     - context manager unit test, top-level test ``dr03`` (passes)
   * - DR-04
     - 'GET ', gap 0, approximate 'abcd' over 'GET acd' is missed with a
       nominal start, and 'GE' then 'abcd' over 'GETacd' falsely matches.
     - serious
     - The approximate matcher reports a mask of the lengths L − 1, L and
       L + 1 that matched, and the tracker tests every real start.
     - approximate matcher and tracker unit tests, top-level test ``dr04`` (passes)
   * - DR-05
     - A context whose entries pass the first 256 B misses on an idle lane
       and needs a dependent second read, about 392 cycles.
     - serious
     - A miss reads the whole context in four bursts issued together.
     - top-level test ``perf_switch`` measures the uncached switch through
       ``LANE_PERF`` as the specification defines it. It fails while those
       counters read zero, so the uncached switch has no measured figure.
   * - DR-06
     - A job waits in the window behind a busy flow while its slot is
       retired, freed and reloaded, and then scans against the new rules.
     - serious
     - A passing descriptor takes its slot reference at the check and
       releases it when its completion record is issued.
     - ruleset manager unit test and reference count proof, top-level test ``dr06`` (passes)
   * - DR-07
     - J1 (flow F, valid) then J2 (flow F, malformed) with every lane queue
       full: J2 completes first.
     - serious
     - A job is eligible only when no older undispatched job of its flow is
       in the window.
     - dispatcher unit test and ordering proof, top-level test ``dr07`` (passes)
   * - DR-08
     - Reset with reads and a write burst outstanding: old read data returns
       under reused IDs, and a cut write burst misaligns AW and W.
     - serious
     - Resetting the attached interconnect ports with the engine is an
       integration requirement; STOP and IDLE let software quiesce first.
     - top-level tests ``reset_traffic``, ``reset_first_cycle`` and ``stop_idle`` (pass)
   * - DR-09
     - A context saved before a reset matches a slot reloaded with the same
       epoch, so old tracker entries run against new rules.
     - serious
     - Software writes a fresh generation after every reset, and the engine
       stays disabled until it does.
     - top-level test ``dr09`` (passes)
   * - DR-10
     - A context read fails, the job saves a fresh context over the old
       one, and the old slot reference is never released.
     - serious
     - After a context read error the job's state is not saved.
     - context manager unit test, top-level test ``dr10`` (passes)
   * - DR-11
     - On text payload a byte-indexed shift-or fires at most positions, far
       over the verifier's rate.
     - serious
     - The prefilter index is a hash of the folded byte pair, and one-byte
       literals go through the decoder.
     - top-level test ``perf_scan`` fails: 9.99 bytes per cycle against 14
       (make target ``$(BUILD)/test/team/full/perf_scan.result``, seed 1), and the
       candidate stream case of ``perf_floor``
   * - DR-12
     - A 2 KiB input buffer filled as space allows delays completion by
       about 375 cycles.
     - serious
     - A run-ahead limit register bounds each lane's requested but unscanned
       bytes.
     - top-level test ``perf_latency`` fails: 177 cycles worst against 96
       (make target ``$(BUILD)/test/team/full/perf_latency.result``, seed 1)
   * - DR-13
     - Eight slots of 8,192 literals cannot fit the 128 KiB literal store,
       and the rule store held one large ruleset.
     - serious
     - Pooled stores with per-slot regions; LOAD refuses an image that does
       not fit or overlaps; the rule store holds two rulesets of 4,096 rules.
     - top-level test ``dr13`` (passes), and ``hitless_replace`` for the
       hitless replacement between two rulesets of 4,096 rules of four
       components
   * - DR-14
     - Four hostile flows aim every verifier read at one bank.
     - serious
     - Index hash and bank placement are keyed by the image key. The
       residual exposure to an attacker who knows the key is a known
       weakness.
     - top-level test ``perf_floor`` fails. Its literal word read case
       starts 64 long literals on words of bank 0, so all four lanes collide
       in two banks, and the lanes scan 0.05 bytes per cycle against 0.25
       (make target ``$(BUILD)/test/team/full/perf_floor.result``, seed 1). The store
       banks are not yet keyed in hardware, only the index hash is.
   * - DR-15
     - Restoring and saving tracker entries over a 32 B port costs up to 64
       cycles at a cached switch.
     - serious
     - Entries carry a flow tag; the next flow's entries load in the
       background and the old flow's save after the switch.
     - top-level test ``perf_switch`` fails: ``PERF[11]`` shows 11 cycles
       against 8 with tracker entries live in both flows
       (make target ``$(BUILD)/test/team/full/perf_switch.result``, seed 1)
   * - DR-16
     - The prefilter memory row understated the SRAM for four reads per
       cycle.
     - minor
     - Four copies or flops, as the memory table states.
     - synthesis area only
   * - DR-17
     - Loss flags covered one job: a re-trigger in one job loses a match in
       the next, which completes clean.
     - serious
     - The context records a loss offset, and later jobs within the longest
       rule span set STATE_LOSS.
     - the scoreboard checks STATE_LOSS on every job, and top-level test
       ``loss_carry`` (passes)
   * - DR-18
     - A flow that fills the tracker blocks the load of the next flow's
       saved entries, so the lane hangs or the next flow loses state.
     - serious
     - Entries beyond a context's capacity are dropped and flagged at the
       switch, and the next flow's load never waits on the old flow.
     - tracker unit test ``test_table_overflow`` checks the flag, and
       top-level test ``two_flow_tracker`` runs the case of two flows
   * - DR-19
     - Merged intervals lose the ends that the byte-class test needs, so a
       start whose gap holds a failing byte is accepted.
     - serious
     - A failing byte clips the allowed starts of existing counter and
       interval ends before any later end is added.
     - tracker unit test ``test_digits``, interval merge proof (bounded, depth 12)
   * - DR-20
     - A failed context write-back releases the entry, and a later miss
       reads the stale copy, releasing a slot reference twice.
     - serious
     - An entry is released only on an OKAY response; on an error it stays
       valid and dirty and is retried. A miss with no victim completes as a
       context read error.
     - context manager unit test (write-back SLVERR then a load of the flow),
       and top-level test ``ctx_no_victim``, which fails because the miss with
       no victim still waits instead of completing with CTX_ERROR
   * - DR-21
     - Class failures before a flow switch are forgotten, so a gap holding a
       failing byte in the previous job gives a false match.
     - serious
     - The context holds 64 positions of class failures, restored with the
       tracker entries.
     - tracker unit test ``test_save_restore``, and top-level test
       ``split_class``, which tells eight class groups apart after a restore
       from the cache and from memory
   * - DR-22
     - A flow is released before its completion record is issued, so a
       malformed next job of the flow completes first.
     - serious
     - The flow and the job tag are released only when the completion record
       is issued, for scanned and malformed jobs alike.
     - dispatcher unit test, ordering proof (no flow dispatched before its previous job's release), top-level test ``dr07`` (passes)
