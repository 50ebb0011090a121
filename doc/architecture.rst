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
     - AXI4-Lite target, every register, doorbells, command pulses
   * - ``ppk_irq``
     - completion pending bits, coalescing, the eight lines
   * - ``ppk_ring_fetch``, ``ppk_desc_check``
     - weighted round-robin descriptor fetch, descriptor checks, slot
       references at the check
   * - ``ppk_dispatch``
     - eight-entry windows per ring, flow-busy table, completion entry
       reservation, lane choice, job tags
   * - ``ppk_axi_mgr``
     - read and write arbitration among the clients, AXI IDs, write buffering
   * - ``ppk_dma``
     - payload reads per lane within the run-ahead limit, error status
   * - ``ppk_ctx_mgr``
     - 64-entry context cache, fills, write-backs, lane load and save
       streams, context commands, context slot references
   * - ``ppk_rsm``
     - slot states, epochs, reference counts, image load, resident lane
       tables, lane bank fills
   * - ``ppk_lane``, ``ppk_lane_input``, ``ppk_history``, ``ppk_decode``,
       ``ppk_prefilter``
     - one lane: job queue, aligner and trimmer, history window, decoder and
       prefilter banks, candidate stream, context assembly, flow switch
   * - ``ppk_approx``
     - distance-one matcher of a lane, instantiated by ``ppk_lane``
   * - ``ppk_verify``, ``ppk_lit_store``, ``ppk_fanout``
     - shared verifier with one in-order pipeline per lane, banked literal
       and rule stores, fanout to component events
   * - ``ppk_track``
     - a lane's tracker: entries, gap forms, class tests, anchors, matches
       in end-offset order, entry save and restore
   * - ``ppk_result``
     - per-job result packing, match limit, completion records, releases

Shared primitives sit in ``rtl/prim``: ``ppk_fifo``, ``ppk_skid``,
``ppk_rr_arb``, ``ppk_wrr_arb``, ``ppk_ram_sp``, ``ppk_ram_1r1w`` and
``ppk_reset_sync``. The RAM wrappers map an array of more than 4,096 bits to
ASAP7 macros when ``PPK_SRAM_MACROS`` is defined (synthesis) and to a plain
array otherwise. Both have a registered read with one cycle of latency.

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

A lane job ends in this order:

1. The tracker has processed every position of the job and every match it
   found has been accepted by the result writer; it then raises
   ``track_lane_done`` with its flags (RETRIGGER, OVERFLOW).
2. The lane saves the context (``lane_ctx_save_req`` and beats) and waits for
   ``ctx_lane_save_done``.
3. The lane raises ``lane_result_done`` with the status flags, bytes scanned
   and the overlap mismatch count.
4. The result writer flushes the job's last results, writes the completion
   record on the job's write tag, and in the cycle the record's write
   request is accepted raises ``result_dispatch_release`` (the dispatcher
   frees the tag and the flow) and ``result_rsm_ref_dec`` (the job's slot
   reference). When the record's write response returns it raises
   ``result_irq_cpl``.

A malformed job takes only step 4. A lane frees its queue place after step 3,
so ``lane_dispatch_job_ready`` counts queued and running jobs up to
``LANE_QUEUE``.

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
``error``. The cache entry stays pinned until the job's save request.

The lane saves with ``lane_ctx_save_req`` (tag, flow, kind) followed, for
kind ``SAVE_WRITE``, by the context beats in any order with the header last
(``last``). ``SAVE_DISCARD`` (after a context read error) sends no beats and
leaves the entry as it was. ``SAVE_DROP`` (FLOW_END) sends no beats and
invalidates the context. The context manager pulses ``ctx_lane_save_done``
once the save has been taken into the cache. At the save it compares the old
header with the new one and sends ``ctx_rsm_ref_dec`` for the old slot and
``ctx_rsm_ref_inc`` for the new one where they differ or the validity
changes.

Lane, verifier and tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~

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
own. Bytes before the flow's restart point read as zero in both.
While ``verify_lane_hold_valid`` is high, the lane keeps every byte at or
after ``verify_lane_hold_pos − 63`` in its history window and stalls instead
of overwriting one.

The verifier sends each lane's tracker up to ``EVENTS_PER_CYCLE`` events per
cycle in non-decreasing end position, all taken when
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
