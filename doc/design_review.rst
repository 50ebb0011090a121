Design review record
====================

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each row is a failing case that held for
the plan, the fix that the design carries, and the test or run that covers
it. The last column says plainly where that test does not exist yet or has
not passed. Later changes to the architecture were reviewed the same way,
and their findings start at DR-23.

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
       ``LANE_PERF`` as the specification defines it and fails: 274 cycles
       against 230, of which 190 wait for the payload and 81 for the context
       (make target ``$(BUILD)/test/team/full/perf_switch.result``, seed 1)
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
     - top-level test ``perf_scan`` fails: 9.96 bytes per cycle against 14
       (make target ``$(BUILD)/test/team/full/perf_scan.result``,
       seed 1), and the
       candidate stream case of ``perf_floor``
   * - DR-12
     - A 2 KiB input buffer filled as space allows delays completion by
       about 375 cycles.
     - serious
     - A run-ahead limit register bounds each lane's requested but unscanned
       bytes (768 by default), and the last beat of each job is read on its
       own once the lane's consumption over the last 176 cycles covers what
       is ahead of it, so one to two beats wait when it arrives.
     - top-level test ``perf_latency`` (passes; 77 cycles worst and 58 mean
       against 96, seed 1, in the simulator, ``make test``)
   * - DR-13
     - Eight slots of 8,192 literals cannot fit the 128 KiB literal store,
       and the rule store held one large ruleset.
     - serious
     - Pooled stores with per-slot regions; LOAD refuses an image that does
       not fit or overlaps; the rule store holds two rulesets of 4,096 rules.
     - top-level test ``dr13`` (passes), and ``hitless_replace`` (passes)
       for the hitless replacement between two rulesets of 4,096 rules of
       four components
   * - DR-14
     - Four hostile flows aim every verifier read at one bank.
     - serious
     - Index hash and bank placement are keyed by the image key. The
       residual exposure to an attacker who knows the key is a known
       weakness. Superseded by DR-55: placement is by column, every read of
       one lane at one position has a bank of its own, and the key takes no
       part in placement.
     - before DR-55, top-level test ``perf_floor`` failed (in the simulator, ``make test``,
       seed 1). Its literal word read case examines eight 64-byte literals
       at each position on all four lanes, each starting in a word that the
       image key places in bank 0, and scans 0.03 bytes per cycle against
       0.25. Their first word reads meet in that bank, and the verifier
       takes about a cycle per literal examined. The fanout read case gives
       0.24, while the candidate stream (0.26), index read (0.26) and
       component event (0.29) cases meet the floor.

   * - DR-15
     - Restoring and saving tracker entries over a 32 B port costs up to 64
       cycles at a cached switch.
     - serious
     - Entries carry a flow tag; the next flow's entries load in the
       background and the old flow's save after the switch.
     - top-level test ``perf_switch``: ``PERF[11]`` shows 6 cycles against
       8 with tracker entries live in both flows; the test fails on its
       uncached part (``make test``, seed 1)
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
       (passes)
   * - DR-19
     - Merged intervals lose the ends that the byte-class test needs, so a
       start whose gap holds a failing byte is accepted.
     - serious
     - A failing byte clips the allowed starts of existing counter and
       interval ends before any later end is added.
     - tracker unit test ``test_digits``, and the interval proof (``make
       formal-interval``)
   * - DR-20
     - A failed context write-back releases the entry, and a later miss
       reads the stale copy, releasing a slot reference twice.
     - serious
     - An entry is released only on an OKAY response; on an error it stays
       valid and dirty and is retried. A miss with no victim completes as a
       context read error.
     - context manager unit test (write-back SLVERR then a load of the flow),
       and top-level test ``ctx_no_victim`` (passes)
   * - DR-21
     - Class failures before a flow switch are forgotten, so a gap holding a
       failing byte in the previous job gives a false match.
     - serious
     - The context holds 64 positions of class failures, restored with the
       tracker entries.
     - tracker unit test ``test_save_restore``, and top-level test
       ``split_class`` (passes), which tells eight class groups apart after a
       restore from the cache and from memory
   * - DR-22
     - A flow is released before its completion record is issued, so a
       malformed next job of the flow completes first.
     - serious
     - The flow and the job tag are released only when the completion record
       is issued, for scanned and malformed jobs alike.
     - dispatcher unit test, ordering proof (no flow dispatched before its previous job's release), top-level test ``dr07`` (passes)
   * - DR-23
     - With the completion record issued before the context save, the
       record of one job and the save of another can close their tags in
       the same cycle. The release port takes one tag, so one tag, its flow
       and its slot reference are never released.
     - serious
     - Each tag has a pending bit, set once both the record and the save
       are in, and the lowest pending tag is released in each cycle
       together with its slot reference. A checker asserts that a pending
       tag is released within 16 cycles.
     - result writer checker (release within 16 cycles, no second save
       report) in every top-level test, and top-level test ``dr23``
       (passes at seeds 1 to 3). The test gives the case many chances at
       random spacing, but the cycle of a save report cannot be seen from
       outside, so it does not show that the two events met
   * - DR-24
     - A job that ends with more live tracker entries than a context holds
       has its completion record issued before the save reports the dropped
       entries, so the record lacks OVERFLOW.
     - serious
     - The lane reports the job done only after the tracker's save beats
       have passed, where the dropped flag is known. The tracker may later
       return the flag with its done instead.
     - top-level test ``dr24`` (passes at seeds 1 to 3)
   * - DR-25
     - With the completion record moved ahead of the save, the lane queue
       place is freed before the save is taken. A third job enters the
       two-job lane, takes the entry of the job being saved, and at its
       start the tracker drops that job's entries before they are streamed,
       so the flow's next job misses a match with a clean status.
     - serious
     - Only the record moves earlier. The lane frees the place only once
       its save unit has taken every field of the job, and a job placed
       there does not start until the older job's tracker entries have
       streamed (DR-41).
     - the lane unit test of DR-41
   * - DR-26
     - With one dispatch pick per cycle and no hold before the fork, a job
       waits at the fork while the context lookup is busy, and the next
       picked job's descriptor body is overwritten, so a job is lost.
     - serious
     - A two-entry skid buffer with a registered ready sits between the
       body read and the fork, and a pick is made only when the read stage
       is empty or the skid can take its job. Lane jobs fork at the context
       lookup's rate, far above what the scan rate needs.
     - dispatcher ordering and progress proof with every fork ready left
       free (pass), dispatcher unit test ``rate`` (128 jobs in 128 cycles)
   * - DR-27
     - The completion record can be seen before the job's context reaches
       the cache. A FLUSH written after the last record can leave the old
       context in memory, and ``SL_COUNT`` still counts the job after its
       record.
     - minor
     - The specification says that the slot reference is released once the
       record is issued and the save taken, that the job counts as in
       flight (``STATUS.IDLE`` low) until then, and that a FLUSH meant to
       leave memory current is written after IDLE.
     - top-level test ``dr27`` (passes at seeds 1 to 3). Reading
       ``SL_COUNT`` every 7 cycles, it never saw a job still counted after
       its record write, so the case of a save trailing the record was not
       seen
   * - DR-28
     - The completion latency budget assumed about 48 unscanned bytes at
       the last payload beat. The last read returns up to 256 bytes at 32
       bytes per cycle, so the last byte is scanned up to 57 cycles after
       the last beat, and the margin against 96 cycles is 8 to 16 cycles.
     - minor
     - The budget counts 57 cycles for the last burst, and the latency
       measurement reports its parts (last byte scanned, tracker done,
       record address).
     - top-level test ``perf_latency`` passes with 77 cycles worst and 58
       mean (``make test``, seed 1). It prints the last result write, the
       record address and the lanes' end state cycles, but not yet the
       cycle of the last byte scanned or of the tracker's done
   * - DR-29
     - Releasing the lowest pending tag first lets malformed descriptors
       arriving at one per cycle keep a low tag pending in every cycle, so
       a high tag is never released while the stream lasts and its flow
       stays busy.
     - serious
     - Pending tags are released round robin from the tag after the last
       one released, which bounds the wait at 16 cycles.
     - top-level tests ``release_pair``, ``dr07``, ``malformed``,
       ``wrr_rings`` and ``malformed_stream`` pass. In
       ``malformed_stream`` at seed 1 the flow of a job on tag 15 was released 17
       cycles after its record, against 9 on an idle engine and a bound
       of 36. The engine takes malformed records at two in three cycles,
       so the stream of one per cycle that the case needs cannot be
       driven, and the test does not tell release by lowest tag from
       round-robin release. ``release_order`` holds records of eight rings
       behind a closed write address channel and slow write responses, so
       that several tags wait at once, and checks the wait bound of each
       flow's next job (passes at seeds 1 to 3). At the ports records
       still fall due at most about once a cycle, so neither test tells
       the two release orders apart
   * - DR-30
     - With the tracker update split into lookup, read, test and update
       stages, an entry that frees itself after the place lookup and before
       the update leaves the inserted end nowhere, so a later component
       misses on a clean job.
     - serious
     - The update stage masks the place hit with the entry's valid flag and
       decides there between inserting and allocating a new entry.
     - tracker unit test ``test_expiry_in_flight``, with an entry expiring
       in each cycle of an insert in flight
   * - DR-31
     - A freed entry taken by a restore of the next job within one cycle
       would be seen as valid by the update stage, which would write an end
       into the other flow's entry.
     - serious
     - None needed. Restores take only free entries picked in the cycle
       before, as allocations do, so a freed entry stays invalid for two
       cycles. A checker asserts that every entry written by the update
       holds its event's key and tag.
     - tracker checker; not yet run
   * - DR-32
     - With the context load starting once the first burst of a fill has
       landed, a short job can save into its cache entry before the later
       bursts land, and the fill then writes memory's older beats over the
       saved tracker entries.
     - serious
     - The save waits while a fill is in progress on its entry, and
       entries being filled stay out of the write-back choice.
     - context checker assertion (no save write to a filling entry),
       context manager unit test
   * - DR-33
     - A read error in a later burst of a context fill leaves the entry
       present with the valid header loaded from the first burst, so the
       flow's next job restores stale entries left in the bank with a clean
       status.
     - serious
     - An error on any burst drops the entry at its job's discarding
       save, as an error on the first burst does, so the next lookup reads
       memory again.
     - context manager unit test case of an error in a later burst
   * - DR-34
     - An error in a context burst beyond the saved entries arrives after
       the lane has taken the last context beat, so the job completes
       without CTX_ERROR and saves its state, which the specification does
       not allow.
     - minor
     - The last context beat is held until every burst of the fill is in,
       so a late error still reaches the lane as CTX_ERROR.
     - context checker assertion, context manager unit test case of an
       error in a later burst
   * - DR-35
     - The payload pacing that holds a job's last two beats uses a
       consumption window of 176 cycles against a read loop of about 188.
       At 4 bytes per cycle the held read is issued with 21 beats left,
       which the lane scans in 168 cycles, so the lane waits about 20
       cycles for its last beats in every job, about 5 percent of a
       1,500-byte job.
     - minor
     - The held read is now the job's last beat alone, with two beats of
       slack, so it is issued once the reserve is at most one beat above
       the beats consumed in the last 176 cycles (23 beats at 4 bytes per
       cycle).
     - top-level tests ``perf_scan``, ``perf_latency`` and ``perf_switch``.
       When the rule was built they gave 9.84 bytes per cycle (9.93
       without the rule), 83 cycles worst and 65 mean (177 and 147
       without) and an uncached switch of 255 cycles (253 without). On
       the released RTL they give 9.96, 77 and 58, and 274 (``make
       test``, seed 1)
   * - DR-36
     - The new per-position limit on the literals the verifier examines
       refuses ordinary rulesets. Four literals such as 'index.php',
       'admin.php', 'login.php' and 'shell.php' share an index row and a
       tail, so all four are examined on any payload ending in '.php'.
     - serious
     - The limit was withdrawn, so no ruleset is refused for it. The stages
       from intake to event send still need about one cycle per examined
       literal, which the architecture now states together with the rate
       change needed (two literals per cycle, or such groups placed in
       shared store words). That change is a known issue.
     - none; the lane floor stays a known issue
   * - DR-37
     - At the tightened limits a lane can issue six literal word reads per
       position on two ports. A queue model of four lanes with random bank
       placement gives about 5.1 cycles per position, below the lane floor.
     - serious
     - Moot once the limit was withdrawn. The architecture states each
       stage's cycles per position at the unchanged limits, and the
       four-lane figure comes from the floor measurement, not from an even
       spread of the banks.
     - top-level test ``perf_floor`` (run; the floor is a known issue)
   * - DR-38
     - Starting every literal's component records on an even record makes a
       ruleset of 4,096 rules of four components need up to 12,288 rule
       store words, so two such rulesets no longer fit side by side for a
       hitless replacement.
     - minor
     - The even start is dropped. A third fanout port per lane carries the
       extra word of an odd start, and the rule store capacity is
       unchanged.
     - top-level test ``hitless_replace`` loads two rulesets of 4,096
       rules of four components side by side and passes (``make test``)
   * - DR-39
     - With three fanout ports and odd starts, three literals that end
       together ('aa', 'aaa', 'aaaa', four records each) read nine rule
       store words at every position. The same queue model gives about 4.5
       cycles per position on four lanes, below the lane floor.
     - serious
     - Proposed but not built: bound the rule store words per position at
       six, counting the extra word of an odd start, and start the record
       lists of literals that can end together on an even record. The
       words per position stay unbounded, a known issue of the lane floor.
     - none, because the bound is not built
   * - DR-40
     - A bank with an approximate literal of 32 bytes still replays 32
       bytes, and the three cycles that the tracker holds the lane at a job
       end remain, so the cached flow switch stays at 11 cycles against 8.
     - serious
     - The replay is cut to what the bank needs (12 bytes without
       approximate literals). Banks with approximate literals of 29 bytes
       or more keep a switch above 8 cycles, a known issue, because a
       second set of matcher states would cost about 8,400 flops per lane.
     - superseded by DR-63: a second set of matcher states was built, and
       ``perf_switch`` measures a slot of 32-byte approximate literals
   * - DR-41
     - Freeing the lane queue place when the save starts lets the job after
       next start while the first job's tracker entries are still being
       saved, and the tracker drops them at that start.
     - serious
     - The save unit takes every field of the job, the tail included, into
       its own registers when it starts, and the place is freed then. A job
       dispatched into the place while the save is still in its request or
       tracker entry phase waits for that phase to end before it starts.
     - lane unit test that stalls the tracker's save stream for 30 to 90
       cycles on a third of the jobs, which fails with the hold removed
   * - DR-42
     - A record waits behind result bursts for an entry of the write
       address table. With 400 cycles of write response delay, lanes 0 to
       2 each fill a 256-byte burst every 32 cycles (one match per cycle).
       They need about 3 × 430 / 32 = 40 entries, so the table stays full
       and frees one entry about every 13 cycles. A one-beat job on lane 3
       then waits for three or four freed entries at the build stage (40 to
       55 cycles) on top of the 83 cycles measured, so its record's write
       address comes at about 125 to 140 cycles against 96. Without the
       table the record did not wait.
     - minor
     - Records take no entry. Each tag keeps the address of its one record
       in flight, the sequence numbers count result bursts only, and the
       arbiter grants a burst only while an entry is left, so a burst that
       waits for an entry holds only its own lane. The result writer
       checker asserts that a record at the build stage never waits while
       the request register and the data queue have room, and that a burst
       never reaches the build stage with the table full.
     - ``perf_latency`` (passes, 77 cycles worst and 58 mean). A scratch
       copy of ``perf_latency``, not committed, ran three lanes with a
       match on every byte beside a one-beat job on lane 3. The lanes made
       about 0.5 matches per cycle, so at 400 cycles of write delay 18 to
       21 entries were held and the record came 40 to 49 cycles after the
       last payload beat, on both sides of the change. At 1,200 cycles the
       table stayed full (31 or 32 entries), and the record came after 40
       to 49 cycles, against 81 to 392 before the change. The first of
       five rounds, which also fills lane 3's banks, took 412 cycles on
       both and is left out.
   * - DR-43
     - Small jobs whose results cross a 256-byte boundary (for example two
       matches with the result buffer 8 bytes below it) need two bursts and
       a record. With each tag's old record still in flight, 16 tags need
       48 entries, so the job rate falls from 16 jobs per write latency to
       about 11, a third lower.
     - minor
     - With records outside the table (DR-42) such jobs need two entries
       each, which the table holds for all 16 tags. The architecture states
       the table's limit of 32 result bursts per write response latency.
     - none; the bound is by count and was not run
   * - DR-44
     - RESULT_ERROR is lost for an error response that returns between the
       record being formed and its request being accepted. With the SLVERR
       of tag 3's last burst in the response register in the cycle the
       record leaves the build stage, the record is formed from the tag's
       old error flag. The record's request is not yet accepted, so the
       flag is set but never read, and the record's write address goes out
       at least three cycles after the error returned. This held before the
       table as well.
     - minor
     - The build stage takes an error response of the record's tag from the
       response register directly, and the tag's error flag stops taking
       responses once the record is formed. The interface specification
       now says that an error response accepted at least two cycles before
       the record is formed sets RESULT_ERROR, and that the record is
       formed at least five cycles before its write address is presented.
     - the verification branch's ``result_error`` test, run from an
       uncommitted copy (passes, RESULT_ERROR on the job whose first burst
       failed and not on the one whose last burst failed after its record).
       The scratch run of DR-42 measured 5 to 12 cycles from a record being
       formed to its write address. A scratch sweep, not committed, failed
       the first burst of 240 jobs over a range of write latencies and
       compared every record with the rule. One record was formed two
       cycles after its error response was accepted and had RESULT_ERROR
       set, which the RTL before the change lost, and one formed in the
       cycle of the response had it clear. The top-level test
       ``result_error_formed`` sweeps the error response over offsets -20
       to +2 cycles from the record's write address on the first and the
       last result burst and checks the rule at each (passes at seeds 1 to
       3). With the fix reverted on a copy of the RTL, as a deliberate test
       bug in ``mutants/planted.tsv``, it fails (``make planted``)
   * - DR-45
     - No test checks the new context error addresses. The result writer
       checker compares ``ERR_ADDR`` with its own copy of the failed
       write's address, but the context unit test decoded only the flow
       (address >> 10), so a wrong beat or burst offset of a fill or
       write-back error passed.
     - minor
     - The context unit test fails beat 5 of a fill and the third of four
       256-byte bursts of a write-back, and checks base + 1024 × flow +
       160 and base + 1024 × flow + 512.
     - context manager unit test in Verilator (passes). A scratch copy
       with the fill and write-back units from before the error address
       change fails both checks, which report the start of the context
   * - DR-46
     - Cases tried on the address table that hold. (1) Sequence wrap: five
       bits and at most 32 writes of a tag outstanding, so the live numbers
       differ (three bits and eight in the reduced build). (2) Tag reuse:
       the numbers are never reset per job, so one job's bursts 30 and 31
       and record 0, then the next job's bursts 1 and 2, match in order.
       (3) The address is written from the request register in the cycle
       after the entry is taken, and a response needs the write address,
       the data and the response register after that. A hit and a new
       entry in one cycle touch different entries. (4) The manager passes
       one response per cycle and the AXI ID is {client, tag}, so order
       across IDs does not matter. (5) A full table cannot deadlock,
       because every entry belongs to a request whose beats are already in
       the packer buffer or the record, and the responses do not depend on
       the build stage. (6) The 6-bit and 4-bit counters hold at most 32
       and 8 writes. (7) Reset clears the valid bits and both sequence
       counters. (8) At the scan target with 400 cycles of write delay,
       1,500-byte jobs write at most three times per 107 cycles, so about
       12 entries are used, and the table limits only above about 1,100
       cycles. (9) The response compare reaches ``error_addr_q`` with 685
       ps of slack and ``entry_valid_q`` with 891 ps, and the worst path of
       the unit is still the record address adder. (10) The fill and
       write-back offsets are correct for responses in order within one
       ID, and the OR is safe because bits 9 to 0 of ``CTX_BASE`` are zero.
     - n/a
     - none
     - synthesis of the result writer alone, with and without the table
       (met, 75,951 cells against 76,099). Cases (2), (5) and (8) were
       reasoned with records in the table. After DR-42 records take no
       number, a burst waits at the grant rather than the build stage, and
       the scan target holds at most two bursts per job, so the table
       limits it only above about 1,700 cycles. Synthesis after DR-42 and
       DR-44 met with 486 ps at ``error_addr_q``, 826 ps at
       ``entry_valid_q`` and 207 ps worst, in the lane packers (80,598
       cells)
   * - DR-47
     - Tracker entries as storage. A ruleset of 30 rules, each a three-
       byte literal, a gap of 0 to 4,000 bytes of 'not LF' in interval
       form and then 'z', over one job of 30 such literals each ended by
       LF and no 'z'. With entries freed only once the applied position
       passes their horizon, none of the 30 dead entries is freed, the
       save of 25 entries drops five and sets OVERFLOW, and every later
       job of the flow carries STATE_LOSS.
     - serious
     - Each class flags the newest failing byte that an advance takes
       past 71 positions, and an entry whose newest end is older than
       that byte frees itself, gated by its key's class enable.
     - tracker unit test case of entries freed by old failing bytes
       (passes)
   * - DR-48
     - The next job of the lane reaches its end while the previous job's
       save is still streaming entries, and overwrites the end-of-job
       position and class history that the save normalizes against, so
       the saved bitmaps and caps are wrong and the flow's next job can
       miss or invent a match.
     - serious
     - The class unit keeps two end-of-job history sets, each with its
       job's tag and final position, and the save reads the set of its
       own job.
     - tracker unit test case of a save held while a one-beat job of
       another flow finishes (passes, and fails on the RTL before the
       change)
   * - DR-49
     - A restore beat of the next flow, arriving while the current job
       scans, clears the age of the newest failure that has left the
       128-position history, so a later event links a start across that
       failure and reports a false match on a clean job.
     - serious
     - The age register is gone with the fix of DR-47. Caps are formed
       when an entry is read from the newest 76 positions of class
       history, which covers every valid entry.
     - tracker unit test case of a failing byte that leaves the history
       (passes)
   * - DR-50
     - The save path would form caps and align bitmaps in the cycle of
       its lowest-pending pick and 128-way entry read, which had 29 ps
       of slack.
     - minor
     - The picked entry is registered and normalized in a second save
       stage.
     - make synth-track: the save path has 179 ps of slack with full
       tables
   * - DR-51
     - With the two history sets picked by tag, a tag reused on the same
       lane could leave both sets with one tag.
     - serious as first written
     - The save takes the newer set whose tag matches. A job placed in a
       freed lane queue place waits until the previous job's save has
       streamed its entries (DR-41), so a job on a reused tag cannot
       reach its end while the older save still reads its set.
     - reasoned only. No directed test reuses a tag while a save is held
   * - DR-52
     - The save sends an entry whose only run has a cap 64 to 71
       positions before the job end. The entry is restored, and its
       failure lies outside the 64 restored positions, so it stays valid
       until its horizon and can push the next save past 25 entries,
       setting OVERFLOW where the earlier design was clean.
     - minor
     - The save leaves out every entry that no event of the next job can
       use: its newest end lies its horizon or more before the job's last
       position, or the first failing byte of its link class after that
       end lies 63 or more positions before it. A quarter of the table is
       tested a cycle while the class failure beats stream, and only more
       than 25 remaining entries set OVERFLOW.
     - tracker unit test ``test_capped_save``: 14 counter and interval
       links capped 67 positions before the job end, then a next job that
       allocates 10 entries and must complete and save without OVERFLOW,
       and a 64-byte literal from the failing byte with the cap 60 to 66
       positions before the end (passes in Verilator, Icarus and the
       simulator), and top-level test ``dr52``, flows with links capped 64
       to 72 positions before the end whose next job must complete clean
       (failed on the save before the fix, passes in the simulator)
   * - DR-53
     - Per-position ruleset limits. Literals such as 'index.php',
       'admin.php' and 'login.php' share their folded last three bytes
       and need three literal store words at one position, so the image
       builder refuses an ordinary ruleset.
     - serious
     - Fixed by the version-2 index (DR-71 to DR-85). A class-3 lookup
       examines only the entries whose fingerprint of the last eight bytes
       matches, so 'index.php', 'admin.php' and 'login.php' meet at one
       position only when their fingerprints collide, which the builder
       counts. Literals are packed by granules, so a word can be shared.
     - model unit test (141 checks, none failed, in Verilator, Icarus and
       the simulator): 256 '.php' paths of 9 to 40 bytes, the three URIs
       (3 examined, 2 words) and the eight short '.php' names (4 examined,
       2 words) are accepted, and all three together refused with
       ``literals examined at one position: 7 above 6``. ``php_ruleset``
       runs the paths with the names and the paths with the URIs as two
       rulesets and passes with the model (432 scoreboard checks,
       ``make test``)
   * - DR-54
     - Four lanes scanning the same payload read the same words in the
       same cycles. Without same-row sharing every word is read four
       times, a lane falls to 4 to 8 cycles a position, and a busy bank
       starves the load writes.
     - serious
     - Same-row sharing is kept, with the row compare of every pair of
       port heads formed beside the arbiters. A load write that has
       waited 16 cycles holds the port requests of its bank off for one
       cycle.
     - perf_floor case of one payload on all four lanes (0.3293 bytes per
       cycle on the lowest lane, ``make test``), store checker assertion on
       the load write wait
   * - DR-55
     - The bank load margin is a probability over read sets. With keyed
       placement about 0.8% of read sets put five or more reads in one
       bank, and a repeating payload keeps such a set for the whole job.
     - serious
     - Replaced by the bank bound. The builder places every image so that
       no lane reads one bank twice at one position, and checks the
       placement at the end of every build, so a bank shared by four lanes
       takes four cycles a position for every payload and key within the
       limits.
     - ``perf_floor`` (``make test``): four lanes aimed at bank 40 with four
       payloads 0.2516 to 0.2519 bytes per cycle, each lane 0.250 of the
       bank's grants. ``abc``, ``bca`` and ``cab`` in four slots 0.2512,
       each lane 0.250 of bank 6. Aimed word reads, now an ordinary case,
       0.3638. All-'z' payload in four slots 0.2496 to 0.2499, each lane
       0.250 of bank 16, at the bound and below it by 0.04% to 0.16% from
       the job's start and end, listed as a known issue. Store and read
       step unit tests pass
   * - DR-56
     - Event groups that mix end positions cost the tracker extra
       cycles, about 3.5 a position at the event limit.
     - serious
     - A group never mixes end positions. The event stage sees two
       literal pairs and the fanout head, so it has at least four
       records of a position while four remain.
     - verifier checker, perf_floor event case (0.3294, ``make test``)
   * - DR-57
     - The 16-bit count of confirmations waiting for the one-a-cycle
       status port can saturate.
     - minor
     - The count is 32 bits wide.
     - none
   * - DR-58
     - Read steps of four items passed only 0.8 items a cycle in the
       fanout read case.
     - serious
     - The read steps hold eight items, six in the fanout read step.
     - perf_floor
   * - DR-59
     - Early context load. A tail fold started only after both tail
       beats landed leaves about 11 cycles of margin on the uncached
       switch.
     - serious
     - The context is streamed to the lane from the landing of its
       header, beat by beat, and the fold starts on the first tail beat.
     - perf_switch uncached case (215 cycles)
   * - DR-60
     - Verifier events of a job whose class beats are held for its
       restore could reach the tracker before the restore.
     - serious unless excluded
     - Not a fault. The tracker issues events only below the position
       its class beats have reached, and the lane holds a job's class
       beats until its restore is in.
     - perf_switch uncached case with saved entries, dr03, retire_saved
   * - DR-61
     - A context fill uses two AXI IDs per fill slot, which must stay
       distinct on the read data channel.
     - minor
     - The ID is the client and a 4-bit tag, so the eight fill tags are
       distinct. The context checker asserts that the returned tag names
       a busy slot.
     - context manager unit test with reads returned out of order across
       IDs
   * - DR-62
     - The spare matcher state set gets stage A only in cycles without a
       lane beat, so after a job that sends beats without a gap the new
       job's beats wait up to eight cycles in the matcher's queue and
       its watermark lags.
     - minor
     - Kept and stated in the architecture. The first byte of the next
       job is not delayed.
     - perf_scan, perf_switch
   * - DR-63
     - The second set of matcher states of DR-40 might not be built,
       leaving the cached switch above 8 cycles on long approximate
       literals.
     - minor
     - Built (8,448 flops a lane).
     - perf_switch case of 32-byte approximate literals
   * - DR-64
     - Scan rate. Side beats of the spare state set passing stages A and
       B would pull the matcher's early mark back or push it past
       untested lane beats.
     - serious at merge
     - The early mark is formed from lane beats' valid bits only, and
       the matcher checker asserts that it never moves back within a job
       and never passes a hit.
     - approx unit test, perf_scan and perf_switch on the merged RTL
   * - DR-65
     - RUN_AHEAD raised from 768 to 1,024 bytes (1,536 bytes after the
       merge with the paced last read) could exceed the lane's payload
       buffer.
     - minor
     - Not a fault. The DMA clamps its reservation to 8 to 64 beats, the
       input buffer's size.
     - existing tests
   * - DR-66
     - A larger run-ahead leaves more bytes to scan when a job's last
       beat arrives.
     - minor
     - The completion latency rests on the DMA's pacing of the last
       read, changed at the same time. Both were measured together.
     - perf_latency on the merged RTL with RUN_AHEAD at 1,536 bytes: 41
       cycles worst over job sets 1 to 8
   * - DR-67
     - A class FIFO of 16 beats gave 14.13 bytes per cycle in a trial,
       because a candidate in the verifier holds the mark about 21
       cycles.
     - minor
     - The FIFO holds 24 beats. Past about 22 beats a lane would stall
       on its history window at a job start, which is a stall and not a
       fault.
     - perf_scan
   * - DR-68
     - Front-unit retiming. JR_BASE written while its ring is enabled,
       between a fetch's selection and its request, is used at selection
       where it was used at the request.
     - minor
     - The architecture states that such a base is used from an
       unspecified burst on, and the ring fetch checker asserts that the
       base holds from selection to request.
     - the assertion, active in every top-level test
   * - DR-69
     - The slot reference taken at a descriptor check reaches the count
       one cycle later, so proofs and assertions that count references
       from the check's pulse fail in that cycle.
     - minor
     - The checker and the reference count proof count the registered
       increment, and a DRAINING slot cannot go FREE while it is set.
     - make formal (refcount), ruleset manager unit test case of a
       reference taken in the cycle of RETIRE
   * - DR-70
     - A fallback that writes the tag table's flow a cycle after the
       pick would need a bypass on the release lookup.
     - minor
     - Not built. The free tag's flow is written before the pick.
     - make formal (dispatcher ordering), dispatcher unit tests

Verifier index, read queues and bank placement
----------------------------------------------

The change to the verifier's index, read queues and bank placement was
reviewed from its plan by a reviewer who had no part in it (DR-71 to DR-80),
and the plan with those fixes was reviewed again by another (DR-81 to DR-85).
The built change was then checked against the interface specification
(DR-86 and DR-87). Figures in the last column are from ``make test`` at seed
1, with the top-level tests in the simulator on the full build.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-71
     - A lane ends a job of one slot and starts a job of another whose long
       class index falls on a word column of the first (literal bases 0 and
       1,064, bank 40). Its word port asks bank 40 for row 3 and its index
       port for row 28. The bank reads row 31, the OR of both, and the grant
       pops both ports, so a clean job misses a match.
     - serious
     - A bank takes one row and one pop per lane. The word port's row goes
       first, and the grant pops only the port whose row was presented. The
       store checker asserts that a grant pops at most one port of a lane.
     - store unit test case (c) of an index and a word port at one bank
       (passes), and ``slot_change``, checked against the model (passes)
   * - DR-72
     - The index hash is linear, so the key only moves rows by a constant.
       Nine literals of 4 to 7 bytes ending in '.php' share one row under
       every key, and so do ten 8-byte padding literals such as 'AAAAAAAA'
       and eight 0x90 bytes in the long class. Every count is within its
       limit, yet every key fails with the third-row message.
     - serious
     - The long class hashes its last four bytes with the four before them
       passed through the fingerprint's keyed substitution, so the padding
       literals separate under the key and the literals of ``perf_scan`` keep
       their balance. A new limit allows at most 8 literals that share a row
       under every key, and the builder checks it before it tries keys.
     - model unit test: nine '.php' names refused with ``exact literals tied
       to one index row: 9 above 8``, eight of them and the ten padding
       literals accepted (passes)
   * - DR-73
     - Each length class rounds its rows up to a power of two and takes whole
       columns, and so do the word ranges. 4,100 literals of 8 bytes and
       4,092 of 6 bytes need 81 of 64 columns and are refused, though a single
       index holds them in 4,096 words. 1,100 and 948 such literals take 2,048
       words, so two rulesets of that size fit side by side, not four.
     - serious
     - None found that keeps one read per lane per bank, because two classes
       that share a column can meet in one bank. The specification gives the
       capacity rule with its examples, the builder reports the image's
       lines, and mixed rulesets of 8,192 literals are a known issue.
     - model unit test: 4,100 + 4,092 literals refused at 81 columns, 1,100 +
       948 accepted in 32 lines (passes). The 2,048-literal scan mix in four
       side-by-side regions has not been run
   * - DR-74
     - Rule records were split into six column ranges by literal kind, each
       at least 6 wide. 4,096 rules of 4 components then need 129 lines, or
       158 with a one-byte and an approximate literal, so two of them no
       longer fit side by side and one cannot replace the other under
       traffic.
     - serious
     - The rule region has 1 to 256 lines and no kind ranges. Records are read
       only for confirmed literals, so only literals that can match at one end
       position must take disjoint columns, and 4,096 rules of 4 components
       fit in 128 lines when every line is filled.
     - model unit test: 4,096 rules of four components in 129 lines or
       fewer, with and without a one-byte and an approximate literal
       (passes). Two such images side by side and one replaced under
       traffic have not been run
   * - DR-75
     - A class of one to four literals could have one row, whose next row is
       itself, so a lookup reads one bank twice. Four slots holding only
       'abc', 'bca' and 'cab' at literal bases 0, 1,024, 2,048 and 3,072, each
       scanned with 'abcabc' on its own lane, hold every lane at 0.125 bytes
       per cycle.
     - serious
     - A present class has at least 2 rows in 2 columns, and the ruleset
       manager fails any other load with BAD_COUNT. The verifier checker
       asserts that a lane never has two reads of one position at one bank.
     - perf_floor case of the four slots: 0.2512 bytes per cycle on the
       lowest lane, each lane 0.250 of bank 6's grants
   * - DR-76
     - The compare paired literals only within one candidate. All-'z' payload
       against 'z', 'zz', 'zzz', 'zzzz', 'zzzzz' and 'zzzzzzzz' then needs 4
       compare cycles and 4 fanout items per position, and with its record
       banks shared by four lanes a lane reaches 0.19 bytes per cycle.
     - serious
     - When the head item has one literal left, the compare takes the second
       from the next item, as the walk pairs today. A position then brings at
       most 3 fanout pairs.
     - perf_floor case of the all-'z' payload on four slots: 0.2496 to
       0.2499 bytes per cycle, each lane 0.250 of bank 16's grants, at the
       bound and listed as a known issue. Read step unit test, fanout step
       with three items a position on shared banks (passes)
   * - DR-77
     - The record bank check was stated per tail or fingerprint group.
       '.php' and 'c99.php' both match at every 'c99.php' but lie in different
       groups, so their records could share a bank that a lane then reads
       twice per position.
     - minor
     - The check covers every pair of literals that can match at one end
       position, across classes, lengths and kinds. Their records take
       disjoint columns and share no word.
     - model unit test: '.php' and 'c99.php' in disjoint record columns, and
       records of two such literals put on one bank found by the placement
       check (passes). The placement check runs on every image the
       testbench builds
   * - DR-78
     - A second floor of 0.25 × 15/16 bytes per cycle was stated for a lane
       while a load runs, and the floor was measured only without a load,
       although loads run under traffic and the target has no exemption.
     - minor
     - Not fixed, because a bank that four lanes share fully has no idle cycle
       for a forced write. No second floor is stated, and the fall to 0.234
       bytes per cycle is listed as a known issue.
     - ``perf_floor_load``: 0.2508 bytes per cycle on the lowest lane,
       held to 0.25 (passes). The bound of 0.234 was wrong (DR-87)
   * - DR-79
     - The flop estimate left out the walk's wider entries and the
       fingerprints held in the walk and the hash stage, about 5.5k flops.
     - minor
     - The estimate is about 21.5k flops more for the whole change.
     - make synth flop count (not run on the built change)
   * - DR-80
     - A class layout's first bank is a column of the region, whose bank
       depends on the region base. The rule region's lines were not given,
       and several paragraphs of the interface specification would become
       false.
     - minor
     - The field is the first column, its bank is the region base plus the
       column, modulo 64, and every paragraph to rewrite is listed with the
       change.
     - every top-level test, whose testbench places regions at bases that
       are not multiples of 64
   * - DR-81
     - Eight '.php' and eight '/php' literals of 4 to 7 bytes each form a tie
       class of exactly 8, so the tie check passes, but their home rows
       differ only in bit 0 under every key. The first row's spill fills the
       second, its own eight need a third row, and every key fails although
       every count limit holds.
     - minor
     - Before the key loop the builder takes every group whose rows do not
       depend on the key, and refuses at once when two of them on rows that
       differ only in bit 0 hold more than 12 literals, with
       ``exact literals tied to two adjacent index rows: 16 above 12``. The
       Ruleset limits give that limit and say that the tie limits are
       necessary but not sufficient.
     - model unit test: eight '.php' and eight '/php' names refused with 16
       above 12, eight and five with 13 above 12, and eight and four
       accepted (passes)
   * - DR-82
     - At a slot change a lane's index row is presented one cycle after an
       old word read is granted, and a later old word read takes the bank's
       row back, so the index port is served 8 cycles after its word port
       emptied instead of 4.
     - minor
     - A lane keeps its presented row at a bank until it is granted, and
       the word port goes first only when the lane picks a new row. The
       index port is then granted within 4 cycles of its first
       presentation, or 5 with a forced load write in that window, and the
       store checker asserts that bound.
     - store unit test case (c), both ports granted within 4 cycles of
       their presentation (passes), and ``slot_change`` with sparse old
       traffic (passes)
   * - DR-83
     - One two-byte, 4,096 six-byte and 4,095 eight-byte literals (8,192 in
       all) need 66 columns of 64, because every present class costs at least
       two columns, so the image is refused.
     - minor
     - The Store regions capacity rule states that every class in use takes
       at least two whole columns however few literals it has, and gives this
       case, refused, and the same set without the two-byte literal,
       accepted, among its examples.
     - model unit test: refused with ``literal store words of an image: 4224
       above 4096 (66 columns at 64 lines)``, and accepted in 64 lines with
       the two-byte literal dropped (passes)
   * - DR-84
     - Approximate 'abcd' and one-byte 'x' both match at the 'x' of 'abcx',
       but the co-match rule paired a one-byte literal only by its byte. Their
       records can share a bank, and reach 10 rule words at one position
       against a limit of 6.
     - minor
     - Every approximate literal co-matches every one-byte literal. The
       builder uses that in rule store placement, in the rule word and event
       counts and in the record placement check, and the Ruleset limits
       state it.
     - model unit test: 'abcd' and 'x' with 8 records each refused with
       ``rule store words read at one position: 8 above 6``, and with 3
       each accepted in disjoint record columns (passes). ``approx_one_byte``
       runs repeated 'abcx' against the model (passes)
   * - DR-85
     - A fixed loss of c cycles per job at job starts and slot changes costs
       c / (4N + c) of the floor, about 3% at 8 cycles on 64-byte jobs, which
       the plan called a fraction of a percent and did not list.
     - minor
     - The Performance targets list the case with no figure until it is
       measured. It is then listed as a known issue with its figure, or the
       claim is dropped if no loss shows.
     - ``perf_floor`` case of 64-byte jobs alternating between two slots
       whose columns overlap, on one aimed bank: 1.4587 bytes per cycle on
       the lowest lane by the floor's count, and 0.269 with the payload,
       context and bank waits counted, about 190 cycles a job at 180
       cycles' memory latency. The Performance targets give both
   * - DR-86
     - The examined-literal count of the Ruleset limits took P0 only over
       class-0 tails that end no class-1 tail. With 'hp', 'Hp', 'hP', 'HP',
       'php', 'abcd', 'xabcd', 'yxabcd' and 'zyxabcd' at 2^10 class-2 rows
       the rule counts 5, but a payload ending 0x15 0xC0 'h' 'p' reads the
       row of 'abcd' under every key, because the difference of two class-2
       rows does not depend on the key, so 8 literals can be examined.
     - minor (specification only)
     - The builder already counts the largest P0 over all class-0 tails
       plus the largest S2, and refuses such a set. The specification now
       states that count as the rule, with this example.
     - none. No test builds this set
   * - DR-87
     - The Performance targets derived 0.25 × 15/16 = 0.234 bytes per cycle
       for a lane while a load runs, as if a forced write could take a
       bank every 16 cycles. The load writes image words one at a time to
       consecutive store words, so a bank takes at most one write per 64
       image words.
     - minor (specification only)
     - The Performance targets state one forced write at a bank per 64
       image words, each after waiting at most 16 cycles, and give the
       measured figure beside the floor.
     - ``perf_floor_load``: four lanes at bank 40 while a 2,048-literal
       ruleset is loaded again and again, 0.2508 bytes per cycle on the
       lowest lane, with 32 literal and 3 rule store writes taking bank 40
       in 8,598 cycles (passes, ``make test``)

Match path
----------

The change that passes a tracker group's matches to the result writer
together was reviewed from its plan by a reviewer who had no part in it
(DR-88 to DR-92). Figures are from single runs of the named tests in the
simulator on the full build, seed 1.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-88
     - Written matches stay at one a cycle per lane, although a beat holds
       four records. One lane alone with 'z' to 'zzzzzz' on 1,200 'z' and
       every match written runs at 6 cycles a byte while the manager port
       could take four records a cycle.
     - serious
     - The result lane writes as many of a group's matches as fit in the
       open beat and under the limit in one cycle. The interface
       specification states that the floor and the cached switch apply to
       matches that are dropped, because the port takes four records a
       cycle for all lanes.
     - ``perf_floor`` case of six matches at every byte with every match
       written: 0.1662 bytes per cycle on the lowest of four lanes, the
       port's bound (7,192 result beats). One lane alone, in two trial runs
       not kept in the test, reached 0.2233 and 0.2612. The verifier sends
       that position's matches mostly in groups of two, a group that crosses a
       beat takes two cycles, so the result buffer's alignment decides
       between the two figures, and in the faster run the lane's beat
       buffer was full in 1,175 of 4,595 cycles, waiting for the writer
   * - DR-89
     - MATCH_LIMIT at a group boundary: a group that exactly fills the
       capacity must leave the flag clear, one that crosses it must set it,
       and a job without a match at capacity 0 must leave it clear.
     - moderate
     - Below the limit the lane writes at most the records left under it,
       and only a later match past the limit sets the flag.
     - ``match_limit`` case of 'abcd', 'bcd', 'cd' and 'd' at capacities
       0, 3, 4 and 5, a job without a match at 0, and 'dxabcd' at 2 and 4,
       each checked for written, match_count and MATCH_LIMIT (passes). The
       verifier gave that position groups of two and three matches there,
       not one of four, and no result writer unit test exists
   * - DR-90
     - With records written, completion still waits for the group FIFO,
       so a job ending in 64 'z' could switch far above 8 cycles.
     - moderate
     - The specification limits the switch target to dropped matches.
       The next job starts while the tracker drains, so the measured
       switch stayed low.
     - ``perf_switch`` case of runs of 64 'z' with all 369 matches written,
       reported without a target: 3 cycles
   * - DR-91
     - Mutant rows M11, M12 and M15 name lines of the result lane that the
       change could remove, and the table must keep its live rows.
     - moderate
     - The three lines are kept, so the rows stay with new line numbers,
       and all three were run again.
     - ``make mutants MUTANT_IDS="M11 M12 M15"`` on the final result lane,
       and M31 on the tracker change: all killed
   * - DR-92
     - The group FIFO's room must come from registers, and nothing checks
       that it never overflows.
     - minor
     - The room is formed from the FIFO count and the stages' counts of
       last components, all registers. The tracker checker asserts that
       no group is pushed into a full FIFO and that no group leaves
       without a match.
     - the assertions, active in every top-level test and the tracker
       unit test

Tracker restore beats, emptied intervals and restore reserve
------------------------------------------------------------

The change to the tracker's class failure restore, interval liveness and
restore reserve was reviewed from its plan by a reviewer who had the plan,
the interface specification and the component record, but not the tracker
RTL (DR-93 to DR-96), and DR-97 was found by a probe afterwards. The tests
named are the tracker unit test in the simulator (``track_team``, reduced
build) and its two runs of one case each, ``track_small_gap_team`` and
``track_restore_band_team``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-93
     - Rule 'ab', then 'cd' in intervals form with gap 20 to 200 and a
       class that '.' fails, over ``ab.`` eight times, ``ab``, 40 'x' and
       ``cd``. The least gap minimum that the horizon (202) and the merge
       width (180) allow is below zero, so no emptied run is dropped and the
       fifth disjoint run sets OVERFLOW.
     - serious
     - Mended by the change reviewed as DR-103 to DR-112: the component
       record of image version 3 carries the gap minimum of the link out,
       and the tracker drops a run clipped to nothing exactly.
     - ``track_team`` and ``track_small_gap_team`` (pass), top-level
       ``interval_clip`` (passes)
   * - DR-94
     - Job P ends with all its usable entries and its save is held. The
       next job C, of another flow, sets OVERFLOW at its first end, because
       P's entries count against C until P's save frees them.
     - serious
     - While P still holds entries, a group is issued only when the events
       of the groups in flight that could allocate, and four more, fit in
       C's 94 (15), so C waits for P's save instead, whether or not the
       lane has asked for it yet. The table cannot hold P's saved entries,
       C's 94 and the next flow's restore at once, so C cannot go on
       meanwhile. The lane asks for the save of every job, so the wait
       ends, and the tracker's unit bench saves every job as well.
     - ``track_team``: P with 15 entries and its save held for 200 cycles,
       then C with one end (passes). ``track_prev_save_late_team``: the
       same with P's save asked for 200 cycles after C starts (passes).
       Top-level ``restore_wait``: P's save waits behind a save that a held
       write-back stops, while C needs entries (passes in both builds)
   * - DR-95
     - The reduced build keeps fewer entries in a save than a context holds,
       so a flow with more live entries at a job end sets OVERFLOW where a
       larger save would keep them.
     - minor
     - Kept, at 11 entries (DR-113). A larger restore cannot always fit
       beside a job that holds its 15. Flow contexts gives the figure.
     - ``track_team``: contexts of the save limit and one more, built from
       two saves and restored into a third job, saved with and without the
       drop flag (passes)
   * - DR-96
     - A beat that arrives 64 or more positions after the job start falls
       outside the window its shift can place, and a count that wraps at
       256 would place it at young ages.
     - minor
     - The count of positions since the start saturates at 128, the
       history's length, and a shift of 128 places nothing. A beat shifted
       by 64 to 127 keeps its positions that are still within the 128 of
       the history.
     - ``track_team``: beats after 60, 64, 124 and 128 positions, with the
       saved history compared bit by bit (passes). The class beats of the
       bench advance four positions at a time, so 63 is not reached
   * - DR-97
     - Found by a probe after the review. In the reduced build, job A fills
       its 15 entries while the next flow restores 16. The free entries
       offered in one cycle, up to five, are held back in the next, and the
       highest free entry is kept for the restore, so with two entries free
       the allocation finds no candidate and A sets OVERFLOW.
     - moderate
     - The reduced build saves at most 11 entries, as DR-113 gives.
     - ``track_restore_band_team``: the job's usable entries beside a
       restore of exactly the save limit (passes)

Payload DMA pacing
------------------

The second rule that paces a job's last payload read (see the architecture,
Payload DMA) was reviewed from its plan by a reviewer who had no part in it
(DR-98 to DR-100). Figures are from runs of the named tests in the simulator
on the full build.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-98
     - The count of bytes ahead keeps the bytes of a stopped job. A
       1,500-byte job on an idle lane fails on its first beat, and a job of
       two one-beat reads is queued behind it. The short job's last read
       waits until the count falls to 48, long after the stopped job's
       dropped beats have given back the reservation. A budget abort does
       the same. The count falls by four every cycle, so nothing hangs.
     - minor
     - The last read also passes the second rule when at most one beat is
       reserved, because the lane then holds no more than the slack. The
       dropped beats leave the reservation as they return.
     - ``dma_error`` case of a 1,500-byte job failing on its first beat
       with a 64-byte job of two aligned beats on the same lane. The short
       job's last read is accepted 5 cycles after the stopped job's last
       beat, and 75 cycles after it without the fix (passes, the limit is
       16)
   * - DR-99
     - The scan rate kept by the change was shown on the ``perf_scan`` whose
       literals never occur in its payload. On the scan rate change's
       ``perf_scan``, whose literals occur, the lanes wait for payload in
       3.3% to 5.4% of their cycles and the margin against 14 bytes per
       cycle is 4.4%, so a rule that holds the last read longer could cost
       the target.
     - moderate
     - No change. In steady state the window rule holds the last read
       longer than the count does, so the count does not bind.
     - the scan rate change's ``perf_scan`` on that change's RTL with and
       without this DMA, ``SEED`` 1 to 3: 14.61, 14.61 and 14.67 bytes per
       cycle in both, in the same number of cycles. Its ``perf_scan_text``
       at ``SEED`` 1: 7.33 bytes per cycle in both, in the same number of
       cycles (a known issue of that change)
   * - DR-100
     - A job whose flow context is not cached waits for the context's
       header and tail after its payload, about 35 cycles that the pacing
       does not see, because the DMA is not told of the miss. The review
       worked out 69 to 84 cycles for such a job on an idle lane, and
       ``perf_latency`` did not run it.
     - minor
     - No change, because the target is met. ``perf_latency`` now runs the
       case.
     - ``perf_latency`` case of eight jobs of 128 to 1,500 bytes on an
       idle lane after the contexts are pushed out of the cache: 84 to 88
       cycles worst at ``SEED`` 1 to 4, at 256 and 320 bytes (passes)

Candidates without index hits
-----------------------------

The change that frees the history window of a prefilter candidate without
index hits at the walk, and drops such a candidate there when it is the
oldest in flight, was reviewed from its plan and the uncommitted RTL by a
reviewer who had no part in it and ran nothing (DR-101 and DR-102). Figures
in the last column are from seed 1.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-101
     - A candidate with hits is past the walk, so the next candidate A,
       without hits, frees window 0 at the walk and goes on as an empty
       item. Candidate B takes window 0. If the compare freed the window of
       every prefilter item that reaches it as its candidate's last, A's
       empty item would free window 0 again, candidate C would take it and
       overwrite B's history before B compares, and B's match would be
       missed on a clean job.
     - serious
     - The compare frees a window only for a literal with ``lookup`` set,
       which an empty item never has. The checker asserts that no window is
       freed while free, that the walk and the compare never free one window
       in one cycle, that only a free window is taken, and that a candidate
       is dropped only while no older one is past the walk.
     - verifier unit test, case of a literal every 40 positions with a
       candidate at every position: lane 0 dropped 5 candidates without
       hits, passed 344 on behind older ones and took 335 windows again
       while the empty item that freed them was on its way to the compare,
       and every event matched the brute-force answer (10, 364 and 353
       outside the limits; passes). ``perf_scan`` and the other top-level
       tests checked against the model (pass)
   * - DR-102
     - The compare's window select grows from 8 to 12 windows ahead of the
       byte compare, the confirmation, ``forward`` and the fanout input. The
       last full synthesis missed by 147 ps from the compare register into
       the fanout read step, before this release's verifier changes, and
       the plan was not synthesized.
     - moderate
     - The verifier was synthesized alone with both selects. One-hot masks
       registered with the picks and an AND-OR gave 567,387 cells and
       −209.6 ps, in the index read step, whose RTL is unchanged. The
       multiplexer of 12 was kept.
     - ``make synth-verify``: 535,029 cells, worst slack +65.5 ps in the
       index read step (+52.4 ps before the change), +174.3 ps in the lane's
       top level with the compare (+351.4 ps before). ``make synth-reduced`` on
       the merged RTL: +32.1 ps worst, the index read step at +32.9 ps.
       The full build was not synthesized

Gap minimum of the link out
---------------------------

The plan to add the gap minimum of the link out to the component record,
fold the depth and within anchors into one end limit, drop a run whose cap
lies before its first allowed start and let any run that no longer counts
make room for a new one was reviewed by a reviewer who had no part in it,
from the plan and the RTL before the change (DR-103 to DR-111). The
reviewer's runs were made in the simulator on the full build at seed 1, with
probe tests that later became the top-level tests named below. DR-112 was
found by the interval proof after the change. The anchors fold and the
emptiness test (cap less first end at most the gap minimum) were worked
through for every case and found exact. Unless stated otherwise, the tests
named pass in the simulator on the merged RTL, full build, seed 1.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-103
     - A merged run keeps its first end for as long as new ends arrive
       within the merge width, so the first end's age wraps at 2^14 and
       ``span_hit`` turns down a start that the run allows. Rule 'ab' then
       'cd', intervals form, gap 10 to 1,000, 'ab' every 400 bytes from
       offset 0 and 'cd' at 16,386 gave status 0 and no match. An exact merge
       width up to 4,095 makes such runs more common.
     - serious
     - A merge keeps the run's first end at most 4,224 positions before the
       new end, more than any start in flight can need. The checker asserts
       that a valid run's span stays within that bound plus the horizon.
     - ``run_wrap`` (one job, across a save, and ends 4,000 apart), and the
       tracker unit case over 16,386 positions
   * - DR-104
     - With an unchanged image version, an image in the old record layout
       would load and be misread: offset 50 with depth 100 reads as an end
       limit of 100, so ends 100 to 149 are missed on a clean job.
     - moderate
     - The image version is 3 and LOAD refuses versions 1 and 2 with
       BAD_MAGIC.
     - ``image_version``, and the slot manager's unit test
   * - DR-105
     - The save counts an entry whose every interval a failing byte has
       clipped to nothing. 26 rules "Aq" to "Zq", each followed by a second
       literal at gap 60 to 200 in class 3, and the job "AqBq…Zq." set
       OVERFLOW at the save.
     - moderate
     - The save tests each candidate at the pick and leaves out every
       counter or intervals entry that no component of the next job can use
       (DR-123, DR-127 to DR-132).
     - ``held_empty_save``: one entry more than the save limit, clipped to
       nothing by the job's last byte, clean with none saved (both builds),
       and ``save_unusable``
   * - DR-106
     - A table entry clipped to nothing keeps its place until 72 positions
       after the failing byte. 96 rules on the one-byte literals 'A' to 'L'
       and the job "ABCDEF.GHIJKL" set OVERFLOW with 48 entries that still
       allow a start.
     - moderate
     - Not mended in the RTL, for the cost of a compare of every entry
       against its class's failing byte at each advance. The interface
       specification now says how long such an entry is in use, and that an
       end can find it in use up to 75 positions after the failing byte.
     - ``held_empty_table``: OVERFLOW as specified, and clean with the new
       ends 76 positions after the failing byte (both builds)
   * - DR-107
     - The specification's counter rule (RETRIGGER while the entry is live)
       took its sense of live from the save, and it did not say which
       intervals count toward the four.
     - moderate
     - Match semantics now lists when an interval or the counter's end no
       longer counts at a new end, with failing bytes at or before the new
       end only, and says that abutting intervals are one.
     - ``clip_counter``, ``clip_gap_sweep``, ``clip_middle``, and the
       tracker unit cases of a counter end clipped before and after the
       second end
   * - DR-108
     - Dropping the first run that no longer counts hides no fifth interval
       only if each run keeps the exemption for a cap after the new end.
       Gap 0 to 10 into a 60-byte literal, runs capped at 141, 151 and 161,
       an open run at 188 and a new end at 200 with a failing byte at 202
       already applied: without the exemption the open run would be dropped
       and a start at 199 lost.
     - minor
     - Every run's test treats a cap after the new end as no clip, and the
       marks are formed in stage C on the capped copy.
     - ``run_cap_after`` (OVERFLOW with all four runs counting, clean
       without the end at 140), the tracker unit case of the same runs
   * - DR-109
     - Abutting intervals were not merged when the byte at each end fails
       the class and the gap minimum is 0. 'a.' then 'cd', gap 0 to 200, and
       "a.a.a.a.a.xxcd" set OVERFLOW although the intervals form one.
     - minor
     - A new end merges into the newest run when that run's cap is the new
       end and the gap minimum is 0, and takes the new end's cap.
     - ``run_adjacent``, and the tracker unit case
   * - DR-110
     - The emptiness compare, four tests and a priority before the run
       shift would lengthen stage D's update into the table and the
       forwarding, the tracker's worst path before its retiming.
     - moderate
     - Stage C marks the runs that no longer count on its capped copy and
       registers the marks, and stage D only folds them into the valid
       bits.
     - ``make synth-track``: stage D above +204 ps in both table sizes,
       worst of the stages +176.7 ps (128 entries) and +66.4 ps (32
       entries), both in stage C, before the change of DR-112
   * - DR-111
     - The plan left out the proof harness, the checker, the architecture
       and save layout text, both record builders' limit of 1,023, and the
       equivalence proof of mutant M28 made on the old stage A.
     - moderate
     - The harness ties the key to the link and counts the intervals of
       Match semantics, the checker asserts run order, the run span bound
       and that an entry's gap minimum and merge width agree with the
       record of each event that reads it, and the documents and builders
       follow the new record.
     - ``make formal-interval``, ``make mutants`` and ``make
       mutants-equiv`` for M28
   * - DR-112
     - A run does not show which of its ends a failing byte left without a
       start, so a rule that ages an interval by its newest end with a start
       cannot be met exactly. Gap 1 to 5 into a 3-byte literal, ends at 0,
       2, 3, 5 and 7, failing bytes at 3, 5, 7 and 9: the end at 2 merged
       into the run of the end at 0 before the byte at 3 clipped it, so the
       run still counted at the end at 9 and OVERFLOW was set with four
       intervals.
     - moderate
     - Match semantics now counts an interval while a substring of
       component k+1 that starts at its latest allowed start can end at or
       after the new end. The latest allowed start is the lesser of the
       run's cap and its last end plus the gap maximum and 1, which the run
       holds exactly.
     - ``make formal-interval``: OVERFLOW exactly when a fifth interval
       counts, to depth 10, and the answers to depth 8

Reduced build's save limit
--------------------------

The plan to keep at most 11 entries in a reduced-build save was reviewed by a
reviewer who had no part in it, from the plan and the tracker RTL. The
reviewer's probes ran the tracker unit bench in the simulator on copies with
other save limits, and a model of the free entry picks searched every reachable
state of the picks.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-113
     - With a restore of 12 entries in the reduced build, four ends at one
       position take the job's last four usable entries (11 held) just after
       a cycle that took none of the five offered entries. Ten free entries
       are needed and the allocation is refused.
     - serious
     - The reduced build saves at most 11 entries. An allocation inside the
       usable entries gets a candidate exactly when the restore holds at
       most the reserve less six entries, 11 in the reduced build and 28 in
       the full build, whose saves hold 25. The picks model found no failure
       at 11 in 3.0 million states, also with entries of the job before
       freed at any cycle, and a failure at 12.
     - ``track_restore_band_team``: a restore of exactly the save limit and
       one below, spread and in bursts of four (passes; the burst case sets
       OVERFLOW in a copy that saves 12)
   * - DR-114
     - The save limit change breaks the passing tests that expect a reduced
       save of 16: ``held_empty_save``, ``restore_reserve`` and the tracker
       unit test's capped save.
     - moderate
     - The tests read the limit of the specification, 11 in the reduced
       build: ``held_empty_save`` saves one entry more than the limit,
       ``restore_reserve`` ends the flow of a job that holds more, and the
       capped save's next job holds 11.
     - the three tests (pass)
   * - DR-115
     - The restore band case restored ``SAVE_ENTRIES / 2`` twice, 10 entries,
       with one allocation a group, which passes up to a restore of 15.
     - moderate
     - The case restores exactly the limit and one below, and adds bursts of
       four allocations two cycles before the job's last one.
     - ``track_restore_band_team`` (passes)
   * - DR-116
     - A reduced-build flow with 12 to 15 live entries at a job end now
       drops the entries beyond 11 and sets OVERFLOW on its own job.
     - minor
     - Kept. The loss is flagged on the flow that holds the entries, which
       the requirements allow, and Flow contexts gives the figure.
     - ``held_empty_save`` (reduced build, passes)
   * - DR-117
     - ``ppk_ctx_table`` clamps a restored entry count at 25, not at the
       build's save limit, so a reduced-build context area holding more than
       11 entries, which the engine never writes, would restore more.
     - minor
     - Not changed. Flow contexts requires context areas that only the
       engine writes.
     - reasoned only

Next flow's restore beside the job before
-----------------------------------------

The save limit's reviewer and a designer found, by reading, that the restore
of the flow queued behind the current job could find the table full while
the save of the job before still held its entries. The plan to hold those
restore beats was then reviewed by a reviewer who had no part in it, from
the plan and the RTL as it was being written, with probes in the tracker
unit bench and at the top level.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-118
     - Job P ends holding its usable entries and its save is held up. The
       current job C holds its restored context of 25 (11) entries, and the
       next flow N restores 25 (11) beside them: 94 + 25 + 25 is above 128
       (15 + 11 + 11 above 32), so N's beats find no free entry, are dropped,
       and N sets OVERFLOW and misses matches. At the top level a FLUSH whose
       write data is held stops P's save while N's cached context arrives.
     - serious
     - The tracker refuses an entry beat of a job it has not taken while the
       current job and the job before hold more than 94 (15) entries, and in
       the cycle of a job take and the two after it, while the held count
       lags. The refused beats wait in the lane's context FIFO and the
       context manager's load FIFO, which the save of the job before does
       not use. Match semantics states the wait.
     - unit runs ``track_restore_gate_team`` and
       ``track_restore_gate_full_team``, top-level ``restore_gate`` in both
       builds (pass; each failed before the change)
   * - DR-119
     - Can the held beats wait on something that waits on them?
     - note
     - None found by reading. Only the lane FIFO and that lane's load FIFO
       wait behind a held beat. The save of the job before needs the save
       before it committed, bank writes that are round-robin with the fill
       port, and no write-back of its own entry. N's take needs C's end,
       N's header and tail, which come before its entries, and the end of
       P's save stream. Once P's entries are freed, C holds at most 94 (15)
       and the gate opens. The result writer's order was only skimmed.
     - reasoned only
   * - DR-120
     - The context port's ready depended on the beat's tag and index while
       valid was low, and the lane FIFO's data has no reset, so a start from
       unknown state gave an unknown ready at a job take.
     - minor
     - Only a valid beat is refused.
     - handshake check on the context port in the bound checker
   * - DR-121
     - Job P ends with its usable entries, and the lane has not yet asked
       for its save because its save unit is still writing the context
       before. The next job C, of another flow, needs one entry and sets
       OVERFLOW, since the tracker waits for P's entries only while their
       save runs (the remainder of DR-94).
     - serious
     - A group that may need entries waits while any entry of the job before
       is still held, whether or not its save has been asked for. The lane
       asks for a save of every job, FLOW_END, discard and STATE_RESET jobs
       included, and that save needs nothing of the current job, so the
       wait ends. The tracker unit bench now saves the job before alongside
       each job, as the lane does.
     - unit run ``track_prev_save_late_team``, top-level ``restore_wait`` in
       both builds (pass; each failed before the change)
   * - DR-122
     - A wait for the entries of the job before that also counts the next
       flow's restored entries waits for entries that are freed only after
       the current job ends.
     - serious
     - The wait reads the held entries, which leave out those restored for a
       job not yet taken, and a job before on the current job's own tag
       counts as the job's own. The checker asserts that the wait never
       counts entries restored for a job not yet taken.
     - bound checker, in every tracker unit and top-level run

Interval counting after the record change
-----------------------------------------

The tracker's interval counting of the gap minimum change was reviewed on the
merged RTL by a reviewer who had no part in it, from the interface
specification, the change and DR-103 to DR-112. The reviewer ran the cases
below as top-level tests in the simulator, full build, and the counting
tests in both builds. No case in the counting of intervals or counter ends
failed: the cap reach, horizon, gap minimum and counter boundaries and the
2^14 wrap in one job and across a save all behaved as specified, and the
random tests ``count_random`` and ``count_random_wide`` check OVERFLOW and
RETRIGGER at every end against a count written from Match semantics.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-123
     - 26 rules 'Aq' to 'Zq', each then a 2-byte literal, gap 0 to 200 and
       a class that '.' fails, over one job "AqBq...Zq.xxxx" of 57 bytes.
       Every entry's latest allowed start is the '.', so no component of
       the next job can use any of them, yet the save keeps 25 with the
       loss flag, the job sets OVERFLOW and the flow carries STATE_LOSS.
     - moderate
     - The save tests each candidate at the pick by the rule of the new
       end, at the next expected offset (DR-127 to DR-132).
     - ``save_unusable`` in both builds (passes; failed before the change)
   * - DR-124
     - Stage D computes the marks of runs that no longer count on a bitmap
       entry's bits read as runs and forwards them to stage C. They are
       harmless only because the bitmap path never reads them.
     - minor
     - The marks are cleared for bitmap entries where they are computed.
     - the tracker unit test and the top-level bitmap tests (pass)
   * - DR-125
     - A hand-made component record whose horizon is below its gap minimum
       and gap width makes the longest match in the run test wrap, so caps
       never retire runs.
     - minor
     - Not changed. It only adds OVERFLOW to that ruleset's own jobs, and
       the image builder never writes such a record.
     - reasoned only
   * - DR-126
     - The interval proof covers gap minimums 0 to 7, widths 0 to 15, a
       13-position window and the intervals form only.
     - note
     - The counter form, the merged run reach and wide gaps are checked by
       simulation, in ``count_random_wide`` and the tracker unit test.
     - ``make formal-interval``

Exact liveness in the save
--------------------------

The plan to keep in a save only the entries that a component of the flow's
next job can use was reviewed by a reviewer who had no part in it, from the
plan, the interface specification and the save, lane and context manager
RTL. The reviewer ran 74 probe cases in the tracker unit bench in both builds
against the plan's rule on a trial copy, covering the clip and longest match
boundaries, exact and approximate next literals, an older run that still
counts behind an emptied newest run, a next expected offset that wraps 2^14,
a cap and an end on the job's last byte and a link without a class. The rule
with the end at the next expected offset was found exact for counter and
intervals entries. An end at the next job's first byte plus the shortest
length would drop a literal that straddles the two jobs.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-127
     - The plan registered the next expected offset at the save request, but
       the position it reads is chosen by a register that changes in that
       same cycle, so it held the previous save's position in 147 of 148
       saves of the tracker unit test.
     - serious
     - The end is registered one cycle after the request.
     - tracker unit test, ``test_save_boundary`` (passes)
   * - DR-128
     - A job with many candidates that the test finds unusable, for example
       94 entries clipped to nothing, takes one cycle per candidate in its
       save, and the lane reports the job only after the save.
     - serious
     - The scan tests the whole rule, so no candidate fails, the dropped
       flag is known 5 cycles after the request, and the lane reports the
       job then, or at the save's take when the job's entries fit the save
       (DR-135). The save takes at most 8 cycles plus one per entry sent.
     - ``perf_latency_save`` (passes: 94 clipped entries 91 cycles worst
       cached at seed 1)
   * - DR-129
     - A bitmap entry keeps the horizon rule, so "an entry is live when the
       next job can use it" would be false for a bitmap whose starts a
       failing byte has cut off.
     - moderate
     - Flow contexts defines the rule for counter and intervals entries and
       keeps the horizon rule for bitmaps, stating that such a bitmap is
       saved.
     - reasoned only
   * - DR-130
     - Picking from quarters of the table not yet scanned reads live bits
       left from the previous save, and a bitmap gets no test at the pick.
     - moderate
     - Only scanned quarters are picked from, and the checker tests each
       bitmap beat against its horizon.
     - save checker, in every tracker unit and top-level run
   * - DR-131
     - A dropped flag counted from the beats that leave the hold register
       would let a 26th entry out past the context's last beat.
     - moderate
     - The count rises as an entry enters the hold. The checker asserts at
       most 25 (11) entry beats and a count equal to the beats sent.
     - save checker, ``test_save_beats`` (passes)
   * - DR-132
     - The longest match in the new test was a plain subtraction of the key's
       fields on the path from the capped entry to the pick enables.
     - minor
     - The tracker alone was synthesized with the change. The save unit has
       +372.2 ps (128 entries) and +492.5 ps (32) of slack.
     - ``make synth-track``
   * - DR-133
     - Reporting a job before its save could release the flow and its slot
       reference before the context commit, if the result writer took the
       acceptance of ``lane_result_done`` as the save report, as the
       architecture then said.
     - serious
     - Checked in ``ppk_top``: the writer's save bit comes from
       ``ctx_lane_save_done``, so release waits for the commit. The stale
       sentence was removed from the architecture.
     - save checker's report assertions; no directed test of a flow's next
       job submitted with the job before it
   * - DR-134
     - The tracker applies one class beat a cycle, the scan's rate, so the
       26 cycles it waits at the verifier's mark for a first hit, and half a
       cycle to a cycle at each event, are never made up. A job of
       106 '.' and then 25 literals misses 96 even with no save on the path.
     - serious
     - Mended in part. The scheduler applies class bytes up to seven
       positions past the oldest event, so the beat after an event's own
       beat goes in the event's issue cycle and a run of hits keeps the
       scan's rate. A lag built while the tracker waits for the verifier is
       still not made up (DR-170).
     - ``perf_latency_save`` (passes: 25 restored entries in 256 bytes,
       literals after 106 '.', up to 68 cycles at seeds 1 to 3, against 91
       to 99 before)
   * - DR-135
     - Without a dropped flag before the save, jobs of up to 25 (11) entries
       and every job that saves nothing wait 7 + n cycles for it.
     - serious
     - The tracker sends ``fits`` with ``track_lane_done``, from a count of
       the job's entries in the cycle the done is shown, after which no
       entry of the job is added. The lane reports a fitting job, and every
       discard or drop, at the save's take.
     - lane save checker (a job reported at the take is never dropped),
       mutants M63 and M64
   * - DR-136
     - A job queued behind a job with entries on the same lane waits for
       that job's tracker work and, in the full build, for its save's tail
       and header, about 108 to 122 cycles after its own last beat.
     - moderate
     - Mended. The save unit reports the job offered next as soon as the
       job in the save has been reported, when the next job would be
       reported at its take (it fits, or it is a discard or drop), and
       takes it later without a second report. The record no longer waits
       for the save's entries, tail, header and write-back.
     - ``perf_latency_save`` (passes): jobs of '.' queued behind 25 held
       entries on every lane, 75 to 86 cycles at seeds 1 to 3 full and 76
       at seed 1 reduced, against 98 to 107 at seed 1 before
   * - DR-137
     - Jobs whose context is not cached start scanning about 25 cycles after
       their payload and miss 96 with entries.
     - moderate
     - Mended by the pacing holds of DR-152, which stop the DMA's count
       while the lane's next job waits for its context or bank.
     - ``perf_latency_save`` (passes: context not cached 79 cycles worst in
       the full build at seed 1)
   * - DR-138
     - The plan's text put restored and created entries at the same save
       cost and named rows to re-text whose lines are gone.
     - minor
     - Rows M52, M53 and M55 left the mutant table with their lines, and
       M59 to M64 cover the new test, the decided flag and the early
       report.
     - ``make mutants MUTANT_IDS="M59 M60 M61 M62 M63 M64"``
   * - DR-139
     - The plan's firing shares (0.23% greedy, 1.3% by last byte) came from a
       filter that tested the pair ending on an 8-byte literal's first byte,
       which holds the byte before the literal. A builder written that way
       misses 295 of 2,048 literals.
     - serious
     - The builder rule states that the bits of shift positions 0 to 8 − m
       are clear in every entry of a bucket whose shortest literal has m
       bytes. The builder's firing share on the ``perf_scan_text`` ruleset
       is 0.7%.
     - model unit test (every literal end fires a bucket of its class, from
       a flow start and behind filler; firing share at most 1%, passes)
   * - DR-140
     - Counting the new entries a literal touches, as the first text of the
       builder rule said, puts all 2,048 literals into one bucket once that
       bucket touches every reachable entry.
     - moderate
     - The cost is the literal's tested bits that are still set in the
       bucket, ties to the bucket with the fewest literals, literals in
       image order.
     - model unit test (two literals with the same pairs share a bucket),
       ``perf_scan_text`` (passes, 8.82 candidates per KiB)
   * - DR-141
     - With four class-2 buckets and lengths 4 to 7, placing by cost alone
       lets the first four 4-byte literals take every bucket, and a 5-byte
       literal then shares a bucket that tests only three pairs.
     - moderate
     - Every class-2 length in use has buckets of its own, and a literal
       chooses among its own length's buckets.
     - model unit test (class-2 lengths keep to their own buckets)
   * - DR-142
     - Proportional shares with at least one bucket a class can add up to
       more than 16, and a ruleset with no literal of two bytes or more
       divides by zero.
     - moderate
     - Each group with literals gets one bucket, and the split with the least
       expected firing is taken. The first fix gave the buckets by literal
       count, which left literals of 4 to 7 bytes on too few buckets: 211 to
       289 candidates per KiB on text with lengths 4 to 12, and 12.25 bytes per
       cycle. A ruleset with no such literal writes f_1 = f_2 = f_3 = 0 and
       entries of 0xFF.
     - model unit test (split fields on five class mixes, at most 150
       candidates per KiB on four draws of lengths 4 to 12), ``perf_scan_mixed``
   * - DR-143
     - A split with only class 0 present written as f_1 = 16 and
       f_2 = f_3 = 0 is refused, although no class but 0 is looked up.
     - minor
     - Kept: the order is checked for every field, and the builder writes
       an absent class's field equal to the next one.
     - ruleset manager unit test, top-level test ``bucket_split`` (passes)
   * - DR-144
     - The architecture still gave fixed bucket ranges and version 3.
     - minor
     - The ruleset manager and verifier sections describe the split check
       and the per-class masks.
     - not a test
   * - DR-145
     - A first job whose header read goes out after its payload reads while
       the read backlog rises has its bytes counted as scanned while the
       header waits, and its last read is issued at once.
     - moderate
     - The header raise was dropped. The backlog now counts every read
       client's beats. Holding the last read until the job can start met the
       target but lengthened the bounds of ``dma_error`` and ``release_order``
       and was not landed.
     - ``perf_latency_first`` (passes since DR-152 to DR-161: 69 cycles
       worst for first jobs at ``SEED`` 1)
   * - DR-146
     - The stall hold cannot see a context or bank wait while the payload is
       still out, since the lane state ranks payload first, and it acts only
       after the last read has gone.
     - moderate
     - The hold is taken from its own conditions (a beat held by the
       tracker or a table bank, replay, a startable job waiting for tracker
       room). A beat the verifier holds is left out, because with it the
       next job's reads queued behind a held last read and ``perf_switch``'s
       cached switch took 14 cycles. The context and bank wait before the
       payload is in was mended later (DR-152).
     - ``perf_latency_first`` (passes)
   * - DR-147
     - A save accepted in the cycle a slot takes its final beat could mute the
       slot's next fill of another entry, whose job then reads stale beats as
       clean.
     - serious
     - The mute is set only for a busy slot of the saved entry that does not
       end in that cycle, and an allocation clears it. The checker asserts
       that no fill write reaches an entry after a save wrote it, and that a
       muted slot's entry had a write or drop.
     - context checker, context manager unit test, ``perf_latency_first``
   * - DR-148
     - A job of the flow can hit its entry while a muted fill runs, and a load
       could take fill state from a slot reused by another entry.
     - moderate
     - Lookups compare every present entry. A load takes fill state only from
       a busy slot whose entry is its own, and a muted slot counts as landed
       and free of errors.
     - context checker (one entry per flow), top-level context tests
   * - DR-149
     - A 5-bit lowest failed beat has no code for none, so a compare alone
       would flag beat 20 after a fill that failed at 20 and a commit that
       cleared the error.
     - minor
     - The lowest failed beat is read only with the slot's or entry's error
       flag. DR-32's assertion is replaced by the one in DR-147, and DR-34's
       rule is replaced: CTX_ERROR now follows only the beats a job uses.
     - context manager unit test case of a read error in a burst that a
       job on an old-generation context does not use (passes in Verilator
       and Icarus)
   * - DR-150
     - The clear of a per-tag flag races the DMA's read of it.
     - minor
     - No per-tag flag was landed.
     - none
   * - DR-151
     - The budget omitted the uncached continuing job and the beats counted at
       the address handshake.
     - minor
     - Beats are counted at each client's request. The uncached continuing job
       measured 72 cycles.
     - ``perf_latency``
   * - DR-152
     - A fixed block of a job's last read until its bank has 160 of 320 words
       lets a 480-byte job on an idle lane, whose slot's tables are in no
       lane, release that read at word 160. It then scans all its bytes after
       the bank is valid, about 110 cycles after the last beat.
     - serious
     - The block was replaced by the DMA's pacing hold. While no job runs,
       the bytes-ahead count stops for a next job whose bank is unassigned or
       has fewer than 140 words written, so it stops only for the part of
       the fill that lies beyond one read latency at a word a cycle.
     - ``perf_latency`` and ``dma_error`` (pass). No case with the tables in
       no lane was added, so the figure of such a job is not measured.
   * - DR-153
     - A job of one read is never held. With its bank missing (163 cycles),
       its lookup waiting for a fill slot (142) or its context returned late
       by the memory (147), it completes late after its beat. Holding the one
       read until the context is in raises the uncached switch to about 395
       cycles.
     - moderate
     - Not mended. A reservation of one beat still lets the read go, which
       keeps the uncached switch (215 cycles) and ``dma_error``'s bound. A
       fill of a job with FLOW_START now reads one beat, so fill slots free
       within about one read latency and the lookup wait is shorter. Known
       issue.
     - reasoned only; ``perf_switch`` (passes, 215 cycles uncached)
   * - DR-154
     - Taking a miss's context as known once its header reaches the lane
       misses the entry bursts. With those bursts 170 cycles late, a
       480-byte job completes 99 cycles after its last beat, and a hit
       queued behind such a job 104.
     - moderate
     - A miss of a job without FLOW_START is known only when its last context
       beat reaches the lane, and the pacing count stops until then while no
       job runs. A hit, a job with FLOW_START and a job without an entry are
       known at the lookup decision. The queued job behind a running job is
       not mended, since the hold applies only while no job runs. Known issue.
     - ``perf_latency_first`` with reordered read data (passes, see
       DR-160); the late-burst case is reasoned only
   * - DR-155
     - A failed read of the header that a FLOW_START job's save replaces
       leaves that copy's slot reference held, so its slot can stay DRAINING
       until reset with a count that no job or context holds.
     - moderate
     - Not mended. A mend needs a read of the header again before the entry's
       first write-back. Flow contexts states the behaviour, and the README
       lists it as a known issue.
     - none
   * - DR-156
     - A write saved after a drop on a slot still filling could have its
       header overwritten by the late header that the drop lets land.
     - moderate
     - No change needed: a write's mute sets the slot's header mute too,
       whatever muted the slot before, so the late header is dropped. The
       context checker asserts that no fill beat reaches an entry after a
       save wrote it.
     - context checker, context manager unit test (random traffic, the case
       is not forced)
   * - DR-157
     - The plan's checker assertion that a FLOW_START stream has no error
       would fire on a job without an entry.
     - minor
     - That assertion was not added. The new assertions are that a late
       header's release has the decrement port alone and that an entry waits
       for a release only while it fills.
     - ``ctx_no_victim``, context manager unit test
   * - DR-158
     - A block built from the lane's tags and the manager's pulse would add a
       path from the lane into the DMA's read pick and walker enables.
     - minor
     - The block was dropped (DR-152). The lane's hold is a flop, and the
       DMA's new term compares its own in-flight count. Not synthesized.
     - none
   * - DR-159
     - Ordering and collisions said a late context read is dropped, and the
       slot section said a restart releases the old reference at once.
     - minor
     - Both passages now name the late header's release.
     - not a test
   * - DR-160
     - The first-job test returned read data in issue order. Run with bursts
       of other IDs returned in any order, a first job of 321 bytes completed
       117 cycles after its last beat: the memory returned its lane's earlier
       bursts about 100 cycles late, just ahead of its last read's beat.
     - serious
     - A job's last read also waits until at most six beats of its lane are
       requested and not yet returned. A lane's reads share one ID, so they
       cannot overtake each other.
     - ``perf_latency_first``, which returns ready bursts of different IDs
       in any order (passes: first jobs 69 cycles worst, every job 75).
       ``perf_scan`` 15.05 bytes per cycle, 15.06 without this rule.
   * - DR-161
     - A drop committed before its entry's header landed marked the header
       landed, so the flow's next job read the bank's stale header (another
       flow's bytes, with ``valid`` cleared) before the fill wrote the old
       header there.
     - minor
     - Only a write marks the header landed at an early commit. After a drop
       the next job's stream waits for the header to land.
     - context manager unit test (failed once on this case, passes)
   * - DR-170
     - Running seven positions ahead leaves the case of 94 clipped entries
       in 256 bytes, context cached, where it was. The verifier sends eight
       events per position for 12 positions, two cycles a position, and
       after the last event the tracker still applies 67 positions of '.' at
       four a cycle, 17 cycles that no run-ahead takes back.
     - serious
     - Not mended. Only a catch-up above the scan's rate helps, two class
       beats a cycle on a two-beat port from the lane, with advances of
       eight positions through the class history, the table's free test and
       stages C and D, which was not attempted. At most about 8 of the 17
       cycles come back that way.
     - ``perf_latency_save`` (passes: 94 entries clipped to nothing in 256
       bytes, context cached, '.' 4 before the last byte, 32, 87 and 90
       cycles at seeds 1 to 3)
   * - DR-171
     - A slack of 12 positions in the free test is not needed and holds
       entries four positions longer than the interface specification
       allows, so ``held_empty_table``'s second group 76 positions after the
       '.' would set OVERFLOW. The horizon and failing-byte tests read the
       applied position, at most e + 7 for an end e in stages B and C.
     - moderate
     - ``SLACK`` stays 8 and the history searches stay at 76 ages. Only the
       bitmap test reads the position after the advance under way (e + 11),
       so the bitmap grows to 76 bits. The tracker's checker asserts the
       applied position at most ``SLACK`` past every end in stages B and C,
       the processed position at most 12 past it in stage C, and ends
       forwarded to stage C younger than 16.
     - tracker unit test and ``held_empty_table`` unchanged (pass), mutant
       M70
   * - DR-172
     - A bitmap entry was freed only when its newest end passed the bitmap's
       last bit, whatever its horizon, so 48 entries of horizon 5 held their
       places for 72 positions against the specified horizon plus 8.
     - moderate
     - A bitmap entry is also freed by the horizon test of the other forms,
       which the bounds of DR-171 make safe. The bitmap's own test stays
       for the width.
     - ``held_empty_table``, third case (bitmap links of horizon 5 to 6, a
       second group 40 letters later, clean; passes), mutant M71
   * - DR-173
     - The plan's new sentence on how long an end can find an entry in use
       added the run-ahead to the freeing distance, although that figure
       follows from how far the applied position trails a new end.
     - minor
     - With the free test unchanged the specified rule and its figures stay
       as they were.
     - not a test
   * - DR-174
     - A job queued behind a job with entries on the same lane is reported
       only when the save unit takes it, after the job before's tracker work
       and its whole save stream (DR-136).
     - moderate
     - Mended with DR-136. The tracker's done is taken in the cycle it is
       shown, so the hand-off never waited for the save unit. Only the
       report did, and it now goes ahead of the save.
     - ``perf_latency_save`` (passes)
   * - DR-175
     - The cases with the context not cached still miss 96, and they are
       left to the context and pacing side, whose figures do not cover them.
     - moderate
     - Not mended here. Their lane started scanning about 25 cycles after
       the payload because the context landed late (DR-137), which the
       pacing holds of DR-152 mend.
     - ``perf_latency_save`` (passes: context not cached 79 cycles worst in
       the full build at seed 1, 91 at seeds 2 and 3)
   * - DR-176
     - The interval proof lets the applied position run at most ``AHEAD``
       past an end at its insert, while stage D inserts with the history
       applied up to ``AHEAD`` + 8 past it, 15 with a run-ahead of 7.
     - minor
     - Kept as a stated limit of the proof: it covers a lag of up to 7 at an
       insert. The unit test and the checker cover the rest.
     - ``make formal-interval`` (passes at its bounds)
   * - DR-177
     - A scheduler that ran one position less would pass every latency test,
       because no test checks the tracker's rate.
     - minor
     - A tracker unit case puts an end at the first byte of every beat, with
       events and watermark ahead, and requires one class beat a cycle (48
       beats advanced over 48 cycles).
     - tracker unit test (passes), mutant M72
   * - DR-178
     - The plan's file list left out files that its larger slack made stale.
     - minor
     - With ``SLACK`` unchanged only the run-ahead and the bitmap's width
       changed in the documents.
     - not a test
   * - DR-180
     - With the job ends refused for a long stretch, a second report taken
       ahead could overwrite one not yet accepted, and a save whose job was
       reported ahead could end with that report still waiting, so the lane
       showed idle with a job unreported.
     - serious
     - A report is taken ahead only while the register is empty, and a save
       whose job was reported ahead leaves its last state only once that
       report is taken. The save checker asserts that the register is never
       loaded while it is valid and that every save ends with its job
       reported.
     - lane unit test, with job ends now and then refused for 60 to 120
       cycles (passes, 2 reports ahead, 1 of them still waiting at its
       save's take), mutants M74 and M75
   * - DR-181
     - A job that does not fit, for example 25 restored entries and one new
       one, is not reported ahead. It waits for the whole save of the job
       before and then 5 cycles for its own dropped flag, about 6 cycles
       more than a fitting job did before DR-136 was mended.
     - moderate
     - Not mended. Its dropped flag needs a second count of the job's live
       entries at its tracker done, from the kept class history, because
       the save's scan and its port on that history are in use by the job
       before. That count was not built or synthesized. Known issue.
     - reasoned only; no test queues a job that does not fit behind a save,
       so no mutant of the fit term of the report ahead was added
   * - DR-182
     - The plan's figures were not measured, and a mutant that disables the
       report ahead would pass every test that runs one job at a time.
     - moderate
     - ``perf_latency_save`` queues a job of 64, 128 or 256 bytes of '.' on
       every lane behind a 256-byte job whose 25 literals follow 106 '.'
       and asserts 96 for both. The held job's tracker lag is therefore in
       the figure. Mutant M73 disables the report ahead and is killed by
       that test. Queued jobs with FLOW_END or a discarded context were not
       added.
     - ``perf_latency_save`` (passes), mutant M73
   * - DR-183
     - The plan's file list left out text that the change makes stale: the
       save paragraph of the architecture, the README's known issue and the
       rows DR-136 and DR-174, whose reason named a tracker hand-off that
       never waited for the save unit.
     - minor
     - All four were rewritten.
     - not a test
