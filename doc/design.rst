Stord-CDC microarchitecture
===========================

Stord-CDC takes beats of sixteen streams on one AXI4-Stream port, packs each
stream into 8-byte beats and runs them through an eight-stage boundary loop
that steps the rolling hash and makes the cut test on one byte per stage. The
beats then land in a 4 KiB staging ring per stream, from which a block builder
feeds 64-byte blocks to sixteen SHA-256 hash slots. Each finished digest goes to
the index engine, which looks it up in the dedup index over AXI4, and the record
unit sends one record per chunk in cut order. What is visible at the ports and
registers is specified in the Stord-CDC interface specification.

::

  s_axis --> sd_ingress --> sd_issue --> sd_loop --> sd_staging --> sd_dispatch
                 ^              |           |             |             |
                 |          sd_context <----+         ring RAMs     block builder
                 |                                                     |
  apb --> sd_regs (configuration, abort, release, counters)       sd_sha_bank
                                                                       |
  m_axis <-- sd_record <---------- results ----- sd_index <-- digests -+
                                                    |
                                                  m_axi

All units run on ``clk`` with the active-low reset that ``sd_reset_sync``
releases on the second edge after ``rst_n`` rises. Signal names start with the
prefix of their unit (``ing_``, ``iss_``, ``lp_``, ``stg_``, ``dsp_``, ``sha_``,
``idx_``, ``rec_``, ``reg_``). The context table belongs to the issue front end
and drives ``iss_*`` names. A suffix gives the pipeline position, such as
``_f3`` and ``_f4`` in the front end, ``_s2`` in the SHA engine and ``_q`` for a
plain register. Widths and codes come from the include
files in ``rtl/include`` (``sd_params.vh``, ``sd_record.vh``, ``sd_bucket.vh``,
``sd_regs.vh`` and the generated ``sd_rabin_poly.vh``). RAMs are instantiated
only through ``sd_ram_1p`` and ``sd_ram_1r1w``. With ``SD_ASAP7_MACROS``
defined they map the sizes in the RAM table under Budgets onto ASAP7 macros,
and they build any other size from flops.

Interleaved contexts
--------------------

Two parts of the block are serial loops: the rolling hash, where byte n needs
the state after byte n-1, and the SHA-256 rounds, where round t needs round
t-1. We pipeline both anyway by interleaving independent contexts, following
"Interleaving: A Multithreading Technique Targeting Multiprocessors and
Workstations" (Laudon, Gupta and Horowitz). Section 3 of the paper issues
round-robin every cycle among the contexts that are available, lets a context
drop out while it waits, and squashes only the instructions of the context that
drops out. Section 6 tags each instruction in the pipeline with its context
identifier. Its interleaved program counter unit (Section 6.3) holds the next
PC of each context in a register that is loaded a fixed number of stages after
issue and kept until the context issues again, and it squashes by matching the
identifier. We take these ideas and leave the paper's workloads, pipeline and
figures behind.

.. list-table::
   :header-rows: 1

   * - Paper
     - Boundary loop
     - SHA-256 engine
   * - context
     - stream, 16
     - hash slot, 2 per engine
   * - instruction
     - one 8-byte beat
     - one round turn
   * - issue among available contexts
     - ``sd_issue`` picks one stream per cycle, round-robin
     - the two slots alternate by a phase bit
   * - context unavailable
     - no queued beat, no ring room or tags, held, or its previous beat still
       in the loop
     - no block buffered, or digest waiting for the index
   * - next-PC holding register
     - ``sd_context``: hash, chunk count, offset, history
     - slot registers: chaining value, working variables, schedule window
   * - context tag carried down the pipeline
     - stream number in each stage
     - slot bit in stage 2
   * - squash by context
     - an abort clears the valid bits of the stream's beats
     - ``dsp_slot_kill`` empties one slot

A beat depends on the whole state that its predecessor leaves after stage 7.
A stream therefore has at most one beat in the loop and issues at most once in
8 cycles, which is the single-context limit of the fine-grained machines in
Section 2.1 of the paper. It costs nothing at the targets, because one stream
still runs at 1 byte per cycle and eight ready streams fill the loop. In the
SHA-256 engine a round takes two cycles, and two slots are exactly enough to
keep the pipeline busy. A slot that is not ready loses its turn, and the other
slot does not take it.

Chunk tags
----------

A chunk tag (6 bits, 64 tags) names one node in the record order of a stream:
a chunk, an END marker or an ABORT marker. ``sd_dispatch`` allocates a tag when
it creates the node, in stream order, as the beat leaving the loop is turned
into ring events. ``sd_record`` frees the tag once the record has left, or once
a dropped node reaches the head of its order list. A chunk has its tag from its
first byte on, and its close writes the length, reason and end position into
fields kept per tag in dispatch and in the record table. This replaces a
per-stream close queue, and closes of tiny chunks cannot overtake or overwrite
each other.

``sd_issue`` reserves tags when it picks a beat, and allocation at the loop exit
cannot fail. A non-final beat reserves one tag (a chunk may open in it) and a
final beat two (a chunk may open in it, and the END marker). When the beat
reaches the loop exit its reservation is returned and the tags it actually
uses are taken from the pool in the same cycle. Markers are nodes and take
tags too. An END or ABORT record waits in the order list behind the chunks of
its stream like any chunk record.

Ingress
-------

``sd_ingress`` is the AXI4-Stream slave. An accepted beat goes into a two-entry
input buffer. The head beat has its kept bytes compacted in lane order and is
loaded into the merge stage together with the residue of its stream (0 to 7
bytes). The merge stage shifts the compacted bytes behind the residue and
pushes each full beat, and the final beat of an instance, into the queue of the
stream. The queues of all sixteen streams share one 128 x 64 RAM, 8 entries per
stream at address ``{stream, pointer}``. The final flag and byte count of each
entry sit in flops beside the RAM, because the scheduler needs them before the
RAM is read.

.. list-table:: Ingress pipeline
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - port
     - beat accepted into the input buffer, or discarded in the drop state
   * - 1
     - buffer head
     - TKEEP compaction, residue lookup, merge stage loaded
   * - 2
     - merge
     - shift behind the residue, push a full or final beat, flags and
       occupancy updated
   * - 3
     - queue write
     - RAM written, the scheduler already sees the entry

``s_axis_tready`` is a register that is high while the second buffer entry is
free, ANDed with CTRL.ENABLE. When the head beat waits on a full queue, the
buffer fills and TREADY falls whatever TID is presented, because AXI4-Stream
cannot reorder.

The merge stage carries the residue of its stream in its registers, loaded with
the beat. A head beat of the same stream takes the residue that the merge stage
is producing in that cycle. Two beats of one stream can then follow each other
without a bubble, and the 16-way residue lookup stays out of the merge. A TLAST
beat is handled by its byte total:

.. list-table::
   :header-rows: 1

   * - Residue plus kept bytes
     - Queue writes
   * - 0 to 7
     - one final beat of that many bytes (0 is legal)
   * - 8
     - one full beat with the final flag
   * - 9 to 15
     - a full beat, then a final beat of the remainder in the next cycle while
       the head waits

The ingress counts, per stream, the instances accepted whose final beat has
not yet left the loop (``ing_inst_pending``, 5 bits). An ABORT record reports
this count, and a nonzero count sets the OPEN bit of the stream in STATUS. The
drop state is one bit per stream, set by an abort and cleared by RELEASE. In
the drop state a beat is accepted and discarded at the port. In the abort
cycle a beat of the stream in the buffer or the merge stage loses its live bit
and is dropped when it reaches the merge stage, and the residue, queue pointers
and occupancy of the stream are cleared.

Issue and front end
-------------------

``sd_issue`` picks one stream per cycle, round-robin from the stream after the
last one picked, among the eligible streams. A stream is eligible when

* its queue holds a beat (``ing_queue_ready``),
* its ring has room for the beat (``stg_room``),
* dispatch can reserve two tags (``dsp_tag_room``) and does not hold the stream
  (``dsp_hold``),
* its gap counter is zero, and it is not being aborted in this cycle.

The gap counter is loaded with 7 at the pick and counts down to zero, and a
stream is picked at most once in 8 cycles. This is the only interlock of the
loop. It also covers the ring and tag reservations of the picked beat, which
reach ``stg_room`` and ``dsp_tag_room`` only a cycle after the pick.

.. list-table:: Front-end timing, pick in cycle P
   :header-rows: 1

   * - Cycle
     - Registers
     - Work
   * - P
     - (pick)
     - eligibility, round-robin grant, gap counter loaded
   * - P+1
     - ``iss_rsv_*``
     - ring space and tags reserved, queue entry popped, queue RAM read
   * - P+2
     - ``*_f2``
     - queue RAM data out
   * - P+3
     - ``iss_la_*``, ``iss_*_f3``
     - Gear table reads of bytes 0 and 1, history RAM read, context row
       decoded
   * - P+4
     - ``iss_*_f4``
     - Gear table read of byte 2, context read with forwarding
   * - P+5
     - ``iss_*``
     - loop stage 0

An abort clears the valid bit of a beat of the stream in each front-end
register. The popped queue entry is already gone, and the ingress clears the
rest of the queue in the same cycle.

Forwarding
~~~~~~~~~~

A beat picked in cycle P reaches stage 0 in P+5 and the loop output register
``lp_out_*`` in P+13. The context table is written at the end of that cycle.
The same stream can be picked again from P+8 on, and two bypasses make sure its
next beat starts from the newest state:

.. list-table::
   :header-rows: 1

   * - Next pick
     - Where the previous beat is
     - Bypass
   * - P+8
     - in ``lp_out`` while the next beat is in stage 0
     - ``sd_loop`` takes hash, count and offset from ``lp_out_*``
       (``lp_out_hit``)
   * - P+9
     - in ``lp_out`` while the next beat is in F4
     - ``sd_context`` loads ``iss_hash``, ``iss_count`` and ``iss_offset``
       from ``lp_out_*`` (``forward_f4``)
   * - P+10 or later
     - written to the context table
     - none

Context
-------

``sd_context`` holds the next state of each stream in flops: the rolling hash
(64 bits, 63 used by Rabin), the bytes of the open chunk (17 bits, 0 when no
chunk is open) and the stream offset (48 bits). The table is written from
``lp_out_*`` and cleared for an aborted stream, with the abort winning in the
same cycle. The row is decoded in F3 and read in F4, because the select fans
out to all context flops.

The Rabin build also keeps the history of the last eight beats of each stream
in a 128 x 64 1R1W RAM. Beat k of an instance is written at ``{stream, k mod 8}``
when it is in stage 0, and read in F3 of beat k+8, whose outgoing bytes it
holds. Only a final beat can be short, which puts byte n-64 in the same lane of
the beat eight back. A pointer and a full bit per stream select zero outgoing
bytes for the first eight beats of an instance. Both are cleared by a final
beat and by an abort. The read and the write of one entry are at least eight
beats apart and do not meet in one cycle. This matters because the macro
returns undefined data for a read of the address being written. The Gear build
has no history.

Boundary loop
-------------

``sd_loop`` takes one beat per cycle through eight stages. The hash of a byte
is stepped one stage ahead of its cut test, which keeps the 64-bit Gear add and
the masked zero test out of series. Stage 0 steps bytes 0 and 1 from the entry
state and tests nothing. The first cut test is in stage 1, which tests bytes 0
and 1 and steps byte 2:

.. list-table::
   :header-rows: 1

   * - Stage
     - Hash step
     - Cut test
   * - 0
     - bytes 0 and 1, from the entry state
     - none
   * - 1
     - byte 2
     - bytes 0 and 1
   * - k = 2 to 6
     - byte k+1
     - byte k
   * - 7
     - none
     - byte 7

The cut test of one byte is the masked zero test of its hash under MASK_STRICT
and MASK_LOOSE, a select by the AVG flag, an AND with the MIN flag, an OR with
the MAX flag and an AND with ``byte < nbytes``. The three flags are prepared
ahead, and only the match bit arrives late. The flags of byte 0 come from the
entry count against MIN-1, AVG-1 and MAX-1 in stage 0. The flags of byte k+1
come from the count before byte k against MIN-2, AVG-2 and MAX-2, in the stage
that tests byte k, and a cut on byte k clears the MIN and MAX flags. The six
limits are registered from the size registers, which change only while the
block is idle. The count increment and the cut length run beside the test. In
stage 1 the test of byte 1 waits for the cut of byte 0 in this way. A cut on a matching byte
reports MATCH even when the count is also at MAX.

Bytes past ``nbytes`` still step the hash. Only a final beat is short, and it
leaves a zero state behind, which keeps such a step away from any cut test and
from the context.

In the Gear build stage 0 adds two table words to the entry state at once, as
4H + 2G[b0] + G[b1], through one carry-save layer and one 64-bit add. Beside it
stage 0 forms the hash after byte 0 alone, which stage 1 tests. The Rabin
step is two XOR trees of eight constant rows each (the 8 bits shifted past x^62
and the outgoing byte), and stage 0 chains two of them.

Gear table lookahead
~~~~~~~~~~~~~~~~~~~~

There is one copy of the Gear table per byte lane, eight 256 x 64 one-port
RAMs. The lookup address is a byte of the beat and does not depend on the hash,
which lets each read go out two cycles before the add that uses it. The macro
answers in the next cycle and the word is registered once more
(``gear_word_q``), which keeps the macro access out of the add stage.

.. list-table::
   :header-rows: 1

   * - Byte
     - Read issued in
     - Address from
     - Added in stage
   * - 0 and 1
     - F3
     - ``iss_la_data``
     - 0
   * - 2
     - F4
     - ``iss_la_data`` byte 2, registered
     - 1
   * - 3
     - stage 0
     - ``iss_data``
     - 2
   * - k = 4 to 7
     - stage k-3
     - the beat in that stage
     - k-1

An APB write to GEAR_DATA_HI writes all eight copies at once. Such writes come
only while the block is disabled and idle, and they cannot meet a lookup.

Leaving the loop
~~~~~~~~~~~~~~~~

Stage 7 registers the beat into ``lp_out_*``. From there it is written back to
the context, counted by the ingress (a final beat ends a pending instance) and
captured by staging. A final beat leaves hash, count and offset at zero for the
next instance. ``lp_out_end`` is set when a final beat closes a non-empty
chunk. Each beat holds at most one cut, because MIN is at least 2048, and opens
at most one chunk.

Staging rings
-------------

Each stream has a ring of 256 words of 16 bytes in a one-port 256 x 128 RAM.
``sd_staging`` registers the beat leaving the loop into stage S1 and writes it
to the ring from there. A beat of a stream aborted in the capture cycle is not
captured. The pointers of a ring are:

.. list-table::
   :header-rows: 1

   * - Pointer
     - Unit
     - Meaning
   * - ``wr_q``
     - 8-byte half
     - next half to write
   * - ``rsv_q``
     - half
     - halves reserved at issue
   * - ``rel_q``
     - word
     - first word not yet released
   * - ``last_end_q``
     - byte
     - end of the last closed chunk, for the abort rewind

Each pointer carries one wrap bit. The write pointer moves by one half per beat
with bytes. A final beat of 1 to 7 bytes is padded to a half, and a
final beat of no bytes takes no space and writes nothing.

Writes and reads
~~~~~~~~~~~~~~~~

The RAM has no write mask, and each beat is written as a full word together
with the previous beat of the stream, which is held in ``held_q``. A beat that
starts a word is written into both halves, and the next beat rewrites the word
with the held beat below it. For example, beats B0 and B1 at halves 0 and 1
write word 0 as ``{B0, B0}`` and then as ``{B1, B0}``.

The block builder reads one word per cycle through the same port. A ring write
takes the port and the read retries in the next cycle (``stg_rd_ready`` low).
Read data returns one cycle later on ``stg_rd_data``, muxed by the stream of
the read.

Space rules
~~~~~~~~~~~

Space is reserved at issue and counted in whole words. A beat has room when its
half is the upper half of a word already reserved, or when at least one whole
word is free between the reservation and the release point. ``stg_room`` is
registered from the pointers after this cycle's reservation.

Space is released only up to the read position of the oldest live chunk of the
stream, rounded down to a word. A younger chunk in a second slot reads bytes
that lie behind unread data of the older chunk (Design review, row R1), and a
word whose lower half is still unread would be overwritten by the full-word
write (R2). The builder moves the release point after each block of
the oldest live chunk. When the final block of that chunk is built, the release
point jumps to the read position of the next chunk if a slot already holds it,
and to the end of the finished chunk otherwise. With no live chunk, everything
below the write word is free.

Abort rewind
~~~~~~~~~~~~

In the cycle after an abort (the token cycle), the write pointer and the
reservation go back to the end of the last closed chunk, rounded up to a whole
word. The next full-word write then cannot land on the tail of a closed chunk
that is still unread. When no closed chunk is live, the release point is set to
the same word and the ring is empty. The token trails the abort by a cycle, to
let a beat that left the loop before the abort be written and counted in
``last_end_q`` first.

Dispatch
--------

``sd_dispatch`` turns each beat in S1 into record nodes and closes, queues new
chunks for hash slots and sequences aborts. For the beat's events it uses the
first one or two tags of the tag pool (``tag_a`` and ``tag_b``):

.. list-table::
   :header-rows: 1

   * - Event in the beat
     - Nodes and closes
   * - ``open``
     - chunk node on ``app0`` with ``tag_a``, pushed into the grant queue
   * - ``cut``
     - ``close0`` of the stream's open chunk, MATCH or MAX
   * - ``end``
     - ``close1`` with reason END, of ``tag_a`` when the chunk opened in this
       beat, otherwise of the open chunk
   * - ``final``
     - END node on ``app1``, with the next free tag

A final beat can carry all four. For example, a final beat of 8 bytes with a
MATCH cut after byte 2 closes the open chunk on ``close0``, opens a chunk at
byte 3 on ``app0``, closes it with END on ``close1`` and appends the END node on
``app1``. The offsets of the nodes are computed from ``lp_out_base``, and the
ring positions of chunk start and end from the write pointer.

Dispatch keeps per tag the stream, a per-stream sequence number, the start and
end ring positions, the length and four flags (closed, queued for a slot,
dropped, free pending). Per stream it keeps the tag and slot of the open chunk,
the next sequence number, the tags held for beats in flight and the offset
after the last cut, which an ABORT record reports.

These fields are in flops. The largest, the length, is 64 x 17 bits, far under
the 4,096 bits at which an array goes into a RAM macro. The end position and
the length are also written twice in a cycle, by a close and by the open of
another tag. The grant queue (64 x 6) and the waiting ABORT counts (16 x 4 x 5)
are in flops for their size alone.

Tag pool and reservations
~~~~~~~~~~~~~~~~~~~~~~~~~

``sd_tag_pool`` is a FIFO of free tags that starts full and takes and returns
up to two tags per cycle. ``dsp_tag_room`` is set when the free tags less the
reserved ones (``held_total``) come to at least four: two for an issue in the
current cycle and two for the issue of the previous cycle, which the registered
flag has not counted yet. It is also low while any ABORT marker waits. The
loop then drains and the ``app1`` port, which END nodes and markers share,
becomes free.

A tag freed by the record unit while the grant queue still holds its dropped
chunk is not returned at once. It is marked free pending and goes back to the
pool when the queue skips the entry. This keeps a stale queue entry from
meeting a reused tag.

Grants
~~~~~~

New chunks wait in the grant queue, 64 entries of tags with the head in flops,
and get hash slots in arrival order over all streams. The head is granted the
lowest free slot. A head whose chunk was dropped by an abort is skipped. A
chunk that closes in the cycle of its grant takes its close fields by bypass.

There are at least as many slots as streams, and the dispatch checker asserts
it. This keeps the block free of deadlock. A waiting chunk is younger than all
slot holders, and a stream has at most one open chunk. At least one holder is
therefore a closed chunk with all its bytes staged, which finishes and frees
its slot.

Block builder
-------------

``sd_block_builder`` keeps one entry per hash slot with the tag, stream,
sequence number, read position, end position, length and state flags of its
chunk. It picks
round-robin among slots that are valid, not already building, not past their
final block, have an empty block buffer, and have either more than a block
staged beyond the read position or a closed chunk.

.. list-table:: Builder pipeline
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - B0
     - pick
     - round-robin slot pick into ``next_slot_q``
   * - B1
     - take
     - block shape (data bytes, padding, last) and word count, job registers
   * - B2 to B1+n
     - read
     - one ring word per cycle, up to five, retried on a ring write
   * - +1
     - capture
     - last word into the gather registers
   * - +2
     - form
     - rotate by the read offset, pad, insert the bit length
   * - +3
     - ``dsp_blk_valid``
     - block to the slot's buffer

A block of 64 bytes at an arbitrary byte offset spans up to five words. The
next job reads from the cycle after the last read of the previous one, and the
builder keeps up one block per five cycles. The block shape follows the bytes
left in the chunk:

.. list-table::
   :header-rows: 1

   * - Bytes left
     - Block
   * - 64 or more, or chunk still open
     - 64 data bytes
   * - 56 to 63, chunk closed
     - data, 0x80, zeros, not last
   * - 0 to 55, chunk closed
     - data, 0x80, zeros, 64-bit bit length, last
   * - after a 56 to 63 block
     - zeros and bit length, last

Final-block rule
~~~~~~~~~~~~~~~~

The block that holds the last byte of a chunk, and the padding-only block after
it if there is one, is not built before the previous chunk of the same stream
has started its final block in the SHA bank. For a chunk of L bytes these are
block (L - 1) / 64 and the blocks after it. The builder counts the finals
started per stream (``fin_seq``) and builds such a block only when the sequence
number of the slot equals that count. Records leave in cut order, and finishing
a short chunk ahead of a long one gains nothing. The rule keeps the wait for
order to about two blocks (R11), while all other blocks of the two chunks still
overlap. For example, a 2040-byte END chunk behind a 12 KiB chunk hashes blocks
0 to 30 beside the long chunk. Block 31 holds bytes 1984 to 2039 and the 0x80
byte, and it waits with the padding block until the long chunk has started its
final block.

Holding only the final block is not enough. When the last data block holds 56
to 64 bytes, the padding needs a block of its own, and the block with the last
byte would start up to a ring's worth of blocks before the record can leave.
The latency is counted from that block.

A chunk that is still open takes a block only when more than 64 bytes are
staged beyond its read position, because its close can still come on a final
beat without bytes, and then those 64 bytes would be its last block.

The rule also makes the finals of a stream complete in sequence order, which
lets the builder count live chunks with a per-stream counter of finals built
(``rd_seq``).

A slot killed by an abort rests for three cycles before it can be granted
again, by which time the bank has emptied its buffer.

SHA-256 bank
------------

``sd_sha_bank`` holds eight engines of two slots each. Slot s is slot s mod 2
of engine s / 2. Each engine has one two-stage round pipeline that the two
slots share by a phase bit, which toggles each cycle. In any cycle stage 1
works on one slot and stage 2 on the other:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - select the slot's registers, then carry-save reduce T1 + T2 into the new
       a, d + T1 into the new e, h + K + W of the next round and the schedule
       word t+16
   * - 2
     - four 32-bit carry-propagate adds, write the slot's working variables,
       schedule window and the sum h + K + W

The sum h + K[t] + W[t] is formed a round ahead, from g (which becomes h) and
the next schedule word, and a round holds one carry-propagate add per result.
The feed-forward adders are built per slot and fed straight from the slot
registers. Shared adders would need the 512-bit slot select in front of them.

A slot takes turns of three kinds, each two cycles long:

.. list-table::
   :header-rows: 1

   * - Turn
     - When
     - Effect
   * - load
     - block buffered and the slot waiting, or combined with a finish
     - working variables from the chaining value, window from the buffer, the
       buffer freed (``sha_blk_start``)
   * - round
     - 64 times per block
     - one SHA-256 round and one schedule word
   * - finish
     - after round 63
     - chaining value plus working variables, then the digest or the next
       block

A finish turn that has the next block buffered loads it in the same turn. The
blocks of a busy slot therefore start 130 cycles apart (65 turns). A slot
consumes the bytes of a block when it starts the block, and that is the point
from which the latency target is measured. The last block of a chunk reaches
the digest state 132 cycles after its load turn.

The buffer is free again as the load turn ends, which gives the builder about
128 cycles to deliver the next block. The block buffer, chaining value and
working variables carry no reset, as the slot state never reads them before a
first block has loaded them.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
   * - FREE
     - no chunk
   * - WAIT
     - chunk started, waiting for a block
   * - ROUNDS
     - block in the round pipeline
   * - FINISH
     - feed-forward turn next
   * - DIGEST
     - digest offered to the bank output
   * - SENT
     - digest in the bank output register

Each engine offers one finished digest, alternating between its slots when both
have one, and the bank takes one per cycle round-robin over the engines into
its output register (``sha_dig_*``). The slot is freed when the index accepts
the digest, and ``sha_slot_done`` pulses in the next cycle. ``dsp_slot_kill``
returns a slot to FREE and cancels a buffer write or stage 2 update of the same
cycle.

Index engine
------------

``sd_index`` keeps an in-flight table of ``SD_PROBE_ENTRIES`` (24) probe
entries and ``SD_WB_ENTRIES`` (16) write-back entries. A probe entry reads
buckets, each read with an ID from a pool of ``SD_READ_IDS`` (16). Once its last
read has returned and the outcome is an insert or a spill, it hands the digest,
bucket and waiters to a write-back entry and is free for the next digest.
Misses then do not hold probe entries through their write latency (R13). The
index accepts at most one digest per cycle, under a credit count of probe
entries not yet promised to a digest in the compare pipeline. The credit comes
back when a digest merges, when a probe hands off, and when a finished probe is
posted.

There are more probe entries than read IDs because a probe spends about ten
cycles outside its read for every bucket (last beats, decision, posting or
hand-off, and the next digest through the compare). With one ID per entry those
cycles would leave the ID idle. With the pool, the eight spare entries hold
digests whose reads are ready, so a returned ID goes out again at once.

Compare pipeline
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - X
     - intake
     - ``sha_dig_valid`` and ``idx_dig_ready``
   * - X+1
     - A
     - 16-bit group compares with the digests of all probe and write-back
       entries and with the digest in stage B, home-bucket key compares,
       bucket index shifted out
   * - X+2
     - B
     - groups reduced, bucket address added to INDEX_BASE, corrections,
       decision, entry allocated

Stage A compares against the table as it was a cycle before stage B. Two
entries can change in between, and stage B takes their result from elsewhere.
A probe allocated in the previous cycle takes the direct compare with the
digest that was ahead. A write-back entry loaded in the previous cycle takes the
compare of the probe it came from, which stage A still saw. Entries that retire
in the decision cycle are left out, because their writes are complete and a
fresh read is correct (R8).

.. list-table:: Decision in stage B
   :header-rows: 1

   * - Case
     - Action
   * - equal digest in a live entry
     - merge: the tag joins the waiters of the entry, no memory access
   * - same home bucket as a live entry without a follower
     - new probe in WAIT, recorded as the follower of that entry
   * - otherwise
     - new probe reads at once

The live entries of one home bucket form a chain through their follower
fields, and only the youngest has none. A new probe of the bucket therefore
waits behind the youngest, and probes of one bucket run in arrival order. A
waiting probe is released only by an explicit hand-off when its predecessor
retires, never by watching an entry number that can be reused. A probe that
hands off to a write-back entry passes its follower on with it.

Entry state machines
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Probe entry
   :header-rows: 1

   * - State
     - Leaves when
   * - FREE
     - allocated, to WAIT or ISSUE
   * - WAIT
     - released by its predecessor, to ISSUE
   * - ISSUE
     - its read wins the AR port and a read ID, to READ
   * - READ
     - the control beat arrives: to ISSUE for the next chain bucket, to POST
       on a result, to HANDOFF on a miss at the chain end
   * - HANDOFF
     - a write-back entry is free, to FREE
   * - POST
     - taken by the poster, to FREE

A probe in READ holds its read ID only until RLAST. The control beat reaches
the probe two cycles later, and by then the ID may carry another probe's read.
Up to 18 probes can therefore be in READ, 16 with a read outstanding and two
whose last beat is still in the beat stages.

The decision is made on the control beat (beat 7) with the digest compares of
beats 0 to 5 and the locators of beats 6 and 7:

.. list-table:: Bucket outcome
   :header-rows: 1

   * - Condition
     - Outcome
   * - any beat not OKAY
     - READ_ERROR
   * - entry i equal and count above i
     - DUPLICATE with locator i
   * - miss, overflow address, chain below CHAIN_LIMIT
     - read the next bucket
   * - miss, chain at CHAIN_LIMIT, overflow address or full bucket
     - CHAIN_ERROR, nothing taken or written
   * - miss at the chain end, count below 3
     - insert at entry ``count``
   * - miss at the chain end, count 3
     - spill

.. list-table:: Write-back entry
   :header-rows: 1

   * - State
     - Leaves when
   * - FREE
     - loaded by a hand-off, to POP for a spill or ISSUE for an insert
   * - POP
     - the free list gives a bucket, to ISSUE
   * - ISSUE
     - its write wins the AW port, to WRITE
   * - WRITE
     - B response: after an OKAY new-bucket write back to ISSUE for the link,
       otherwise to POST (WRITE_ERROR on a response other than OKAY)
   * - POST
     - taken by the poster, to FREE

The hand-off assigns LOCATOR_NEXT to the write-back entry and counts the
register up, and a locator is used for one insert attempt only. Probe and
write-back entries take merges and followers until they retire. A later probe
of the bucket reads it only after the last write response of the entry ahead.

Memory ports
~~~~~~~~~~~~

The read port registers one AR at a time, round-robin among probes in ISSUE,
and gives it the lowest free read ID. A 16-bit free mask and an owner table
(ID to probe, 5 bits each) hold the pool. The AR register loads when it is
empty or its AR is taken, a probe is in ISSUE and an ID is free. An RLAST
accepted in the same cycle counts as a free ID. When no other ID is free, its
RID goes straight into the AR register, so the ID is presented again in the
next cycle. This adds a path from ``m_axi_rvalid``, ``m_axi_rlast`` and
``m_axi_rid`` through a 2:1 mux of 4 bits into ARID, and through the load
enable to the 24 probe state registers. With a fifth of the period taken by
the input delay, the path is a few gates long and fits.

Each R beat is registered together with the owner of its RID, read from the
owner table in the handshake cycle. An RLAST whose ID is loaded again in that
cycle thus still reaches the probe that issued the read, because the new owner
is written at the clock edge. In the next cycle the beat is compared with the
matching half of that probe's digest (eight 16-bit groups), and a cycle later
it is handed to the probe with its equal bit. The compare thus runs as beats
arrive, and bursts of different IDs may interleave. A beat counter per ID gives
the beat number. ``m_axi_rready`` and ``m_axi_bready`` are registers that are
high from the first edge after the synchronized release, and any read or write
can take its response.

The write port registers one AW at a time, round-robin among write-back entries
in ISSUE, with AWID equal to the entry. The entry is queued for the W channel in
the same cycle as it is loaded into the AW register, and the W channel builds
the beats from the digest, locator and step of that entry. The first W beat
follows AWVALID by two cycles at the earliest and does not wait for AWREADY,
because a memory may hold AWREADY until it sees W. No W beat is presented before
its AW. The queue has one slot per write-back entry and an entry has at most one
write outstanding, so the queue cannot overflow.

.. list-table:: Writes
   :header-rows: 1

   * - Step
     - Address, length
     - Beats and strobes
   * - insert
     - bucket, 8 beats
     - digest beats of entry k, its locator lane in beat 6 or 7, the control
       word with count + 1 in beat 7
   * - new bucket
     - free bucket, 8 beats
     - all strobes: digest and locator in entry 0, count 1, everything else 0
   * - link
     - old bucket + 112, 1 beat
     - bytes 8 to 15: count 3 and the address of the new bucket

Posting order and free list
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sd_index_post`` queues retiring entries in retire order, one probe and one
write-back entry per cycle at most, in a queue of 64 entries, the power of two
above the 40 entries of the table. It takes the oldest, frees the entry at once
(it copies what it needs), posts the primary result in the next cycle and then
one waiter per cycle, with NEW turned into DUPLICATE for waiters. Waiters are
linked per tag in a 64 x 6 link RAM, which a merge writes (``link[tail] = new
tag``) and the poster reads one link ahead. Results go to the record unit one
per cycle and are always accepted.

The free list is a FIFO of 32 bucket addresses (41 bits each) with its head in
flops and one RAM fetch in flight. Write-back entries in POP take the head
round-robin. An entry that finds the list empty waits, and reports FREE_EMPTY
once however long it waits. Reports are taken one per cycle, lowest entry
first. A push from APB and a pop in the same cycle both
happen.

Record unit
-----------

``sd_record`` keeps a chunk table by tag: kind, offset, length (the instance
count for an ABORT node), reason, result, locator, digest, the link to the next
node of the stream, and the flags closed, result valid and dropped. The table
takes two appends, two closes, a drop and a result in one cycle. A close can
land in the cycle of the append of its chunk (a short END chunk), and the flags
it sets win over the clear that comes with the append. Each stream keeps the
head and tail of its order list. The head is ready when it is a marker, a
dropped chunk, or a closed chunk with its result.

The digest and the locator are written once, by one port, and read once when
the record forms, so they sit in RAMs. The other fields stay in flops, because
each is written or read on more than one port in a cycle, and none is over
4,096 bits.

.. list-table:: Record table storage
   :header-rows: 1

   * - Field
     - Size
     - Storage
     - Accesses in one cycle
   * - digest
     - 64 x 256
     - one-port RAM (``fakeram7_64x256``)
     - a write in the cycle after the index accepts the digest, or the read at
       R+4
   * - locator
     - 64 x 64
     - 1R1W RAM (``fakeregfile_64x64``)
     - the write of a result and the read at R+3
   * - kind, closed, result valid, dropped
     - 64 x 5
     - flops
     - the head of every stream is tested for ready in every cycle
   * - offset
     - 64 x 48
     - flops
     - a chunk and an END or ABORT node are appended in one cycle
   * - length, reason
     - 64 x 19
     - flops
     - two closes and two appends
   * - link
     - 64 x 6
     - flops
     - two appends link and a pop reads
   * - result
     - 64 x 3
     - flops
     - one write and one read, but the three bits do not fit beside the
       locator in the 64-bit macro word

The locator read is issued at R+3 with the registered pick tag, beside the
table read, and its word lands in the format registers at the end of R+4. A
chunk record waits until R+5 for its digest anyway, so the RAM costs no
latency. A result is written at least two cycles before its tag can be picked,
so the read never meets the write of the same tag, which the record checker
asserts.

.. list-table:: Record pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - R
     - event in the input registers, table written at the end of the cycle
   * - R+1
     - head ready bits computed and registered
   * - R+2
     - round-robin pick over ready streams
   * - R+3
     - head popped, table read by tag, locator RAM read, a dropped node freed
       instead
   * - R+4
     - digest RAM read (a digest write wins and the read waits), locator word
       into the format registers
   * - R+5
     - record formatted into the prep buffer
   * - R+6
     - prep buffer to the output register
   * - R+7 to R+14
     - 8 beats on ``m_axis``, the tag freed after the last

The prep buffer holds the next record while the current one is sent, and
records leave back to back. The stream popped in the previous cycle is masked
from the pick, because its ready bit is a cycle old. A dropped node that meets
the last beat of a record frees its tag a cycle later. That cycle is always
free, because records are eight cycles apart.

Register file
-------------

``sd_regs`` is the APB4 slave. The setup phase registers the address decode and
each check that depends only on the transfer. The access phase muxes flops onto
``prdata`` and adds the live checks (idle for configuration writes, free list
full for FREE_PUSH_HI) to ``pslverr``. The write lands on the edge that ends the
access. ``pready`` is a register that rises at the first edge after the
synchronized release. A transfer whose setup phase fell in reset has a cleared
decode and completes with PSLVERR.

Each stream has a 3-bit count of ABORT records outstanding. An accepted ABORT
write adds one for every stream of its mask, and ``rec_evt_abort`` takes one
off the count of ``rec_evt_abort_stream`` a cycle after the record's last beat.
ABORT_FULL is the set of counts that have reached four. An ABORT write whose
mask meets ABORT_FULL is refused in the access phase, next to the live
free-list check, so no stream is aborted by it. The count is kept here rather
than in dispatch because only the register file sees the write before its
pulse, and it gives software a rule it can follow at the ports.

ABORT, RELEASE, LOCATOR_NEXT, FREE_PUSH_HI and GEAR_DATA_HI writes reach the
units as one-cycle pulses in the cycle after the access phase. For ABORT and
RELEASE that cycle is the abort cycle of the specification. The units see the
configuration registers directly. STATUS.IDLE is the registered AND of the idle
bits of all units and no open stream, and STATUS.OPEN and DROP are registered
copies of ``ing_open`` and ``ing_drop``, a cycle behind the ingress. The idle
bits are combinational except ``idx_idle``, which is registered. It resets to 1
like STATUS.IDLE, because a flop that reset to 0 would clear STATUS.IDLE at the
first edge after the release and refuse a configuration write in the first
access.

Each counter is 64 bits with the carry into the high word registered, and the
high word read includes a pending carry. Reading a LO word captures its HI
word, which a HI read returns. IRQ_STATUS bits are set by event pulses from the
index, and ``irq`` is registered from ``IRQ_STATUS & IRQ_ENABLE``.

Abort
-----

An abort is one pulse, ``reg_abort_valid`` with ``reg_abort_mask``, seen by all
units in the same cycle (the abort cycle A). In that cycle each unit discards
the work of the masked streams that it holds or receives. The loop output
register counts as part of the loop, and a beat in ``lp_out`` in cycle A is
discarded by its consumers. Work that left the loop before cycle A is kept, and
those chunks complete normally.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Action
   * - A
     - ingress
     - buffer and merge entries lose their live bit, queue, residue and
       pending count cleared, drop state set, beats taken in A discarded
   * - A
     - issue, context, loop
     - no pick, front-end and loop valid bits cleared as beats move, context
       row and history pointer reset
   * - A
     - staging
     - ``lp_out`` beat not captured, the beat in S1 written normally, pending
       count captured for the marker
   * - A+1
     - staging
     - write pointer and reservation rewound, release set when no chunk is live
   * - A+1
     - dispatch
     - open chunk dropped, tag reservations of the stream cleared (returned to
       the total in A+2), slot of the open chunk killed (the builder at once,
       the bank in A+2), ABORT marker queued
   * - A+2 on
     - dispatch
     - one drop per cycle on ``dsp_drop``, the tag marked dropped if still in
       the grant queue, then the ABORT marker on ``app1``
   * - later
     - record
     - dropped node skipped and freed at the head, ABORT record after the
       surviving chunks

``dsp_hold`` keeps the stream from issuing from A+1 until its marker is
appended. A marker needs five spare tags (the four of the tag room rule and one
for itself) and a cycle without an END node on ``app1``. Up to four ABORT
markers can wait per stream, for example while a stalled record sink holds
every tag. A waiting marker is always one of the stream's ABORT records
outstanding, so the ABORT_FULL refusal in the register file keeps the four-deep
marker queue from overflowing, and the dispatch checker asserts it. The stream
then stays in the drop state until RELEASE.

Budgets
-------

The budgets follow from the pipelines above. The figures measured on the
design are given in the README under Measured results, each with the make
target and the commit that measured it.

Throughput
~~~~~~~~~~

The SHA bank sets the rate at 16 slots x 64 bytes / 130 cycles = 7.88 bytes
per cycle. The last block of a chunk carries on average half a block of data,
which costs about 0.5 % at 8 KiB. A slot also idles for about fifteen cycles
between chunks while the digest is taken and the first block of the next chunk
is built. The bank stays above the target of 7.5 bytes per cycle, and the other
stages have margin:

.. list-table::
   :header-rows: 1

   * - Stage
     - Capacity
   * - input port and ingress
     - one beat per cycle, 8 bytes
   * - issue and loop
     - one beat per cycle, 8 bytes, with eight streams ready
   * - SHA bank
     - 7.88 bytes per cycle
   * - block builder
     - one block per five cycles, 12.8 bytes per cycle
   * - index intake and poster
     - one digest and one result per cycle
   * - record port
     - one record per 8 cycles

The throughput traffic interleaves the sixteen streams with a random stream per
beat.

Single stream
~~~~~~~~~~~~~

One stream issues a beat in 8 cycles, 1 byte per cycle, and its rate is set by
hashing. One slot hashes 64 bytes in 130 cycles. An 8 KiB chunk is 128 data
blocks and a padding block, so one slot alone gives 8192 / (129 x 130) = 0.488
bytes per cycle against the target of 0.48. The next chunk of the stream starts
in a second slot as soon as its first block is staged, and the two slots then
hash the stream side by side. How far the second runs ahead is bounded by the
4 KiB ring, because the release point follows the older chunk.

Latency
~~~~~~~

The target is counted from the cycle a slot starts the block that holds the
last byte of a chunk (its ``sha_blk_start`` pulse) to the last beat of its
record, with the first bucket hitting and 200 cycles from AR to the first R
beat. One stream and a record sink that is always ready are assumed.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - block with the last byte, load to the next load
     - 130
   * - padding-only block (56 to 63 bytes were left), load to the digest state
     - 132
   * - bank output, compare stages A and B, AR issue
     - 5
   * - memory, AR to the first R beat
     - 200
   * - remaining seven R beats
     - 7
   * - compare, retire, post
     - 4
   * - record table, pick, format, first beat
     - 8
   * - remaining seven record beats
     - 7
   * - total
     - 493

Without the padding block the block with the last byte is final, and the
total is 363. The final-block rule makes the previous chunk of the stream start
its final block first, and its record is normally out before this one is ready.
The rest of the 600 cycles covers waits at the shared AR port, the bank output
and the record port.

Reads in flight
~~~~~~~~~~~~~~~

The figure is the mean number of bucket reads outstanding over the cycles in
which a digest waits for its read. It waits either at the port
(``sha_dig_valid`` high and ``idx_dig_ready`` low), or in a probe that is ready
to read and is not issued in that cycle. A read counts from the cycle its
ARVALID rises through the cycle of its RLAST. At 300 cycles of latency a read
then spans 308 cycles, and the target of 16.0 to one decimal (at least 15.95)
allows each ID less than one idle cycle per read on average. Fill and drain
fall outside the window, because a ready probe is issued at once while IDs are
free, and at the end no digest waits. An idle ID in the window means either
that every probe entry is busy without a read to make, or that a ready probe
was refused although an ID was free.

An ID is idle only when no probe is in ISSUE at its RLAST. One probe alone
would leave its ID idle for 3 cycles between two buckets of a chain and 7 or
more between the last read of one digest and the first read of the next (last
beats, decision, posting, credit, two compare stages, AR register). With 24
probe entries a probe is nearly always in ISSUE when an ID returns. Chains do
not change the count, because a chain bucket is one more read from the pool.

To keep sixteen reads in flight, digests must arrive about once in 20 cycles,
far faster than the chunk rate. The figure is therefore a capacity of the
engine, measured with digests driven back to back by the tests
``index_inflight`` (half the digests hit) and ``index_inflight_miss`` (all
miss) of ``make unit-index``, and at the top level with tiny files by
``make top_rabin_inflight`` and ``make top_gear_inflight``.

Write-back entries bound the figure when most digests miss. A probe hands its
miss to a write-back entry, which holds it for one write (insert) or two
serial writes (spill). Reads stay at 16 only while the write-back entries
retire misses as fast as the reads produce them, that is while the mean write
time per lookup, divided over 16 write-back entries, stays below the read time
per lookup divided over 16 IDs. With inserts into buckets that have room and
writes as slow as reads, the two are about equal, and the eight spare probe
entries absorb the difference. The all-miss test spills about one lookup in
nine. A load in which every lookup spills holds each write-back entry for
600 cycles or more. With 700 tiny files that all spill from full home buckets
at 300 cycles of memory latency, reads stay at 7.7 to 8.0 with one or four
streams, where 15.2 to 15.7 write-back entries are busy, and at 7.0 with
sixteen streams, where only 13.7 to 13.9 are and the supply of digests sets
the figure (``make top_rabin_inflight_spill1``, ``..._spill4`` and
``..._spill16``, and the same for the Gear build; Design review, row L2). Eight
write-back entries were too few with all digests missing (Design review, row
R13), so the block has 16.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Macro
     - Count
     - Bits
   * - staging ring, 256 x 128, one-port
     - ``fakeram_256x128``
     - 16
     - 512 Ki
   * - ingress queue, 128 x 64, 1R1W
     - ``fakeregfile_128x64``
     - 1
     - 8 Ki
   * - Rabin history, 128 x 64, 1R1W (Rabin build)
     - ``fakeregfile_128x64``
     - 1
     - 8 Ki
   * - Gear table copy, 256 x 64, one-port (Gear build)
     - ``fakeram_256x64``
     - 8
     - 128 Ki
   * - record digests, 64 x 256, one-port
     - ``fakeram7_64x256``
     - 1
     - 16 Ki
   * - record locators, 64 x 64, 1R1W
     - ``fakeregfile_64x64``
     - 1
     - 4 Ki
   * - index waiter links, 64 x 6, 1R1W
     - flops
     - 1
     - 384
   * - index free list, 32 x 41, 1R1W
     - flops
     - 1
     - 1,312

The last two stay in flops because they are under 4,096 bits. The largest flop
arrays sit outside the wrappers on purpose, because they are read or written on
many ports at once: the SHA slot state (see Storage), the index entries with
their digests, and the per-tag tables of dispatch and the record unit. The
synthesized cell counts and slack are given in Synthesis, section Results.

Storage
-------

An array over 4,096 bits that is written at most once and read at most once a
cycle is placed in a RAM macro behind ``sd_ram_1p`` or ``sd_ram_1r1w`` (the
RAM table under Budgets). The arrays below stay in flops. Each row gives the
whole array across the block and the piece that sits in one place.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Where it sits
     - Reason
   * - SHA block buffers
     - 16 x 512 = 8,192 bits, 1,024 per engine
     - in each engine beside its round pipeline (``sd_sha_slot``)
     - All eight engines share the turn phase and can load a block in the same
       cycle, so a shared macro would need eight reads a cycle, and the engine's
       own piece is a quarter of the smallest macro (``fakeregfile_64x64``).
   * - SHA schedule windows
     - 16 x 512 = 8,192 bits, 1,024 per engine
     - in each engine beside its round pipeline
     - Every round turn reads words 0, 1, 9 and 14 and shifts the whole window
       by one word.
   * - SHA chaining values
     - 16 x 256 = 4,096 bits, 512 per engine
     - in each engine beside its round pipeline
     - The finish turn reads all eight words into the slot's own feed-forward
       adders and the load turn reads word 7, and the array is not over the
       limit.
   * - SHA working variables
     - 16 x 256 = 4,096 bits, 512 per engine
     - in each engine beside its round pipeline
     - Every round turn reads and writes all eight words.
   * - Index entry digests
     - 24 x 256 bits in lookup entries and 16 x 256 in write-back entries
     - in ``sd_index`` beside the compare stages (``sd_index_match``)
     - Every arriving digest is compared with all 40 in the same cycle. The
       other fields of an entry are under 4,096 bits as a table (locators
       24 x 64, buckets 24 x 41) and are read by several muxes at once
       (hand-off, poster, read port). A write-back entry holds no bucket
       image, because it builds its W beats from its digest, locator and
       control word.

A slot that lost a shared buffer port at its load turn would retry two cycles
later and start its block 132 cycles after the previous one, which breaks the
130-cycle budget of the bank. We therefore keep the buffers with their engines.

No other array of ingress, context, issue, the loop, staging or the block
builder is over 4,096 bits outside the macros. The largest is the context
table, 16 x 129 = 2,064 bits, which an abort clears for any set of streams in
one cycle.

Unit interfaces
---------------

The tables list the signals that cross a unit boundary. Signals marked
combinational are decoded or muxed from registers in the producer's cycle, and
all others come straight from a register.

Ingress to issue and context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ing_queue_ready``
     - 16
     - per stream, the queue holds a beat (combinational)
   * - ``ing_head_final``, ``ing_head_nbytes``
     - 16, 16 x 4
     - per stream, final flag and byte count of the queue head (combinational
       from the side flags)
   * - ``iss_rsv_valid``, ``iss_rsv_stream``
     - 1, 4
     - issue to ingress: pop the stream's head and read it from the queue RAM
   * - ``ing_queue_rdata``
     - 64
     - queue RAM read data, one cycle after ``iss_rsv_valid``
   * - ``lp_out_valid``, ``lp_out_stream``, ``lp_out_final``
     - 1, 4, 1
     - loop to ingress: a final beat ends a pending instance
   * - ``ing_idle``
     - 1
     - nothing buffered, merged, queued or pending (combinational)

Issue to context and loop
~~~~~~~~~~~~~~~~~~~~~~~~~

The front end presents the beat's data alone two cycles before the beat
reaches stage 0, so that the Gear build can address the table copies of
stages 0 and 1 two stages ahead, and the Rabin build can read the history.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``iss_la_valid``, ``iss_la_data``
     - 1, 64
     - F3: a beat will be in ``iss_*`` two cycles later, and its bytes
   * - ``iss_stream_f3``, ``iss_final_f3``
     - 4, 1
     - F3: its stream (context row decode, history address) and final flag
       (history pointer reset)
   * - ``iss_valid_f4``, ``iss_stream_f4``
     - 1, 4
     - F4: context read and the ``lp_out`` forward
   * - ``iss_valid``
     - 1
     - beat in stage 0 this cycle
   * - ``iss_stream``
     - 4
     - stream
   * - ``iss_data``
     - 64
     - packed bytes in stream order, byte 0 in bits 7:0
   * - ``iss_nbytes``
     - 4
     - valid bytes, 8 except on a final beat (0 to 8)
   * - ``iss_final``
     - 1
     - last beat of the stream instance
   * - ``iss_hash``
     - 64
     - context: rolling state before byte 0 (Rabin uses bits 62:0)
   * - ``iss_count``
     - 17
     - context: bytes of the open chunk before byte 0, 0 when none is open
   * - ``iss_offset``
     - 48
     - context: stream offset of byte 0
   * - ``iss_outgoing``
     - 64
     - context, Rabin: the bytes 64 positions before bytes 0 to 7, zero before
       the stream start (the beat eight beats earlier)
   * - ``front_idle``
     - 1
     - no beat in the front end and the ingress idle (combinational)

Loop output
~~~~~~~~~~~

Registered after stage 7. The state fields are the write-back of the context.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``lp_out_valid``
     - 1
     - a beat leaves the loop
   * - ``lp_out_stream``, ``lp_out_data``, ``lp_out_nbytes``, ``lp_out_final``
     - 4, 64, 4, 1
     - as issued
   * - ``lp_out_base``
     - 48
     - stream offset of byte 0 of the beat
   * - ``lp_out_hash``
     - 64
     - state after the beat's last byte, 0 after a final beat
   * - ``lp_out_count``
     - 17
     - bytes of the open chunk after the beat, 0 after a cut on the last byte
       and after a final beat
   * - ``lp_out_offset``
     - 48
     - stream offset after the beat, 0 after a final beat
   * - ``lp_out_open``, ``lp_out_open_pos``
     - 1, 3
     - a chunk starts at byte ``open_pos`` of this beat
   * - ``lp_out_cut``, ``lp_out_cut_pos``, ``lp_out_cut_reason``,
       ``lp_out_cut_len``
     - 1, 3, 2, 17
     - a MATCH or MAX cut after byte ``cut_pos``, length of the chunk it closes
   * - ``lp_out_end``, ``lp_out_end_len``
     - 1, 17
     - final beat closes a non-empty chunk with reason END
   * - ``lp_idle``, ``lp_busy``
     - 1, 16
     - no beat in the loop, and per stream a beat in some stage, for the
       checker (combinational)

When ``lp_out_cut`` and ``lp_out_open`` are both set, the open follows the cut
(``open_pos = cut_pos + 1``). A final beat whose last chunk is empty (it ended
on a cut, or the instance is empty) has ``lp_out_end`` clear and still
produces an END node.

Issue to staging and dispatch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``stg_room``
     - 16
     - per stream, the stream's next beat can be reserved in its ring
   * - ``dsp_tag_room``
     - 1
     - two tags can be reserved by an issue in this cycle, counting an issue in
       the previous cycle
   * - ``dsp_hold``
     - 16
     - per stream, no issue (abort, drop or marker still being processed)
   * - ``iss_rsv_valid``
     - 1
     - a beat was picked in the previous cycle and reserves its space and tags
   * - ``iss_rsv_stream``
     - 4
     - its stream
   * - ``iss_rsv_final``
     - 1
     - it is a final beat (two tags)
   * - ``iss_rsv_empty``
     - 1
     - it is a final beat of zero bytes (no ring space)
   * - ``ing_inst_pending``
     - 16 x 5
     - ingress to staging: instances per stream accepted and not yet past the
       loop, captured in the abort cycle for the ABORT record

Staging to dispatch
~~~~~~~~~~~~~~~~~~~

Both sit in ``sd_staging``. The table shows the nets between the rings and
dispatch with its builder.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``stg_s1_*``
     - as ``lp_out_*``
     - the beat in S1, with the loop output fields and ``stg_s1_ring``, the
       ring byte position of its byte 0
   * - ``stg_tok_valid``, ``stg_tok_mask``, ``stg_tok_count``
     - 1, 16, 16 x 5
     - abort token, one cycle after the abort, with the pending instance counts
   * - ``stg_wr_byte``
     - 16 x 13
     - per stream, ring byte position of the write pointer
   * - ``dsp_live``
     - 16
     - per stream, a chunk whose final block is not built (combinational)
   * - ``dsp_rel_valid``, ``dsp_rel_stream``, ``dsp_rel_word``
     - 1, 4, 9
     - move the stream's release point to a word
   * - ``dsp_rd_valid``, ``dsp_rd_stream``, ``dsp_rd_addr``
     - 1, 4, 8
     - builder ring read (combinational)
   * - ``stg_rd_ready``
     - 1
     - the read is taken, low when the loop writes the same ring
       (combinational)
   * - ``stg_rd_data``
     - 128
     - ring word, one cycle after the read (combinational mux of the RAMs)

Staging and dispatch to the SHA-256 bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_blk_valid``
     - 1
     - a 64-byte block for a slot's block buffer
   * - ``dsp_blk_slot``
     - 4
     - the slot, whose ``sha_buf_empty`` bit was set
   * - ``dsp_blk_data``
     - 512
     - message block, byte k in bits 8k+7:8k, padding already applied
   * - ``dsp_blk_first``
     - 1
     - first block of a chunk, the slot starts from the initial hash value
   * - ``dsp_blk_last``
     - 1
     - final block of a chunk, the digest follows it
   * - ``dsp_blk_tag``
     - 6
     - the chunk's tag
   * - ``sha_buf_empty``
     - 16
     - the slot's block buffer is free, clears the cycle after a write
   * - ``sha_blk_start``
     - 16
     - pulse, the slot moved its buffer into the round pipeline
   * - ``sha_slot_done``
     - 16
     - pulse, the slot's digest was taken by the index and the slot is free
   * - ``dsp_slot_kill``
     - 16
     - pulse, abandon the slot's chunk (an aborted open chunk), buffer included

SHA-256 bank to index and record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sha_dig_valid``, ``idx_dig_ready``
     - 1, 1
     - handshake, the record unit also stores the digest on it
   * - ``sha_dig_tag``
     - 6
     - chunk tag
   * - ``sha_dig_data``
     - 256
     - digest byte k (SHA-256 output order) in bits 8k+7:8k

Index to record
~~~~~~~~~~~~~~~

One result per cycle, always accepted.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``idx_res_valid``
     - 1
     - a result
   * - ``idx_res_tag``
     - 6
     - chunk tag
   * - ``idx_res_result``
     - 3
     - ``SD_RESULT_*``
   * - ``idx_res_locator``
     - 64
     - locator, valid for NEW, DUPLICATE and WRITE_ERROR

Dispatch to record
~~~~~~~~~~~~~~~~~~

Two append ports and two close ports, because a final beat can close one chunk
at a cut, open another and close it at END, and then add the END marker. In a
cycle, port ``app0`` is appended before ``app1``. Drops come one per cycle.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_app0_valid``, ``dsp_app1_valid``
     - 1
     - append a node to the stream's order list
   * - ``dsp_app*_tag``, ``dsp_app*_stream``, ``dsp_app*_kind``
     - 6, 4, 2
     - tag, stream, ``SD_KIND_*``
   * - ``dsp_app*_offset``
     - 48
     - chunk: stream offset of its first byte, END: instance length, ABORT:
       offset after the last surviving chunk
   * - ``dsp_app*_count``
     - 8
     - ABORT: stream instances squashed, otherwise 0
   * - ``dsp_close0_valid``, ``dsp_close1_valid``
     - 1
     - a chunk is closed, by a cut on port 0 and by END on port 1
   * - ``dsp_close*_tag``, ``dsp_close*_len``, ``dsp_close*_reason``
     - 6, 17, 2
     - its tag, length and ``SD_REASON_*``
   * - ``dsp_drop_valid``, ``dsp_drop_tag``
     - 1, 6
     - the tag of an aborted open chunk, its record is never sent
   * - ``rec_free_valid``, ``rec_free_tag``
     - 1, 6
     - record to dispatch, the tag is free again

Registers to the units
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``reg_enable``
     - 1
     - CTRL.ENABLE
   * - ``reg_min_size``, ``reg_avg_size``, ``reg_max_size``
     - 17 each
     - chunk sizes
   * - ``reg_mask_strict``, ``reg_mask_loose``
     - 64 each
     - match masks
   * - ``reg_gear_we``, ``reg_gear_addr``, ``reg_gear_wdata``
     - 1, 8, 64
     - Gear table write, to all eight copies
   * - ``reg_index_base``
     - 48
     - INDEX_BASE, low 7 bits zero
   * - ``reg_bucket_bits``
     - 6
     - BUCKETS, log2 of the bucket count
   * - ``reg_chain_limit``
     - 8
     - CHAIN_LIMIT
   * - ``reg_locator_we``, ``reg_locator_wdata``
     - 1, 64
     - LOCATOR_NEXT write
   * - ``reg_free_push``, ``reg_free_addr``
     - 1, 48
     - free-list push
   * - ``reg_abort_valid``, ``reg_abort_mask``
     - 1, 16
     - ABORT write
   * - ``reg_release_valid``, ``reg_release_mask``
     - 1, 16
     - RELEASE write

Units to the registers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``idx_locator_next``
     - 64
     - live LOCATOR_NEXT
   * - ``idx_free_full``, ``idx_free_level``
     - 1, 6
     - free list full (combinational), and its level for FREE_LEVEL
   * - ``blk_idle``
     - 1
     - AND of ``ing_idle``, ``front_idle``, ``lp_idle``, ``stg_idle``,
       ``dsp_idle``, ``sha_idle``, ``idx_idle`` and ``rec_idle``
       (combinational in ``sd_top``)
   * - ``ing_open``, ``ing_drop``
     - 16, 16
     - STATUS.OPEN (combinational) and DROP
   * - ``ing_cnt_bytes``
     - 4
     - kept bytes taken this cycle, for BYTES_IN
   * - ``rec_evt_chunk``, ``rec_evt_new``, ``rec_evt_duplicate``,
       ``rec_evt_error``, ``rec_evt_abort``
     - 1 each
     - a record of that kind or result has left
   * - ``rec_evt_abort_stream``
     - 4
     - stream of the ABORT record that ``rec_evt_abort`` reports
   * - ``idx_evt_probe``, ``idx_evt_merged``, ``idx_evt_read``,
       ``idx_evt_chain_read``, ``idx_evt_spill``
     - 1 each
     - counter events of the index
   * - ``idx_evt_free_empty``, ``idx_evt_index_error``, ``idx_evt_chain_error``
     - 1 each
     - counter events that also set IRQ_STATUS bits
