Stord-CDC microarchitecture
===========================

This document describes how the block is built, unit by unit, for an engineer
who joins the team. What is visible at the ports and registers is specified in
the interface specification; this document adds the internal boundaries, the
pipelines and the storage. Widths and codes come from the include files in
``rtl/include`` (``sd_params.vh``, ``sd_record.vh``, ``sd_bucket.vh``,
``sd_regs.vh``).

Overview
--------

Data flows in one direction through the block::

  s_axis --> sd_ingress --> sd_issue --> sd_loop --> sd_staging --> sd_dispatch
                 ^              |           |             |             |
                 |          sd_context <----+         ring RAMs     block builder
                 |                                                     |
  apb --> sd_regs (configuration, abort, release, counters)       sd_sha_bank
                                                                       |
  m_axis <-- sd_record <---------- results ----- sd_index <-- digests -+
                                                    |
                                                  m_axi

Every unit runs on ``clk`` with the synchronized active-low reset. Signal names
start with the producing unit's prefix (``ing_``, ``iss_``, ``ctx_``, ``lp_``,
``stg_``, ``dsp_``, ``sha_``, ``idx_``, ``rec_``, ``reg_``). Stage suffixes
(``_s0`` to ``_s7``, ``_q`` for a plain register) mark the pipeline position.

Abort is one pulse, ``reg_abort_valid`` with ``reg_abort_mask[15:0]``, seen by
every unit in the same cycle. In that cycle every unit discards all work of the
masked streams that it holds or that it receives in that cycle. The loop output
register counts as part of the loop, so a beat in ``lp_out_*`` in the abort
cycle is discarded by its consumers. Work that left the loop before the abort
cycle is kept: those chunks are cut and complete normally.

Chunk tags
----------

A chunk tag (6 bits, 64 tags) names one node of a stream's record order: a
chunk, an END marker or an ABORT marker. Tags are allocated by ``sd_dispatch``
when the node is created, in stream order, at the point where the loop output
is turned into ring events. A tag is freed by ``sd_record`` when its record has
left (or when a dropped tag reaches the head of its order list). Because tags
are allocated at chunk open, per-tag close fields replace per-stream close
queues: the close of a chunk writes its length, reason and end pointer into the
tag's entry, and nothing can overtake it.

``sd_issue`` reserves tags at issue so that allocation at the loop exit never
fails: a non-final beat reserves one tag (a chunk may open in it) and a final
beat two (a chunk may open in it, and the END marker). Unused reservations are
returned when the beat's events are processed.

Unit interfaces
---------------

The tables list every signal that crosses a unit boundary. All are registered
at the producer unless marked combinational.

Ingress, issue and context to the loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end presents a beat to stage 0 of the loop. Two cycles earlier it
presents the beat's data alone, so that the Gear build can address the table
copies of stages 0 and 1 two stages ahead.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``iss_la_valid``
     - 1
     - a beat will be in ``iss_*`` two cycles later
   * - ``iss_la_data``
     - 64
     - that beat's bytes, byte 0 in bits 7:0
   * - ``iss_valid``
     - 1
     - beat for stage 0 this cycle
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
     - rolling state before byte 0 (Rabin uses bits 62:0)
   * - ``iss_count``
     - 17
     - bytes of the open chunk before byte 0, 0 when no chunk is open
   * - ``iss_offset``
     - 48
     - stream offset of byte 0
   * - ``iss_outgoing``
     - 64
     - Rabin: the bytes 64 positions before bytes 0 to 7, zero before the
       stream start (the beat eight beats earlier)

The context table is written from the loop output register (``lp_out_*``) one
edge after ``lp_out_valid``. Stage 0 takes ``hash``, ``count`` and ``offset``
from ``lp_out_*`` instead of ``iss_*`` when ``lp_out_valid`` is set and
``lp_out_stream`` equals ``iss_stream`` (the beat issued right behind its
predecessor). For every later case the front end forwards ``lp_out_*`` into its
own pipeline registers in the cycle it is valid, so ``iss_*`` is current.

The issue rule guarantees that a stream has at most one beat in the front end
and at most one in the loop, and that a stream's next beat reaches stage 0 no
earlier than the cycle after its previous beat has been in stage 7. The pick
is five cycles ahead of stage 0, so a stream's next beat is usually in the
front end while its previous one is still in the loop, which is why the front
end forwards the write-back.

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

At most one cut falls in a beat because MIN is at least 2048. A beat can open at
most one chunk. When ``lp_out_cut`` and ``lp_out_open`` are both set, the open
follows the cut (``open_pos = cut_pos + 1``). A final beat whose last chunk is
empty (it ended on a cut, or the instance is empty) has ``lp_out_end`` clear
and still produces an END marker.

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
     - per stream, no issue (abort marker or drop still being processed)
   * - ``iss_rsv_valid``
     - 1
     - a beat was picked this cycle and reserves its space and tags
   * - ``iss_rsv_stream``
     - 4
     - its stream
   * - ``iss_rsv_final``
     - 1
     - it is a final beat (two tags)
   * - ``iss_rsv_empty``
     - 1
     - it is a final beat of zero bytes (no ring space)

A beat reserves ring space in halves. A beat whose half starts a ring word
needs a whole free word, because the ring write has no mask.

Staging and dispatch to the SHA-256 bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot ``s`` is slot ``s % 2`` of engine ``s / 2``.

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
     - the slot's block buffer is free; clears the cycle after a write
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
     - handshake; the record unit also stores the digest on it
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
     - chunk: stream offset of its first byte; END: instance length; ABORT:
       offset after the last surviving chunk
   * - ``dsp_app*_count``
     - 8
     - ABORT: stream instances squashed, otherwise 0
   * - ``dsp_close0_valid``, ``dsp_close1_valid``
     - 1
     - a chunk is closed
   * - ``dsp_close*_tag``, ``dsp_close*_len``, ``dsp_close*_reason``
     - 6, 17, 2
     - its tag, length and ``SD_REASON_*``
   * - ``dsp_drop_valid``, ``dsp_drop_tag``
     - 1, 6
     - the tag of an aborted open chunk; its record is never sent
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
     - LOCATOR_NEXT write; ``idx_locator_next`` reads it back
   * - ``reg_free_push``, ``reg_free_addr``
     - 1, 48
     - free-list push; ``idx_free_full`` and ``idx_free_level`` back
   * - ``reg_abort_valid``, ``reg_abort_mask``
     - 1, 16
     - ABORT write
   * - ``reg_release_valid``, ``reg_release_mask``
     - 1, 16
     - RELEASE write

Each unit returns an ``*_idle`` bit (nothing of any stream held) and its event
pulses for the counters and interrupt status. ``ing_open`` (16) marks streams
with an open instance, ``ing_drop`` (16) streams in the drop state, and
``ing_inst_pending`` (16 x 5) the stream instances accepted but not yet past
the loop, which the ABORT marker reports.
