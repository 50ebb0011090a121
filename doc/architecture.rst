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
queued and running jobs up to ``LANE_QUEUE``.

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
index, ``last`` on the final one. A job with FLOW_START uses nothing of the
context and gets a header of zeros alone at once, hit or miss. On any other
miss the stream starts as soon as the header has landed, and each later beat
follows once it has landed, so the lane can start the job before the
context is complete. The ``last`` beat is sent only after the whole context
has landed. The header's ``valid`` is cleared when the context is not valid
or its generation differs, and the header is then sent alone. A failed read
of the header sends the header alone with ``error``, and so does a miss that
finds no entry it could ever evict. A failure later in the context sets
``error`` on every beat read after it, the ``last`` beat included. The cache
entry stays pinned until the job's save is committed. One cycle after each
lookup decision, ``ctx_lane_known_valid`` (per lane) and
``ctx_lane_known_tag`` tell the lane that the job will not wait for a fill:
a hit, a job with FLOW_START or a job without an entry.

The lane saves with ``lane_ctx_save_req`` (tag, flow, kind) followed, for
kind ``SAVE_WRITE``, by the context beats in any order with the header last
(``last``). ``SAVE_DISCARD`` (after a context read error) sends no beats and
leaves the entry as it was. A job that got no entry can only discard, and
its save touches no entry. ``SAVE_DROP`` (FLOW_END) sends no beats and
invalidates the context. The context manager pulses ``ctx_lane_save_done``
one cycle after the save has been committed to the cache. At the commit it
compares the old header with the new one and sends ``ctx_rsm_ref_dec`` for
the old slot and ``ctx_rsm_ref_inc`` for the new one where the slot numbers
differ or the liveness changes (valid and of the current generation). A
write or drop committed before the entry's header has landed, which only a
FLOW_START job can do, takes the old copy as not live. When that header
lands valid, without error and of the current generation, the manager
sends ``ctx_rsm_ref_dec`` for its slot. The count is then one higher for a
while, never lower. An INVALIDATE that finds a live context sends
``ctx_rsm_ref_dec`` as well.

Lane, verifier and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

Job tags are reused once a job completes, so every ordering rule below holds
within a job, and a job begins at its dispatch, not at a change of tag. A
finished job's watermark can stay visible until the lane starts its next job,
so a receiver ignores a tag's watermark after that job ends until the value
changes.

A byte's position is ``POS_W`` (32) bits wide. A position one past a byte,
such as a watermark, a job's end or the next expected offset, is ``MARK_W``
(33) bits wide, because it is 2^32 after a job whose last byte is at
2^32 − 1.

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
final beat (which may have no valid byte). The job's first class beat is
sent only after its last context beat has gone to the tracker, so the
tracker needs no signal of its own to hold the job's first position until
the restore is in. It issues an event only below the position its class
beats have reached, so the job's events wait as well. A job that clears
the tracker gets no entry beats, because they may arrive after the tracker
has taken the job and its clear. On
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
many grants in a row as its ``JR_CTRL`` weight while the ring still requests.
A burst is selected at most
every other cycle, so the plan has always seen the previous selection, and
only while fewer than 16 bursts are open. The selection is registered
together with the ring's ``JR_BASE`` and turned into a read request on the
next cycle, with the ring number as the client tag, so a ring's bursts return
in order on one AXI ID. The base is taken at selection because it is written
only while the ring is disabled with no descriptor outstanding. A base that
software writes against that rule is used from an unspecified burst on.

The fetch takes every response beat, because the credits keep a place for
every selected descriptor. Beats land in two ``ppk_ram_1r1w`` arrays of
128 × 256 bits, one for the first and one for the second half of each
descriptor, addressed by {ring, window place}. The write enable, address and
data of each beat are registered in front of the arrays, so the AXI
manager's read skid drives flops only and the beat is written one cycle
after it arrives. A burst without an error advances ``JR_HEAD`` by its
length when its last beat arrives. It joins a 16-entry queue of completed
bursts one cycle later, in the cycle its last beat is written, and the queue
is read in the next cycle at the earliest. Every read of the arrays
therefore comes after all writes of its burst, which matters because a read
of the entry being written returns the old data. The ring fetch's checker
asserts that no read meets the registered write of its entry or a beat
arriving for it. A burst with any error response stops the ring and sets
``JR_ERROR.STOPPED``. The ring's later bursts are then dropped as they
return and give their credit back, and once none is in flight the fetch
index is rewound to the head, so ``resume`` fetches again from ``JR_HEAD``.
The failing address (ring base plus 64 × head) reaches the register block
two cycles after the last beat.

The queue is read out one descriptor per cycle, both halves at once, into
``ppk_desc_check``. Its first stage checks the flow ID range and the segment
use and sums the lengths into 18 bits. Its second stage checks the offset
against 2^32, reads the slot's state and epoch from ``rsm_all_slot_status``,
takes the first failing reason in the order of the interface specification
and builds the ``ppk_job_t``. ``ring_rsm_ref_inc`` pulses in the cycle the
slot state is sampled, so a RETIRE in that cycle either sees the reference
or the descriptor fails with SLOT. The ruleset manager applies the reference
one cycle later, as described there. The dispatcher takes every descriptor,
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
Three measures cover that cycle:

* A ring whose candidate has the flow picked in the previous cycle does not
  request. Each window compares its next candidate with the picked flow in
  the pick cycle and registers the result as the candidate's conflict flag.
  Both flows are folded to 10 bits (the upper half XOR the lower), so a
  false match only holds a ring back for one cycle.
* The picked place is left out of the window's next candidate, and a
  younger place of the same flow is still held by its same-flow mask.
* The completion ring's room is computed for one and for two more entries,
  and the window of the picked ring uses the second.

A pick's completion entry is added to the ring's reserved tail in the next
cycle, from a flag registered at the pick, so that the grant drives no
enable of the tail. The room is found without a subtraction, by comparing
the tail plus one, two and three with ``CR_HEAD`` under the ring's size
mask, and the flag chooses which of these compares apply.

To keep the arbiter's grant short, each window finds two next candidates
from its registers alone: the oldest eligible place with room for one more
entry, and the oldest eligible place other than the candidate with room for
two. The grant of the ring only selects between them. The picked flow, place
and folded flow are selected from the candidates by the one-hot grant. The
lowest free tag has its flow written in every cycle, and the tag is marked
busy when the pick takes it, so the pick does not drive the enables of the
tag table.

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
grants one per cycle by round-robin. A context manager request on a client
tag with bit 2 set (``CTX_TAG_FIRST``, the first burst of a fill) is granted
ahead of the round-robin, because a lane job waits for its header and tail.
At most four such requests are pending, one per fill slot, so another client
waits at most four grants for it. The AR channel is registered, with the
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
slot plus ``CTX_TAG_FIRST`` for a fill's first burst, the fill slot for its
other bursts and the write-back slot (context manager), zero (ruleset
manager) and the job tag (result writer).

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
it arrives when the lane has little left to scan. Every other read is
limited by the reservation alone. The last read is issued only when all
three of these hold:

* The reservation plus that beat, in half beats, is at most three more than
  the beats the lane consumed in the last 352 cycles (22 buckets of 16
  cycles), or than 28 when the lane consumed fewer. That count is the half
  beats the lane consumes in an average 176 cycles, about one read latency
  at 180 cycles of memory latency.
* The lane's bytes ahead are at most 48 plus four for every beat of the
  read data backlog, or at most one beat is reserved. The bytes ahead are
  what a lane scanning four bytes a cycle would still hold one read latency
  from now. They drop by four each cycle down to zero, and a read issued for
  the lane adds its bytes on top of at least four times the backlog,
  because its data cannot return before the beats requested ahead of it.
  The backlog counts the beats requested by every read client (context
  fills, descriptor fetches and ruleset loads a cycle after their request),
  less one a cycle, as the read data channel returns one beat a cycle. A stopped job's bytes stay
  in the count, so the reservation, which its dropped beats leave as they
  return, lets the next job's last read go.
* At most six beats of the lane are requested and not yet returned. The
  memory can return other IDs' bursts ahead of the lane's, and a lane's
  reads share one ID, so its earlier beats can arrive just before the last
  one. Six beats take the lane 48 cycles.

The bytes ahead do not drop in a
cycle in which the lane stalls for another reason than payload
(``lane_dma_pace_hold``): a beat held by the tracker or a table bank, a
tail replay, a job that could start but waits for room in the tracker, a
job whose payload is buffered but whose context or bank is not ready, and,
while no job runs, a next job that cannot start within one read latency.
The last case is a job whose context waits for a fill (a miss of a job
without FLOW_START, until its last context beat reaches the lane) or whose
bank is not yet assigned or has fewer than 140 of its 320 words written.
The count models the lane one read latency ahead, so it stops only for the
part of a wait that lies beyond that latency. The signal is a flop in
``ppk_lane_ctrl``. A beat that the verifier holds
does not stop the count, because the first rule already paces a lane that
the verifier slows. Stopping it there would hold the last read until the
lane is nearly done, and the next job's reads, which wait behind that read,
would then reach a cached switch late. A job of one beat is read at once
(a reservation of one beat passes the second rule), so its context and
payload are fetched together and the uncached switch stays short. Such a
job, and a job queued behind a running job, can still complete more than
96 cycles after its last beat when its context or bank arrives late (see
the README's known issues).

The first rule leaves the lane about one and a half beats when the last one
arrives at the lane's measured rate, so it also paces a lane that the
verifier slows. It cannot see beats in flight, which the lane cannot scan
yet. On a lane that was idle, every read of a job of up to about 15 beats
would pass it, all the beats would return together, and the lane would scan
the whole job after the last one. The second rule holds the read until the
beats before it can be scanned at the lane's full rate, whatever the memory
latency, and also when other lanes' reads delay them. It assumes no gap
between two jobs on a lane, so a job queued behind another completes
somewhat later after its last beat than a job on an idle lane. Half a beat of slack gave a lower latency but cost the
scan rate about one percent, because the lane waited for its last beat and
the reads of its next job wait behind it. While the read is held the lane
has about one read latency of payload ahead of it.

When the walker loads a segment, it records how many blocks past the first
one the segment ends in and the offset of its last byte there. Each step
then decides the cut of the next read from these registers, so the walker's
load and step enables need no compare or adder on the remaining length. A
read never crosses a 256-byte block, so a step moves the address either to
the next block, whose number is kept in a register a cycle ahead, or to the
start of the job's last beat.

The lane number is the client tag, so each lane's reads return in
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
256-byte reads back to back and writes every beat into the banks as it
returns. A fill for a job with FLOW_START reads the header beat alone, since
the job's save rewrites every beat it uses and the header is needed only for
the slot reference. The first burst (header, tail, class failures and the first entry)
goes out on client tag ``CTX_TAG_FIRST`` + slot, which the AXI manager
grants first, and the other three on the slot's own tag. The two IDs can
return out of order, so a slot counts the beats of its first burst and of
the rest apart, and keeps a landed bit per beat, set in the cycle after the
bank write. A slot keeps the index of its first beat with an error
response, and the fill reports that beat's address. Fill and write-back
slots keep the flow, not the address, and add the registered ``CTX_BASE``
when the request is formed, so that no address adder follows the victim or
write-back pick. The entry's header state (valid, generation match, slot,
number of entry beats) and its fill error are loaded when the header lands,
and the fill error and the lowest failed beat again when the 32nd beat
arrives. A slot also keeps the lowest beat with an error response. The lane
waits only for the beats it uses, so an uncached switch costs one read
latency and about 35 cycles more, most of them the tail fold.

A save of kind write or drop that is accepted for an entry still filling
mutes the slot in the next cycle. A muted slot writes no more beats to the
banks and reports its fill error to ``ERR_STATUS`` but not to the entry,
because the save rewrites every beat in use. A drop leaves only the header,
which is still written when it lands after the drop, so the write-back of
the dropped context writes memory's header with ``valid`` cleared. A write
accepted later on that slot mutes the header as well. The header's landing
is reported to the table whether or not the slot is muted. A fill beat of the accept cycle lands before the
save's first write, and in a shared cycle the fill port wins the bank and the
save writes after it. A slot taking its last beat in the accept cycle is not
muted, since it may be given to another entry in the next cycle, and an
allocation clears the mute. The entry stays filling until the muted fill
ends, so it is neither evicted nor written back, and INVALIDATE waits.

Each lane has a stream FIFO of ``LANE_QUEUE`` entries in dispatch order and
a ``ppk_ctx_load`` that starts once the entry's header has landed, or at
once for a job with FLOW_START, which gets a header of zeros without error. It reads
the beats in index order into a three-entry output FIFO, each beat only once
its landed bit is set, sending only the header for a job that starts empty
or after a failed header, and otherwise the header, tail, class failures
and the saved entries. The last beat waits for nothing more than the others.
A beat carries ``error`` when it or a beat below it failed. The fill state
is taken only from a busy slot whose entry is the load's, a muted slot
counts as landed and free of errors, and after the fill the entry's lowest
failed beat is used. Beats are read in index order, each once landed, so
whether a job sees an error depends only on the beats it uses. A later job
of the flow can hit the entry while a muted fill still runs. The header's
liveness (valid and generation) no longer includes the fill error, so a job
is not made to start empty by a failure in a beat it does not use, and a
commit releases the slot reference that the memory copy held.

Each lane also has a ``ppk_ctx_save`` with a two-beat FIFO. It writes the
beats into the entry named by the job's tag as they arrive, waits while a
write-back is still reading that entry, and commits once the header is in.
A write or a drop commits at once, also while the entry still fills, and
clears the entry's fill error. A discard waits for the fill to end, whose
error decides whether the entry is kept. Commits are granted in
``ppk_ctx_commit``, one per cycle by round-robin because the reference ports
are single. A commit updates the header state, sets the entry dirty and
unpins it. A write or drop committed before the header has landed sets the
entry's release flag, and a write also marks the header landed, so the
flow's next job streams at once. After a drop the bank's header is the one
still to land, so the next job waits for it. When that header lands, the table leaves the
entry's state alone, clears the flag and, for a live header, registers a
release. In the release's cycle no commit is granted and no INVALIDATE
marks an entry, so the release has the decrement port to itself. A discard after a failed fill, in any burst, drops the entry, so
the flow's next job reads memory again.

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
its count reaches zero with no increment arriving. The four possible next
counts are formed from the count register, and the reference strobes of the
cycle select one.

The ring fetch's increment is registered and applied in the cycle after the
descriptor check, which keeps the check's offset adder and the count on
separate paths. The check passed only on an ACTIVE slot, and an ACTIVE slot
can only have moved to DRAINING in that one cycle. The registered increment
then blocks the move to FREE, so a RETIRE in the cycle of the check leaves
the slot DRAINING with the job's reference counted. ``SL_COUNT`` shows the
reference one cycle after the check.

A LOAD on a FREE slot moves it to LOADING and joins an eight-entry queue,
with its regions captured, and loads run one at a time.

``ppk_rsm_load`` first checks that the length is a multiple of 32 and lies
between the smallest and the largest image, and fails with BAD_LENGTH
without a read otherwise. It then reads the header and checks, in this
order, magic and version 4, the counts, class layouts and bucket split, the
total length, the region fit and the overlap with every other slot that is
not FREE. The layout checks of the four classes are formed in parallel in
the check cycle: six compares of share pairs for overlap, for each class the
region word of its last row, 64 × (2^(n−b) − 1) + B + 2^b − 1, against the
literal word count, and the order of the split with a bucket for every
present class. The split is decoded into a 16-bit bucket mask per class,
which the slot layout keeps, so the verifier never decodes it. A passing
image has its 320 resident table words written (zero past its approximate
literals), then its literal and rule store words, and the slot becomes
ACTIVE with its epoch increased. After an error the loader drains the
outstanding read data before it reports.

Reads are bursts of up to eight beats within a 256-byte block, issued
against the credit of a 64-beat ``ppk_ram_1r1w`` buffer, with a two-entry
FIFO behind it to hide the read latency. Store word w of a section goes
to the region base plus w, one word a cycle as the store takes it, and the
write takes a bank cycle that no lane uses.

The resident tables of all slots sit in one single-port RAM of
8 × 320 words of 256 bits (decoder 64, prefilter 128, approximate 128).
Bank fills own its port, and table writes of a load take the remaining
cycles. ``ppk_rsm_fill`` grants one lane's fill request at a time by
round-robin, decided one cycle ahead so that the ready never follows its own
valid. It then reads the 320 words one per cycle and broadcasts each as a
``ppk_table_wr_t`` (bank, table, address, ``last`` on the final word) to that
lane, which cannot refuse it. A bank fill takes about 320 cycles. The
manager also hands the verifier each slot's layout: active, key, literal
base, rule base and, for each length class, its present bit, first column,
columns log2 and rows log2 from the header.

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
a hit's fanout from the bank only when the hit reaches the serializer. A job starts when its context
header and tail are in and the tail is folded, its bank is valid, the
tracker's two-entry job FIFO has room and the input stage is ready. The
class failures and tracker entries can still be arriving then. The tracker gets ``TRACK_CLEAR`` when the context
does not continue, on a gap or on a state reset. For the DMA's pacing hold the lane
keeps, per queued job, whether its context will not wait for a fill (set by
``ctx_lane_known_valid`` or by the job's last context beat) and, per bank,
the fill words written, counted up to 140. The lane also measures the
switch time for ``PERF[11]`` when the next job's context, bank and payload
were ready as the previous job ended.

Every cycle the lane reports one of the nine ``LANE_PERF`` states on
``lane_csr_state`` (``ppk_lane_state_e``), registered twice in the lane, so
the code describes the cycle two before. The second register is there to
meet the tracker's and verifier's hold causes, which arrive registered. The
tracker's mark wait is taken one cycle later still, because a full class
FIFO drains through the tracker's two-entry FIFO and so shows what the
tracker did two cycles before it. The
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
CTX_ERROR and makes the save a ``SAVE_DISCARD``. A later beat with
``error`` does the same, and on a tail beat it also drops the tail and
clears the tracker, since the job cannot have started yet.

Tail beats 1 and 2 are kept per job. Class failure and entry beats go on to
the tracker through a two-entry FIFO, except the entry beats of a job that
clears the tracker. The tracker holds the next job's entry beats in that
FIFO while the job before still waits for its save (see Save and restore).
Once the job's bank holds its slot, the tail is folded
four bytes per cycle through a flop copy of the decoder's folded values,
starting as tail beat 1 arrives. The second half waits for tail beat 2. The
fold takes 16 cycles, and the job can start when it ends.

The job's class beats are held from the tracker (``class_allowed``) until
two cycles after its last context beat has left the FIFO, which leaves the
tracker time to write the restored entries. The scan runs on meanwhile
until the class FIFO is full. On an uncached switch the entries land about
25 cycles after the header, so a long job can be held for a few cycles.

The approximate matcher rebuilds its state from each job's tail on a port
of its own (see Approximate matcher). ``ppk_lane_ctx`` feeds that port with
one replay per job, in allocation order, which is also the order in which
jobs start. A replay is the last min(tail length, the bank's need) tail
bytes, oldest first, four per beat with raw and folded values, or one empty
beat. It is sent once the job's context is ready and its bank valid, and
the feed moves to the next job when the matcher takes or drops the replay,
or when the job leaves the queue without having sent the matcher a byte.

Input buffer, aligner and trimmer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ppk_lane_input`` writes every payload beat into a 64 × 256-bit
``ppk_ram_1r1w`` (2 KiB) and its ``first``, ``count``, ``last`` and
``error`` into flops. Two staging registers hold the current and next beat,
with one read in flight, and the stage presents up to four bytes per cycle,
stitching the end of one beat to the start of the next.

At a job start with a restored tail, the last 12 bytes of the tail
(``LANE_REPLAY_BYTES``, three cycles) are replayed four per cycle with their
outputs suppressed downstream, so the prefilter state is rebuilt. Its bucket
state depends on the last eight positions and each hash on the byte before.
The approximate matcher needs up to 32 bytes, which it replays on its own
port, so the replay here is the same for every bank. Payload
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
to the tracker (a 48-entry FIFO whose first beat of a job waits until the
tracker holds the job) and beats to the approximate matcher (a four-entry
FIFO). Each shift-stage beat with a bucket fire or a one-byte literal
becomes a candidate group. When any of these sinks is full, the whole
pipeline stalls.

The tracker takes a class beat only once the verifier's watermark has passed
it. On a beat without candidates that mark follows the scan by five cycles:
the beat enters the decode stage in cycle 0, is pushed as a class beat in
cycle 1, enters matcher stage A in cycle 3 and is tested in stage B in cycle
4, where the matcher's early mark passes it and the lane registers its mark.
In cycle 5 the verifier passes the mark through and the tracker latches it,
and in cycle 6 the tracker applies the beat. The class FIFO, with the
tracker's own two entries, holds about six beats in steady state. The rest
covers the verifier's check of a prefilter candidate, which holds the mark
for about 25 cycles with hits and 16 without (see Budget), and the tracker's job hand-off, in which it finishes one
job, takes the next and waits for its first mark (about six cycles). The
hand-off leaves the tracker behind the scan until the lane waits for payload
or replays a tail.

At a job end the history window keeps every byte from the previous job's
mark less 63, and that mark moves to the next job only once the tracker is
done with the previous one. A tracker more than about 22 beats behind can
therefore stall the next job's start on the window, which the lane counts
as a verifier hold.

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

``ppk_lane_cand`` queues candidate groups in a 19-entry FIFO and
serializes them into an item register, one item per cycle, at each position
the prefilter item before the one-byte item. A group takes one of the last
three places only when its job's last beat is at the scan input, in the
decoder or in the group's own stage. A job that ends while the verifier
holds the lane therefore leaves the scan pipeline at once, and the next
job's bytes are scanned while the verifier drains the FIFO, so the cached
switch does not wait for that backlog. It merges the registered item
with the approximate hits by position and sends an item only when neither
source can still produce a lower position, using the scan progress and the
matcher's registered watermark as bounds. While the item register is empty,
the start of the group at the FIFO head bounds the scan. The register keeps
the serializer's encoder and adder off the merge and the watermark. Only the
job that the tracker is working on sends. The lane watermark is the lowest
bound, taken with the matcher's early mark, or the scan end once every
source has finished the job. It is registered. A beat whose four positions
all fire therefore occupies the stream for four to eight cycles.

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
The lane reports the job (``lane_result_done``) without waiting for the
save's beats. With ``track_lane_done`` the tracker sends ``fits``, set when
the job holds no more entries than a save keeps, counted over the table in
the cycle the done is shown. No entry of the job is added after that, so
such a save cannot drop an entry, and the job is reported in the cycle
after the save unit takes it. Jobs of the kinds ``SAVE_DISCARD`` and
``SAVE_DROP`` are reported the same way, because no entry of theirs is
kept. Any other job is reported when the tracker's save raises
``track_lane_save_decided`` with the dropped flag, at the end of its scan.
``ctx_lane_save_done`` is passed to the result writer as
``lane_result_saved_valid`` with the job's tag. The result writer keeps the
flow busy until it has both, so no job of the flow being saved is
dispatched meanwhile.

The save unit takes one job at a time, and a save of 25 entries keeps it
busy through the tracker's beats, the tail, the header and the context
manager's done. The next job of the queue is scanned and finished
by its tracker meanwhile. When that job would be reported at the take and
the saved job's report has been accepted, the save unit registers the next
job's report from the fields the lane offers and raises
``lane_result_done`` with it the cycle after. The job is taken once the
running save ends, and is not reported again. Only the job offered next is
reported this way, only after the saved job and only while no report ahead
is waiting, so the lane's reports keep queue order. A save whose job was
reported ahead ends only once that report has been taken, so the lane never
shows idle with a job unreported. A job that does not fit still waits for
its own save's dropped flag, and so for the whole save of the job before it.
The job's record is written at the report, while its flow and tag are
released only with its own ``ctx_lane_save_done``. The entries of a job
reported ahead stay in the tracker until its save, because the next job's
take keeps the tags of that job and the one before it, and a job dispatched
into the place that the save's take frees waits to start until that save
has streamed.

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
position that may still hold an unsent hit, and is registered. The early mark
(``approx_early_watermark``) gives the same bound in the cycle that stages A
and B hold it while no hit waits in the queue or the output register, and
equals the registered watermark otherwise. A beat in A or in B with a hit
bounds it at the beat's start, and a beat in B without a hit lets it pass to
the beat's end. Only the lane watermark uses the early mark, so the 768-bit
hit test of stage B never reaches the merge or the serializer.

Besides the state set of the running job, the matcher keeps a spare set of
the same size (64 literals of four 33-bit vectors, 8,448 flops). The spare
set is rebuilt from the next job's tail, which ``ppk_lane_ctx`` sends on the
replay port (``ppk_approx_replay_t``) as up to eight beats of four bytes,
the first starting from the start state. Replay beats take stage A only in
a cycle that no lane beat takes, never hit and leave the watermark alone.
The first beat of a job (``in_restart``) is taken only when the spare set
holds that job's replay, and the job's state is then loaded from it. The
lane's own replay beats (the prefilter's 12 bytes) pass stage A without
stepping the state, because the spare set already covers the tail. The
replay of a job that sent no byte is dropped at the next job's first beat
(its tag differs) or when the job leaves the lane queue (``replay_live``
falls). ``replay_release`` with the replay's tag moves the feed on.

The replay can run while the previous job still scans, so a cached switch
costs the lane the same few cycles on every bank, however long its
approximate literals are. When the previous job sends beats without a gap
until its end, the replay runs after its last beat and the new job's beats
wait up to eight cycles in the matcher's four-entry FIFO. The lane then
stalls once that FIFO is full, but the new job's first byte is already
scanned, and the candidate stream waits for the matcher's watermark as
before, so the order of items holds.

Verifier and stores
-------------------

``ppk_verify`` holds one ``ppk_verify_lane`` per lane and the stores. A lane
pipeline takes one candidate per cycle and keeps items in order throughout.
From the tail walk on, an item is a prefilter candidate with its hit list
(at most six literals), a one-byte or approximate item, or the single empty
item of a prefilter candidate without hits, which releases the window and
retires the candidate.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - intake
     - candidate and slot layout registered, a history window taken for a
       prefilter candidate (the lowest free one of 12 per lane)
   * - history
     - the 64 raw and folded bytes arrive and are kept in the window
   * - hash
     - for every present length class with a firing bucket in its mask
       from the slot layout, its home row and the row after it, eight row
       requests in all with their addresses and one-hot banks, and the
       fingerprints fp(4) to fp(8). The class-3 row takes the mixed bytes
       s4 to s7
   * - index read
     - up to eight rows on eight ports bound to banks
   * - tail walk
     - 32 entries (two rows of each class), an entry passing on its class,
       length, ``more`` and tail or fingerprint. Each candidate leaves as
       one item with its hit list. A prefilter candidate without hits frees
       its window here
   * - word gather
     - the word addresses of the hits (at most 6 × 3) reduced to at most four
       distinct words, the region base added and the one-hot banks decoded
   * - word read
     - up to four literal words per item on four ports bound to banks
   * - compare
     - two literals a cycle, taken from the oldest two items when the head
       has one left, each aligned to end at byte 63 and compared with the
       raw or folded window, and refused when it is longer than the valid
       history. A literal goes on when it is confirmed or is its item's last
   * - fanout read
     - rule store words of both literals of a pair on six ports bound to
       banks
   * - event send
     - four events a cycle from the literals of one end position,
       registered for the tracker

One-byte and approximate items pass the index, gather and word steps in
order, one a cycle, without reads. Each read step is a ``ppk_verify_read``,
with the ports and places of one lane:

.. list-table::
   :header-rows: 1

   * - Step
     - Ports
     - Reads per item
     - Items
   * - index read
     - 8
     - 8
     - 8
   * - word read
     - 4
     - 4
     - 8
   * - fanout read
     - 6
     - 6
     - 6

An item holds its place for at least five cycles, from its push to its pop,
so four places would pass only 0.8 items a cycle, and the steps keep eight
(six in the fanout).

A port is bound to one bank while it holds reads, and it keeps its lane's
reads for that bank in a two-deep FIFO (positions p and p + 1), so it keeps
requesting at a busy bank across two positions. A step never binds two
ports to one bank. Each cycle the step places the reads of its oldest item
with unplaced reads, from flops:

* a read whose bank is bound to a port with room joins that port's FIFO;
* a read of an unbound bank is a candidate for a new binding, ranked by its
  read index;
* a second read of one item at one bank waits a cycle and then joins that
  bank's port. Within the ruleset limits no item has two reads at one bank,
  because the pair stage sends the second literal of a fanout pair that
  straddles two positions a cycle later as an item of its own, so only an
  image outside the limits reaches this path;
* free ports take the candidates in rank order, first the ports found empty
  in flops, then the ports whose last read is granted in this cycle.

The late part of the last step is a prefix count over the grant bits and a
select, about seven levels after the grant, so a port that is rebound
requests in the next cycle with no bubble. Positions that alternate between
two disjoint sets of fully contended banks need exactly that. An item that
is not fully placed stays the oldest, and items leave in order once all
their words are in. The step asserts that no two reads of one item name one
bank, and a testbench that loads an image outside the limits turns the
assertion off.

The walk keeps the two oldest candidates in registers, each with its 32
row entries and its mask of hits. A candidate with more than six hits,
which only an image outside the limits has, leaves as several items, slower
but never wrong. The event stage keeps two literal pairs in registers and
reads the fanout step's head as a third, so while an end position has four
records left it sees at least four of them, and it registers the next four
records of the position's literals as one tracker group. The tag and end
position of every two literals it sees are compared beside the search for
the oldest, so the group's members are an AND-OR of those compares and
the oldest one's one-hot. A group never mixes end positions, because the
tracker takes one position per cycle. A literal whose records are all sent
retires, and the candidate's last literal frees its place in the 32-entry
flight queue, which holds the position of every item in flight.

Most prefilter candidates find no hit in the walk (on random payload against
2,048 literals of 8 to 12 bytes, about one position in five is a candidate
and fewer than one in 1,000 of them has a hit). Such a candidate needs its
history window no longer, so the walk frees it, and the windows are kept as
a free mask rather than a ring, because older candidates still hold theirs
until the compare. A count of the candidates past the walk that the fanout
has not yet retired tells whether the walk's candidate is the oldest in
flight. When the count is zero, a candidate without hits is dropped at the
walk and its flight entry retired at once, and otherwise it goes on to the
fanout as an empty item. The compare frees a window only for a literal with
``lookup`` set, which an empty item never has, because its window may
already belong to a younger candidate. A window is then held about 11
cycles for a candidate without hits, and the watermark passes it as soon as
it leaves the walk. The lane
watermark is passed on to the tracker once every item taken before it has
left, that is from the flight queue's oldest position. While no item is
in flight the lane watermark is passed through in the cycle it arrives,
and otherwise from a register.  While a candidate is in the intake or
history stage its position is sent as the hold.

The status port ``verify_csr_confirm`` carries one confirmation a cycle,
so the lane keeps the second of a pair in a 32-bit count and pulses it in a
later cycle. The compare's confirmations are registered before they reach
the count, which then only steps up or down by one, and the first pulse
comes a cycle after the compare. The confirm counter of ``PERF`` therefore
lags behind the verifier by the count and that cycle, and cannot lose a
confirmation within 2^32 cycles.

Stores
~~~~~~

Each store is a ``ppk_store_xbar`` of 64 single-port banks. Store word a is
in bank a mod 64 at bank row a / 64, so region word w of a slot whose
region starts at b is in bank (b + w) mod 64. The verifier adds the region
base to every index row, literal word and record word it reads, and the
ruleset manager writes image word w to base + w, with no placement function
in between. The ports are grouped by lane, port p belonging to lane
p / ports per lane.

.. list-table::
   :header-rows: 1

   * - Store
     - Words
     - Banks
     - Read ports
   * - literal (``ppk_lit_store``)
     - 4,096 × 256 bits
     - 64 × 64
     - 48, ``LANE_PORTS`` = 12 per lane: 4 word ports, then 8 index ports
   * - rule
     - 16,384 × 256 bits
     - 64 × 256
     - 24, ``LANE_PORTS`` = 6 per lane, the fanout ports

Each port has a request, an address, a one-hot bank and a grant, and its
data returns two cycles after the grant on the port's own 64:1 multiplexer,
with the (item, read) tag following in a two-stage pipeline. At every bank a
lane has one request, the OR of its ports bound to the bank, and one
presented row. A lane keeps its presented row at a bank until it is granted.
When it picks a new row, the lowest port index asking for the bank wins, so
a word port goes before an index port. A grant pops exactly that one port
of the lane. In one image, index and word columns are disjoint, so an index
port and a word port of one lane meet at a bank only when the lane crosses
a change of slot.

Each bank arbitrates round-robin over the four lanes, work-conserving, with
a 2-bit pointer that moves past the winner. Same-row sharing is kept: the
bank serves every requesting lane whose presented row equals the winner's,
and the pointer moves on the winner only. The six row compares of the
lanes' presented rows at each bank are formed beside the arbiter, and a
grant only ANDs the winner with them, which keeps a row multiplexer and
comparator off the grant path. The store exports each bank's grant bits per
lane to its checker.

A load write takes its bank in any cycle in which the bank has no request.
A write that has waited 16 cycles holds off the requests of its bank for one
cycle, so every store takes at least one write per 16 cycles under any
traffic. The writes go one at a time in image order to consecutive store
words, so a bank takes at most one write per 64 image words.

``ppk_store_check`` asserts, for every bank and lane:

* a lane's request held at a bank is granted within 4 cycles of its first
  presentation, itself included, or 5 when a forced load write took the
  bank in that window, and while it is held no other lane wins the bank
  twice;
* a grant pops at most one port of a lane;
* an index port waiting behind its lane's word port at a bank presents its
  row once the word port is empty, and is granted within the bound above
  from then. The word port holds at most the eight older-slot items of the
  word step, one read each, so the wait is at most 36 cycles, once per
  change of slot;
* a load write waits at most 16 cycles, one write goes per cycle, and no
  grant is given without a request.

Bank bound
~~~~~~~~~~

The image builder places every image so that each bank of either store
takes at most one read per lane per position, and the interface
specification (Ruleset limits) states the rules. A bank therefore takes at
most four reads per position, which its round-robin arbiter serves in four
cycles, the lane floor. This bound replaces the earlier probability table of
the busiest bank under keyed placement.

Some cases from the bound:

* Banks A, B and C read by every lane at every position with different
  rows: every lane gets each bank once in four cycles, 4 cycles a position.
* Four lanes aimed at one bank with four payloads, their other reads in
  banks of their own: the bank grants lane 0 to lane 3 in turn, exactly the
  bound.
* Positions that alternate between two disjoint sets of banks, each fully
  contended: 8 cycles per two positions, with no slack, which is why the
  rebind must have no bubble. The read step's unit test does not reach this
  case, because its alternating case leaves the banks below full contention
  (1.995 cycles a position against a bound of 4).
* A lane that changes from slot A (literal base 0, Λ = 16, word column 40)
  to slot B (base 1,064, class-3 share from column 0): its word port
  presents bank 40 row 3 and is popped first, then its index port presents
  row 28. Neither port takes the other's data.
* Four slots at literal bases 0, 1,024, 2,048 and 3,072, each holding only
  ``abc``, ``bca`` and ``cab``: class 1 has two rows in two columns, each
  lane reads two banks once per position, and each bank takes four reads, 4
  cycles a position.

Four lanes aimed at one bank, and the alternating sets, run at exactly four
cycles a position, so the bank's idle cycles at a job's start and end are
not made up, and a forced load write costs the four lanes one cycle. A job
start also costs a lane its waits for payload, context and table banks,
about 190 cycles a job at 180 cycles' memory latency. The interface
specification (Performance targets) gives the measured figures of these
cases.

Budget
~~~~~~

The lane floor of 0.25 bytes per cycle leaves four cycles per position. The
table gives what each stage of one lane needs per position at the ruleset
limits: d one-byte or approximate items (d at most 2), n examined literals
including the direct ones (at most 6), w literal words (at most 4), r rule
words (at most 6) and e events (at most 12). The contended column assumes
that every bank the position reads is shared by all four lanes with
different rows.

.. list-table::
   :header-rows: 1

   * - Stage
     - Rate
     - Uncontended
     - Contended
   * - intake, history, hash
     - one item per cycle
     - 1 + d, at most 3
     - the same
   * - index read (8 ports)
     - up to 8 rows in 8 banks at once
     - 1 + d, at most 3
     - 4
   * - tail walk
     - one candidate per cycle
     - 1 + d, at most 3
     - the same
   * - word gather
     - one item per cycle
     - 1 + d, at most 3
     - the same
   * - word read (4 ports)
     - up to 4 words at once
     - 1 + d, at most 3
     - 4
   * - compare
     - two literals per cycle, across items
     - n over two, rounded up, at most 3
     - the same
   * - fanout read (6 ports)
     - up to 3 pairs, 6 words
     - n over two, rounded up, at most 3
     - 4
   * - event send, tracker
     - four events per cycle
     - e over four, rounded up, at most 3
     - the same
   * - matches to the result writer
     - a group per cycle when dropped, the records that fit in the open
       beat when written
     - e over four, rounded up, at most 3, when dropped
     - the same

Every event can be the last component of its rule, so a position can end 12
rule matches. The manager port takes one 32-byte beat (four records) a
cycle for all lanes, so the budget holds only for matches that are dropped
at the job's capacity or match limit.

Because the compare pairs literals across items, a position never brings
more than three fanout pairs, and the six-place fanout step holds two
positions. The all-``z`` payload against ``z``, ``zz``, ``zzz``, ``zzzz``,
``zzzzz`` and ``zzzzzzzz`` gives three pairs, so compare takes 3 cycles and
the fanout 3 items.

A prefilter candidate with hits holds the lane's mark for about 25 cycles,
and one without hits, dropped at the walk, for about 16. At 0.875 beats per
cycle the first needs about 22 + 6 beats of class FIFO. The FIFO holds 48
entries, so a few candidates with hits in a row, or a candidate without
hits that follows one with hits and so goes on to the fanout, do not stall
the scan. These figures are estimates.

At 14 bytes per cycle with one candidate at every fifth position, a lane
takes 0.7 candidates a cycle. With a window held about 11 cycles by a
candidate without hits, 12 windows allow about 1.1 a cycle. The candidate
group FIFO of 16 entries takes up the bursts of beats with up to four
candidates, which the item register sends one a cycle.
On the built RTL ``perf_scan`` measured 14.61 bytes per cycle and ``perf_latency``
42 cycles at worst (``make test``).

Estimated cost
~~~~~~~~~~~~~~

The change of the index, read queues and bank placement adds the cells and
flops below to the full build. They are estimates from the design, not
synthesis results, and ``make synth`` will count them.

.. list-table::
   :header-rows: 1

   * - Item
     - Cells, est.
     - Flops, est.
   * - return ports, 48 literal (was 20) and 24 rule (was 12), 64:1 × 256 bits each
     - +240k
     - +10k
   * - port binding, FIFOs and placement of the read steps
     - +20k
     - +2.5k
   * - walk of 2 × 32 entries, 8 more entries × 64 bits × 2 × 4 lanes
     -
     - +4.1k
   * - walk fingerprints, 5 × 24 bits × 2 candidates × 4 lanes
     -
     - +1.0k
   * - hash stage fingerprints, 5 × 24 bits × 4 lanes
     -
     - +0.5k
   * - fingerprint, class-3 row and walk compare logic
     - +30k
     -
   * - compare across items, held literal and second window select
     - +2k
     - +0.5k
   * - row select and pop priority per bank and lane
     - +2k
     - 0
   * - four-lane round-robin arbiters per bank, replacing the 20- and 12-port
       arbiters
     - −10k
     - −0.5k
   * - class FIFO, 8 more entries per lane
     - +2k
     - +3.4k

That comes to about 286k cells and 21.5k flops more than the verifier's
558,923 cells and 130,572 flops in the table of cells, flops and macros. The
40 extra 64:1 return ports are the largest cost, and the verifier's worst
slack in that table is −276 ps. The rebind adds about seven levels after the grant
and the row select one more.

The history windows freed at the walk and the deeper candidate and class
FIFOs add the following, again estimated from the design:

.. list-table::
   :header-rows: 1

   * - Item
     - Cells, est.
     - Flops, est.
   * - 4 more history windows of 1,031 bits per lane
     - +8k
     - +16.5k
   * - window select of the compare, 12:1 instead of 8:1, two 1,024-bit
       picks per lane
     - +10k
     -
   * - class FIFO, 16 more entries of about 107 bits per lane
     - +3k
     - +6.8k
   * - candidate group FIFO, 8 more entries of about 190 bits per lane
     - +3k
     - +6.1k
   * - free mask, its encoder, the count past the walk and the drop
     - +1k
     - +0.1k

The drop adds one OR to the gather's ready on its way into the walk's load.
``make synth-verify`` (one lane of the reduced build) gives the figures
below against the same run on the RTL before the change. The index read
step's path from its placement pointer to a port's oldest read moves by
100 ps or more between runs whose surroundings differ, although its RTL is
the same.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells (registers)
     - 520,324 (71,649)
     - 535,029 (75,810)
   * - Lane top level, cells (flops)
     - 68,577 (12,526)
     - 84,249 (16,665)
   * - Worst setup slack at 2,780 ps (built against 2,450 ps)
     - +52.4 ps, index read step
     - +65.5 ps, index read step
   * - Lane top level, compare included
     - +351.4 ps
     - +174.3 ps

``make synth-reduced`` on the merged RTL gave 1,307,791 cells and a worst
slack of +32.1 ps, on the lane input's job end from the scan shift
register, with the verifier's index read step at +32.9 ps.

Tracker
-------

``ppk_track`` holds the job state, the entry table and the match FIFO.
``ppk_track_sched`` takes events into a 16-beat FIFO (four events per
beat), followed by a register for the head beat, and class beats into a
two-entry FIFO, and latches the verifier watermark per tag. Its scheduler
applies up to four class positions per cycle, in order, below the
watermark and no more than seven positions past the oldest unprocessed
event, and then issues the group of events that end at the oldest position
once that position's class failures are in. Seven positions let the whole
beat after an event's own beat be applied in the cycle the event is issued,
so the next event is due one cycle later and a beat with events of one end
position costs no more than a beat without. The tracker then keeps the
scan's rate through a run of hits and does not fall further behind the
verifier's watermark at each event. Every event of the head beat is
compared with the job's tag, the next position and the class beat's bytes
in parallel, and the first event not yet issued only selects among those
results, so the used mask of the head beat stays off the position
compares. The bytes to apply are also found for each event that could come
first, and for none, and the first event left selects among the five. The
class FIFO holds the position of each byte of a beat, and of the byte after
it, beside the beat, so no adder sits between the FIFO's read mux and those
compares. The last byte applied is found as a one-hot, which selects the new
positions and the step size among values formed per byte. Because the bytes
of a beat are consecutive, each last byte places the failing bytes at fixed
ages, and no age is subtracted. The scheduler's advance (positions, failing
bytes per class) is registered, and the entry table and the class history
apply it one cycle later. A second position register holds the position
they have applied, and every age below is counted from it.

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
     - read the link-in and link-out entries as stored and register them,
       with the applied position and the link-in class history of this
       cycle; form the start, nearest and farthest end ages of each start;
       decode the link-out class of each event as a one-hot
   * - C, test
     - ``ppk_track_link`` places the link-in entry's bitmap at the position
       of stage B and tests its ends, and the ends still on their way into
       it, against each start with the gap bounds and the class history of
       stage B, which also blocks the open runs (see below); cap the
       link-out entry's open runs up to this cycle's advance, mark the runs
       that no longer count at the group's end, and find the first failing
       byte of the link-out class after the group's end up to the same
       point; register the marks and the group's end for stage D
   * - D, update
     - a satisfied last component becomes a match, and any other satisfied
       component updates its own entry in ``ppk_track_update`` (one per
       event slot) and writes it back, allocating one of four free entries
       picked by ``ppk_track_alloc`` in the cycle before (the highest free
       entry goes to a restore and the four lowest of the rest to
       allocations, both found in log steps); only this cycle's advance is
       added to the caps of stage C, so no history is searched here

Stage C selects the link-out class history and the advance's failing bytes
by the one-hot of stage B, so its cap searches do not start behind a class
decoder, and it counts their ages from its own copy of the applied
position, which is loaded from the scheduler's position every cycle. For
stage D, stage C registers the group's end, one copy for each update, and a
mark for each run of the link-out entry that no longer counts at that end
(see Entries), so stage D has no compare ahead of its run selects. A run
that takes its cap from the history in stage C is tested by that cap's age,
as the search gives it, against the ages of the group's end and of the
run's first end from the applied position, so the marks do not wait for
the cap's position to be subtracted.

The test in stage C sees the entry as it was in stage B, so it misses the
ends that the groups one and two cycles ahead are still writing. Those ends
(rule, component and end of each event of the group in stage D and of the
group in stage D a cycle before) are forwarded to stage C and tested one by
one against the history, which gives the same answer as the entry would on
a clean job. An end at a position never serves an event at the same
position, so groups of one position need nothing from each other.

The link-out entry that stage D updates is read in stage B, and the two
groups ahead can still write it. When the group in stage D writes the same
rule and component in that cycle, into the entry or as a new allocation,
stage B takes that write instead of the table, and stage C does the same
with the write of the group in stage D one cycle later. A write taken over
is capped up to the advance of its own cycle already, so stage C caps only
the copy read from the table. Stage C also takes the marks of such a write,
which stage D finds for the end of the group in stage C: for each run it
keeps, before the merge picks it, and for the new or extended run after. A group never holds two events of one rule
and component, because its events share one end position and each component
is in the record list of exactly one literal, so each entry has at most one
write a cycle.

The lookup in stage A misses entries allocated while the group is in
flight, so stages B, C and D each take over the entries allocated in the
cycle before them under their keys. Stages B and D also drop an entry that
has freed itself since the lookup. A freed entry is picked as a candidate
(for an allocation or a restore) one cycle later and written one cycle
after that, so it cannot carry another key before stage D sees it freed. No
group waits on another.

Entries
~~~~~~~

``ppk_track_table`` holds the entries in flop arrays indexed by entry
number: a valid bit, a tag, the key of the link out (rule, component,
form, horizon, class, merge width, gap minimum), the newest end and a
176-bit body, used
as one run for the counter form, a 76-bit bitmap or four runs for the
interval form. A run holds its first and last end and the first failing
byte of the link class after its last end (the cap). Positions are kept
modulo 2^14. The ages and caps that the cap searches count from the
applied position, and the distances from a new end that stage C and the
merge test, are subtracted with log-depth carries
(``pos_diff`` of ``ppk_track_pkg``), because synthesis maps a plain
subtraction as a ripple carry. Apart from the lookup compares of stage A,
the only logic of an entry is its write select and its free test. Every update is done by the
four ``ppk_track_update`` units of stage D, and the stored form is brought
up to date only where an entry is read:

.. list-table::
   :header-rows: 1

   * - Stored form
     - Brought up to date
   * - A run without a cap has no failing byte of the link class between
       its last end and the position at which the entry was written. Every
       such run of an entry therefore has the same cap, the first failing
       byte after the entry's newest end.
     - In stage C and the save, from the class history: the oldest failing
       byte younger than the newest end, within the 76 most recent
       positions. Stage C tests the link-in entry against these bytes
       without writing the caps, and caps the link-out entry up to the
       advance of its cycle, so stage D adds only its own advance.
   * - A bitmap is kept from its newest end: bit d is an end d positions
       before it, and bit 0 is set.
     - In stage C, shifted left by the position of stage B less the newest
       end; in stage D, a new end e shifts it by e less the newest end and
       sets bit 0
   * - Runs that no longer count are kept.
     - In stage C, against the group's end, by the two rules of Match
       semantics in the interface specification; stage D drops them before
       the merge. A run whose cap lies at or before the end and no more than
       the gap minimum after its first end holds no start. Its latest
       allowed start is the lesser of its cap and its last end plus the gap
       maximum and 1, so the run stops counting once its last end is more
       than the horizon old or its cap is the longest match (the horizon
       less the gap maximum) old. A cap after the end clips nothing yet.

``ppk_track_interval`` merges a new end into the newest run when the hole
between them is at most the merge width plus 1 and no failing byte lies
before the new end, or, with a gap minimum of 0, when the run's cap is the
new end itself, since the two intervals then abut. A merge keeps the run's
first end no more than 4,224 positions (the widest gap and one end, the
longest match, and 64 for the slack) before the new end, so no run reaches
back far enough for its ages to wrap, and no start in flight sees the
difference. Otherwise the new end is pushed as run 0 and the runs newer than
the first one that no longer counts move down a place, which drops that
run. OVERFLOW is set only when all four count, and then the oldest is
dropped. Because an insert trails the applied position, a run can already
carry a failing byte after the new end, and such a cap makes the run stop
counting neither here nor for the counter form, which sets RETRIGGER only
while its one run counts. The failing bytes of the cycle's own advance cap
the open runs after the merge.

An entry of the current job frees itself at an advance when its newest end
can serve no event in flight: an entry of any form whose newest end is
more than the horizon plus 8 positions old, a counter or interval entry
whose newest end lies before a failing byte of its class that this advance
takes past 71 positions, and a bitmap entry whose newest end would pass
bit 75. The second test comes from ``ppk_track_class``, which finds, per
class, the newest failing byte at ages 72 up to 71 plus the previous
advance. It is what keeps a valid entry's failing bytes after its newest
end within 76 positions, and so within the history the stages search. A
write in the same cycle keeps the entry.

These tests hold because an end in flight lies close behind the positions
they read. A group issued in cycle t with end e is the first event left in
that cycle, so the scheduler's advance of cycle t reaches at most e + 7 and
the next one at most e + 11. The horizon and failing-byte tests read the
applied position, at most e + 7 while the group is in stages B and C, so
an entry they free is more than its horizon, or a failing byte is more
than 64 positions, older than e. The bitmap test reads the position after
the advance under way, at most e + 11 in stage C, so a freed bitmap's
newest end is at least 65 positions older than e. Stages B and D drop the
entries freed up to stage C, and none of those can serve e. The same
bounds keep the four-bit ages of the stages in range: at most 7 for the
event in stage B and in the cap search of stage C, and at most 11 for the
ends forwarded to stage C and for the group's end in stage D. The tracker's
checker asserts both position bounds against ``SLACK`` (8) and the bitmap's
76 bits less 64, and asserts the forwarded and stage D ages.

``ppk_track_class`` keeps 128 positions of failures per class, restored
from the context. The next flow's class beats are collected beside the
history and loaded at its job start, together with a beat of that job that
arrives in the start cycle. A beat of the current job is shifted by the
positions applied since its start and added to the history, so it keeps its
place when it arrives with or after an advance. At the end of each job it
keeps the job's tag, its last applied position and the 76 most recent
positions of every class, with a beat arriving in that cycle, for the save,
in two sets used in turn, because the next job of the lane can finish while
the save still streams.

Save and restore
~~~~~~~~~~~~~~~~

``ppk_track_save`` restores entry beats into free entries as they arrive,
under the job's tag, so the next flow's entries load while the current one
scans. A restored bitmap, which the context holds from the job's last
position, is moved to its newest end, its lowest set bit. A beat that finds
no free entry is dropped and sets OVERFLOW on that job. A new entry is
allocated only while the current job and the job before it hold fewer than
94 entries (15 in the reduced build), otherwise OVERFLOW is set.
``ppk_track_alloc`` counts their entries a cycle late, with a restore for
the current job in that cycle, and stage D adds the allocations of the last
cycle and of the slots ahead of each one. Entries restored for a job that
has not started carry a flag and are not counted, so the next flow's
entries never reduce the job's 94, and the other 34 (17) entries stay free
for them. A flag, and not the tag, marks them because the next job can
take the tag of the job before. While the job before still holds entries, a
group is issued only when the events of the groups in flight that could
allocate, and four more, fit in the 94 (15), so the entries that the job
before holds until its save are waited for and never refused. At a job
start, entries of tags other than the new job and the one before it are
dropped.

Whether the job before holds an entry is registered each cycle from the
table, as any held entry whose tag is not the current job's. Entries
restored for a job that has not started are left out, because they are freed
only after the current job ends and the wait would then never end. A job
before on the current job's tag counts as the job's own, since its save is
refused until the job ends. The wait ends because the lane asks for the
save of every job, FLOW_END, discard and STATE_RESET jobs included. That
save can start once the lane's save unit has committed and reported the job
before it, which a write-back held up on the write channel can delay, but
none of these steps needs the current job's groups.

At a job start the table can hold the job before's 94 entries (15 in the
reduced build) for its save and the new job's 25 (11) restored ones, which
leaves no room for the next flow's 25 (11). An entry beat of a job that has
not started is therefore refused while the current job and the job before
hold more than 94 (15). The count is the one the allocations use,
registered so that no adder lies on the context port's ready. It holds a
started job's restored entries as the job's own only three cycles after the
start, so such beats are also refused in the cycle of a start and the two
after it. Class failure beats and the current job's beats are never
refused. A refused beat waits in the lane's context FIFO and the manager's
load FIFO, which stops reading the cache banks while it is full. The save
of the job before uses neither, so it always goes on and frees the entries.
With at most 94 (15) held and a context of at most 25 (11), a restore beat
always finds a free entry, and only a context of more entries than a save
keeps, which the engine never writes, can lose one.

The save takes the set of kept history of its own tag at the request,
streams the four class failure beats and up to 25 entries (11 in the
reduced build) and then frees the job's entries. The reduced build keeps 11
so that a restore always fits beside a job that fills its 15. The up to
five entries offered in one cycle are skipped by the next cycle's picks,
and the highest free entry goes to the restore, so a job's last allocation
needs seven free entries. With the job's last entry still free, the
reserve of 17 leaves room for a restore of 11, and the full build's 34
leave room for 28, more than a save holds. A saved entry beat holds the
body in bits [175:0], the newest end in [189:176] and the link-out key in
[249:190], with the rest zero. The interface specification leaves this
format private to the engine, and ``ppk_track_save.sv`` lists its fields.

In the four cycles after the request the save scans a quarter of the table
a cycle (32 entries, 8 in the reduced build) and tests each entry by the
whole save rule (Flow contexts in the interface specification). A counter
or intervals entry passes when its newest end lies less than its horizon
before the job's last position, its link class has no failing byte after the
newest end 63 or more positions back, and one of its runs, with the open
runs capped from the kept set, still counts at an end at the next expected
offset by the test (``span_gone``) whose rules stage C applies at a new end.
A bitmap passes on the horizon test alone. A one-hot step register selects
the quarter, and the ages from the job's last position are subtracted with
log-depth carries. The next expected offset is taken from ``saved_pos``,
which follows the kept set that the request selects, so it is valid from the
first scan step.

Once the last quarter is registered, the count of the job's passing entries
gives the dropped flag (more than 25, 11 in the reduced build), and the save
raises ``track_lane_save_decided`` until it ends. The candidates are the
passing entries, picked lowest first as soon as their quarter has been
scanned. A picked entry has its open runs capped and its bitmap placed at
the job's last position, is registered and is sent. Whether a beat is the
last is known only when the candidates run out, so the newest beat, first
the last class failure beat and then each entry, waits in a hold register
until the next candidate arrives or none is left. The count is the number of
entry beats sent, and a candidate after 25 (11) entries ends the save. The
save's checker (``ppk_track_save_check``) tests every entry beat against the
rule on its own, and the count, the decided dropped flag and the beats'
OVERFLOW against the job's live entries at the request.

When the lane takes every beat, a save with no candidate reaches its last
beat 6 cycles after the request and one with n entries 6 + n cycles after
it, or up to 2 more when the entries lie in the last two quarters. The
dropped flag is known 5 cycles after the request in every case. The scan's
test is 32 copies of the cap test, which bring the save unit to 125,768
cells in the full build. With the reduced tables its path from the kept set
into ``live_q`` is the tracker's worst (see Tracker alone).

Matches
~~~~~~~

The matches of a group leave stage D together as one ``ppk_match_group_t``
(tag, end position, a valid bit and a rule per event slot) and go through an
eight-entry FIFO of groups in end order. One group enters and one leaves per
cycle, so the tracker passes up to four matches a cycle, as many as it
issues events. A group is issued only when the FIFO has room for every group
in stages B to D that holds a last component, and for one more.
``track_lane_done`` is raised after the job's last class beat once the
registered advance is applied, no event is in flight and the FIFO is empty.
A match enters the FIFO four cycles after its group is issued, two more
than with a single update stage, and an event reaches
issue one cycle later through the head register, so the job end, the
completion record, the save and the start of the tracker's next job come up
to three cycles later.

Result writer
-------------

``ppk_result`` keeps per tag, in flops, the job's ring, cookie, flow,
reason, result address and limit (the lower of the capacity and
``MATCH_LIMIT``). Malformed jobs wait in a 16-entry FIFO. Each lane has a
``ppk_result_lane`` that takes one group of matches at a time. While the
job has written fewer records than its limit, it writes in each cycle as
many of the group's matches as fit in the open beat and under the limit,
lowest event slot first. Once the limit is reached, it counts every match
left in the group in one cycle and writes none, so a job whose capacity or
limit is used up takes a group a cycle. It places four records per beat in
an eight-beat buffer with write strobes for a partial beat and closes a
burst at eight beats or a 256-byte boundary. It queues bursts and
completions in a four-entry FIFO, and a job end waits for the job's last
match.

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
grants in a row as its weight (0 counts as 1). The hold lasts through cycles
without a grant and ends early only when another requester is granted while
the holder does not request. The round-robin pointer moves past each
requester as its run starts, so a requester that keeps requesting waits at
most as many grants as the other weights add up to. ``ppk_ram_sp`` is a
single-port RAM with a registered read and no read-through on a write. ``ppk_ram_1r1w`` has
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
     - 64 × 64 × 256 bits (128 KiB)
     - ``ppk_ram_sp`` macros
   * - rule store
     - 64 × 256 × 256 bits (512 KiB)
     - ``ppk_ram_sp`` macros
   * - tracker entries
     - 128 per lane
     - flops

Smaller state is kept in flops: the dispatcher windows and tag table, the
context cache tags, the decoder's folded values (2 × 256 bytes per lane),
the verifier's history windows (8 × 128 bytes per lane), the lane's class
FIFO (32 entries), the tracker class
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

Cells, flops and macros
~~~~~~~~~~~~~~~~~~~~~~~

The table gives the figures of commit c45615a, the RTL before this
release's changes to the tracker, verifier, lane, DMA, context manager and
front units. Each entry is full build / reduced build, from ``make synth``
and ``make synth-reduced``. Cells include the macros. Lane and tracker rows
give one lane, and the full build has four. The slack is the worst setup
slack in ps of the unit's kept instances, with the lanes taken together.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst slack (ps)
   * - Registers and rings (``ppk_csr``, ``ppk_ring_fetch``)
     - 41,573 / 36,103
     - 9,101 / 8,213
     - 8 / 8
     - −103 / −170
   * - Dispatcher
     - 36,556 / 36,295
     - 7,040 / 6,972
     - 9 / 8
     - −620 / −244
   * - AXI manager and DMA
     - 49,914 / 33,516
     - 15,237 / 9,855
     - 0 / 0
     - −312 / 643
   * - Context manager
     - 58,334 / 26,343
     - 11,709 / 5,512
     - 8 / 32
     - 124 / −7
   * - Ruleset manager
     - 15,766 / 17,004
     - 3,747 / 3,731
     - 14 / 14
     - −203 / −349
   * - Result writer
     - 75,664 / 43,948
     - 19,980 / 12,028
     - 0 / 0
     - 162 / −85
   * - Verifier with its stores
     - 558,923 / 132,538
     - 130,572 / 32,667
     - 80 / 80
     - −276 / −183
   * - Top-level logic
     - 34,015 / 26,367
     - 410 / 1,801
     - 0 / 0
     - 1,544 / −112
   * - Lane input buffer
     - 11,026 / 11,103
     - 1,764 / 1,764
     - 4 / 4
     - −73 / −9
   * - Lane scan (decoder and prefilter)
     - 10,062 / 10,094
     - 4,222 / 4,222
     - 40 / 40
     - 561 / 297
   * - Lane history
     - 43,528 / 42,934
     - 6,913 / 6,913
     - 0 / 0
     - 250 / 92
   * - Lane approximate matcher
     - 346,207 / 345,008
     - 48,638 / 48,638
     - 0 / 0
     - 259 / −6
   * - Lane control, candidate stream and scan glue
     - 30,932 / 24,042
     - 4,608 / 4,609
     - 0 / 0
     - 108 / −97
   * - Lane context
     - 17,129 / 17,707
     - 2,748 / 2,748
     - 0 / 0
     - 412 / 640
   * - Tracker
     - 616,531 / 212,382
     - 54,226 / 26,385
     - 0 / 0
     - −6 / −131
   * - Tracker save
     - 18,812 / 5,393
     - 538 / 345
     - 0 / 0
     - 150 / 1,176
   * - Total
     - 5,247,653 / 1,020,777
     - 692,424 / 176,403
     - 295 / 186
     - −620 / −349

In the reduced build the DMA falls below the size that is kept apart, so its
path is counted in the top-level logic. The worst path of the full build is
the dispatcher's window pick (−620 ps), and that of the reduced build the
slot reference count of the ruleset manager (−349 ps). The total negative
slack is −672,773 ps on the full build and −106,343 ps on the reduced build.
With three threads on a shared machine, ``make synth-reduced`` took 5
minutes, and ``make synth`` wrote its netlist after 8 minutes and the
figures of its units within 20, in 4.5 GB.

In the full build the tracker holds 48% of the cells and the approximate
matcher 26%. In the reduced build of commit c45615a the approximate matcher
is the largest unit (34% of the cells), because its pattern table held 64
patterns per bank in both builds. The reduced build now holds 32, as
described under Layout of the reduced build.

Tracker alone
~~~~~~~~~~~~~

``make synth-track`` synthesizes the tracker of one lane, ``ppk_track``, as
its own top module with the same script, library and constraints, once with
the full tables and once with the reduced ones. Its ports are timed against
the clock with the input and output delays of the constraints, so the slack
differs from that of the same tracker inside the design. The table compares
the RTL before the cap search left stages B and D (before) with the RTL of
this section (after).

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells, full tables (128 entries)
     - 481,330
     - 493,891
   * - Flops, full tables
     - 57,270
     - 58,414
   * - Worst slack, full tables (ps)
     - −248 (update of stage D into the table)
     - −123 (restore from the ``lane_track_ctx`` port into the table)
   * - Scheduler into ``cur_next_q``, full tables (ps)
     - −85
     - +83 or more (worst flop of ``ppk_track`` itself, ``cur_base_q``)
   * - Worst slack of ``u_stages``, full tables (ps)
     - −216 (link-in read of stage B)
     - +114 (link-out entry of stage C)
   * - Cells, reduced tables (32 entries)
     - 211,006
     - 215,235
   * - Flops, reduced tables
     - 31,493
     - 32,637
   * - Worst slack, reduced tables (ps)
     - −188 (link-in read of stage B)
     - −169 (save beat of ``u_save``)
   * - Scheduler into ``cur_next_q``, reduced tables (ps)
     - −3
     - +106
   * - Worst slack of ``u_stages``, reduced tables (ps)
     - −188 (link-in read of stage B)
     - −17 (link-out entry of stage C)

Before entries became storage, the tracker had 622,686 cells and 54,772
flops with the full tables and 231,544 cells and 28,947 flops with the
reduced ones. The table's write selects and the read ports of stage B make
up most of the tracker (157,982 cells in ``u_table`` and 201,984 in
``u_stages`` with the full tables). The retiming adds 1,144 flops, mostly
the stored copy of the link-out entries between stages B and C (760) and the
byte positions kept in the class FIFO (150).

Stage B now ends at the raw reads, and the cap search runs at the start of
stage C, so stage D updates a copy whose caps need only its own advance. The
scheduler's compares start at the class FIFO's read mux without an adder,
and its worst path now runs from the head register of the event FIFO into
``advance_fail_q`` (+13 ps full, +2 ps reduced). Three paths still miss:

- With the full tables, the restore runs from the ``lane_track_ctx`` port,
  which the constraints give an input delay of 700 ps, through the anchor
  of a restored bitmap (lowest set bit and shift) in ``ppk_track_save`` and
  the entry's write select into ``body_q`` (−123 ps). Inside the design the
  beat comes from the lane's context FIFO.
- With the reduced tables, the save runs from the kept-history set select
  ``set_q`` through the cap search of ``ppk_track_save`` into ``out_q``
  (−169 ps), with the adders mapped as ripple carries.
- With the reduced tables, the link-out entry's cap search in stage C misses
  by 17 ps into ``place_body_d_q``, and the update of stage D by 2 ps into
  the table, both from the applied position.

Stage C has since taken over the group's end, the expiry limits and the
class select of the updates (see Tracker), and the save's scan takes its
quarter by the one-hot step. The reduced half of ``make synth-track`` then
gives a worst slack of +258 ps, from the scheduler's head register
``event_head_q`` into ``cur_next_q``. Its 20 worst register-to-register
paths all start at that register, so every path of the stages, the table and
the save has +268 ps or more. On the RTL before these changes the same run
gave +49 ps, from the save's ``scan_q`` into ``count_q``, followed by the
write of stage D into ``place_body_c_q`` (+57 ps) and into the table (+76
ps). The run has 220,975 cells and 32,805 flops, against 222,457 and
32,680 before. The scheduler's RTL did not change, and its path had +61 ps
in the run before, so its figure shows the spread between runs rather than
a gain. The full half, not run on the RTL just before these changes, gives
+27 ps, from the ``lane_track_ctx`` port into ``body_q``, +29 ps between
registers, from the class FIFO's read pointer into ``cur_next_q``, and
+238 ps for ``u_stages``, with 490,626 cells and 58,713 flops.

With the save's whole rule tested in its scan, ``make synth-track`` gives a
worst slack of +210.7 ps with the full tables (604,798 cells, 60,718 of them
registers), from the table's valid bits into the allocation candidates
``cand_row_q`` of ``u_alloc``. With the reduced tables it gives +251.4 ps
(255,281 cells, 33,356 registers), from the save's kept-set select
``set_q`` into ``live_q``. Before that change the same runs gave +139.2 ps
(511,065 cells) and +177.6 ps (234,212 cells), with the stage D update into
``place_gone_d_q`` the worst of ``u_stages`` at +228.2 ps and +177.6 ps.

With the scheduler seven positions ahead of the oldest event, the 76-bit
bitmap and bitmaps freed by their horizon (see Entries), ``make
synth-track`` gives +62.0 ps with the full tables (605,696 cells, 60,718
registers), from the group's end in stage D, ``group_age_end_d_q``, into
``place_gone_d_q``, followed by the allocation candidates at +154.5 ps. With
the reduced tables it gives +307.9 ps (256,424 cells, 33,356 registers), from
the save's ``set_q`` into ``live_q``. The scheduler has +395.3 ps and
+472.1 ps. The stage D path had +228.2 ps before the change, and a run with
a free-test slack of 12 positions, which was not kept, gave +128.9 ps on it.
Which part of the loss comes from the wider bitmap in the update and which
from the spread between runs was not traced.

The next table gives two runs of ``make synth-track`` without the count by
latest allowed start (DR-112), one with the expiry compares in stage D and
one with the marks of stage C in their place. Its report holds the worst
path of each unit and the 20 worst paths between registers. With the marks,
the stage D paths appear in neither, so only a bound is given for them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Expiry compares in stage D
     - Marks in stage C
   * - Stage D, full tables (ps)
     - +195.7 (``track_pos_q`` through the update into ``place_body_c_q``)
     - more than +204.3
   * - Stage D, reduced tables (ps)
     - +395.8 (into ``place_body_d_q``)
     - more than +315.1
   * - Worst slack of ``u_stages``, full tables (ps)
     - +195.7 (stage D)
     - +176.7 (cap search and marks of stage C into ``place_gone_d_q``)
   * - Worst slack of ``u_stages``, reduced tables (ps)
     - +395.8 (stage D)
     - +66.4 (cap search and marks of stage C into ``place_gone_d_q``)
   * - Cells and registers, full tables
     - 509,853 and 60,325
     - 508,122 and 60,220
   * - Cells and registers, reduced tables
     - 222,153 and 32,961
     - 226,995 and 32,856

Worst paths
~~~~~~~~~~~

The table gives the worst path of every unit of the full build that misses
the clock, from ``make synth`` at commit c45615a. Units of the four lanes
are taken together, so each row is a different unit, and the lane index is
written n. Nine units miss the clock, by at most 620 ps. The run ran out of
memory on the shared machine after the path reports of these nine units,
so the reports of the eleven next worst units are missing, while every
figure of the table above was written before.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start point
     - End point
     - Slack (ps)
   * - Dispatcher
     - ``u_dispatch/taken_hash_q[9]``
     - ``u_dispatch/g_ring[6].u_window.candidate_flow_q[9]``
     - −620
   * - Payload DMA
     - ``u_dma/g_lane[n].addr_q[1]``
     - ``u_dma/g_lane[n].addr_q[46]``
     - −312
   * - Verifier lane, word stage
     - ``u_verify.g_lane[n].u_lane/walk_hits_q[2]``
     - ``u_verify.g_lane[n].u_lane/u_word/g_port[0].queue_q[3][26]``
     - −276
   * - Ruleset manager
     - ``u_ring_fetch/u_desc_check.structure_desc_q[97]``
     - ``u_rsm/u_slots.count_q[94]``
     - −203
   * - Verifier lane, fanout read
     - ``u_verify.g_lane[n].u_lane/compare_item_q[21]``
     - ``u_verify.g_lane[n].u_lane/u_fanout/u_read/g_port[2].queue_q[3][16]``
     - −147
   * - Verifier lane, index stage
     - ``u_verify.g_lane[n].u_lane/s3_layout_q[68]``
     - ``u_verify.g_lane[n].u_lane/u_index/g_port[0].queue_q[5][18]``
     - −131
   * - Ring fetch
     - ``u_axi_mgr/u_r_skid.main_data_q[1]``
     - write address of a ``u_ring_fetch/u_buffer_even`` macro
     - −103
   * - Lane input buffer
     - ``g_lane[n].u_lane/u_input/pos_q[1]``
     - ``g_lane[n].u_lane/u_input/cur_q[116]``
     - −73
   * - Tracker
     - ``g_lane[n].u_track/u_stages/slot_d_q[265]``
     - ``g_lane[n].u_track/g_entry[78].u_entry.body_q[33]``
     - −6

The ring fetch's buffer writes have since been registered (see Ring fetch
and descriptor check), and the DMA's address adder has been split (see
Payload DMA). ``ppk_dma`` synthesized alone at the slow corner gave a worst
slack of +126 ps, against +7 ps for the earlier RTL on the same path to
``addr_q``. ``make synth-reduced`` at commit 11b67a8 then missed by 254 ps
from ``remaining_q`` through the read's cut into the walker's enables, so the
cut is now decided from registers (see Payload DMA). Synthesized alone
(``SYNTH_TOP=ppk_dma make synth``), the DMA gives +173 ps before that change,
from a candidate's beat count through the read pick into the walker's
enables, and +157 ps after it. The paths into ``addr_q`` then have +245 ps,
and the worst path runs from the job FIFO's read pointer through the segment
select and the block number's increment into ``addr_block_next_q``. The
second rule of the last read's pacing adds 57 flops. The DMA alone then
gives +236 ps on the same path, and the RTL without the rule, synthesized
again beside it with the same command, gives +235 ps (22,901 and 22,237
cells). Neither the full nor the reduced build has been synthesized since
these changes. The approximate matcher's spare state set (8,448 flops a
lane) and the context fill's landed bits are not in the figures above
either.

Reduced build after the last retiming
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two runs of ``make synth-reduced`` on the current RTL show the last two
rounds of retiming. The first followed the ring fetch's registered buffer
writes, the tracker's raw reads in stage B and the save that leaves out
entries the next job cannot use. The second added the DMA walker's
registered read cut, the verifier's registered confirmations, the
dispatcher's delayed reserved tail and the tracker scheduler's per-event
byte selection. The table gives the worst slack in ps of every unit that
misses in either run, with the lanes taken together.

.. list-table::
   :header-rows: 1

   * - Unit
     - First run
     - Second run
     - Worst path of the second run
   * - Payload DMA
     - −254.4
     - met
     -
   * - Verifier lane
     - −192.4
     - −35.3
     - ``s3_layout_q`` to ``s4_req_bank_q`` (index bank placement)
   * - Verifier word step
     - met
     - −39.2
     - ``g_port[n].read_ptr_q`` to itself
   * - Verifier fanout
     - +58.3
     - −9.8
     - ``pair_valid_q`` to ``beat_event_q``
   * - Dispatcher
     - −88.4
     - met
     -
   * - Tracker scheduler
     - −75.5
     - met
     -
   * - Tracker stages
     - −54.1
     - −73.2
     - ``slot_d_q`` to ``place_newest_d_q`` (stage D forward into stage C)
   * - Tracker table
     - −14.5
     - −61.3
     - ``u_sched/track_pos_q`` to ``body_q``
   * - Tracker save
     - +101.1
     - −9.9
     - ``scan_q`` to ``count_q``
   * - Whole build
     - −254.4 (1,144,128 cells)
     - −73.2 (1,145,006 cells)
     -

The verifier's fanout and word step moved by 70 and 220 ps without a
change to their own logic, so one run is not precise to better than tens of
ps.

Reduced build against a shorter synthesis period
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the tracker's stages, table and save and the fanout's event beat were
retimed (see Tracker alone), ``make synth-reduced`` built against the
constraints' 2,780 ps reported a worst slack of −204.6 ps, at 1,139,830
cells. The synthesis had met its own layout estimate with 9 ps to spare and
given the rest of the period to area, so paths that had met before (the
lane's candidate watermark from the approximate matcher's queue count, the
verifier's compare, the ring fetch's request) came out short in the timing
report. The synthesis now builds the netlist against a period of 2,450 ps,
and the reports still time it against the 2,780 ps of the constraints (see
``tools/README.rst``). The run of ``make synth-reduced`` at commit bd670f0
then met the clock everywhere:

.. list-table::
   :header-rows: 1

   * - Figure
     - Built against 2,780 ps
     - Built against 2,450 ps
   * - Worst setup slack at 2,780 ps
     - −204.6 ps
     - +183.9 ps
   * - Total negative slack
     - −32,024.5 ps
     - 0
   * - Cells (registers)
     - 1,139,830 (212,794)
     - 1,144,171 (212,794)
   * - Area
     - 500,488
     - 500,931
   * - Tightest units
     - lane candidate stream −204.6, verifier lane −160.9, verifier word step −135.8, ring fetch −108.1, tracker −101.8, result writer −79.3
     - tracker scheduler +183.9, result writer +211.5, dispatcher +246.7, verifier lane +252.4, tracker +261.4

The shorter period cost 0.1% of the area. With four threads on a machine
shared with other work, each run took 19 minutes. The full build has not
been synthesized against the shorter period.

Verifier after the index and placement change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-verify`` synthesizes ``ppk_verify`` of the reduced build alone
(one lane, both stores and their crossbars) against the 2,450 ps build
period and times it against 2,780 ps, with the constraint file's 700 ps
input delay on its ports. It gave 520,123 cells (71,521 registers), a worst
setup slack of +5.3 ps and no negative slack. The first run of the new lane
had missed by 248 ps, on the path from a read step's pointers through the
store grant to the late rebind. Each read port now keeps its busy flag, full
flag and oldest read in registers of its own, so the grant logic starts at
flops, and the rank and rebind counts are one-hot with AND-OR selects. The
checker asserts that the flags follow the pointers.

.. list-table::
   :header-rows: 1

   * - Part
     - Worst slack (ps)
   * - fanout read step
     - +5.3, from the input ``rsm_verify_store_wr`` through the store's write hold and grant to a port's ``oldest_q``; +23.3 register to register
   * - index read step
     - +145
   * - word read step
     - +186
   * - fanout
     - +225
   * - word gather
     - +245
   * - walk
     - +295
   * - pair
     - +533

In the whole chip ``rsm_verify_store_wr`` comes from the ruleset manager's
``store_q`` register. Its address bit drives 70 loads, and in the first run
of ``make synth-reduced`` after this change the path from it through the
forced write's bank compare to the index step's ``oldest_q`` missed by
71.2 ps. The crossbar now decodes the forced write's bank a cycle ahead into
a register per bank, since a waiting write keeps its address, and the write
address no longer reaches the grants. ``make synth-reduced`` at commit
88e72ad then gave the figures below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Reduced build after the verifier change
   * - Worst setup slack at 2,780 ps (built against 2,450 ps)
     - +100.7 ps, the lane candidate stream's watermark from the
       approximate matcher's ``b_beat_q``
   * - Total negative slack
     - 0
   * - Cells (registers)
     - 1,272,892 (204,051)
   * - Area
     - 520,123
   * - Tightest units
     - lane candidate stream +100.7, tracker stages +109.3, tracker table
       +112.7, tracker scheduler +258.2, dispatcher +278.1, verifier walk
       +430.4, fanout read step +445.1, index read step +456.3, word read
       step +539.9

Front units
~~~~~~~~~~~

The register block, ring fetch, dispatcher and ruleset manager were retimed
after the figures above were taken, as described in their sections. On this
release's RTL before that work, ``make synth`` gave a worst slack of −620 ps
on the dispatcher's path from ``taken_hash_q`` to a window's
``candidate_flow_q``. The full build has not been synthesized since, because
the run ran out of memory.

The table gives these units synthesized in ``ppk_top`` with the AXI manager,
DMA, context manager, result writer, verifier, lanes and trackers left as
black boxes (``SYNTH_BLACKBOX``, described in the tools README), before and
after the retiming. Cells include the macros. Such a run estimates wires for
its own small die, so you should expect less slack in the full build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, before / after
     - Flops, before / after
     - Worst slack (ps), before / after
     - Worst path after
   * - Register block (``ppk_csr``)
     - 28,414 / 28,047
     - 6,847 / 6,847
     - 444 / 394
     - ``ar_addr_q`` to ``r_data_q``
   * - Ring fetch
     - 12,301 / 12,335
     - 2,265 / 2,377
     - −22 / 330
     - ``u_csr/jr_clear_q`` to ``open_q``
   * - Dispatcher
     - 36,864 / 40,548
     - 7,046 / 7,212
     - 292 / 266
     - ``u_csr/cr_head_q`` to a window's ``conflict_q``
   * - Ruleset manager, slots and glue
     - 9,665 / 10,121
     - 2,241 / 2,245
     - 403 / 989
     - ``u_slots.ring_inc_q`` to ``u_slots.count_q``
   * - Ruleset load
     - 6,069 / 6,048
     - 1,502 / 1,502
     - 299 / 219
     - ``header_q`` to ``store_q``

Before the retiming the worst paths of these runs were the three that miss
in the full build: ``sel_ring_q`` to ``req_q`` in the ring fetch,
``taken_hash_q`` to ``candidate_flow_q`` in the dispatcher and the
descriptor check's ``structure_desc_q`` to the slot's ``count_q``. The
ruleset load is unchanged, so its figures show the spread between two runs.

The runs above leave the AXI manager out, so they cannot see its path from
the read skid into the ring fetch. That path is the worst of the reduced
build (−360 ps, ``make synth-reduced``) on this release's RTL before the
buffer writes were registered, as described under Ring fetch and descriptor
check. The next table gives the ring fetch and the AXI manager from
``make synth-reduced`` with ``SYNTH_BLACKBOX`` set to ``ppk_dma ppk_ctx_mgr
ppk_result ppk_verify ppk_lane ppk_track``, before and after that change.
The AXI manager's row leaves out its two write data FIFOs, which are kept
apart and were not changed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, before / after
     - Flops, before / after
     - Worst slack (ps), before / after
     - Worst path before
     - Worst path after
   * - Ring fetch
     - 12,282 / 13,205
     - 2,377 / 2,653
     - 229 / 94
     - ``u_axi_mgr/u_r_skid.main_data_q`` to the write address of a
       ``u_buffer_even`` macro
     - ``sel_index_q`` to ``req_q``
   * - AXI manager
     - 11,835 / 11,608
     - 2,248 / 2,248
     - 1,073 / 387
     - ``m_axi_awready`` to ``u_order_fifo.count_q``
     - ``m_axi_arready`` to the ring fetch's request skid

The 276 added flops hold the registered write (256 data bits, a 7-bit
address and two enables) and the delayed queue entry. After the change no
endpoint of the ring fetch, the write registers included, has less than
94 ps. Both worst paths after the change run through logic that did not
change. The request's address adder (``sel_index_q`` to ``req_q``) gave
276 ps in the run before, and the AXI manager's new worst path had more than
1,073 ps there. A repeat of the run after the change gave the same figures,
so a change of the RTL nearby, not the run itself, can move unchanged paths
by several hundred picoseconds. The whole reduced build has not been
synthesized since the change, so the −360 ps path is not yet confirmed
closed there.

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

Netlist checks
~~~~~~~~~~~~~~

Two runs of the simulator check the synthesized netlist of the reduced build
with the kit's cell models and the macro models of ``syn/models``. ``make
netlist-test`` runs one top-level test (``NETLIST_TEST``, ``reg_reset``
unless set) on the netlist with the testbench and reference model of ``make
test``. ``make netlist-reset`` starts the netlist from unknown state, holds
reset for 8 cycles with every input idle, and fails on any X or Z on any
output of ``ppk_top`` in the 32 cycles after reset is released
(``dv/netlist/ppk_netlist_reset.sv``). It counts the valids, readies,
responses and interrupts apart as control outputs. Both read
``build/synth-reduced/ppk_top.v`` unless ``NETLIST`` names another netlist,
and neither is part of ``make test``.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlist
     - Result
   * - ``make netlist-test`` (``reg_reset``, from unknown state)
     - ``make synth-reduced`` after the last retiming (second run of the
       table above)
     - passed in 54 s
   * - ``make netlist-reset``
     - the same netlist
     - passed, 0 unknown output samples in 47 s
   * - ``make netlist-test`` (``reg_reset``, from unknown state)
     - the flat netlist of ``make pnr``, commit a004217
     - passed, 1,191 cycles in 66 s
   * - ``make netlist-reset``
     - the flat netlist of ``make pnr``, commit a004217
     - fails with 288 unknown samples. Every control output is known from
       the release of reset on, but nine payload outputs of the manager port
       (``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_wdata``,
       ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_arid``, ``m_axi_araddr`` and
       ``m_axi_arlen``) stay unknown in all 32 cycles while their valids are
       low
   * - ``make netlist-reset``
     - ``make synth-reduced`` at commit c45615a
     - the same nine outputs unknown, 288 samples

A run of ``literal`` from unknown state on the netlist of ``make
synth-reduced`` passed cycle 938 of its 25,587 after about 7 minutes on the
loaded machine and was stopped, so ``reg_reset`` is the default test. A
second run on the flat netlist was ended by the machine's memory limit.


Layout of the reduced build
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` runs three steps, which you can also run alone. ``make
pnr-synth`` synthesizes the reduced build flat, with the inner stages kept
for the equivalence check. ``make pnr-layout`` lays the netlist out with the
settings of ``syn/pnr/config.mk`` and the constraints of
``syn/constraints.sdc``, resuming after the last step that finished, and
then prints the figures with ``syn/pnr/layout_figures.sh``. ``make
pnr-equiv`` proves the routed netlist equal to the RTL. The figures script
reads the worst setup and hold slack of each corner after clock tree
synthesis, global routing and the final step from the reports that
``syn/pnr/corner_slack.tcl`` writes, the routing state that
``syn/pnr/route_check.tcl`` writes after detailed routing, and the router's
DRC count from its violation report. It names the report of each figure.
``make pnr-layout`` fails when a report or a section is missing, when a net
is unrouted, when the router reports any DRC violation, and when the final
step has negative setup or hold slack at either corner. Negative slack after
clock tree synthesis or global routing is printed and does not fail, because
the later repairs can still meet it.

Every store macro has all its pins on one edge, on M4, so the macro halo is
12 µm across that edge and 4 µm above and below it, and the core is sized
for 40% utilization with a placement density of 0.50. The settings below
leave out or shorten a step, for the reasons given.

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect
     - Reason
   * - ``REMOVE_ABC_BUFFERS = 1``
     - the floorplan removes the synthesis buffers and repairs no timing
     - without placed wires the repair timed nets with wire load models
       (−88 ns on high-fanout nets) and resized 154,668 gates in its first
       pass before the memory limit ended the run at 5.0 GB
   * - ``SKIP_REPORT_METRICS = 1``
     - no stage metrics reports
     - their timing reports ended a floorplan run at the memory limit
   * - ``GPL_TIMING_DRIVEN = 0``
     - global placement ignores timing
     - run time at about a million cells
   * - ``TNS_END_PERCENT = 5``
     - each timing repair stops after the worst 5% of the failing endpoints
     - run time at about a million cells
   * - ``SKIP_LAST_GASP = 1``
     - no last pass of the timing repair
     - run time at about a million cells

On commit a004217, with 32 approximate patterns per bank, ``make pnr-synth``
gave 851,809 cells (184 macros) with 152,339 flops and 404,017 µm², and a
worst setup slack of −694 ps, from the ring fetch's descriptor check into
the slot reference count of the ruleset manager. It took 28 minutes on the
loaded machine. ``make pnr-layout`` then reached the setup repair after
clock tree synthesis and was stopped there for lack of time. Its first four
attempts were ended in the floorplan by the machine's memory limit, at 2.4
to 5.0 GB, while the other jobs on the shared machine of 24 GB held the
rest. The table gives the steps of the fifth attempt, with their wall time
and peak memory from the flow's logs.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time (s)
     - Peak memory (GB)
     - Result
   * - Floorplan
     - 177
     - 3.2
     - die of 1,015 µm square, core of 1,022,588 µm² at 40% utilization,
       30,324 tie cells
   * - Macro placement
     - 345
     - 3.2
     - 184 macros placed, leaving 510,414 µm² of rows for 122,065 µm² of
       cells
   * - Global placement
     - 137 and 829
     - 1.6 and 4.9
     - final overflow 0.099, half-perimeter wire length 11.9 m
   * - Repair after placement
     - 248
     - 5.6
     - 99,117 buffers inserted in 29,484 nets, 15,429 cells resized
   * - Detailed placement
     - 266
     - 5.3
     - 41.5% utilization of the core
   * - Clock tree synthesis
     - 177, then stopped
     - 4.8
     - 152,547 sinks, 6,468 clock buffers, latency 737 to 871 ps, skew
       134 ps. The setup repair that follows began at a worst slack of
       −1,285 ps with 18,467 failing endpoints, and was at −935 ps with
       15,468 after its first pass when the run was stopped

There is therefore no corner slack report, no routing, no DRC count and no
equivalence check on this RTL. The repair's first worst endpoint is
``g_lane[0].u_lane.u_input.bytes_q[31]``.

The furthest run so far was made at commit 5a79e35, before the RAM mapping
above (154 macros, 990,000 cells), on a die of 1,079 µm square. After clock
tree synthesis the slow corner (WC) had a worst setup slack of −440 ps (the
approximate matcher's hit queue) and a hold slack of 46 ps, and the fast
corner (BC) 920 ps and 0 ps. Global routing routed all 1,331,758 nets with
0.1% of the die above its adjusted capacity (at worst 109%). The run was
stopped in the repair that follows global routing, at a setup slack of
−281 ps at the slow corner (lane candidate stream).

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
the slot reference counts, and ``formal/interval`` the interval runs and
their OVERFLOW, each at small sizes. The simulator, synthesis and their
commands are described in ``tools/README.rst``.

The dispatcher's proofs run at two rings, four-entry windows, four job tags
and three flows. Its progress proof assumes every port ready, releases
within two cycles of dispatch and completion records consumed at once. It
shows that an eligible job is dispatched within 24 cycles while every ring
weight is 0 or 1, and within 40 cycles while the weights are anything from 0
to 3. Both bounds are 2 × (1 + (rings − 1) × w) × window + 8 cycles for
weights up to w. The dispatcher's ordering checker asserts that formula at
full size (264 and 744 cycles) in every simulation, counting only while the
same conditions hold. Weights above 3 are under no proof or check.
