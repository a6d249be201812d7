Stord-CDC delta engine microarchitecture
========================================

The delta engine moves one packed beat of 8 bytes per cycle through a front end
of ingress, anchor unit, sketch and anchor table. A base part is written into
the base buffer and its anchors into the table. A target part is always
sketched, and in a delta job it is also written into the target window and its
anchors are looked up in the table. Candidates from the lookups queue up for
the match unit, which runs behind the front end over the same bytes and sends
instructions to the emit unit. The emit unit packs them into delta beats, and
the result unit collects the record fields of every job and sends the records
in job order.

.. code-block:: none

                 +-----------+   +----------+   +-----------+
   s_axis ------>| ingress   |-->| anchor   |-+>| sketch    |-------------+
   (TUSER, TID)  | packing,  |   | 8 hashes | | +-----------+             |
                 | framing   |   | per beat | +>| table     | candidates  |
                 +-----------+   +----------+ | | 4,096     |----+        |
                       ^ credits              | +-----------+    v        v
                       |                      +>| store     |<>| match  | |
                       |                        | base 64K, |  +---+----+ |
                       |                        | window 8K |      |      |
                       |                        +-----------+  +---v----+ |
   m_axis_result <-----+------------------------------------+--| emit   | |
                       |  result (records in job order) <---+  +---+----+ |
                       +------------------------------------------|------+
   apb ---> regs                                m_axis_delta <----+

Each unit is one module under ``rtl/delta``, wired by ``sd_delta``. Every unit
receives ``clk`` and the synchronized reset ``rst_n`` from ``sd_reset_sync`` in
the top.

Unit interfaces
---------------

A channel transfers when its valid and ready are both high. A valid never
depends on its ready, and once high it holds with stable data until the
transfer. A ready does not depend on the valid of its own channel in the same
cycle. The anchor channel fans out to three units, and the top forms
``anc_ready = sk_ready & tbl_ready & st_ready``, so each of the three sees a
transfer when ``anc_valid & anc_ready``. Pulses (``_valid`` without a ready)
are single-cycle events whose receiver always has room, because the result
credits bound the jobs in flight.

.. list-table:: Ingress to anchor (packed beats, valid and ready)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ing_valid``, ``ing_ready``
     - 1, 1
     - handshake
   * - ``ing_data``
     - 64
     - packed bytes, lane 0 at position ``ing_pos``, lanes from ``ing_count`` up 0
   * - ``ing_count``
     - 4
     - bytes in the beat, 8 on every beat but the last of a part, 0 to 8 on
       the last
   * - ``ing_pos``
     - 17
     - part position of lane 0, a multiple of 8
   * - ``ing_first``, ``ing_last``
     - 1, 1
     - first and last beat of a part (both on a part of one beat)
   * - ``ing_base``
     - 1
     - base part
   * - ``ing_delta``
     - 1
     - target part of a job with a base
   * - ``ing_tag``
     - 8
     - part tag

Only bytes at positions below 65,536 are forwarded. A too-long part still ends
with a beat that has ``ing_last`` set, with a count of 0 when nothing is left.

.. list-table:: Ingress to result (pulse at the end of every target part)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ing_job_valid``
     - 1
     - pulse, one per job, in job order
   * - ``ing_job_tag``
     - 8
     - job tag
   * - ``ing_job_status``
     - 16
     - HAS_BASE, BASE_REPLACED, BASE_TOO_LONG and TARGET_TOO_LONG bits of the
       record status, the others 0
   * - ``ing_job_base_len``, ``ing_job_target_len``
     - 32, 32
     - BASE_LEN and TARGET_LEN, saturating

``res_credit_return`` (result to ingress) pulses in the cycle the eighth beat of
a record is transferred. Ingress starts with four credits, takes one with the
first beat of every target part and holds ``s_axis_tready`` low there while it
has none. ``tbl_clear_done`` (table to ingress) is low from reset until the
cycle after the table has been cleared, and ``s_axis_tready`` is low while it
is. The extra cycle matches the registered STATUS, which reads CLEARING up to
that cycle.

.. list-table:: Anchor to sketch, table and store (valid and ready)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``anc_valid``, ``anc_ready``
     - 1, 1
     - handshake, ``anc_ready`` formed in the top
   * - ``anc_data``, ``anc_count``, ``anc_pos``, ``anc_first``, ``anc_last``,
       ``anc_base``, ``anc_delta``, ``anc_tag``
     - as ingress
     - the beat, unchanged
   * - ``anc_hit``
     - 1
     - an anchor lies in this beat (at most one can)
   * - ``anc_hit_pos``
     - 16
     - its position p
   * - ``anc_hit_hash``
     - 32
     - h(p)
   * - ``anc_hit_window``
     - 128
     - bytes p - 15 to p, byte p - 15 in bits 7:0

.. list-table:: Sketch to result (pulse at the end of every target part)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sk_valid``
     - 1
     - pulse, one per target part, in job order
   * - ``sk_anchors``
     - 32
     - ANCHORS
   * - ``sk_sf0``, ``sk_sf1``, ``sk_sf2``
     - 64 each
     - super-features, 0 when there is no anchor

.. list-table:: Table to match (candidates, valid and ready)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tbl_cand_valid``, ``tbl_cand_ready``
     - 1, 1
     - handshake
   * - ``tbl_cand_end``
     - 1
     - end entry, sent once after the last candidate of every delta target
   * - ``tbl_cand_tpos``
     - 17
     - target anchor position p, or the target length n on an end entry
   * - ``tbl_cand_bpos``
     - 16
     - base anchor position q
   * - ``tbl_cand_window``
     - 128
     - target window, bytes p - 15 to p
   * - ``tbl_cand_tag``
     - 8
     - job tag, held at the tag of the current delta target from its first
       beat on, also while ``tbl_cand_valid`` is low, so that a literal flush
       before the job's first queue entry carries it
   * - ``tbl_front_pos``
     - 17
     - in a delta target, every anchor below this position has been looked up
       and its candidate is in the queue or already taken. It rises
       monotonically and returns to 0 at the first beat of the next delta
       target

.. list-table:: Store and match
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mt_base_rd_valid``, ``mt_base_rd_addr``
     - 1, 16
     - read of base bytes addr to addr + 7
   * - ``st_base_rd_data``
     - 64
     - the bytes, exactly ``SD_DELTA_STORE_RD_LAT`` cycles after the request,
       lane 0 at addr. Bytes past the base are undefined
   * - ``mt_twin_rd_valid``, ``mt_twin_rd_addr``
     - 1, 17
     - read of target bytes addr to addr + 7 from the window
   * - ``st_twin_rd_data``
     - 64
     - the bytes, ``SD_DELTA_STORE_RD_LAT`` cycles later. Bytes outside
       ``mt_free_pos`` to ``st_twin_wpos`` are undefined
   * - ``st_twin_wpos``
     - 17
     - target bytes of the current delta target written and readable
   * - ``st_twin_done``
     - 1
     - the last beat of the current delta target is written
   * - ``st_base_len``
     - 17
     - length of the base of the current delta job
   * - ``mt_free_pos``
     - 17
     - lowest target position the match unit can still read, 0 when idle
   * - ``mt_base_free``
     - 1
     - the match unit has taken the end entry of its job, or has no job, and
       will not read the base again
   * - ``mt_idle``
     - 1
     - the match unit has also sent the END of its job and reads nothing

Both read ports take a request every cycle and never stall. The top forms
``tbl_end_taken = tbl_cand_valid & tbl_cand_ready & tbl_cand_end``. The store
counts the delta targets whose first beat it has taken and whose end entry has
not been taken yet, because between a target's first beat and its first queue
entry the match unit has not seen the job and ``mt_base_free`` alone would let
the next base in. The store holds ``st_ready`` low for the first beat of a base
part while that count is not zero or ``mt_base_free`` is low, for the first beat of a delta target while ``mt_idle`` is low, and for a
delta target beat at position w while ``w + 8 > mt_free_pos + 8192``. Sketch
job targets pass the store without being written.

.. list-table:: Match to emit (instructions, valid and ready)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mt_ins_valid``, ``mt_ins_ready``
     - 1, 1
     - handshake
   * - ``mt_ins_kind``
     - 2
     - ``SD_DELTA_INS_COPY``, ``_INSERT``, ``_LITERAL`` or ``_END``
   * - ``mt_ins_offset``
     - 16
     - COPY base offset
   * - ``mt_ins_length``
     - 17
     - COPY length (16 to 65,536), INSERT count (1 to 4,096), LITERAL bytes
       (1 to 8)
   * - ``mt_ins_data``
     - 64
     - LITERAL bytes in the low lanes, the others 0
   * - ``mt_ins_tag``
     - 8
     - job tag

An INSERT of k bytes is followed by exactly k / 8 (rounded up) LITERAL beats
that carry its bytes, 8 in each but the last. END follows the last
instruction of every delta job.

.. list-table:: Emit to result (pulse at END)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``em_job_valid``
     - 1
     - pulse, one per delta job, in job order
   * - ``em_delta_len``, ``em_copies``, ``em_inserts``, ``em_copy_bytes``,
       ``em_insert_bytes``
     - 17 each
     - record fields of the delta as sent
   * - ``em_over_limit``
     - 1
     - OVER_LIMIT

.. list-table:: Result to registers (pulse at the eighth beat of a record)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``res_done``
     - 1
     - pulse
   * - ``res_status``
     - 16
     - STATUS of the record
   * - ``res_base_len``, ``res_target_len``
     - 32, 32
     - BASE_LEN, TARGET_LEN
   * - ``res_delta_len``, ``res_copies``, ``res_inserts``, ``res_copy_bytes``
     - 17 each
     - DELTA_LEN, COPIES, INSERTS, COPY_BYTES

The registers give ``cfg_enable``, ``cfg_anchor_mask`` and ``cfg_delta_limit``
to the units and take ``blk_idle``, the AND of every unit's ``*_idle``, and
``tbl_clearing``. Configuration changes only while the block is idle and
disabled, so no unit needs to sample it at a job boundary.
