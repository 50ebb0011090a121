Pupuke-DPI interface specification
===================================

Pupuke-DPI scans the reassembled payload of network flows for signatures.
You place jobs on job rings in memory, the engine reads each job's payload
through its AXI4 manager port, matches it against one of eight resident
rulesets, writes the matches to a result buffer that the job names and posts
a completion record on the completion ring of the same number. State is kept
per flow between jobs, so a signature can span the jobs of one flow.

This document is the reference for everything seen at the ports, in the
registers and in memory. Where the RTL and this document disagree, this
document decides. The package ``ppk_pkg`` carries the same formats as packed
structs and constants.

Ports
-----

There is one clock and one active-low reset for the whole engine.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 2.78 ns (about 360 MHz)
   * - ``rst_n``
     - in
     - 1
     - Reset, active low, asserted asynchronously, released synchronously
       inside the engine
   * - ``s_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - target
     - 16-bit address, 32-bit data
     - AXI4-Lite register port (``awaddr``, ``awprot``, ``wdata``,
       ``wstrb``, ``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp``
       and the valid and ready of each channel)
   * - ``m_axi_*``
     - manager
     - 64-bit address, 256-bit data, 6-bit ID
     - AXI4 memory port (``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awcache``, ``awprot``, ``wdata``, ``wstrb``,
       ``wlast``, ``bid``, ``bresp``, ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arcache``, ``arprot``, ``rid``,
       ``rdata``, ``rresp``, ``rlast`` and the valid and ready of each
       channel)
   * - ``irq``
     - out
     - 8
     - Level interrupt lines, active high

The manager port issues only INCR bursts of full 32-byte beats
(``awsize`` and ``arsize`` are 5), of at most 256 bytes, never crossing a
256-byte boundary. Partial writes use ``wstrb``. ``awcache`` and
``arcache`` are 4'b0011 and ``awprot`` and ``arprot`` are 3'b000. Reads and
writes are arbitrated separately, so a write never waits on a read response
and a read never waits on a write response. A write address is issued only
once all of the burst's data is buffered inside the engine. Read data of
different IDs may return interleaved and in any order.

The register port accepts one write and one read at a time. A write to an
unmapped or read-only address completes with OKAY and has no effect. A read of
an unmapped address returns zero. Accesses must be 32 bits wide; ``wstrb`` is
ignored.

Reset
-----

While ``rst_n`` is low, no port accepts a transfer: every ready and valid
output is low and ``irq`` is zero. The first cycle after the internal reset
is released accepts transfers, so an access in that cycle completes normally.
All control state is reset, including the slots (FREE, epoch 0, count 0), the
ring pointers, the context cache (empty) and the performance counters. Tables
that the engine loads from memory (decoder, prefilter, approximate patterns,
literal and rule stores) are not reset and are valid only after a LOAD.

A reset abandons every outstanding AXI transaction. You must therefore reset
the interconnect ports attached to the engine together with it, so that no
read data or write response of an abandoned transaction reaches the engine
after the reset. You must also keep one AXI ID's writes in issue order
between the engine and memory, which is the usual behaviour of an AXI
interconnect. Both are integration requirements.

To leave memory consistent before a reset, set ``CTRL.STOP`` and wait for
``STATUS.IDLE``. STOP stops descriptor fetch. Bursts already selected when
STOP is written, at most 16, are still read. Jobs already in a look-ahead
window are still dispatched and every job finishes. IDLE is set when no job
is in a window, a lane or the result writer, and no context fill, write-back,
image load or AXI transaction is outstanding.

After reset the engine is disabled: it fetches no descriptor until you write
``GENERATION``. Write a value that has not been used since the context area
was last cleared. A context whose generation differs from the register is
treated as empty, so contexts saved before the reset are never trusted.

Register map
------------

All registers are 32 bits. The access types are RW (read and write), RO
(read only), W1C (write 1 to clear), WO (write only, reads as zero) and DB
(doorbell: a write takes effect at once, a read returns the last value
written).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x50504B01
     - Engine identifier
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - [0] STOP
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x1
     - [0] IDLE, [1] ENABLED (``GENERATION`` written), [2] CTX_BUSY (a
       context command is running)
   * - 0x000C
     - ``GENERATION``
     - RW
     - 0
     - Context generation. A write sets ``STATUS.ENABLED``.
   * - 0x0010
     - ``CTX_BASE_LO``
     - RW
     - 0
     - Context area address [31:10]; bits [9:0] read as zero
   * - 0x0014
     - ``CTX_BASE_HI``
     - RW
     - 0
     - Context area address [63:32]
   * - 0x0018
     - ``MATCH_LIMIT``
     - RW
     - 0xFFFFFFFF
     - Global limit on result records written per job
   * - 0x001C
     - ``CYCLE_BUDGET``
     - RW
     - 0
     - Cycles allowed per job, counted from the cycle in which its lane
       starts it, once its context and tables are in place, stalls included;
       0 disables the budget
   * - 0x0020
     - ``RUN_AHEAD``
     - RW
     - 1536
     - Payload bytes per lane that may be requested but not yet scanned,
       rounded down to 32 bytes, at least 256
   * - 0x0024
     - ``CTX_CMD``
     - WO
     - 0
     - [1:0] command (1 FLUSH, 2 INVALIDATE), [27:8] flow ID for
       INVALIDATE
   * - 0x0028
     - ``CRING_IRQ_STATUS``
     - W1C
     - 0
     - [15:0] completion interrupt pending per completion ring
   * - 0x002C
     - ``CRING_IRQ_MASK``
     - RW
     - 0
     - [15:0] 1 enables the ring's interrupt
   * - 0x0030
     - ``ERR_STATUS``
     - W1C
     - 0
     - [0] descriptor read error, [1] completion write error, [2] result
       write error, [3] context read error, [4] context write error, [5]
       slot load error
   * - 0x0034
     - ``ERR_MASK``
     - RW
     - 0
     - [5:0] 1 enables the error bit onto the error line
   * - 0x0038
     - ``ERR_LINE``
     - RW
     - 7
     - [2:0] interrupt line of the error interrupt
   * - 0x003C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - Address of the first failed access since ``ERR_STATUS`` was last
       zero, bits [31:0]
   * - 0x0040
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - The same, bits [63:32]
   * - 0x0080 + 4n
     - ``PERF[n]``
     - RW
     - 0
     - Performance counters, n = 0 to 11; a write of any value clears the
       counter
   * - 0x0100 + 0x40l + 4k
     - ``LANE_PERF[l][k]``
     - RW
     - 0
     - Cycles that lane l spent in state k, k = 0 to 8; a write of any
       value clears the counter
   * - 0x0200 + 4k
     - ``CHAN_PERF[k]``
     - RW
     - 0
     - Data beats of the manager port by source, k = 0 to 5; a write of any
       value clears the counter

The performance counters count, in order: cycles since ENABLED, jobs
completed, bytes scanned, verifier candidates (positions where a prefilter
bucket fires, one-byte literal hits and approximate literal ends), verifier
confirms, component events, rule matches written as result records, context
cache hits, context cache misses, lane stall cycles (summed over lanes, a
cycle in which a lane holds a job whose last byte it has not yet scanned and
presents no payload byte), malformed jobs, and the largest cached flow switch
seen (cycles between the last byte of one job and the first byte of the next
in one lane, where the next job's payload and context were present when the
first job ended). Counters saturate at 0xFFFFFFFF except counter 11, which
holds a maximum.

Each lane counts every cycle since ENABLED in exactly one of nine states,
taken in this order of priority:

.. list-table::
   :header-rows: 1

   * - k
     - State
     - The lane in that cycle
   * - 0
     - scan
     - presents at least one payload byte to its decoder
   * - 1
     - replay
     - replays the restored history tail of the next flow
   * - 2
     - idle
     - has no job in its queue
   * - 3
     - payload
     - has a job whose next bytes are not yet in its input buffer
   * - 4
     - context
     - waits for the job's context or saved tracker entries
   * - 5
     - bank
     - waits for the job's ruleset tables to be filled into its bank
   * - 6
     - end
     - has scanned the job's last byte and waits for the tracker to finish
       or for the context save to be taken before the next job can start
   * - 7
     - verifier
     - is held by the verifier or by the history window
   * - 8
     - tracker
     - is held by the tracker

The nine counters of a lane add up to ``PERF[0]`` when all were cleared
together. ``CHAN_PERF`` counts accepted data beats of the manager port: read
beats of descriptor fetch (0), payload (1), contexts (2) and ruleset images
(3), and write beats of context write-backs (4) and of results and completion
records (5). All of these counters saturate at 0xFFFFFFFF.

Job ring registers
~~~~~~~~~~~~~~~~~~

Job ring r has its registers at 0x1000 + 0x40 × r, r = 0 to 15.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``JR_BASE_LO``
     - RW
     - 0
     - Ring address [31:6]; bits [5:0] read as zero
   * - +0x04
     - ``JR_BASE_HI``
     - RW
     - 0
     - Ring address [63:32]
   * - +0x08
     - ``JR_SIZE``
     - RW
     - 0
     - [4:0] log2 of the number of entries, 1 to 16
   * - +0x0C
     - ``JR_TAIL``
     - DB
     - 0
     - [15:0] producer index, written by software
   * - +0x10
     - ``JR_HEAD``
     - RO
     - 0
     - [15:0] consumer index, advanced by the engine as descriptors are read
   * - +0x14
     - ``JR_CTRL``
     - RW
     - 0x100
     - [0] ENABLE, [15:8] weight for weighted round-robin (0 counts as 1)
   * - +0x18
     - ``JR_ERROR``
     - W1C
     - 0
     - [0] STOPPED on a descriptor read error; writing 1 resumes fetch at
       ``JR_HEAD``

Completion ring registers
~~~~~~~~~~~~~~~~~~~~~~~~~

Completion ring r has its registers at 0x2000 + 0x40 × r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``CR_BASE_LO``
     - RW
     - 0
     - Ring address [31:5]; bits [4:0] read as zero
   * - +0x04
     - ``CR_BASE_HI``
     - RW
     - 0
     - Ring address [63:32]
   * - +0x08
     - ``CR_SIZE``
     - RW
     - 0
     - [4:0] log2 of the number of entries, 1 to 16
   * - +0x0C
     - ``CR_HEAD``
     - DB
     - 0
     - [15:0] consumer index, written by software
   * - +0x10
     - ``CR_TAIL``
     - RO
     - 0x10000
     - [15:0] producer index, [16] phase of the next record
   * - +0x14
     - ``CR_CTRL``
     - RW
     - 0
     - [2:0] interrupt line, [15:8] coalescing count (0 counts as 1),
       [31:16] coalescing time in cycles (0 disables the timer)

Slot registers
~~~~~~~~~~~~~~

Slot s has its registers at 0x3000 + 0x40 × s, s = 0 to 7.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``SL_STATE``
     - RO
     - 0
     - [1:0] state (0 FREE, 1 LOADING, 2 ACTIVE, 3 DRAINING), [15:8] epoch
   * - +0x04
     - ``SL_COUNT``
     - RO
     - 0
     - Reference count
   * - +0x08
     - ``SL_IMAGE_LO``
     - RW
     - 0
     - Image address [31:5]; bits [4:0] read as zero
   * - +0x0C
     - ``SL_IMAGE_HI``
     - RW
     - 0
     - Image address [63:32]
   * - +0x10
     - ``SL_IMAGE_LEN``
     - RW
     - 0
     - Image length in bytes, a multiple of 32
   * - +0x14
     - ``SL_LIT_REGION``
     - RW
     - 0
     - [15:0] first literal store word, [31:16] number of words
   * - +0x18
     - ``SL_RULE_REGION``
     - RW
     - 0
     - [15:0] first rule store word, [31:16] number of words
   * - +0x1C
     - ``SL_CMD``
     - WO
     - 0
     - [1:0] command (1 LOAD, 2 RETIRE)
   * - +0x20
     - ``SL_ERROR``
     - RO
     - 0
     - [3:0] result of the last command: 0 OK, 1 BUSY (command not valid
       in this state), 2 READ_ERROR, 3 BAD_MAGIC, 4 BAD_LENGTH, 5
       REGION_FIT, 6 REGION_OVERLAP, 7 BAD_COUNT

A C header with these offsets is in ``include/ppk_regs.h``.

Job rings and descriptors
-------------------------

A job ring holds 2^``JR_SIZE`` descriptors of 64 bytes; entry i is at
``JR_BASE + 64 × i``. Indices wrap at the ring size. The ring is empty when
``JR_HEAD`` equals ``JR_TAIL``, and you must keep at most 2^``JR_SIZE`` − 1
descriptors outstanding. To submit, write the descriptors and then the new
``JR_TAIL``. Write ``JR_BASE``, ``JR_SIZE`` only while the ring is disabled
and has no descriptor outstanding. Such a write sets ``JR_HEAD`` and
``JR_TAIL`` to zero.

The engine fetches from enabled rings by weighted round-robin, up to four
descriptors per burst, and advances ``JR_HEAD`` once the descriptors have
been read. A ring is given as many bursts in a row as its weight while it has
descriptors to fetch, and the dispatcher takes jobs from the rings by the same
weights. It fetches only while ``STATUS.ENABLED`` is set and ``CTRL.STOP``
is clear, and only into free places of the ring's eight-entry look-ahead
window. A doorbell written while a burst is in flight is seen by the next
fetch.

Descriptor format (byte offsets, little-endian):

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 7
     - cookie
     - Copied to the completion record
   * - 8 to 11
     - flow_id
     - Flow number, below 2^20
   * - 12
     - slot
     - Ruleset slot, 0 to 7
   * - 13
     - epoch
     - Epoch of the slot's current ruleset
   * - 14
     - flags
     - [0] FLOW_START, [1] FLOW_END
   * - 15
     - reserved
     - Ignored
   * - 16 to 19
     - stream_offset
     - Stream offset of the job's first byte
   * - 20 to 23
     - result_capacity
     - Number of 8-byte result records the buffer holds
   * - 24 to 31
     - result_addr
     - Result buffer address, 8-byte aligned
   * - 32 + 8k to 39 + 8k
     - segment k (k = 0 to 3)
     - [47:0] address, [63:48] length in bytes; length 0 marks an unused
       segment

The payload is the concatenation of the used segments in order. A segment may
start at any byte address.

Every descriptor is checked as it enters the window. A descriptor that fails
is not scanned but still completes in its flow's order. It leaves the flow's
context as it was, whatever its flags. Its record carries the MALFORMED flag
and the first failing reason in this order:

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Check
   * - 6
     - FLOW
     - flow_id is 2^20 or more
   * - 2
     - SEGMENTS
     - segment 0 is empty, or a used segment follows an unused one
   * - 1
     - LENGTH
     - the total length is above 65,536 bytes
   * - 5
     - OFFSET
     - stream_offset plus the total length is above 2^32
   * - 3
     - SLOT
     - slot is 8 or more, or the slot is not ACTIVE
   * - 4
     - EPOCH
     - epoch differs from the slot's epoch

A descriptor that passes takes a reference on its slot at the check, and
releases it once its completion record has been issued and its context save
taken.

Descriptor read errors
~~~~~~~~~~~~~~~~~~~~~~

A fetch burst that returns SLVERR or DECERR on any beat stops its ring. None
of the burst's descriptors is taken, not even those whose beats returned
OKAY, and ``JR_HEAD`` stays at the burst's first descriptor. The engine sets
``JR_ERROR.STOPPED`` and ``ERR_STATUS`` bit 0, and loads ``ERR_ADDR`` with
the address of that descriptor (``JR_BASE`` + 64 × ``JR_HEAD``) when
``ERR_STATUS`` was zero. Bursts of the ring still in flight are discarded.
While STOPPED is set the ring fetches nothing, and tail doorbells written
meanwhile are kept for later. Descriptors read before the failed burst are
dispatched and complete as usual, and the other rings go on fetching and
completing their jobs. No completion record is written for a descriptor
that has not been read.

STOPPED raises no interrupt of its own. The error interrupt follows
``ERR_STATUS`` bit 0 and its mask bit, as described under Interrupts, and
stays asserted until you clear that bit. A write to ``JR_ERROR`` leaves
``ERR_STATUS`` as it is.

To resume, write 1 to ``JR_ERROR``. STOPPED is clear once the write has
completed, and the ring fetches again from ``JR_HEAD``, so every descriptor
from the failed burst on is read and completes exactly once, in ring order.
A burst that fails again stops the ring again at the same ``JR_HEAD``.
Writing 1 while STOPPED is clear has no effect.

Completion rings and records
----------------------------

Job ring r completes on completion ring r. A completion ring holds
2^``CR_SIZE`` records of 32 bytes; record i is at ``CR_BASE + 32 × i``. The
engine writes records at ``CR_TAIL`` and keeps at most 2^``CR_SIZE`` − 1
records that you have not consumed, so a job is dispatched only when its
completion ring has an entry free to reserve. Advance ``CR_HEAD`` as you
consume records. ``CR_HEAD`` must never pass ``CR_TAIL``; after a write that
does, the ring's free count is undefined until ``CR_BASE`` or ``CR_SIZE`` is
written again. The phase bit is 1 for records written on the first pass
over the ring and flips on each wrap, so you find new records without reading
``CR_TAIL`` if you clear the ring memory first. A write of ``CR_BASE`` or
``CR_SIZE`` sets ``CR_HEAD`` and ``CR_TAIL`` to zero and the phase to 1 and
leaves the ring's coalescing count and timer as they are. Do it only while no
job of ring r is outstanding.

Completion record format:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0 to 7
     - cookie
     - From the descriptor
   * - 8 to 11
     - flow_id
     - Bits [19:0] of the descriptor's flow_id, upper bits zero
   * - 12 to 13
     - status
     - Status flags, below
   * - 14 to 15
     - reserved
     - Zero
   * - 16 to 19
     - match_count
     - Number of rule matches found in the job, including dropped ones
   * - 20 to 23
     - written
     - Number of result records written
   * - 24 to 27
     - bytes_scanned
     - Payload bytes scanned, after overlap trimming
   * - 28 to 29
     - overlap_mismatch
     - Overlap bytes that differed from the history, saturating
   * - 30
     - reason
     - Descriptor check reason for a MALFORMED job, else zero
   * - 31
     - phase
     - [0] phase bit, [7:1] zero

Status flags:

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - MALFORMED
     - The descriptor failed its check and was not scanned
   * - 1
     - DMA_ERROR
     - A payload read returned SLVERR or DECERR. The scan stopped before the
       first byte of the first payload beat, in payload order, that returned
       the error
   * - 2
     - GAP
     - The job started past the flow's next expected offset; state was reset
   * - 3
     - OVERLAP
     - Bytes before the next expected offset were trimmed
   * - 4
     - OVERLAP_MISMATCH
     - At least one trimmed byte differed from the history tail
   * - 5
     - STATE_RESET
     - The saved context named another slot or epoch; tracker state was
       dropped
   * - 6
     - RETRIGGER
     - A counter-form link saw a second end while its first still counted
   * - 7
     - OVERFLOW
     - Interval overflow, tracker table overflow, or live tracker entries
       beyond 25 (11 in the reduced build) dropped at this job's context save
   * - 8
     - MATCH_LIMIT
     - More matches than the limit; later ones were dropped
   * - 9
     - BUDGET
     - The cycle budget ran out; the job was aborted
   * - 10
     - CTX_ERROR
     - The context read failed; the job scanned from empty state and its
       state was not saved
   * - 11
     - STATE_LOSS
     - An earlier job of the flow lost state (RETRIGGER, OVERFLOW, lost
       entries, DMA_ERROR or BUDGET) within the longest rule span of this
       job's start
   * - 12
     - RESULT_ERROR
     - A result write of this job had an error response accepted on the
       write response channel at least two cycles before the engine formed
       the job's completion record. The record is formed at least five
       cycles before its write address is presented. A later error
       response is reported only by ``ERR_STATUS`` bit 2, because the
       record does not wait for the result writes' responses.

A job is clean when no flag other than OVERLAP is set. On a clean job the
result list equals the reference match list exactly (see Match semantics).
Every job completes exactly once, and the jobs of one flow submitted on one
job ring complete in submission order.

Result records are 8 bytes, written to the job's result buffer from its
start: bytes 0 to 3 hold the end offset of the match (the stream offset of its
last byte), bytes 4 and 5 the rule number within the ruleset, bytes 6 and 7
zero. Records are in end-offset order. The order among matches with the same
end offset is free. The number written is the lower of the job's capacity and
``MATCH_LIMIT``; when more matches are found, the first ones in end-offset
order are written (at a tie on the last written offset, any of the tied
matches may be the written ones), MATCH_LIMIT is set and match_count holds the
full number. Writes past the written records never happen. The completion
record is written after the job's last result write, on the same AXI ID.

Interrupts
----------

A completion ring's pending bit in ``CRING_IRQ_STATUS`` is set when the
write response of a record returns and either the ring's coalescing count of
records has been reached since the bit last set, or the coalescing time has
passed since the first record not yet signalled. Line l is asserted while any
ring whose ``CR_CTRL`` line is l has its pending and mask bits set, or, for
the line in ``ERR_LINE``, while any ``ERR_STATUS`` bit is set with its mask
bit.

A record is counted 3 cycles after its write response is accepted. The
pending bit is set in the cycle in which a record reaches the coalescing
count, or, for a coalescing time of C, C + 1 cycles after the cycle in which
the first unsignalled record was counted. The bit is 1 from the next cycle,
and with its mask bit set the line rises one cycle later, 5 cycles after the
response of a record that reaches the count. A record counted in the cycle
the bit is set is signalled by it.

A W1C write takes effect one cycle after both its address and its data have
been accepted and the response of the previous write has been taken, or two
cycles after for ``CRING_IRQ_STATUS``. A setting event in the cycle it takes
effect leaves the bit set.

Flow contexts
-------------

Flow f's context is the kilobyte at ``CTX_BASE + 1024 × f``. The engine
caches 64 contexts and writes them back as needed, so memory holds a current
copy only after a FLUSH with no job in flight. A job is in flight from its
dispatch to a lane until its context save has been taken, which can be after
its completion record is written, and ``STATUS.IDLE`` stays clear until then. You need not initialize the
area, but if it may hold contexts with the current generation from an earlier
use, clear it before writing ``GENERATION``.

The first 32 bytes are the header, which software may read:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - valid
   * - [1]
     - loss_valid: an earlier job lost state at loss_offset
   * - [2]
     - next_offset_top: bit 32 of the next expected stream offset, set after
       a job whose last byte is at 2^32 − 1. Every later job of the flow then
       lies wholly before the next expected offset, so it scans no byte and
       sets OVERLAP until the flow restarts.
   * - [10:8]
     - slot of the ruleset that the state belongs to
   * - [23:16]
     - epoch of that ruleset
   * - [31:24]
     - number of tracker entries saved, at most 25 (11 in the reduced build)
   * - [63:32]
     - generation
   * - [95:64]
     - next expected stream offset, bits 31:0
   * - [127:96]
     - loss_offset
   * - [159:128]
     - flow ID
   * - [167:160]
     - number of valid history tail bytes, at most 64

Bytes 32 to 95 hold the history tail, the 64 stream bytes before the next
expected offset, the newest last. Bytes 96 to 223 hold, for each of the 16
byte classes, 64 bits of class failures for the same 64 positions: class c
in bits [64c+63:64c] of those 128 bytes, bit j set when the byte at next
expected offset − 64 + j does not have class c. Bytes 224 to 1023 hold up to
25 tracker entries of 32 bytes in a format private to the engine. Software
must never write a context while ``STATUS.ENABLED`` is set, except by
clearing the area before the generation is written.

At dispatch the job's context is looked up in the cache, read from memory on
a miss, and handled as follows:

* A job with FLOW_START, a context that is not valid, or one whose
  generation differs, starts the flow at the job's stream offset with empty
  history and no tracker state. No flag is raised.
* Otherwise, if the context's slot or epoch differs from the job's, its
  tracker entries are dropped, its history is kept and STATE_RESET is set.
* A job whose stream offset is above the next expected offset starts the
  flow again at its own offset with empty history and state, and sets GAP.
* A job whose stream offset is below the next expected offset has its
  leading bytes up to the next expected offset trimmed, sets OVERLAP, and
  counts those trimmed bytes that fall within the history tail and differ
  from it. A job that lies wholly before the next expected offset scans no
  byte. When a payload read error stops the job, trimmed bytes that were
  never read are not compared, so OVERLAP_MISMATCH counts only the bytes
  read before the error. A job that stops (BUDGET or DMA_ERROR) before it
  reaches the next expected offset may leave OVERLAP clear.
* A failed context read sets CTX_ERROR when a beat that the job uses failed.
  A job with FLOW_START uses no beat of the context, so it does not wait for
  the read, and no failed read sets its CTX_ERROR. Any other job that starts
  empty uses only the header (the first 32 bytes). Every other job uses the
  header, tail, class failures and its saved tracker entries, the first
  32 × (7 + number of tracker entries) bytes. A job with CTX_ERROR saves
  nothing, so the memory copy and the slot reference it holds stay as they
  were. When the header or the history tail fails, the job scans without the
  restored history and tracker entries. The job can start before the rest of
  the context has arrived, so when a later part fails, the job may have
  scanned with the restored history, and its matches then follow from the
  part of the context read before the failure.
* A failure in a beat that the job does not use sets ``ERR_STATUS`` bit 3
  with its address but not CTX_ERROR, and the job saves its state as usual.
* For a job with FLOW_START whose context is not cached, the engine reads only
  the memory copy's header, and only to release the slot reference that the
  copy holds. That release can come after the job's completion record and
  after the flow's next job has been dispatched. When the header read fails,
  the reference is not released, so its slot can stay DRAINING with a count
  that no job or context holds, until a reset.

At the end of the job the state is saved: header, tail, class failures and
the live tracker entries. A counter or intervals entry is live when a
component of the flow's next job can still use it: one of its intervals, or
the counter's end, would still count at an end at the next expected offset
by the rules of Match semantics, with the failing bytes up to the job's last
byte applied. A bitmap entry is live while its newest end lies less than the
link's horizon (gap maximum plus longest match of the next component) before
the job's last byte, also when a failing byte leaves the next job no start
from it. Entries that are not live are left out. Live entries beyond 25
(11 in the reduced build) are dropped and OVERFLOW is set on the job that
dropped them. After a DMA_ERROR
or BUDGET abort the next expected offset is the offset after the last
scanned byte.
When the job has FLOW_END, the context is invalidated instead and its slot
reference released.
When a job sets RETRIGGER, OVERFLOW, DMA_ERROR or BUDGET, the saved
context records loss_offset (the stream offset of the job's last byte by its
descriptor, also when it stopped early), and every later
job of the flow whose stream offset is below loss_offset + 66,560 (the longest
rule span) sets STATE_LOSS until the flow restarts.

A context write-back that returns SLVERR or DECERR sets ``ERR_STATUS`` bit 4
and keeps the cached copy valid and dirty, so it is retried later and the
older copy in memory is never read back in its place. When a job's context
misses and every cache entry is pinned or dirty with a failing write-back, the
job completes as for a context read error (CTX_ERROR) instead of waiting.
Such a job reads nothing, so it sets no ``ERR_STATUS`` bit of its own.

``CTX_CMD`` FLUSH writes back every dirty cached context. INVALIDATE makes
flow f's context not valid in the cache and in memory and releases its slot
reference; if a job of flow f is in flight, the command takes effect after
that job's save, and later jobs of the flow start empty. ``STATUS.CTX_BUSY``
is set until the command completes, and a ``CTX_CMD`` write while it is set is
ignored.

Ruleset slots and images
------------------------

A slot is FREE, LOADING, ACTIVE or DRAINING. To load, write the image
address, length and the two store regions into a FREE slot and write LOAD.
The slot is LOADING while the engine reads and checks the image and writes
its tables, while the other slots keep scanning. It then becomes ACTIVE with
its epoch increased by one (modulo 256). A read error or a bad image returns
it to FREE with the error code in ``SL_ERROR``, and sets ``ERR_STATUS`` bit 5
for a read error. LOAD in any other state, or RETIRE on a slot that is not
ACTIVE, sets ``SL_ERROR`` to BUSY and does nothing else.

RETIRE moves an ACTIVE slot to DRAINING. Descriptors naming a DRAINING slot
fail their check with reason SLOT. The slot becomes FREE when its reference
count reaches zero. The count is the number of descriptors in windows and
jobs in flight that passed the check for the slot, plus the saved contexts, in
the cache or in memory, that are valid for it. A saved context loses its
reference when a later job of the flow is saved with another slot or epoch,
when a job with FLOW_END completes, when the flow restarts with FLOW_START
(once the old copy's header has been read, see Flow contexts), and on
INVALIDATE. A slot is never rewritten while a job or a saved context
holds its epoch.

Store regions
~~~~~~~~~~~~~

The literal store has 4,096 words of 32 bytes (128 KiB) and the rule store
16,384 words of 32 bytes (32,768 component records of 16 bytes). Each store
has 64 banks, and store word a is in bank a mod 64 at bank row a / 64. Both
stores are pooled: each slot names its own region of each, and LOAD fails
with REGION_FIT when a region runs past its store or is smaller than the
image needs, and with REGION_OVERLAP when it overlaps the region of another
slot that is not FREE. The overlap is checked once the image header has been
read, against the regions of every other slot that is then not FREE,
including a slot whose LOAD is queued by then. Of two overlapping LOADs
written back to back, the first fails with REGION_OVERLAP when the second is
written before the first's header has been read, and the second fails
otherwise.

A region can start on any word. Word w of a region at base b is store word
b + w, in bank (b + w) mod 64. The engine treats a region as a grid of 64
columns, in which word w lies in column w mod 64 and line w / 64. Column k
is therefore in bank (b + k) mod 64 whatever base you choose, and words of
different columns are always in different banks. The image builder places
index rows, literal bytes and component records by column, and the key
takes no part in placement.

A literal region has 64 columns and Λ lines (Λ = 1 to 64), so an image has
64Λ literal store words, or fewer than 64 in a single partial line. Its
columns are used as follows:

* every length class in use has an index share of 2^b whole columns, at
  least 2 however few literals the class has, and the columns of a share
  hold no literal bytes;
* the bytes of the class-2 literals (4 to 7 bytes) and of the class-3
  literals (8 bytes or more) take two further ranges of whole columns, each
  as wide as the larger of its words / Λ, rounded up, and the words of its
  largest examined set.

The builder takes the smallest Λ at which the shares and the two ranges fit
in 64 columns. Four entries fill an index row, and a literal of up to 8
bytes takes one granule, four to a word. With even hashing this gives:

.. list-table::
   :header-rows: 1

   * - Literals
     - Index shares
     - Literal words
     - Λ
     - Image words
     - Side by side
   * - 8,192 of 8 bytes
     - class 3, 2^11 rows in 32 columns
     - 2,048 in 32 columns
     - 64
     - 4,096
     - 1
   * - 4,096 of 8 bytes, 4,096 of 6 bytes
     - 2^10 + 2^10 rows in 16 + 16 columns
     - 1,024 + 1,024 in 16 + 16 columns
     - 64
     - 4,096
     - 1
   * - 4,100 of 8 bytes, 4,092 of 6 bytes
     - 2^11 + 2^10 rows in 32 + 16 columns
     - 1,025 + 1,023 in 17 + 16 columns
     - none (81 columns)
     - refused
     - 0
   * - 1 of 2 bytes, 4,096 of 6 bytes, 4,095 of 8 bytes
     - 2 + 2^10 + 2^10 rows in 2 + 16 + 16 columns
     - 1,024 + 1,024 in 16 + 16 columns
     - none (66 columns)
     - refused
     - 0
   * - 4,096 of 6 bytes, 4,095 of 8 bytes
     - 2^10 + 2^10 rows in 16 + 16 columns
     - 1,024 + 1,024 in 16 + 16 columns
     - 64
     - 4,096
     - 1
   * - 2,048 of 8 bytes
     - 2^9 rows in 32 columns
     - 512 in 32 columns
     - 16
     - 1,024
     - 4
   * - 1,100 of 8 bytes, 948 of 6 bytes
     - 2^9 + 2^8 rows in 16 + 8 columns
     - 275 + 237 in 9 + 8 columns
     - 32
     - 2,048
     - 2

Each class rounds its rows up to a power of two on its own, and every share
and range rounds up to whole columns. A ruleset that mixes lengths can
therefore need up to twice the words of a ruleset of one length, and a mixed
ruleset of 8,192 literals can be refused although it is within the literal
count (the third and fourth rows). A class in use always costs at least two
columns, so a single two-byte literal can decide whether a full ruleset fits.

A rule region has 64 columns and 1 to 256 lines, so an image has 64 × lines
rule store words, or fewer than 64 in a single partial line. A word holds two
component records. 4,096 rules of four components are 16,384 records, or
8,192 words at 128 lines when the builder fills every line, so two of them
fit together and one can replace the other without stopping traffic: load
the new ruleset into a FREE slot whose regions do not overlap the old one,
move traffic to its slot and epoch, and retire the old slot. When the builder
cannot fill every line, such a ruleset takes 129 lines (8,256 words) or more,
and two of them no longer fit side by side. The builder reports the literal
lines Λ and the rule lines of every image it builds.

Image format
~~~~~~~~~~~~

An image is a sequence of 32-byte beats: a header, then the decoder table
(64 beats), the prefilter table (128 beats), two beats per approximate
literal, the literal store words and the rule store words. Its length must be
exactly that sum times 32, or LOAD fails with BAD_LENGTH.

Header (beat 0):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31:0]
     - magic, 0x494B5050
   * - [63:32]
     - version, 4
   * - [95:64]
     - key, for the index hash, the class-3 row and the fingerprint
   * - [111:96]
     - number of exact literals (0 to 8,192, one-byte literals included)
   * - [127:112]
     - number of rules, 1 to 4,096
   * - [143:128]
     - number of approximate literals, 0 to 64
   * - [148:144]
     - f_1, first prefilter bucket of length class 1, 0 to 16
   * - [153:149]
     - f_2, first prefilter bucket of length class 2, 0 to 16
   * - [158:154]
     - f_3, first prefilter bucket of length class 3, 0 to 16
   * - [159]
     - reserved, zero
   * - [175:160]
     - number of literal store words, 64Λ with Λ = 1 to 64, or 0 to 63
   * - [191:176]
     - number of rule store words, 64 × lines with 1 to 256 lines, or 1 to 63
   * - [192 + 16c + 15 : 192 + 16c]
     - index layout of length class c, c = 0 to 3

Index layout of a length class:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [3:0]
     - n, log2 of the class's index rows, 1 to 11
   * - [6:4]
     - b, log2 of the columns of its share, 1 to n
   * - [12:7]
     - B, first column of its share, a multiple of 2^b
   * - [14:13]
     - reserved, zero
   * - [15]
     - present, set when the ruleset has literals of the class

The class's share is columns B to B + 2^b − 1 of the literal region. A
column is a column of the region, so its bank is (region base + column)
mod 64. The fields of a class whose present bit is clear are ignored.

LOAD fails with BAD_MAGIC on a wrong magic or a version other than 4, so
images of versions 1 to 3, whose component records or prefilter buckets have
another layout, are refused. It fails with BAD_COUNT when:

* a count lies outside its range, or the image has no rule store words;
* the literal or rule store word count is neither below 64 nor 64 times a
  number of lines in its range;
* a present class has n outside 1 to 11, or b outside 1 to n;
* f_1, f_2 and f_3 are not in rising or equal order up to 16, or a present
  class has no prefilter bucket;
* a present class has B not a multiple of 2^b, or its share runs past
  column 63 or overlaps the share of another present class;
* the last row of a present class (row 2^n − 1, placed as described under
  the literal store words) lies at or beyond the image's literal store words.

The engine does not check index entries, literal bytes or records. It
writes literal word w of the image to store word lit_base + w and rule word
w to rule_base + w, where lit_base and rule_base are the first words of the
slot's regions.

Decoder table: 256 entries of 8 bytes, entry b for byte value b, four per
beat, entry b in bits [64(b mod 4)+63:64(b mod 4)] of beat b/4. Bits [15:0]
are the byte's class bits, [23:16] its folded value, [24] marks a byte that
is a one-byte literal, [47:32] the first component record of that literal and
[51:48] its number of records (1 to 8).

Prefilter table: 256 entries of 16 bytes, two per beat, entry i in bits
[128(i mod 2)+127:128(i mod 2)] of beat i/2. Bit 8k + j of an entry belongs to
bucket k, shift position j. For each lane position p with folded byte
v(p), the index is i(p) = v(p) XOR (v(p−1) rotated left by 3 bits). Each
bucket has an 8-bit state S that is zero when a flow starts or restarts,
with v(p−1) taken as zero at the first byte after the restart, and at each
position S becomes (S shifted left by one) OR entry i(p) bits [8k+7:8k]. A
zero start lets a literal that ends within the first seven bytes fire. Bucket
k fires at p when bit 7 of its new state is zero.

The header gives each length class c the buckets f_c to f_(c+1) − 1, with
f_0 = 0 and f_4 = 16. The image builder must set the entries so that every
occurrence of every literal of at least two bytes fires a bucket of its
length class at its last byte. A literal of more than 8 bytes is tested on
its last 8 bytes. Each position where a bucket fires is a candidate, and the
verifier looks up the index of every present length class that has a firing
bucket there.

The builder of the testbench fills the table as follows:

* The exact literals of two bytes or more fall into seven bucket groups,
  g = 0 to 6: class 0, class 1, the literals of 4, 5, 6 and 7 bytes, and
  class 3. Each group with literals gets consecutive buckets, in rising
  group order from bucket 0, and f_c is the first bucket of the first group
  of class c. An absent class gets no bucket, so its field f_c equals
  f_(c+1). A ruleset with no such literal has f_1 = f_2 = f_3 = 0 and
  every entry 0xFF.
* A group g of N literals in b buckets is expected to fire at
  E = 1024 × b × (1 − (255/256)^(N/b))^(g+1) positions per KiB of random
  payload. Here 1 − (255/256)^(N/b) is about the share of entries in which
  the N/b literals of one bucket clear the bit of a tested shift position,
  and g + 1 is the number of pairs a bucket of the group tests, taken as 7
  for class 3. The builder takes the split of the 16 buckets, with at least
  one bucket for every group with literals and none for the others, whose
  sum of E over the groups with literals is the least. E and the sum are
  worked out in double precision, adding the groups in rising order. Of two
  splits with the same sum, the one with more buckets in the lowest group
  where they differ is taken.
* In every bucket, with m the length of its shortest literal and at most 8,
  the bits of shift positions 0 to 8 − m are clear in every entry, because
  the pair that ends on a literal's first byte holds the byte before it.
  The bits of positions 9 − m to 7 are set except where a pair of one of
  the bucket's literals clears them.
* Literals are placed in image order. Each goes to the bucket of its group
  in which its pairs clear the fewest bits that are still set. Ties go to
  the bucket with the fewest literals, and then to the lowest bucket.

Approximate literal n: beat A holds the pattern, byte i in bits [8i+7:8i];
beat B holds [5:0] length − 1 (4 to 32), [6] nocase, [31:16] first component
record and [35:32] number of records. A nocase pattern is stored folded.

Literal store words
~~~~~~~~~~~~~~~~~~~

The literal store words of an image fill its literal region, word w of the
image at region word w. They hold the index rows of the length classes in
use and the bytes of the exact literals of four bytes or more. An exact
literal of two bytes or more is indexed by its length class:

.. list-table::
   :header-rows: 1

   * - Class
     - Length
     - Index entry [31:8]
   * - 0
     - 2
     - tail
   * - 1
     - 3
     - tail
   * - 2
     - 4 to 7
     - fingerprint fp(L)
   * - 3
     - 8 or more
     - fingerprint fp(8)

One-byte literals are held in the decoder table and approximate literals in
their own table, and neither is indexed.

Class c has 2^n rows in a share of 2^b columns from column B, taken from its
index layout. Row r is at region word 64 × (r / 2^b) + B + (r mod 2^b), so
the share holds 2^(n−b) lines, and rows r and r + 1 (mod 2^n) always lie in
different columns. A row holds four index entries of 64 bits, entry 0 in
bits [63:0]:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - more, the next row of the class also holds entries of this row
   * - [6:1]
     - length − 1, zero for an empty entry
   * - [7]
     - nocase
   * - [31:8]
     - class 0 and 1: the tail, the literal's last byte in [15:8], the one
       before in [23:16] and, for class 1, the one before that in [31:24]
       (zero for class 0). Class 2 and 3: the fingerprint, bit 0 in bit 8
   * - [45:32]
     - first granule of the literal's bytes, relative to the region's first
       word
   * - [60:46]
     - first component record, relative to the region's first record
   * - [63:61]
     - number of records − 1

The bytes of a literal of four bytes or more start on an 8-byte granule.
Granule g is bytes 8(g mod 4) to 8(g mod 4) + 7 of region word g / 4, byte i
of the literal is byte i from its granule, and the bytes run on into the
next region words, up to three words for one literal. Nocase literals are
stored folded, in the tail and in the bytes.

The index works on the folded payload bytes that end at a position p, where
v_j is the folded byte j positions before p (v_0 is the byte at p). The
header key K gives the byte keys k_j = K[8(j mod 4) + 7 : 8(j mod 4)], XORed
with 0x9E for j of 4 or more. The mixed byte of v_j is s_j = S(v_j XOR k_j),
j = 0 to 7, where S replaces each nibble x of the byte by σ(x), and σ maps
the nibbles 0 to F, in this order, to C, 5, 6, B, 9, 0, A, D, 3, E, F, 8, 4,
7, 1 and 2.

The home row of a literal of class c that ends at p is formed from a 32-bit
value, with lo = v_0 + 2^8 v_1 + 2^16 v_2 + 2^24 v_3:

.. list-table::
   :header-rows: 1

   * - Class
     - Value
   * - 0
     - v_0 + 2^8 v_1
   * - 1
     - v_0 + 2^8 v_1 + 2^16 v_2
   * - 2
     - lo
   * - 3
     - lo XOR (s_4 + 2^8 s_5 + 2^16 s_6 + 2^24 s_7)

With F(x) = x[11:0] XOR x[23:12] XOR x[31:24] XOR (x[7:0] × 16), taken to 12
bits, the home row is F(value XOR K XOR (c × 2^30)) mod 2^n. F is linear, so
for classes 0 to 2 the key moves every row of a class by the same XOR.

An entry sits in its home row or, when that row's four entries are taken, in
the next row of its class (row r + 1 mod 2^n), and then every entry of its
home row has ``more`` set. A lookup reads its home row, and also the next
row when entry 0 of the home row has ``more`` set. No lookup reads a third
row, so at most 8 literals can share a home row.

The fingerprint fp(m) of the last m folded bytes, m = 4 to 8, is 24 bits.
Each mixed byte gives the term t_j = {s_j, α^j s_j, α^2j s_j}, with s_j in
bits [23:16], α^j s_j in [15:8] and α^2j s_j in [7:0]. The products are in
GF(2^8) with the polynomial x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and α = 0x02.
Let y = t_0 XOR ... XOR t_(m−1) XOR rotl(K[23:0], m), where rotl(z, k)
rotates the 24 bits of z left by k. T(y) replaces each of the six nibbles of
y by σ, and fp(m) = T(y) XOR rotl(T(y), 7) XOR rotl(T(y), 13). Two strings of
m bytes that differ in one to three folded bytes never share a fingerprint.

A lookup passes an entry whose length is in the looked-up class and whose
tail equals the payload's last two or three bytes (folded for a nocase
entry), or whose fingerprint equals fp(L) for class 2 or fp(8) for class 3.
The tail and the fingerprint only select the literals that are read. A
literal matches at p only when its bytes equal the payload's, folded for a
nocase literal. All component record numbers (decoder, index and approximate
entries) are relative to the slot's rule region.

Rule store words
~~~~~~~~~~~~~~~~

The rule store words of an image fill its rule region, word w of the image
at region word w. A word holds two component records of 16 bytes each,
record 2w in bits [127:0] of word w. The fields of the link out are zero in
a last component's record, and the bits not listed are zero. The records of
one literal are contiguous, at most 8, and each component of each rule
appears in the list of exactly its literal.

.. list-table::
   :header-rows: 1

   * - Bits
     - Component record field
   * - [11:0]
     - rule
   * - [15:12]
     - component index k
   * - [16]
     - last component
   * - [20:19]
     - form of the link into this component (the form of the previous
       component's entry)
   * - [32:21]
     - gap minimum of the link into it
   * - [44:33]
     - gap maximum of the link into it
   * - [48:45]
     - byte class of the link into it
   * - [49]
     - class enable of the link into it
   * - [51:50]
     - form of the link out (0 counter, 1 bitmap, 2 intervals)
   * - [64:52]
     - horizon out: gap maximum of the link out plus the longest match of
       the next component
   * - [80:65]
     - offset anchor
   * - [97:81]
     - end limit, 0 for none: the least of offset plus depth (when depth is
       not zero) and within (when within is not zero). The component's end
       must lie below it.
   * - [101:98]
     - byte class of the link out
   * - [102]
     - class enable of the link out
   * - [114:103]
     - gap minimum of the link out
   * - [126:115]
     - gap maximum minus gap minimum of the link out

Match semantics
---------------

A rule is a chain of 1 to 16 components k = 0 to n−1. Each component names
one literal: an exact literal (case-sensitive or nocase, 1 to 64 bytes) or an
approximate literal (4 to 32 bytes). Rules without a literal are outside this
engine.

An exact literal of length L matches the substring [s, e] when e − s + 1 = L
and every byte equals the literal's, compared folded for a nocase literal. An
approximate literal P of length L matches [s, e] when the substring is within
edit distance one of P (one insertion, deletion or substitution, or none),
compared folded for a nocase literal. The substring then has length L − 1, L
or L + 1, so one end offset can have up to three real starts.

A rule matches at end offset e when there are substrings [s_k, e_k] for
every component with e_(n−1) = e and:

* each substring matches its component's literal;
* for each link k to k+1, the gap g = s_(k+1) − e_k − 1 lies within the
  link's minimum and maximum (0 ≤ min ≤ max ≤ 4,095);
* where the link has a class, every byte at e_k+1 to s_(k+1)−1 has that
  class bit in the decoder table;
* each anchored component has s_k ≥ offset, and e_k ≤ offset + depth − 1 when
  depth is not zero, and e_k ≤ within − 1 when within is not zero;
* every substring lies within the flow's history since its last restart
  (FLOW_START, GAP, a context that was not valid, or CTX_ERROR), and after a
  STATE_RESET every e_k is at or after the first byte scanned by the job
  that reset the state.

Matches are reported once per rule and end offset, for each end offset among
the job's scanned bytes. This is what the reference model computes by brute
force, and what a clean job reports.

Each link has one of three forms, chosen by the image builder:

* counter: the entry holds one end of component k. A second end while the
  first still counts (see below) sets RETRIGGER and is not kept. The image
  marks a link as a counter only where the pattern before it cannot end
  twice within the link's span, and the engine flags, never silently misses,
  a re-trigger.
* bitmap: every end of the last 64 positions, for links whose horizon is at
  most 63.
* intervals: up to four merged intervals of allowed starts of component k+1.
  Intervals that overlap or abut are one interval. A fifth disjoint interval
  that counts sets OVERFLOW.

For the bitmap form the class is tested when the event of component k+1
arrives, against the gap its start defines. For the counter and interval
forms, a byte that fails the class clips the allowed starts of the entry's
existing ends to positions at or before that byte, before any end at that
position or later is added. Either way the result is the definition above.

When a new end of component k arrives, an interval (or the counter's end)
no longer counts when one of these holds:

* failing bytes at or before the new end have clipped it to nothing;
* its latest allowed start lies the longest match of component k+1 or more
  before the new end, so no substring of component k+1 that starts in it can
  end at or after the new end.

Each lane's tracker table has 128 entries (32 in the reduced build). It
keeps 34 of them (17 in the reduced build) free for the next flow's restored
entries, so the current job can use the other 94 (15). The lane's job before
it keeps its entries until its save frees them, and the job waits for them
until then rather than take fewer. The next flow's restore waits in
the same way while the current job and the job before hold more than 94
(15) entries together, so a restore always finds room for the 25 (11)
entries that a context holds. A job that needs an entry beyond its 94 sets
OVERFLOW. An entry is in use from its first end until the
tracker's last applied position lies more than the horizon plus 8 positions
after its newest end, or more than 71 positions after a failing byte of its
class that follows its newest end. That position runs up to four positions
ahead of the ends that the tracker takes in, so an end can still find such
an entry in use up to 75 positions after the failing byte. An entry whose
intervals have all been clipped to nothing is in use by the same rule. An
overflowing or re-triggered job is not clean, and its later jobs carry
STATE_LOSS as described under Flow contexts.

The reduced build also holds 32 approximate literals per ruleset instead of
64, as its approximate matcher keeps 32 patterns in each of its two banks. A
LOAD of an image whose header counts more than 32 approximate literals fails
with BAD_COUNT there, and the image builder refuses such a ruleset for that
build.

Ruleset limits
--------------

The image builder refuses a ruleset outside these limits, and the engine's
rates are stated for rulesets within them.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
   * - literals per ruleset (exact, including one-byte)
     - 8,192
   * - rules per ruleset
     - 4,096
   * - components per rule
     - 16
   * - exact literal length
     - 1 to 64 bytes
   * - approximate literals, length
     - 64, 4 to 32 bytes
   * - component records per literal
     - 8
   * - gap maximum
     - 4,095
   * - anchors
     - below 65,536
   * - bitmap form
     - horizon (gap maximum plus longest match of the next component) at most
       63
   * - exact literals tied to one index row
     - 8
   * - exact literals tied to two adjacent index rows
     - 12
   * - index rows of a present length class
     - 2^1 to 2^11
   * - index rows read for one length class at one position
     - 2 (8 in all for the four classes)
   * - literals examined at one position
     - 6
   * - verifier items at one position
     - 3
   * - literal store words read at one position
     - 4
   * - rule store words read at one position
     - 6, counted over the literals that can match at one end position
   * - component events at one position
     - 12
   * - literal store words holding the bytes of one literal
     - up to 3, (8 × granule offset in its first word + length) / 32,
       rounded up
   * - literal store words of an image
     - 4,096, as 64Λ with Λ = 1 to 64 lines, or fewer than 64
   * - rule store words of an image
     - 16,384, as 64 × lines with 1 to 256 lines, or fewer than 64

A refusal names the limit as this table does, in the form
``<limit>: <count> above <value>``, for example
``exact literals tied to one index row: 9 above 8``. A hash that needs a
third row is refused with
``index rows read for one length class at one position: a hash needs a third row``,
and a placement that fails with
``literal store banks at one position: <set> cannot take distinct banks``,
or the same with ``rule store banks``. A limit on a range (literal lengths,
anchors, index rows) is refused as ``<limit>: <count> outside <low> to
<high>``. A refusal for one rule or component adds ``in rule <r>`` and
``component <k>``, the refusal of literal store words of an image adds the
columns and lines it needed, and the two literal counts give only the limit
(``literals per ruleset: above 8192``). The builder reports the key it used,
which the image header carries, and the image's literal and rule lines.

The limit of 12 component events at one position never decides a refusal
by itself. Thirteen records take at least 7 rule store words, so the rule
store word limit refuses them first.

Tied literals
~~~~~~~~~~~~~

Two exact literals of one length class are tied when their home rows are
equal under every key. For classes 0 to 2 the key moves a row only by an XOR
with a constant, so two literals are tied exactly when their rows are equal
with a zero key at the class's row count. Literals of 4 to 7 bytes whose last
four folded bytes are equal are always tied (``.php``, ``x.php`` and
``up.php``). For class 3 the difference of two rows is F(lo XOR lo′) XOR the
terms F(2^(8(j−4)) × (s_j XOR s′_j)), j = 4 to 7, all taken mod 2^n, and
each term depends on its own key byte alone. Two class-3 literals are tied
exactly when every term is the same for all 256 values of its key byte and
the terms cancel F(lo XOR lo′). Class-3 literals that share their bytes 5 to
8 from the end are tied exactly when F(lo XOR lo′) mod 2^n is zero.

Ties form classes. A tie class holds at most 8 literals, a row and its
spill. The builder also takes every group whose rows do not depend on the
key, that is a tie class of class 0 to 2 or a set of class-3 literals that
share their bytes 5 to 8 from the end. Two such groups of one class whose
rows differ only in bit 0 hold at most 12 literals together, because the
spill of the first row fills the second. For example, eight literals ending
in ``.php`` and eight ending in ``/php`` are refused with
``exact literals tied to two adjacent index rows: 16 above 12``, and eight
and four of them are accepted. The builder checks both tie limits before it
tries a key. When a tie class holds more than 8 literals at the class's row
count, it doubles the class's rows while the region has room, and otherwise
refuses. The two limits are necessary but not sufficient, because a ruleset
within them can still find no key under which every lookup stays within two
rows.

Counts at one position
~~~~~~~~~~~~~~~~~~~~~~

The per-position limits are counted on the folded bytes that end at a
position. The read set R of a lookup is its home row, together with the next
row when the home row has ``more``. For every read set the builder counts:

* class 0 and 1: P0(t) and P1(t), the literals with folded tail t, exact;
* class 2: S2(R), the sum over L = 4 to 7 of the largest number of entries of
  length L in R that share one fp(L), a safe bound;
* class 3: m3(R), the largest number of entries of R that share one
  fingerprint, exact, because every row and fingerprint is taken as
  reachable.

The literals examined at one position are then at most the sum of:

* 1 for a one-byte literal of the last byte, when the ruleset has one;
* the larger of the largest P0(t) over all class-0 tails plus the largest
  S2, and the largest P1(t) + P0(t[1:0]) + S2(R2(u, t)) over class-1 tails
  t and bytes u, where t[1:0] is the last two bytes of t and R2(u, t) the
  class-2 read set of u followed by t;
* the largest m3(R);
* the largest number of approximate literals within suffix edit distance two
  of one approximate literal.

The class-0 term takes every class-0 tail, also one that a class-1 tail
ends in. A position can end in that class-0 tail without ending the class-1
tail, and its class-2 read set can then be any row. Take ``hp``, ``Hp``,
``hP``, ``HP``, ``php``, ``abcd``, ``xabcd``, ``yxabcd`` and ``zyxabcd`` with
2^10 class-2 rows. The difference of two class-2 rows does not depend on the
key, and a payload ending in 0x15 0xC0 ``h`` ``p`` reads the row of ``abcd``,
so 4 + 4 = 8 literals can be examined there. Counting ``hp`` only behind
``php`` would give 5.

The verifier items at one position are one prefilter candidate, one
one-byte candidate when the ruleset has one-byte literals, and the
approximate literals counted above. The literal store words read at one
position are the distinct words that hold the bytes of the examined literals
of four bytes or more, so a word shared by two of them counts once.

The fanout reads records only for confirmed and direct literals, and every
literal confirmed at one position ends there. Two literals can match at one
end position when:

* both are exact and the shorter is a suffix of the longer, compared raw,
  folded or mixed by their nocase flags;
* one is a one-byte literal and the other is a literal whose last byte it
  matches, or any approximate literal;
* one is approximate and the other is an exact literal within suffix edit
  distance one of it, or an approximate literal within two.

An approximate literal can end on any byte, by a substitution or an insertion
at its end, so approximate ``abcd`` and one-byte ``x`` both match at the
``x`` of ``abcx``. The rule store words read at one position are the words
holding the records of a set of literals that can all match at one end
position, where n records from record r take (r mod 2 + n + 1) / 2 words,
rounded down. The component events at one position are the records of such
a set.

First the builder forms every count without fingerprint collisions, with the
literals grouped by their true folded last min(L, 8) bytes, and refuses at
once a ruleset over a limit. It then tries the header key and up to 63 more
(key + i × 0x9E3779B9), and rejects a key under which a hash needs a third
row, a count exceeds a limit or the placement fails. After the last key it
refuses with the limit of the last failure.

Packing and placement
~~~~~~~~~~~~~~~~~~~~~

The builder packs the literals of each examined set back to back by
granules, longest first, so a literal can cross word boundaries and take up
to three words. The verifier reads a word shared by several literals of one
position once. The builder starts an even number of records on an even
record.

Every image is placed so that no lane reads one bank twice at one position,
in either store. A run is a sequence of consecutive region words, and it can
cross a line. At the end of every build the builder checks the image from
its words alone, and refuses it with ``placement check <n>: <fault>`` when
one of these fails:

1. For every class-2 read set, the word runs of its literals, across
   lengths, lie in pairwise disjoint columns unless they share a word.
2. For every class-3 read set and fingerprint, the word runs of its
   literals lie in disjoint columns.
3. For every pair of literals that can match at one end position, of any
   class, length or kind, the record runs lie in disjoint columns and share
   no word (``.php`` and ``c99.php`` are such a pair), and every record lies
   within the rule region.
4. The rows of one lookup lie in different columns, every share has at
   least 2 columns and 2 rows, is aligned and lies within the region, and
   the shares are disjoint from each other and from the columns of literal
   bytes. Every literal word lies within the region, and no column holds
   both class-2 and class-3 literal bytes.

The last part of check 4 is required because a fingerprint collision can
bring any class-2 read set to a position together with any class-3 read
set.

Within these limits every bank of either store takes at most one read per
lane per position, so at most four reads per position from the four lanes,
which its round-robin arbiter serves in four cycles. The lane floor of one
byte every four cycles therefore holds for every payload and every key within
the limits, with no load running. A running load takes a bank for at most
one cycle per 64 image words (see Performance targets).

Ordering and collisions
-----------------------

* Jobs of one flow on one job ring are dispatched, scanned and completed in
  submission order. The next job of a flow is dispatched only after the
  previous one's completion record has been issued and its context save
  taken, whether it was scanned or malformed. A record is issued when the
  engine forms it, at least five cycles before its write address is
  presented, so the next job's first payload read can come before that
  address.
* Jobs of one flow submitted on two rings have no defined relative order, but
  they never run at the same time and each sees the state saved by the one
  before it.
* Jobs of different flows complete in any order.
* Flows whose completion records are issued in the same window are released
  in a free order, and each flow is released within 16 cycles of release wait
  after its record is issued and its context save taken.
* A tail doorbell written while a fetch burst of the ring is in flight is
  seen by a later fetch.
* RETIRE written in the same cycle as a descriptor of that slot is checked:
  the order is free. Either the descriptor passes and holds a reference, so
  the slot drains after the job, or it fails with reason SLOT.
* Two lanes saving contexts in one cycle belong to different flows; both
  saves are taken, in either order.
* A job can complete and have its context save taken while the read of its
  context is still returning. The saved state is kept and the late read data
  is dropped, except that a late header still releases the slot reference
  of the copy it was read from.
* FLUSH during traffic writes back every context that is dirty when the
  command starts. Contexts that become dirty later are written back later.
* A W1C write and a new event on the same status bit in the cycle the
  write takes effect leave the bit set. A ``CR_HEAD`` write and a record write in one cycle are both taken.
* LOAD of one slot while others scan has no effect on the other slots'
  results.
* A payload read error on one lane has no effect on other lanes' jobs.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Value
     - How it is measured
   * - sustained scan rate
     - at least 14 bytes per cycle per instance
     - Bytes scanned divided by cycles from the handshake of the first
       doorbell write to the last completion record's write address, with 1,500-byte jobs over 256 flows, 2,048 literals, 1,024
       rules, at most one match per KiB and memory read latency of 180 cycles
   * - lane floor
     - no lane below one byte every four cycles
     - Bytes per cycle of each lane on payload built from the ruleset to fire
       the prefilter and verifier at every position, all lanes at once,
       with no load running. A lane's bytes are divided by its ``LANE_PERF``
       cycles in the scan, replay, end, verifier and tracker states, so the
       waits for payload, context and table banks at a job start are not
       counted
   * - flow switch
     - at most 8 cycles cached, 230 not cached
     - ``PERF[11]`` for the cached case; for the uncached case, cycles from
       dispatch to the first byte scanned with the context and payload read
       at 180 cycles' latency. For a job of one payload beat on a lane that
       was idle, these are the lane's ``LANE_PERF`` cycles in the payload,
       context, bank and replay states. A next job that trims overlapping
       bytes, and the switch after a BUDGET abort, may take longer
   * - completion latency
     - at most 96 cycles after the last payload beat
     - Cycles from the last payload read beat of a job to its completion
       record's write address, at 180 cycles' latency, with no verifier
       backlog

The lane floor and the cached switch apply to rule matches that are dropped
because the job's result capacity or ``MATCH_LIMIT`` is reached. Written
result records share the manager port's write beats, four records a beat and
one beat a cycle for all lanes, so a payload that writes records faster than
that runs below the floor. With 'z' to 'zzzzzz' on all-'z' jobs, four
lanes at once measured 0.3295 bytes per cycle with nothing written and
0.1662 with every match written (``perf_floor``, target
``team/full/perf_floor.result`` of ``dv/dv.mk``).

Three cases are measured beside the lane floor:

* While a load runs, the ruleset manager writes the image words one at a
  time to consecutive store words, so one bank takes at most one write per
  64 image words. A write waits while its bank has requests, and once it has
  waited 16 cycles it holds off that bank's requests for one cycle. A bank
  that four lanes share at every position has no idle cycle, so each such
  write costs those lanes one cycle. With four lanes on one bank while a
  ruleset of 2,048 literals was loaded again and again, ``perf_floor_load``
  (``make test``) measured 0.2508 bytes per cycle on the lowest lane, with
  32 literal store writes and 3 rule store writes taking bank 40 in 8,598
  cycles.
* A job start costs a lane its waits for payload, context and table banks,
  which the floor does not count. On 64-byte jobs that alternate between
  two slots, with reads at 180 cycles, these waits came to about 190 cycles
  a job, and the lowest lane reached 1.4587 bytes per cycle by the floor's
  count and 0.269 with the waits counted (``perf_floor``, ``make test``).
* Four lanes on one bank at every position run at exactly four cycles a
  position, so the cycles that a job's start and end leave the bank idle
  are not made up. With the all-``z`` payload against ``z`` to
  ``zzzzzzzz`` in four slots, each lane had 0.250 of bank 16's grants, and
  the lanes measured 0.2496 to 0.2499 bytes per cycle, 0.04% to 0.16%
  below the floor (``perf_floor``, ``make test``). Lane 3 spent 8,013
  counted cycles on 1,993 reads at that bank, which take 7,972 cycles at
  four a read. This case is a known issue.

The dispatcher picks at most one job a cycle. A malformed job completes from
the pick, while a lane job also needs a context lookup, so lane jobs start at
most one every two to three cycles. The scan rate target needs about 0.0093
lane jobs a cycle with 1,500-byte jobs, and even 64-byte jobs at 14 bytes a
cycle need only 0.22.
