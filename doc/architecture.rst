Pupuke-DPI microarchitecture
============================

This guide describes how the engine is built: its units, what passes between
them and the rules each connection follows. The externally visible behaviour
is in the interface specification, which this guide never overrides. Every
size is a parameter of ``ppk_pkg``, and every connection between units is a
packed struct of that package.

Matching follows dictionary factoring, as in "The optimization approach of a
NFA pattern matching circuit using compact circuit and delay FlipFlops by
dictionary approach". Each literal of a ruleset is detected once per
position, by the prefilter and verifier for exact literals, by the decoder
for one-byte literals and by the approximate matcher for approximate ones.
Each detection fans out to the component records that use the literal, and
every record becomes one event for the lane's tracker, which checks gaps,
byte classes and anchors and reports rule matches.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ppk_csr``
     - AXI4-Lite target, every register, doorbells, command pulses,
       performance counters
   * - ``ppk_irq``
     - completion pending bits, coalescing, the eight lines
   * - ``ppk_ring_fetch``, ``ppk_desc_check``
     - weighted round-robin descriptor fetch, descriptor checks, slot
       references at the check
   * - ``ppk_dispatch``, ``ppk_dispatch_window``
     - eight-entry windows per ring, flow-busy table, completion entry
       reservation, lane choice, job tags
   * - ``ppk_axi_mgr``
     - read and write arbitration among the clients, AXI IDs, write
       buffering, data beats by client
   * - ``ppk_dma``
     - payload reads per lane within the run-ahead limit, pacing of each
       job's last read, error status
   * - ``ppk_ctx_mgr``, ``ppk_ctx_table``, ``ppk_ctx_lookup``,
       ``ppk_ctx_commit``, ``ppk_ctx_cmd``, ``ppk_ctx_pick``,
       ``ppk_ctx_banks``, ``ppk_ctx_fill``, ``ppk_ctx_load``,
       ``ppk_ctx_save``, ``ppk_ctx_wb``
     - 64-entry context cache, fills, write-backs, lane load and save
       streams, context commands, context slot references
   * - ``ppk_rsm``, ``ppk_rsm_slots``, ``ppk_rsm_load``, ``ppk_rsm_fill``
     - slot states, epochs, reference counts, image load, resident lane
       tables, lane bank fills
   * - ``ppk_lane``, ``ppk_lane_ctrl``, ``ppk_lane_ctx``,
       ``ppk_lane_input``, ``ppk_lane_scan``, ``ppk_history``,
       ``ppk_decode``, ``ppk_prefilter``, ``ppk_lane_cand``,
       ``ppk_lane_save``
     - one lane: job queue and table banks, context decisions, aligner and
       trimmer, decoder and prefilter banks, history window, candidate
       stream, job end and context save
   * - ``ppk_approx``
     - distance-one matcher of a lane, instantiated by ``ppk_lane``
   * - ``ppk_verify``, ``ppk_verify_lane``, ``ppk_verify_read``,
       ``ppk_lit_store``, ``ppk_store_xbar``, ``ppk_fanout``
     - shared verifier with one in-order pipeline per lane, banked literal
       and rule stores, fanout to component events
   * - ``ppk_track`` and ``ppk_track_*``
     - a lane's tracker: entries, gap forms, class tests, anchors, matches
       in end-offset order, entry save and restore
   * - ``ppk_result``, ``ppk_result_lane``
     - per-job result packing, match limit, completion records, releases

The tracker of each lane is instantiated by ``ppk_top`` beside its lane, not
inside it. ``ppk_top`` also holds the reset synchronizer, the error address
priority and the sums of the per-lane performance events. The cycle budget
is enforced by the lane's input stage.

Shared primitives sit in ``rtl/prim``: ``ppk_fifo``, ``ppk_skid``,
``ppk_rr_arb``, ``ppk_wrr_arb``, ``ppk_ram_sp``, ``ppk_ram_1r1w`` and
``ppk_reset_sync``. The RAM wrappers map an array of more than 4,096 bits to
ASAP7 macros when ``PPK_SRAM_MACROS`` is defined (synthesis) and to a plain
array otherwise. Both have a registered read with one cycle of latency.
Each takes its macro from its own table in ``ppk_macro_pkg``, choosing the
one that leaves the fewest unused bits, then the least area, then the
fewest tiles.

Conventions
-----------

Every connection is a valid and ready handshake unless stated. A valid, once
high, stays high with its data stable until ready is high. A ready never
depends on the valid of the same connection. Signals are named
``source_destination_meaning``; ``all`` stands for a broadcast. Job tags
(``TAG_W`` bits) name a job from dispatch until its completion record is
issued, so every unit that keeps per-job state indexes it by tag.

Dispatch fork
~~~~~~~~~~~~~

``dispatch_all_job`` goes to a lane, the DMA, the context manager and the
result writer at once. A valid job transfers when the chosen lane's
``lane_dispatch_job_ready``, ``dma_dispatch_job_ready``,
``ctx_dispatch_load_ready`` and ``result_dispatch_job_ready`` are all high;
the dispatcher raises the four valids together in that cycle only. A
malformed job goes to the result writer alone. The lane index is
``dispatch_all_job.lane`` and the tag ``dispatch_all_job.tag``.

Job completion and release
~~~~~~~~~~~~~~~~~~~~~~~~~~

A lane job ends in two branches that run in parallel once the tracker is
done:

1. The tracker has processed every position of the job and every match it
   found has been accepted by the result writer; it then raises
   ``track_lane_done`` with its flags (RETRIGGER, OVERFLOW).
2. The lane raises ``lane_result_done`` with the final status flags, bytes
   scanned and the overlap mismatch count. The result writer flushes the
   job's last results and writes the completion record on the job's write
   tag. When the record's write response returns it raises
   ``result_irq_cpl``.
3. At the same time the lane saves the context (``lane_ctx_save_req`` and
   beats), waits for ``ctx_lane_save_done`` and then pulses
   ``lane_result_saved`` with the job's tag.
4. Once the record's write request has been accepted and the save reported,
   the result writer raises ``result_dispatch_release`` (the dispatcher
   frees the tag and the flow) and ``result_rsm_ref_dec`` (the job's slot
   reference) together.

The flow stays busy until step 4, so the next job of the flow reads the
saved context. The slot reference is kept until the save is taken, so the
context manager's ``ctx_rsm_ref_inc`` at the commit always comes before the
job's decrement and a draining slot cannot reach zero while a save for it is
pending. A malformed job takes only the record of step 2. A lane frees its
queue place after steps 2 and 3, so ``lane_dispatch_job_ready`` counts
queued and running jobs up to ``LANE_QUEUE``. Until the lanes report the
save apart, ``ppk_top`` takes the acceptance of ``lane_result_done``, which
the lane raises after the save, as the save report.

Manager port clients
~~~~~~~~~~~~~~~~~~~~

A read client sends ``ppk_rd_req_t`` (address, ``len`` as AXI beats minus
one, client tag) and receives ``ppk_rd_resp_t`` beats, which
``ppk_axi_mgr`` returns on the shared ``axi_client_rd_resp`` bus with one
valid per client. Requests with the same client tag return in request order.
The AXI ID is {client index, client tag}. A write client sends
``ppk_wr_req_t`` and then exactly ``len`` + 1 ``ppk_wr_data_t`` beats; the
manager issues the AXI address only once all of them are buffered, and
returns ``ppk_wr_resp_t`` on the shared ``axi_client_wr_resp`` bus. Writes of
one client tag are issued in request order on one AXI ID. Clients: ring fetch,
DMA, context manager and ruleset manager read; context manager and result
writer write. Every client must accept its response beats without waiting on
anything else of the manager port.

Payload
~~~~~~~

For each dispatched lane job the DMA sends that lane its payload as
``ppk_payload_t`` beats in stream order: ``data`` holds bytes ``first`` to
``first + count − 1`` of the beat, and the job's final beat has ``last``.
After a read error the DMA sends one beat with ``error`` and ``last`` and no
bytes, drops the job's remaining read data itself and issues no more reads
for the job. ``lane_dma_abort`` (a pulse, for the lane's running job) asks the
DMA to stop the job; it then ends the job's beat stream with an empty
``last`` beat. Every job's beat stream ends with exactly one ``last`` beat.
The lane pulses ``lane_dma_beat_consumed`` for each beat it removes from its
input buffer. The DMA keeps, per lane, the beats requested but not yet
consumed at or below both the input buffer size (64 beats) and ``RUN_AHEAD``
/ 32, so ``lane_dma_payload_ready`` is high whenever a beat arrives.

Contexts
~~~~~~~~

On ``dispatch_ctx_load_valid`` the context manager looks the flow up, reads
it on a miss and sends the lane ``ppk_ctx_beat_t`` beats tagged with the job:
beat 0 (the header) first, then tail, class failure and entry beats by
index, ``last`` on the final one. It clears the header's ``valid`` when the
job has FLOW_START, the context is not valid or its generation differs, and
then sends the header alone. A failed read sends the header alone with
``error``, and so does a miss that finds no entry it could ever evict. The
cache entry stays pinned until the job's save is committed.

The lane saves with ``lane_ctx_save_req`` (tag, flow, kind) followed, for
kind ``SAVE_WRITE``, by the context beats in any order with the header last
(``last``). ``SAVE_DISCARD`` (after a context read error) sends no beats and
leaves the entry as it was. A job that got no entry can only discard, and
its save touches no entry. ``SAVE_DROP`` (FLOW_END) sends no beats and
invalidates the context. The context manager pulses ``ctx_lane_save_done``
one cycle after the save has been committed to the cache. At the commit it
compares the old header with the new one and sends ``ctx_rsm_ref_dec`` for
the old slot and ``ctx_rsm_ref_inc`` for the new one where the slot numbers
differ or the liveness changes (valid and of the current generation). An
INVALIDATE that finds a live context sends ``ctx_rsm_ref_dec`` as well.

Lane, verifier and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

Job tags are reused once a job completes, so every ordering rule below holds
within a job, and a job begins at its dispatch, not at a change of tag. A
finished job's watermark can stay visible until the lane starts its next job,
so a receiver ignores a tag's watermark after that job ends until the value
changes.

A lane sends the verifier one ``ppk_cand_t`` per cycle at most, in
non-decreasing position order within a job: prefilter candidates with their
bucket mask, one-byte literal hits with their decoder fanout, and
approximate hits with their fanout, length and length mask (bit 0 for length
L − 1, bit 1 for L, bit 2 for L + 1). ``lane_verify_watermark`` says every
item of the job below ``pos`` has been sent. The verifier reads history with
``verify_lane_hist_valid`` and ``verify_lane_hist_pos`` and receives in the
next cycle the 64 bytes ending at that position in
``lane_verify_hist_data`` (the byte at the position in bits [511:504]) and
the same bytes folded by the decoder in ``lane_verify_hist_folded``, so the
verifier hashes and compares nocase literals without a fold table of its
own. Bytes before the flow's restart point read as zero in both, and
``lane_verify_hist_len`` gives the number of bytes, 0 to 64, that end at the
position and lie after the restart point. The verifier confirms an indexed
literal only when its length is at most that number, so no literal matches
across a restart point, even one made of zero bytes.
While ``verify_lane_hold_valid`` is high, the lane keeps every byte at or
after ``verify_lane_hold_pos − 63`` in its history window and stalls instead
of overwriting one.

The verifier sends each lane's tracker up to ``EVENTS_PER_CYCLE`` events of
one end position per cycle, in non-decreasing end position, all taken when
``track_verify_event_ready`` is high, and ``verify_track_watermark`` once all
events below its position are sent. The tracker processes a position only
when the watermark is past it.

The lane tells the tracker of each job with ``lane_track_job`` (``start``
CLEAR drops the flow's entries, KEEP keeps those restored from the context)
before its first class beat, forwards the context's class failure and entry
beats (index 3 and up) on ``lane_track_ctx``, and sends the class bits of
every scanned position on ``lane_track_class``, with ``last`` on the job's
final beat (which may have no valid byte). On
``lane_track_save_req`` the tracker streams its class failure and entry
beats on ``track_lane_save``, ``last`` on the final one, with the entry count
and a dropped flag (more entries than ``CTX_MAX_ENTRIES``).

For the lane's state counters only, the verifier raises
``verify_lane_event_wait`` for a cycle in which the lane's events wait for
the tracker's event FIFO, or are taken right after such a cycle. The tracker
raises ``track_lane_mark_wait`` for a cycle in which its oldest class beat
waits for the verifier's watermark and for nothing else, and keeps the
value through a cycle in which it takes a beat. Both signals are registered,
so they describe the cycle before.

Register block and interrupts
-----------------------------

``ppk_csr`` keeps every register in flops. The write address and data are
held in their own registers, in either order, and the write is performed
once both are held and no response is pending, with the response in the
next cycle. A read returns its data two cycles after its address is
accepted. All readies are gated with the synchronized reset.

Address bits [15:12] select the group (global, job ring, completion ring,
slot), bits [9:6] the ring or slot and bits [5:2] the register. Writes with
side effects leave as one-cycle pulses: ring ``clear`` (base or size of a
job ring, which also zeroes the tail), ``resume`` (``JR_ERROR``),
``csr_all_cring_clear`` (base or size of a completion ring),
``csr_rsm_slot_cmd`` (``SL_CMD``, carrying a copy of the slot's image and
region registers), ``csr_ctx_cmd`` (dropped while ``STATUS.CTX_BUSY`` is
set) and ``csr_irq_cring_clear``.

``LANE_PERF`` counts the state code that each lane reports on
``lane_csr_state``, registered once, in the cycles that counter 0 counts, so
the nine counters of a lane add up to counter 0. ``CHAN_PERF`` counts the
beat strobes of ``axi_csr_chan_beat``, which the AXI manager raises one cycle
after each accepted data beat, by client. A write to a counter clears it
after the adder, so the event of that cycle is kept.

``RUN_AHEAD`` is handed to the DMA rounded down to 32 bytes and raised to
256. A new error event wins over a W1C clear of the same ``ERR_STATUS`` bit,
and ``ERR_ADDR`` is loaded only when the status goes from zero to non-zero.
When several units fail in one cycle, ``ppk_top`` passes the address of the
result writer first, then the context manager, the ruleset manager and the
ring fetch.

Every source reports an address inside the access that failed, as listed
below. A write receives one response per burst, and a write error gives the
start of the burst. Payload read errors set no ``ERR_STATUS`` bit and leave
``ERR_ADDR`` alone.

.. list-table::
   :header-rows: 1

   * - ``ERR_STATUS`` bit
     - Unit
     - Address reported
   * - 0, descriptor read
     - ring fetch
     - start of the failed burst (ring base plus 64 × head)
   * - 1, completion write
     - result writer
     - the record
   * - 2, result write
     - result writer
     - start of the failed burst
   * - 3, context read
     - context manager
     - first beat of the fill with an error
   * - 4, context write
     - context manager
     - start of the first failed burst of the write-back
   * - 5, slot load
     - ruleset manager
     - first beat of the load with an error

The performance events of the units are registered once before
they are added, so every counter lags its event by one cycle. Each counter is
a saturating 32-bit adder that takes up to 255 per cycle. Counter 0 counts
only while ``STATUS.ENABLED`` is set, and counter 11 keeps the largest switch
time that any lane reports.

``ppk_irq`` keeps, per completion ring, the number of records not yet
signalled (8 bits) and a 16-bit timer that runs while that number is not
zero. The pending bit is set when ``result_irq_cpl`` brings the count to
``CR_CTRL`` [15:8] or when the timer reaches ``CR_CTRL`` [31:16], and both
restart. The pending and mask bits of every ring, and the masked error
status, are combined onto the line that ``CR_CTRL`` or ``ERR_LINE`` names,
and ``irq`` is registered. Note that the clear pulse reaches the pending
bits one cycle after the register write is performed.

Ring fetch and descriptor check
-------------------------------

``ppk_ring_fetch`` keeps per ring, in flops, the head, the fetch index, the
number of free window places (its credit, eight after reset), the stopped
and drain flags, the bursts in flight and the beat count of the burst being
received. One cycle ahead of selection it works out each ring's next burst,
the least of four descriptors, the descriptors left to the next 256-byte
boundary (the ring base need not be aligned), the descriptors available up
to the tail, those left before the ring wraps and the ring's credit. A ring
requests when that length is not zero and the ring is enabled, not stopped,
not draining and not being cleared.

``ppk_wrr_arb`` chooses among the requesting rings, staying on a ring for as
many grants in a row as its ``JR_CTRL`` weight. A burst is selected at most
every other cycle, so the plan has always seen the previous selection, and
only while fewer than 16 bursts are open. The selection is registered and
turned into a read request on the next cycle, with the ring number as the
client tag, so a ring's bursts return in order on one AXI ID.

The fetch takes every response beat, because the credits keep a place for
every selected descriptor. Beats land in two ``ppk_ram_1r1w`` arrays of
128 × 256 bits, one for the first and one for the second half of each
descriptor, addressed by {ring, window place}. A burst without an error
advances ``JR_HEAD`` by its length when its last beat arrives and joins a
16-entry queue of completed bursts. A burst with any error response stops
the ring and sets ``JR_ERROR.STOPPED``. The ring's later bursts are then
dropped as they return and give their credit back, and once none is in
flight the fetch index is rewound to the head, so ``resume`` fetches again
from ``JR_HEAD``. The failing address (ring base plus 64 × head) reaches the
register block two cycles after the last beat.

The queue is read out one descriptor per cycle, both halves at once, into
``ppk_desc_check``. Its first stage checks the flow ID range and the segment
use and sums the lengths into 18 bits. Its second stage checks the offset
against 2^32, reads the slot's state and epoch from ``rsm_all_slot_status``,
takes the first failing reason in the order of the interface specification
and builds the ``ppk_job_t``. ``ring_rsm_ref_inc`` pulses in the cycle the
slot state is sampled, so a RETIRE in that cycle either sees the reference
or the descriptor fails with SLOT. The dispatcher takes every descriptor,
and a window place returns to the ring's credit when the dispatcher picks
its job.

Dispatcher
----------

Each ring has a ``ppk_dispatch_window`` of eight places held in flops. A
place keeps the flow, the malformed flag, a busy flag, a mask of the older
valid places and a mask of the places of the same flow that were present at
insertion. A descriptor is inserted into the lowest free place, and its body
(576 bits with padding) is written into one ``ppk_ram_1r1w`` of 128 entries
addressed by {ring, place}. The window therefore compares only flows.

A place is eligible when it is not busy, no older place of its flow is still
in the window, its completion ring has an entry free to reserve and, unless
it is malformed, some lane is ready. The oldest eligible place, found with
the age masks, is registered as the ring's candidate. The busy flag is set
at insertion when a job tag holds the flow, set on every place of a flow
when a job of that flow is picked and cleared when ``result_dispatch_release``
frees the flow.

Each pick takes one ring by ``ppk_wrr_arb`` with the ``JR_CTRL`` weights and
needs a free job tag. The tag table (16 tags in flops, each with busy flag,
flow, lane and lane-job flag) is the flow-busy table. A pick allocates the
lowest free tag, reserves the completion ring entry (the ring is full when
the reserved entries ahead of ``CR_HEAD`` reach the ring size minus one),
pops the window place and reads the body. Sixteen tags cover the eight lane
queue places, the jobs between the pick and the fork and the jobs whose
record or save is still pending. At the sustained scan rate with 1,500-byte
jobs a tag is held for about 830 cycles (a queued job, its scan and its end)
at 0.0093 jobs per cycle, so about eight are in use on average.

The dispatcher picks one job per cycle. A candidate is registered one cycle
before it is picked, so it cannot have seen the pick of the cycle before.
Three measures cover that cycle. A ring whose candidate has the flow picked
in the previous cycle does not request. The flows are compared folded to 10
bits (the upper half XOR the lower), from a register of their own, so a
false match only holds a ring back for one cycle. In the pick cycle the window leaves
the picked place out of its next candidate, and a younger place of the same
flow is still held by its same-flow mask. The completion ring's room is
computed for one and for two more entries, and the window of the picked ring
uses the second.

The body is read in the cycle after the pick and enters a two-entry
``ppk_skid``, whose head is the job stage where the fork described under
"Dispatch fork" takes place. A pick needs the read stage empty or the skid's
registered ready high, so no fork ready reaches the pick or the windows. A
malformed job forks in the cycle it reaches the job stage. A lane job also
needs the context manager, which takes a lookup only while its lookup stage
is empty, so lane jobs fork at most one every two to three cycles. That is
far above the 0.0093 jobs per cycle that the sustained scan rate needs with
1,500-byte jobs.

The lane is chosen among the ready lanes. A lane whose two table banks hold
or are filling the job's slot comes first, then the lane with the fewest jobs
between dispatch and release, then the lowest index. A malformed job needs
only the result writer.

AXI manager
-----------

``ppk_axi_mgr`` registers each read client's request in a ``ppk_skid`` and
grants one per cycle by round-robin. The AR channel is registered, with the
ID {client index (2 bits), client tag (4 bits)}, ``arsize`` 5, INCR bursts,
``arcache`` 4'b0011 and ``arprot`` 0. The manager never splits a burst, so
every client sizes its reads to stay within a 256-byte block. Read data goes
through a ``ppk_skid`` and is routed by the ID's client bits, one beat per
cycle. ``axi_csr_chan_beat`` (``ppk_chan_beat_t``) marks, one cycle after
the handshake on the memory port, the client of each accepted R beat (by
its ID) and of each accepted W beat (by the issue order). Bit k of the
struct is counted by ``CHAN_PERF[k]``. A client that stalls its beats stalls every read client, which is why
every client must accept its beats without waiting on the manager port.

Each write client has a request FIFO of four and a data FIFO of 16 beats
(two full bursts), and a counter of bursts whose last beat is buffered. A
request is eligible only when its whole burst is in, and the two write
clients are granted round-robin. A small FIFO records the client of every
issued AW, so W beats leave in address order, and the B channel is routed
like the R channel. Both channels sustain one 32-byte beat per cycle.

The client tags are the ring number (ring fetch), the lane (DMA), the fill
or write-back slot (context manager), zero (ruleset manager) and the job tag
(result writer).

Payload DMA
-----------

``ppk_dma`` has, per lane, a job FIFO of ``LANE_QUEUE`` entries holding the
segments and a sequence number, an open-job FIFO of four entries for jobs
whose last beat has not been sent, a segment walker, a read info ring of 16
entries and an output register toward the lane. The walker cuts each
segment at 256-byte boundaries and keeps one candidate read (the 32-byte
aligned address, the first and last byte used and the beat count).

One read is issued per cycle, chosen by round-robin among the lanes whose
candidate fits in the lane's reservation, whose info ring has room, and
while fewer than 32 reads are outstanding in all. The reservation counts the
beats requested, plus injected beats, less the beats consumed by the lane
and the beats dropped. Its limit is ``RUN_AHEAD`` / 32 clamped to 8 to 64
beats.

The last beat of a job is read on its own, and that read is paced so that
it arrives when the lane has little left to scan. It is issued only when
the reservation plus that beat is at most two more than the beats the lane
consumed in the last 176 cycles (11 buckets of 16 cycles, about one read
latency at 180 cycles of memory latency), or than 14 when the lane consumed
fewer. The lane then holds one to two beats when the last one arrives,
whatever its scan rate. Every other read is limited by the reservation
alone. The reads of the lane's next job wait behind the held read, but
while it is held the lane has about one read latency of payload ahead of
it. At a lower memory latency the window overestimates what the lane
consumes while the read is in flight, so the last read leaves earlier and
more beats wait when it arrives. The lane number is the client tag, so each lane's reads return in
issue order and the info ring tells which read each beat belongs to. Each
returned beat is shaped into a ``ppk_payload_t`` with ``first`` and
``count`` from the read's byte range and ``last`` on the final beat of the
job's final read.

An error response turns the beat into an empty beat with ``error`` and
``last``, marks the job's later reads in the info ring as dropped (their
beats are discarded on return and their reservation given back) and stops
the walker for that job. ``lane_dma_abort`` stops a job in the same way and
injects an empty ``last`` beat once the reservation allows it. An abort
that arrives after the job's last beat has been sent is ignored.

Context manager
---------------

The cache keeps, per entry in flops of ``ppk_ctx_table``, the flow tag and
the state flags present, pinned, dirty, filling, fill error, write-back
busy, write-back reading and saving, plus the header fields it needs
(valid, generation match, slot, number of entry beats) and an 8-bit age.
The data sits in ``ppk_ctx_banks``, eight single-port banks of 256 × 256
bits. Beat i of entry e is in bank i mod 8 at row {e, i / 8}, so a stream
of consecutive beats visits every bank in turn. Each bank serves the fill port outright and
shares its remaining ports (four save, four load, one write-back) by
round-robin.

A lookup is accepted when the lookup stage (``ppk_ctx_lookup``) is free.
The flow is compared with all 64 tags and the result registered, and the decision is taken in
the next cycle, so the manager takes a new load about every three cycles.
On a hit the entry is pinned and a load stream is queued for the lane. On a
miss ``ppk_ctx_pick`` offers a victim among the entries that are not
pinned, dirty, filling, saving or under write-back, preferring an empty
entry and then the highest age. The picker is a two-stage tree over eight
groups of eight, so its choice is two cycles old and is checked again
before use. Every age counts up, saturating, on each lookup and restarts
when the entry is used. A miss with no usable victim waits in the lookup
stage until one appears, unless every entry is pinned or is dirty (or
under write-back) after a failed write-back. The job then gets the header
alone with ``error`` without an entry, as after a failed read, and no
context read error is reported, because no read failed.

``ppk_ctx_fill`` has four fill slots. Each issues the context's four
256-byte reads back to back (client tag = fill slot) and writes every beat
into the banks as it returns. A slot keeps the index of its first beat with
an error response, and the fill reports that beat's address. Fill and
write-back slots keep the flow, not the address, and add the registered
``CTX_BASE`` when the request is formed,
so that no address adder follows the victim or write-back pick. The header is captured as it passes, and the
entry's header state is loaded when the 32nd beat arrives. A whole context
is always read, so an uncached switch costs one read latency.

Each lane has a stream FIFO of ``LANE_QUEUE`` entries in dispatch order and
a ``ppk_ctx_load`` that starts once the entry's fill has landed. It reads
the beats in index order into a three-entry output FIFO, sending only the
header for a job that starts empty or after a fill error, and otherwise the
header, tail, class failures and the saved entries. Each lane also has a
``ppk_ctx_save`` with a two-beat FIFO. It writes the beats into the entry
named by the job's tag as they arrive, waits while a write-back is still
reading that entry, and commits once the header is in. Commits are granted
in ``ppk_ctx_commit``, one per cycle by round-robin because the reference
ports are single. A commit updates the header state, sets the entry dirty
and unpins it.

``ppk_ctx_wb`` reads one entry at a time, sending only the beats in use
(the header alone for an invalid context), into a four-beat data FIFO and
issues a write request for every 256-byte burst as its first beat is read.
Eight write-back slots wait for responses (client tag = slot). A slot
counts the responses of its bursts and keeps the index of the first one
that failed, and the write-back reports that burst's address. The entry
stays present and can be hit while its write-back is in flight, so a miss
never reads an older copy from memory. Dirty is cleared at the start and set
again by an error response or a later save. The write-back chooses, in
order, the target of an INVALIDATE, an entry of a running FLUSH, and, when
more than 48 entries are dirty, the oldest dirty entry among those whose
last write-back did not fail, else the oldest dirty entry. A failed entry
is thereby retried only after every other dirty entry has been tried.

Commands run in ``ppk_ctx_cmd``. FLUSH marks every entry that is dirty, or
becomes dirty in that cycle, and completes when all of them have been
written back. INVALIDATE looks the
flow up. A hit on an idle entry clears its header valid, sets it dirty,
releases its slot reference and writes the header back. A hit on a pinned,
filling or saving entry waits and looks up again. A miss fills the context
first and then looks up again. While the command runs, loads of that flow
are held back.

Ruleset manager
---------------

``ppk_rsm_slots`` holds each slot's state, epoch, 32-bit reference count and
last error in flops. Up to two increments (ring fetch, context manager) and
two decrements (context manager, result writer) are applied per slot per
cycle, saturating at both ends, and a DRAINING slot becomes FREE in the cycle
its count reaches zero with no increment arriving. A LOAD on a FREE slot
moves it to LOADING and joins an eight-entry queue, with its regions
captured, and loads run one at a time.

``ppk_rsm_load`` first checks that the length is a multiple of 32 and lies
between the smallest and the largest image, and fails with BAD_LENGTH
without a read otherwise. It then reads the header and checks, in this
order, magic and version, the counts, the total length, the region fit and
the overlap with every other slot that is not FREE. A passing image has its
320 resident table words written (zero past its approximate literals),
then its literal and rule store words, and the slot becomes ACTIVE with its
epoch increased. After an error the loader drains the outstanding read data
before it reports.

Reads are bursts of up to eight beats within a 256-byte block, issued
against the credit of a 64-beat ``ppk_ram_1r1w`` buffer, with a two-entry
FIFO behind it to hide the read latency. Besides the counts listed in the
interface specification, a rule word count of zero and a literal word count
below the index size fail with BAD_COUNT. Store writes take bank cycles
that no lane uses.

The resident tables of all slots sit in one single-port RAM of
8 × 320 words of 256 bits (decoder 64, prefilter 128, approximate 128).
Bank fills own its port, and table writes of a load take the remaining
cycles. ``ppk_rsm_fill`` grants one lane's fill request at a time by
round-robin, decided one cycle ahead so that the ready never follows its own
valid. It then reads the 320 words one per cycle and broadcasts each as a
``ppk_table_wr_t`` (bank, table, address, ``last`` on the final word) to that
lane, which cannot refuse it. A bank fill takes about 320 cycles. The
manager also hands the verifier each slot's layout (active, key, literal
base, index size, rule base).

Lane
----

``ppk_lane`` connects the blocks below. Every block is in flops except the
input buffer and the decoder and prefilter tables.

Job queue and table banks
~~~~~~~~~~~~~~~~~~~~~~~~~

``ppk_lane_ctrl`` keeps the two queued jobs with an allocation and a retire
pointer, and two table banks, each with a slot, an epoch and valid and
filling flags. The oldest job without a bank takes a bank that holds or is
filling its slot and epoch, or else a bank that no unfinished job uses and
whose approximate hits have all left the matcher's queue, which it asks
``ppk_rsm_fill`` to fill. The queue check is needed because the matcher reads
a hit's fanout from the bank only when the hit reaches the serializer. A job starts when its context is in
and folded, its bank is valid, the tracker's two-entry job FIFO has room and
the input stage is ready. The tracker gets ``TRACK_CLEAR`` when the context
does not continue, on a gap or on a state reset. The lane also measures the
switch time for ``PERF[11]`` when the next job's context, bank and payload
were ready as the previous job ended.

Every cycle the lane reports one of the nine ``LANE_PERF`` states on
``lane_csr_state`` (``ppk_lane_state_e``), registered twice in the lane, so
the code describes the cycle two before. The second register is there to
meet the tracker's and verifier's hold causes, which arrive registered. The
state is taken in this order:

.. list-table::
   :header-rows: 1

   * - State
     - Condition in the lane
   * - scan
     - the input stage emits at least one payload byte
   * - replay
     - the input stage emits replayed tail bytes
   * - idle
     - no job is queued
   * - verifier, tracker, bank
     - a job runs and its beat is held, as the next table shows
   * - payload
     - a job runs without emitting, or the next job has no payload buffered
   * - context, bank, tracker
     - the next job waits for its context, its bank or room in the tracker's
       job FIFO
   * - end
     - every queued job has been scanned and waits for its tracker or save

A held beat is counted against the first unit in this table that holds it:

.. list-table::
   :header-rows: 1

   * - State
     - The beat is held because
   * - tracker
     - the verifier, the history window or the class FIFO holds it while
       the verifier's events for the lane wait for the tracker's event FIFO
       (``verify_lane_event_wait``)
   * - verifier
     - the candidate queue, the approximate matcher's queue or the history
       window is full, or the class FIFO is full while the tracker waits
       only for the verifier's watermark (``track_lane_mark_wait``)
   * - tracker
     - the class FIFO is full for any other reason
   * - bank
     - a table write to the beat's bank blocks the decoder or prefilter
       lookup

The tracker takes a class beat only once the verifier's watermark has passed
it, so a class FIFO that fills while the verifier is the slower unit counts
as the verifier.

Context load
~~~~~~~~~~~~

``ppk_lane_ctx`` matches each context beat to its queued job by tag. The
job continues the flow when the header is valid, without error, of the
current generation and the job has no FLOW_START. A continuing job scans
from the next expected offset, unless its own offset is above it (GAP, no
tail, tracker cleared). A different slot or epoch sets STATE_RESET and
clears the tracker but keeps the tail, and ``loss_valid`` with the job's
offset below loss_offset + 66,560 sets STATE_LOSS. A context error sets
CTX_ERROR and makes the save a ``SAVE_DISCARD``.

Tail beats 1 and 2 are kept per job. Class failure and entry beats go on to
the tracker through a two-entry FIFO. Once the job's bank holds its slot,
the tail is folded four bytes per cycle through a flop copy of the decoder's
folded values, which takes 16 cycles.

Input buffer, aligner and trimmer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ppk_lane_input`` writes every payload beat into a 64 × 256-bit
``ppk_ram_1r1w`` (2 KiB) and its ``first``, ``count``, ``last`` and
``error`` into flops. Two staging registers hold the current and next beat,
with one read in flight, and the stage presents up to four bytes per cycle,
stitching the end of one beat to the start of the next.

At a job start with a restored tail, the last bytes of the tail are replayed
four per cycle with their outputs suppressed downstream, so the prefilter
and approximate states are rebuilt. The replay is as long as the job's bank
needs, which the approximate matcher reports per bank: 12 bytes (three
cycles) for the prefilter, whose bucket state depends on the last eight
positions and each hash on the byte before, or the bank's longest
approximate literal rounded up to four bytes, at most 32 (eight cycles),
because a match with one inserted byte that ends at the first new byte
starts that many bytes back. Payload
bytes before the scan start are trimmed while the replay runs. Those older
than the tail are skipped a beat at a time, and those within it are compared
four per cycle with the tail and counted as mismatches (16 bits,
saturating). The next job can start in the cycle that the previous one
presents its last bytes.

The stage counts the job's cycles. When ``CYCLE_BUDGET`` is not zero and is
reached, the job ends with an empty last beat, the remaining beats up to the
job's ``last`` are dropped, and ``lane_dma_abort`` pulses if that beat has
not yet arrived.

Decoder and prefilter
~~~~~~~~~~~~~~~~~~~~~

``ppk_lane_scan`` is a two-stage pipeline that takes four bytes per cycle.
The decode stage reads four ``ppk_decode`` entries, one per byte, giving
each byte's classes, folded value and one-byte literal record. The pair
hash of each folded byte and the one before it (zero at a restart) indexes
the prefilter. The shift stage reads four ``ppk_prefilter`` masks and steps
the 16 bucket states over the valid bytes, giving a bucket mask per
position.

A single-port RAM serves one read per cycle, so each table keeps one copy
per byte position in each bank. A write to the bank being scanned blocks the
lookup for that cycle, which only a fill of the active bank could cause.
The decode stage writes the history window, and the scan sends class beats
to the tracker (a four-entry FIFO whose first beat of a job waits until the
tracker holds the job) and beats to the approximate matcher (a four-entry
FIFO). Each shift-stage beat with a bucket fire or a one-byte literal
becomes a candidate group. When any of these sinks is full, the whole
pipeline stalls.

History window
~~~~~~~~~~~~~~

``ppk_history`` keeps 256 bytes of raw and 256 bytes of folded history in
flops, indexed by a 12-bit window index. At a job's first beat the restored
tail is written at the next 32-byte block and the job's offset between
stream position and window index is recorded. A verifier read registers the
nine 8-byte words under the window and aligns them in the next cycle. The
oldest byte still needed is the older of ``verify_lane_hold_pos`` and the
lane's own verifier watermark, less 63, and a write that would reach it
stalls the scan. The window also collects the job's last 64 bytes for the
saved tail.

Candidate stream
~~~~~~~~~~~~~~~~

``ppk_lane_cand`` queues candidate groups in an eight-entry FIFO and sends
one item per cycle, at each position the prefilter item before the one-byte
item. It merges them with the approximate hits by position and sends an
item only when neither source can still produce a lower position, using the
scan progress and the matcher's watermark as bounds. Only the job that the
tracker is working on sends. The lane watermark is the lowest bound, or the
scan end once every source has finished the job. A beat whose four
positions all fire therefore occupies the stream for four to eight cycles.

Job end and context save
~~~~~~~~~~~~~~~~~~~~~~~~

``ppk_lane_save`` takes the oldest job once it is scanned and its tracker
is done. It sends ``lane_track_save_req`` and ``lane_ctx_save_req``
together, forwards the tracker's class failure and entry beats, then the two
tail beats and last the header. For ``SAVE_DISCARD`` and ``SAVE_DROP`` it
consumes the tracker beats without forwarding them. The header carries the
slot, epoch, generation, next expected offset, tail length and entry count,
and sets ``loss_valid`` with the job's last offset when the job has
RETRIGGER, OVERFLOW, DMA_ERROR or BUDGET. Dropped entries add OVERFLOW.
The save unit registers every field of the job it uses, the tail included,
when it takes the job, and the job's queue place is freed in that cycle, so
the next job can be dispatched and its payload and context fetched while the
save runs. The tracker drops the entries of every tag but the job it takes
and the one before it, so a job dispatched into a place freed this way
waits to start until the save has streamed the older job's tracker entries.
The lane sends ``lane_result_done`` as soon as the tracker's last entry beat
has passed, because the dropped flag that adds OVERFLOW is known then, and
sends the tail and header after it. ``ctx_lane_save_done`` is passed to the
result writer as ``lane_result_saved_valid`` with the job's tag. The result
writer keeps the flow busy until it has both, so no job of the flow being
saved is dispatched meanwhile.

Approximate matcher
-------------------

``ppk_approx`` holds two banks of 64 patterns of 32 bytes with their length,
nocase flag and fanout in flops, written by the bank fill. A fill clears the
present flags of its bank, and an info word with a length outside 4 to 32
leaves the literal disabled. The matcher keeps the longest present literal of
each bank, which sets the bank's replay length, and reports a bank as busy
while a beat of it is in stage A or B or in the hit queue. A beat is taken only when the hit queue has
room for every beat in flight.

Stage A runs four bit-parallel steps per cycle for every literal, after
"Design of 8-bit Dedicated Microprocessor for Content Matching in NIDPS",
section 3.2. Each literal keeps four 33-bit state vectors for an exact
prefix, a prefix with one substitution, one with a deleted pattern byte and
one with an inserted byte, and a restart loads the start state. The deletion,
substitution and insertion vectors at bit L give the length mask (L − 1, L,
L + 1) of each position. Stage B registers the masks, and beats with a hit
enter a four-entry queue, the hit test being made on stage B's registers to
keep it off the step chain. A serializer sends one hit per cycle as a
``CAND_APPROX`` candidate, lowest position first and then lowest literal. It
selects the length mask and fanout with the one-hot pick rather than an
encoded index, which keeps an encoder and a 256-way multiplexer off the
path from the queue to the candidate register.
Replayed bytes advance the state but never hit. The watermark is the oldest
position that may still hold an unsent hit.

Verifier and stores
-------------------

``ppk_verify`` holds one ``ppk_verify_lane`` per lane and the stores. A lane
pipeline takes one candidate per cycle and keeps items in order throughout.
From the tail walk on it carries literals, two per cycle, where a literal is
a tail hit of a prefilter candidate, a one-byte or approximate item, or the
single empty literal of a prefilter candidate without hits (it releases the
window and retires the candidate).

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - intake
     - candidate and slot layout registered, a history window allocated for
       a prefilter candidate (eight per lane)
   * - history
     - the 64 raw and folded bytes arrive and are kept in the window
   * - hash
     - one index row per fired length class (buckets 0 to 3, 4 to 7, 8 to
       15) and the row after it, hashed, placed and their banks folded into
       the request register
   * - index read
     - up to six rows on three literal store ports
   * - tail walk
     - entries of the right length whose tail matches, the second row only
       when the first row's entry 0 has ``more``. Two literals a cycle are
       taken from the oldest candidate and, when it has one left, from the
       next, and registered with their word addresses placed
   * - word read
     - up to three literal words per literal, six per pair, on two ports
   * - compare
     - each literal of the pair aligned to end at byte 63 and compared with
       the raw or folded window, and refused when it is longer than the valid
       history. A literal goes on when it is confirmed or is its candidate's
       last
   * - fanout read
     - rule store words of both literals placed in a register, then up to
       five words per literal on three ports
   * - event send
     - four events a cycle from up to six literals of one end position,
       registered for the tracker

One-byte and approximate items skip the index and word reads. Each read
step is a ``ppk_verify_read`` of eight items (six in the fanout). An item
holds its place for at least five cycles, from its push to its pop, so four
places would pass only 0.8 items a cycle, less than the three pairs per
position of the limits need with bank conflicts. As an item enters, its reads go
into one queue per port (read r to port r mod the number of ports), and each
port presents its own queue head from flops and pops it when granted, so one
port can run ahead into younger items while another still serves an older
one. The caller places the address and folds its bank in the register before
the step, so a queue write only packs the reads. An item records which reads
it still waits for, and the returns clear them. Items leave in order once all
their words are in, and an item without reads passes in one cycle.

The walk keeps the two oldest candidates in registers, each with its 24 row
entries and its mask of tail hits. Each cycle it sends the two lowest hits of
the oldest, or its last hit and the first of the next candidate. The event
stage keeps two literal pairs in registers and reads the fanout step's head
as a third, so while an end position has four records left it sees at least
four of them, and it registers the next four records of the position's
literals as one tracker group. A group never mixes end positions, because the
tracker takes one position per cycle. A literal whose records are all sent
retires, and the candidate's last literal frees its place in the 32-entry
flight queue, which holds the position of every item in flight. The lane
watermark is passed on to the tracker once every item taken before it has
left, that is from the flight queue's oldest position. While a candidate is
in the intake or history stage its position is sent as the hold.

The status port ``verify_csr_confirm`` carries one confirmation a cycle,
so the lane keeps the second of a pair in a 32-bit count and pulses it in a
later cycle. The confirm counter of ``PERF`` therefore lags behind the
verifier by the count, and cannot lose a confirmation within 2^32 cycles.

Each store is a ``ppk_store_xbar`` of 64 single-port banks. A word's bank is
the XOR of the 6-bit groups of its address and its row the address above the
low six bits, so the words of one row spread over all banks. Before that,
the word's offset in its slot's region is placed by the image key
(``store_place`` in ``ppk_pkg``): in every whole 64-word block of the region
the low six offset bits are XORed with a keyed mix of the block number (an
add and three 4-bit substitutions), and the last partial block is left as it
is. The placement is a bijection inside the region, so the regions of other
slots are untouched, and without the key the bank of a literal word or a
component record cannot be predicted from its offset. A region of fewer than
64 words has no whole block and is not keyed. The ruleset manager places the
store words it writes, and the verifier places the index rows, literal words
and record words it reads, with the region sizes the ruleset manager passes
in the slot layout. Each bank grants one port by round-robin and serves every
port asking for the same row in that cycle, so lanes that scan the same
content share their reads. The row equality of every pair of port heads is
formed beside the arbiters, and a grant only ANDs the winner with it, which
keeps a row multiplexer and comparator off the grant path. The data returns
two cycles after the grant. Load writes take a bank in a cycle that no port
requests it, and a write that has waited 16 cycles holds the port requests of
its bank off for one cycle, so traffic cannot stall a load.

.. list-table::
   :header-rows: 1

   * - Store
     - Words
     - Banks
     - Read ports
   * - literal (``ppk_lit_store``)
     - 4,096 × 256 bits
     - 64 × 64
     - 20 (five per lane)
   * - rule
     - 16,384 × 256 bits
     - 64 × 256
     - 12 (three per lane)

The lane floor of 0.25 bytes per cycle leaves four cycles per position, and
the ruleset limits hold every stage to three of them. The table gives what
each stage of one lane needs per position at those limits, without bank
conflicts. A position brings one prefilter candidate and d one-byte or
approximate items (1 + d at most 3), n literals are examined (at most 6),
and their bytes and records take w literal words (at most 2), r rule words
(at most 6) and e events (at most 12).

.. list-table::
   :header-rows: 1

   * - Stage
     - Rate
     - Cycles per position
     - At most
   * - intake, history, hash
     - one item per cycle
     - 1 + d
     - 3
   * - index read
     - one item per cycle, three ports
     - the larger of 1 + d and 2 (six rows)
     - 3
   * - tail walk
     - two literals per cycle
     - n over two, rounded up
     - 3
   * - word read
     - one pair per cycle, two ports
     - the larger of n over two and w over two
     - 3
   * - compare
     - one pair per cycle
     - n over two
     - 3
   * - fanout read
     - one pair per cycle, three ports
     - the larger of n over two and r over three
     - 3
   * - event send
     - four events of one position per cycle
     - e over four, rounded up
     - 3
   * - tracker
     - four events per cycle
     - e over four, rounded up
     - 3

Four lanes bring 4 × (6 + 2) = 32 literal store reads and 4 × 6 = 24 rule
store reads per position into 64 banks of each store. The keyed placement
spreads them as if at random, and reads that meet in one bank cost a cycle
each. ``dv/unit/verify/bank_load.py`` computes the load of the busiest bank
for independent, uniform placement:

.. list-table::
   :header-rows: 1

   * - Store
     - Reads per position
     - Busiest bank, expected
     - Busiest above 3
     - Busiest above 4
   * - literal
     - 32
     - 2.72
     - 9.4%
     - 0.8%
   * - rule
     - 24
     - 2.36
     - 3.1%
     - 0.2%

The expected busiest bank fits in three cycles with 0.28 reads to spare on
the literal store, and the fourth cycle of the floor covers a busiest bank of
four. With the former 16 banks the literal store figure was 4.83. Words of one
block never share a bank, so the two rows of a lookup and the words of one
literal do better than the model. Note that the banks of a word are fixed
for an image, so a payload that repeats one position keeps its busiest bank
for the whole job: about 0.8% of read sets put five or more reads in one bank
and hold the lane below the floor, and payload aimed with the key can put all
of them in one bank. Lanes that read the same words in the same cycle share
them, but lanes that run a few cycles apart on the same content do not.

Tracker
-------

``ppk_track`` holds the job state, the entries and the match FIFO.
``ppk_track_sched`` takes events into a 16-beat FIFO (four events per
beat), followed by a register for the head beat, and class beats into a
two-entry FIFO, and latches the verifier watermark per tag. Its scheduler
applies up to four class positions per cycle, in order, below the
watermark and no more than three positions past the oldest unprocessed
event, and then issues the group of events that end at the oldest position
once that position's class failures are in. The scheduler's
advance (positions, failing bytes per class) is registered, and the entries
and the class history apply it one cycle later. A second position register
holds the position they have applied, and every age below is counted from
it.

A group passes four stages in ``ppk_track_stages``, one per cycle, and a
new group can enter every cycle:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A, issue
     - decode the records, test the anchors, form up to three starts from
       the length mask, and look up, across all entries of the current job,
       the entry of the previous component (link in) and of the own
       component (link out) of the same rule
   * - B, read
     - read the link-in entry, and take the applied position and the
       link-in class history of this cycle with it; form the start, nearest
       and farthest end ages of each start
   * - C, test
     - ``ppk_track_link`` tests the entry's ends, and the ends still on their
       way into it, against each start with the gap bounds and the class
       history
   * - D, update
     - a satisfied last component becomes a match, and any other satisfied
       component inserts its end into its own entry, allocating one of four
       free entries picked by ``ppk_track_alloc`` in the cycle before (the
       highest free entry goes to a restore and the four lowest of the rest
       to allocations, both found in log steps); the end's age and the first
       failing byte of the link-out class after it are formed here from the
       history up to this cycle

The test in stage C sees the entry as it was in stage B, so it misses the
ends that the groups one and two cycles ahead are still writing. Those ends
(rule, component and end of each event of the group in stage D and of the
group in stage D a cycle before) are forwarded to stage C and tested one by
one against the history, which gives the same answer as the entry would on
a clean job. An end at a position never serves an event at the same
position, so groups of one position need nothing from each other.

The lookup in stage A misses entries allocated while the group is in
flight, so stages B, C and D each take over the entries allocated in the
cycle before them under their keys. Stages B and D also drop an entry that
has freed itself since the lookup. A freed entry is picked as a candidate
(for an allocation or a restore) one cycle later and written one cycle
after that, so it cannot carry another key before stage D sees it freed. No
group waits on another.

Each ``ppk_track_entry`` holds a tag, the key of its link out (rule,
component, form, horizon, class, merge width), the newest end and a 176-bit
body, used as one run for the counter form, a 72-bit bitmap or four runs for
the interval form (merged by ``ppk_track_interval``). Positions are kept
modulo 2^14. An entry drops runs that no event in flight can use and frees
itself when empty. Because an insert trails the applied position, a run can
already carry a failing byte after the new end, and such a cap never makes
the run dead for the counter's re-trigger test or the interval overflow
test. ``ppk_track_class`` keeps 128 positions of failures per class,
restored from the context and collected for the save.

``ppk_track_save`` restores entry beats into free entries as they arrive,
under the job's tag, so the next flow's entries load while the current one
scans. A beat that finds no free entry is dropped and sets OVERFLOW on that
job. A new entry is allocated only while at least 34 entries are free (25
for a restore and nine for the events in flight), otherwise OVERFLOW is set.
At a job start, entries of tags other than the new job and the one before it
are dropped. The save streams the four class failure beats and up to 25
entries and then frees the job's entries. A saved entry beat holds the body
in bits [175:0], the newest end in [189:176] and the link-out key in
[235:190], with the rest zero.

Matches go through a 24-entry FIFO in end order. A group is issued only
when the FIFO has room for the last components of the groups in stages B to
D and four more. ``track_lane_done`` is raised after the job's last class
beat once the registered advance is applied, no event is in flight and the
FIFO is empty. A match enters the FIFO four cycles after its group is
issued, two more than with a single update stage, and an event reaches
issue one cycle later through the head register, so the job end, the
completion record, the save and the start of the tracker's next job come up
to three cycles later.

Result writer
-------------

``ppk_result`` keeps per tag, in flops, the job's ring, cookie, flow,
reason, result address and limit (the lower of the capacity and
``MATCH_LIMIT``). Malformed jobs wait in a 16-entry FIFO. Each lane has a
``ppk_result_lane`` that takes one match per cycle, places four records per
beat in an eight-beat buffer with write strobes for a partial beat, closes a
burst at eight beats or a 256-byte boundary, and counts matches past the
limit without writing them. It queues bursts and completions in a
four-entry FIFO, and a job end waits for the job's last match.

The writer grants the four lanes and the malformed FIFO by round-robin. The
next stage reserves the completion ring entry and its phase and takes the
ring's base, the build stage forms the address and the record, and the
request is registered. Data
beats follow only for bursts whose request has been taken. The job tag is
the client tag, so a job's results and its record share one AXI ID. The tag
and the slot reference are released once the record's request is taken and
the lane has reported the save. Each tag keeps a record bit and a save bit
(set at dispatch for a malformed job). Several tags can complete both in one
cycle, so one such tag is released each cycle, round robin from the tag
after the last one released, which bounds the wait at 16 cycles (DR-29). A
tag has at most one record in flight. Outstanding result writes are counted
per tag. An error response sets RESULT_ERROR when it is in the response
register no later than the cycle the build stage forms the record. The
build stage takes a response registered in that cycle directly, because
the tag's error flag is loaded a cycle later, and the flag stops taking
responses once the record is formed. Any error sets ``ERR_STATUS`` bit 2,
or bit 1 for the record itself.

Every result burst holds an entry of an address table from its grant until
its response returns. The table has two entries per tag (32, or eight in the
reduced build), shared by all tags. The arbiter counts the entries held and
grants a burst only while one is left, so a burst waits at its lane's head
when the table is full. Records take no entry, so a record is never held
behind a waiting burst of another lane. Each tag keeps the address of its
one record in flight, taken when the record's request is accepted.

The entry is placed at the build stage and keeps the tag, a sequence number
counted per tag over result bursts only, and the beat address. The address
is written from the request register one cycle after the entry is placed,
to keep the table off the address adder. A tag's responses return in issue
order. A response is the record's when no result burst issued before the
record is outstanding, and otherwise it frees the entry whose sequence
number equals the count of result responses its tag has received. An error
response hands the entry's address, or the tag's record address, to
``ERR_ADDR``.

The table limits the result bursts in flight to 32, so the writer sustains
at most 32 bursts per write response latency, about 20 bytes of results per
cycle at 400 cycles. While the table is full, the lanes' result FIFOs fill
and the lanes stop taking matches. A job of the scan target (1,500 bytes, at
most one match per KiB) writes at most two bursts, so the table limits that
traffic only above about 1,700 cycles of write latency. Small jobs whose
results cross a 256-byte boundary also need two bursts each, so all 16 tags
can have such a job in flight at once.

Primitives
----------

``ppk_fifo`` is a synchronous FIFO in flops with a count output, whose data
is not reset. ``ppk_skid`` is a two-entry skid buffer with registered valid
and ready. ``ppk_rr_arb`` is a round-robin arbiter whose pointer moves past
the winner on ``advance``, and ``ppk_wrr_arb`` holds a requester for as many
grants as its weight (0 counts as 1). ``ppk_ram_sp`` is a single-port RAM
with a registered read and no read-through on a write. ``ppk_ram_1r1w`` has
one read and one write port, and a read of the address being written
returns the old data. ``ppk_reset_sync`` asserts at once and releases after
two clock edges.

With ``PPK_SRAM_MACROS`` defined, each wrapper maps an array of more than
4,096 bits onto a grid of one ASAP7 macro, columns across the width and rows
down the depth. ``ppk_ram_sp`` chooses among the single-port macros
(``fakeram7_*`` and ``fakeram_*``, no write mask) and ``ppk_ram_1r1w`` among
the one-read one-write register files (``fakeregfile_*``). The wrapper takes
the macro that leaves the fewest unused bits in its grid, then the one with
the least macro area, then the one with the fewest macros. Unused columns
are written with zeros and unused rows are never selected. A registered row
select drives the read mux, and in ``ppk_ram_sp`` it changes on a read only,
so the read data holds across a write as in the array. Simulation models of
the macros that the design uses are in ``syn/models``, and the RAM unit test
(``dv/unit/ram``) runs the same traffic through the arrays and through the
models.

Memories
--------

Sizes are for the full build. The reduced build (``PPK_REDUCED``) has one
lane, 32 tracker entries and 32 context cache entries.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Implementation
   * - descriptor burst buffer
     - 2 × 128 × 256 bits
     - ``ppk_ram_1r1w`` macros
   * - descriptor bodies
     - 128 × 576 bits
     - ``ppk_ram_1r1w`` macros
   * - context cache data
     - 8 × 256 × 256 bits (64 KiB)
     - ``ppk_ram_sp`` macros
   * - image buffer
     - 64 × 256 bits
     - ``ppk_ram_1r1w`` macros
   * - resident slot tables
     - 2,560 × 256 bits (80 KiB)
     - ``ppk_ram_sp`` macros
   * - lane input buffer
     - 64 × 256 bits per lane
     - ``ppk_ram_1r1w`` macros
   * - decoder banks
     - 2 banks × 4 copies × 64 × 256 bits per lane
     - ``ppk_ram_sp`` macros
   * - prefilter banks
     - 2 banks × 4 copies × 128 × 256 bits per lane
     - ``ppk_ram_sp`` macros
   * - history window
     - 2 × 256 bytes per lane
     - flops
   * - approximate patterns
     - 2 × 64 × 32 bytes per lane, state 64 × 4 × 33 bits
     - flops
   * - literal store
     - 16 × 256 × 256 bits (128 KiB)
     - ``ppk_ram_sp`` macros
   * - rule store
     - 16 × 1,024 × 256 bits (512 KiB)
     - ``ppk_ram_sp`` macros
   * - tracker entries
     - 128 per lane
     - flops

Smaller state is kept in flops: the dispatcher windows and tag table, the
context cache tags, the decoder's folded values (2 × 256 bytes per lane),
the verifier's history windows (8 × 128 bytes per lane), the tracker class
history (16 × 128 bits per lane) and the result beat buffers.

Implementation
--------------

Both builds are synthesized at the slow corner of ASAP7 (RVT cells, SS
libraries) against the clock of 2,780 ps. ``make synth`` synthesizes the
full build into ``build/synth`` and ``make synth-reduced`` the reduced build
into ``build/synth-reduced``. Every module of about 20,000 gates or more is
kept as an instance of its own, with logic optimized across its borders, and
the end of the log lists the cells, flops and macros of each kept instance
and the worst setup slack of each unit. A smaller module is counted in the
kept module that holds it, so the lane's control, candidate stream and scan
glue share a row.

Cells and flops
~~~~~~~~~~~~~~~

Each figure pair is before and after the tracker and lane rework of this
release: before is the RTL ahead of that work, after is commit 5842c51, both
synthesized by the same script with the hierarchy kept as above. The slack
is the worst setup slack of the unit in ps, full build then reduced build,
measured after the RAM mapping below by ``make synth`` and
``make synth-reduced`` on the released RTL. Cells include the macros. Lane
rows give one lane, and the full build has four.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full build cells
     - Full build flops
     - Reduced build cells
     - Reduced build flops
     - Worst slack, full / reduced
   * - Registers and rings (``ppk_csr``, ``ppk_ring_fetch``)
     - 33,293 / 40,188
     - 7,742 / 9,108
     - 33,039 / 35,302
     - 7,730 / 8,220
     - −266 / −237
   * - Dispatcher
     - 34,272 / 36,677
     - 6,524 / 7,037
     - 34,184 / 36,337
     - 6,426 / 6,969
     - −350 / 165
   * - AXI manager and DMA
     - 52,645 / 49,294
     - 14,954 / 14,961
     - 30,386 / 32,564
     - 9,847 / 9,855
     - −254 / 344
   * - Context manager
     - 58,694 / 57,830
     - 12,009 / 11,653
     - 29,492 / 28,320
     - 5,857 / 5,456
     - 137 / 157
   * - Ruleset manager
     - 15,526 / 15,845
     - 3,673 / 3,673
     - 14,818 / 15,942
     - 3,657 / 3,657
     - −291 / −270
   * - Result writer
     - 72,203 / 72,666
     - 18,629 / 18,721
     - 39,295 / 39,685
     - 10,677 / 10,769
     - 15 / 469
   * - Verifier with its stores
     - 504,776 / 506,641
     - 122,872 / 123,064
     - 120,410 / 126,749
     - 30,754 / 30,802
     - −240 / −195
   * - Top-level logic
     - 31,921 / 31,509
     - 410 / 410
     - 24,179 / 25,432
     - 1,729 / 1,729
     - 1,485 / −50
   * - Lane input buffer
     - 11,320 / 11,049
     - 1,765 / 1,765
     - 10,710 / 10,680
     - 1,765 / 1,765
     - 19 / −84
   * - Lane scan (decoder and prefilter)
     - 8,691 / 8,721
     - 4,121 / 4,121
     - 8,696 / 8,686
     - 4,121 / 4,121
     - 556 / 536
   * - Lane history
     - 43,970 / 44,951
     - 6,913 / 6,913
     - 42,152 / 41,426
     - 6,913 / 6,913
     - 269 / 204
   * - Lane approximate matcher
     - 339,361 / 345,434
     - 48,750 / 48,627
     - 337,434 / 345,822
     - 48,750 / 48,627
     - −57 / 90
   * - Lane control, candidate stream and scan glue
     - 30,757 / 30,890
     - 4,002 / 4,005
     - 23,435 / 23,761
     - 4,003 / 4,006
     - −68 / −219
   * - Lane context
     - 17,214 / 17,412
     - 2,748 / 2,748
     - 18,370 / 17,868
     - 2,748 / 2,748
     - 399 / 469
   * - Tracker
     - 583,311 / 615,001
     - 48,594 / 52,441
     - 213,360 / 208,870
     - 22,277 / 25,260
     - −382 / −29
   * - Tracker save
     - 18,976 / 18,806
     - 538 / 538
     - 5,390 / 5,229
     - 345 / 345
     - 29 / 1,182
   * - Total
     - 5,017,730 / 5,179,706
     - 656,537 / 673,259
     - 985,350 / 1,002,673
     - 167,599 / 171,242
     - −382 / −270

The slack of a row is that of its worst kept instance. In the reduced build
the DMA falls below the size that is kept apart, so its path is counted in
the top-level logic. The released RTL gives 5,217,481 cells with 295 macros
and a worst slack of −382 ps (tracker) on the full build, and 1,013,684
cells with 186 macros and −270 ps (ruleset manager) on the reduced build.
Before the rework the same synthesis gave −1,412 ps and −1,100 ps, both on
the tracker's entry update.

In the full build the tracker holds 47% of the cells and the approximate
matcher 27%. The tracker's 128-entry tables grew by about 32,000 cells per
lane in the rework. In the reduced build the approximate matcher is the
largest unit, because its pattern store is not scaled down with the tracker
tables.

Worst paths
~~~~~~~~~~~

The table gives the worst path of each of the 20 worst units of the full
build on the released RTL (``make synth``). Units of the four lanes are
taken together, so each row is a different unit, and the lane index is
written n. Eleven units miss the clock, by at most 382 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - Tracker
     - ``g_lane[n].u_track/head_used_q[0]``
     - ``g_lane[n].u_track/cur_next_q[16]``
     - −382
   * - Dispatcher
     - ``u_dispatch/taken_hash_q[4]``
     - ``u_dispatch/g_ring[8].u_window.candidate_flow_q[3]``
     - −350
   * - Ruleset manager
     - ``u_ring_fetch/u_desc_check.total_q[15]``
     - ``u_rsm/u_slots.count_q[254]``
     - −291
   * - Ring fetch
     - ``u_ring_fetch/sel_ring_q[1]``
     - ``u_ring_fetch/req_q[75]``
     - −266
   * - Payload DMA
     - ``u_dma/g_lane[n].addr_q[1]``
     - ``u_dma/g_lane[n].addr_q[47]``
     - −254
   * - Verifier lane, index stage
     - ``u_verify.g_lane[n].u_lane/s3_layout_q[55]``
     - ``u_verify.g_lane[n].u_lane/u_index/g_port[2].queue_q[0][24]``
     - −239
   * - Verifier lane, word stage
     - ``u_verify.g_lane[n].u_lane/walk_hits_q[5]``
     - ``u_verify.g_lane[n].u_lane/u_word/g_port[1].queue_q[1][22]``
     - −226
   * - Verifier lane, fanout read
     - ``u_verify.g_lane[n].u_lane/compare_item_q[20]``
     - ``u_verify.g_lane[n].u_lane/u_fanout/u_read/g_port[2].queue_q[4][23]``
     - −150
   * - Lane candidate stream
     - ``g_lane[n].u_lane/u_cand.u_group_fifo.read_ptr_q[1]``
     - ``g_lane[n].u_lane/u_cand.watermark[8]``
     - −68
   * - Lane approximate matcher
     - ``g_lane[n].u_lane/u_cand.u_group_fifo.read_ptr_q[1]``
     - ``g_lane[n].u_lane/u_approx/sent_q[241]``
     - −57
   * - Literal store crossbar
     - ``u_verify.g_lane[n].u_lane/u_index/g_port[1].read_ptr_q[0]``
     - ``u_verify.u_store.u_lit/grant_bank_q[69]``
     - −24
   * - Result writer lane
     - ``u_result/g_lane[n].u_lane/active_q``
     - ``u_result/g_lane[n].u_lane/addr_q[63]``
     - 15
   * - Lane input buffer
     - ``g_lane[n].u_lane/u_input/pos_q[0]``
     - ``g_lane[n].u_lane/u_input/end_mismatch[15]``
     - 19
   * - Verifier lane, compare stage
     - ``u_verify.g_lane[n].u_lane/compare_item_q[50]``
     - ``u_verify.g_lane[n].u_lane/compare_bytes_q[2]``
     - 21
   * - Tracker save
     - ``g_lane[n].u_track/u_save/pending_q[125]``
     - ``g_lane[n].u_track/u_save/out_q[44]``
     - 29
   * - Context write-back
     - ``u_ctx_mgr/u_cmd.flush_ready_q[61]``
     - ``u_ctx_mgr/u_wb/bursts_q[2]``
     - 29
   * - Register block
     - ``g_lane[n].u_lane/u_input/perf_first_byte``
     - ``u_csr/switch_cycles_q[0]``
     - 56
   * - Ruleset load
     - ``u_rsm/u_load/header_q[64]``
     - ``u_rsm/u_load/store_q[269]``
     - 91
   * - Context manager
     - ``u_ctx_mgr/u_fill.done_error_q``
     - ``u_ctx_mgr/error_addr_q[62]``
     - 137
   * - Result writer
     - ``u_result/build_tail_q[0]``
     - ``u_result/req_q[75]``
     - 186

RAM macros
~~~~~~~~~~

The table gives the macros before and after the mapping of the RAM wrappers
described under Primitives, for the RTL of commit 5842c51 (before) and
89959f1 (after), from ``make synth`` and ``make synth-reduced``. Each
prefilter bank (128 × 256 bits) now fills four 128 × 64 macros instead of
two 64 × 256 macros, and in the reduced build so does each context cache
bank. Every other array keeps its macro, because it already fills its grid
exactly.

.. list-table::
   :header-rows: 1

   * - Macro
     - Full build, before
     - Full build, after
     - Reduced build, before
     - Reduced build, after
   * - ``fakeram7_256x256``
     - 98
     - 98
     - 90
     - 90
   * - ``fakeram7_64x256``
     - 96
     - 32
     - 40
     - 8
   * - ``fakeram7_128x64``
     - 0
     - 128
     - 0
     - 64
   * - ``fakeregfile_128x64``
     - 17
     - 17
     - 16
     - 16
   * - ``fakeregfile_64x64``
     - 20
     - 20
     - 8
     - 8
   * - Macros
     - 231
     - 295
     - 154
     - 186
   * - Cells, macros included
     - 5,179,706
     - 5,159,781
     - 1,002,673
     - 992,711
   * - Area (µm²)
     - 1,117,945
     - 1,063,071
     - 456,642
     - 429,345

Layout of the reduced build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` synthesizes the reduced build flat, with the inner stages kept
for the equivalence check, and lays it out with the settings of
``syn/pnr/config.mk`` and the constraints of ``syn/constraints.sdc``. Every
store macro has all its pins on one edge, on M4, so the macro halo is 12 µm
across that edge and 4 µm above and below it, and the core is sized for 40%
utilization with a placement density of 0.50.

The last run was made at commit 5a79e35, before the RAM mapping above (154
macros, 990,000 cells). The die is 1,079 µm square. The table gives the slack
after clock tree synthesis, from ``syn/pnr/corner_slack.tcl``.

.. list-table::
   :header-rows: 1

   * - Corner
     - Setup slack (ps)
     - Hold slack (ps)
   * - Slow (WC)
     - −440 (approximate matcher's hit queue)
     - 46
   * - Fast (BC)
     - 920
     - 0

Global routing routed all 1,331,758 nets with 3,071 gcell edges over their
adjusted capacity (0.1% of the die above 100%, at worst 109% near
(771, 637) µm). The run was stopped during the repair that follows global
routing, when the slow corner's worst setup slack on the global routes was
−281 ps (lane candidate stream). There is no detailed routing, no router DRC
count and no equivalence check of a routed netlist yet.

Verification
------------

Each unit with its own testbench has a folder in ``dv/unit`` (``dispatch``,
``rsm``, ``ctx``, ``verify``, ``approx``, ``track``, ``lane`` and ``ram``)
with a make fragment, and ``dv/unit/unit.mk`` runs them all (``make test``
runs these and then the top-level tests). The top-level testbench is in
``dv/tb``. It drives the register port with host tasks and serves the
manager port from a memory model with random latency, backpressure,
reordering across IDs and injected errors. The tests are in ``dv/tests``,
and ``dv/dv.mk`` lists them with the subsets for the reduced build and the
runs that are known to fail. The reference model in ``dv/model`` computes
the match list of every job from the specification by brute force, and its
scoreboard checks each completion. Assertion checkers in ``rtl/check`` are
bound to the units for every simulation. The proofs are in ``formal``:
``formal/dispatch`` proves dispatch order and progress, ``formal/refcount``
the slot reference counts, and ``formal/interval`` the interval merge, each
at small sizes. The simulator, synthesis and their commands are described
in ``tools/README.rst``.
