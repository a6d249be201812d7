Delta engine design review
==========================

Each row below is a failing case worked through the plan of the delta engine
before design began (rows D1 to D8), through the unit interfaces while the
units were designed (rows U1 and U2), or through the plan to lay the engine
out unit by unit with the config and SDC of Stord-CDC's unit runs (rows L1 to
L5). The design carries the fix where the row gives one. The last column
names the tests or runs that cover the case. Tests named ``delta_<name>`` are
top-level tests of ``sd_delta`` (``make delta_<name>``), and ``match_<name>``
tests belong to the match unit bench (``make unit-delta-match``).

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A 64 KiB random base and an unrelated 12 KiB target. A false candidate
       (equal check field, other bytes) at window start 1,000 holds back the
       flush of the first 4,096 literals. It is dropped, the cursor stays at
       0, the 8 KiB target window fills and ``s_axis_tready`` stays low before
       TLAST.
     - serious, hang
     - The flush counts only candidates that pass their check. It fires once
       the front end has passed cursor + 4,111 and every candidate starting
       before cursor + 4,096 is dropped, or a candidate starting beyond that
       point comes up.
     - ``delta_false_candidates`` (pairs picked with the C model so that a
       false candidate falls early in the literal run), ``delta_unrelated``,
       ``match_literals``
   * - D2
     - A 4,100-byte target with no candidate, or a true candidate at 6,000
       whose backward compare stops at 5,990, gives one INSERT of more than
       4,096 literals, which the count field cannot hold.
     - serious, corrupt delta
     - Every literal run goes out as INSERTs of 4,096 bytes and one of the
       remainder, at the target end too.
     - ``delta_literal_runs`` (runs of 4,095, 4,096, 4,097, 4,111 and 8,193
       bytes alone, before and between matches, and a match after 5,990
       literals), ``match_literals``
   * - D3
     - Job 1 is base B and target T1, job 2 a sketch job whose target is B
       with a few edits. The table still holds B, so job 2 either sends a
       delta for a job with no base or fills the target window with bytes that
       no cursor frees. A target after a too-long base does the same.
     - serious, wrong output or hang
     - HAS_BASE per job, set only by a last base part of 1 to 65,536 bytes. A
       sketch job's target skips the table, the target window and the match
       unit.
     - ``delta_sketch_after_delta``, ``delta_base_too_long``
   * - D4
     - The result sink is stalled while software sends empty targets back to
       back. They take no window space or candidates, so ``s_axis_tready``
       stays high and records overrun the result queue. One input beat can make
       eight record beats even with the sink ready.
     - serious, lost records
     - Result credits. Ingress takes one at the first beat of each target part
       and holds ``s_axis_tready`` low there while none is free.
     - ``delta_credits`` (empty and 8-byte targets back to back with the result
       sink stalled, exactly four accepted, then released)
   * - D5
     - B1 (8 KiB), an empty B2, then T. One rule makes it a sketch job, another
       a delta against B1, and B2 has already emptied the table.
     - minor, contradiction
     - Every base part, an empty one included, discards the earlier base and
       empties the table. An empty last base leaves a sketch job with
       BASE_REPLACED.
     - ``delta_empty_base``, ``delta_empty_base_parts``
   * - D6
     - Base X followed by X again (X 4 KiB random), target equal to it. The
       second X replaces the first X's anchors, so the delta is two COPYs,
       not the one that was claimed.
     - minor, wrong expectation
     - One COPY is claimed only where no 16-byte base window repeats, and
       expected instructions come from the C model.
     - ``delta_identical`` (pairs with and without repeated windows)
   * - D7
     - A base of 4 KiB random then 4 KiB of one byte value, and a target with
       byte 6,000 changed. The run's anchors all map to its last base anchor,
       so after the edit each COPY reaches only the base end, about 100 COPYs
       at under 2 bytes per cycle.
     - serious, delta size and rate
     - After a forward mismatch at e, the 16 bytes after e are compared on the
       same diagonal. If they are equal, byte e becomes a one-byte INSERT and
       the COPY continues.
     - ``delta_runs`` (substitutions before, inside and after runs,
       instructions checked against the model, rate reported),
       ``match_runs``, ``delta_substitution``
   * - D8
     - A valid bit per table entry, cleared in one cycle, costs about 16,000
       cells, a quarter of the block.
     - minor, area
     - An 8-bit base epoch and a valid bit in each table word. At each base
       start one word of every bank is cleared, so every word is rewritten
       within 256 bases. After reset the whole table is cleared before
       ``s_axis_tready`` rises.
     - ``delta_epoch_wrap`` (more than 256 delta jobs), ``delta_delta_after_reset``,
       ``delta_reset_clearing``
   * - U1
     - An unrelated delta target whose first 4,096 literals are flushed on the
       front position before any queue entry of the job exists. The INSERT
       and its literals would carry the tag of an empty queue slot.
     - minor, wrong TID
     - The table holds ``tbl_cand_tag`` at the tag of the current delta target
       from its first beat, also while the queue is empty.
     - ``delta_unrelated``, ``delta_false_candidates`` (TID of every delta
       beat checked)
   * - U2
     - A short delta target with no candidate, followed at once by the next
       base. Until the target's end entry reaches the queue, the match unit
       has not seen the job and reports the base free, so the next base can
       overwrite the base buffer and the table while a candidate of the target
       is still in the lookup pipeline.
     - serious, wrong delta
     - The store counts delta targets whose end entry has not been taken and
       holds the first beat of a base part until the count is zero.
     - ``delta_target_then_base``, ``delta_overlap``
   * - L1
     - The ready chain from the table's queue level through ``tbl_cand_valid``,
       the match unit's idle, the store's ``st_ready``, the top's AND into
       ``anc_ready`` and the anchor's ``ing_ready`` into an ingress flop
       crosses five units and the top in one cycle. Before placement it takes
       1,352 ps of the 1,739 ps period. Each unit run times only its own
       segment against the 348 ps port budgets and shows 700 to 1,200 ps of
       slack, while in the routed ``delta_ingress`` the last segment alone grew
       by 303 ps. A chain from ``anc_pos`` through the store back to the
       ingress has 379 ps of slack before placement.
     - high, timing of the assembled engine unchecked
     - None in this release. A skid buffer at the anchor's output would end
       the chain at flops. The chain is listed in the README's known issues.
     - ``make synth`` (whole engine, before placement, ideal clocks)
   * - L2
     - The same mechanism with more room: the match unit into
       ``tbl_cand_ready`` and the table queue (685 ps of slack before
       placement, of which the match segment takes 791 ps where the table run
       assumes 348 ps), match into the emit unit and the result queue (923
       ps), ``m_axis_result_tready`` through the result unit into the ingress
       credits and the counters (890 ps), and the match unit's idle into the
       register file (724 ps).
     - medium, timing of the assembled engine unchecked
     - None, listed with L1.
     - ``make synth`` (whole engine)
   * - L3
     - ``delta_store`` stops in detailed placement. The macro placer walls the
       sixteen macros in with 2 um halos and boxes one target window macro
       into a corner, so 112 cells (its tie cells and resizer buffers) find no
       legal site within the default 27 um. Every pin of the RAMs is on one
       edge, and pin edges face each other across 4 um, so the clock buffers
       of the macros sit far from their clock pins. With legalization mended,
       the macro clocks arrive 260 ps after those of the flops that write
       them, and hold repair after CTS stops at its buffer limit.
     - high, run fails
     - Legalization may move cells up to 100 um in this run, as in
       ``staging``, and the macros keep 5 um halos (Layout, section Flow
       settings).
     - ``delta_store`` run of ``make pnr``
   * - L4
     - Hold repair meets its paths on estimated wires, and four Stord-CDC runs
       lost 0.9 to 6.1 ps of hold to the extracted wires. The store's flops
       drive 2,768 RAM macro pins, which ask for 50 ps of hold, with 8.2 ps of
       BC hold slack before CTS, and the register file and the result unit
       wire inputs straight into flops with negative hold before CTS.
     - high, run fails
     - ``delta_store``, ``delta_regs`` and ``delta_result`` keep the 25 ps
       hold repair margin from their first run. ``delta_ingress``,
       ``delta_table`` and ``delta_anchor`` passed without it.
     - ``delta_store``, ``delta_regs`` and ``delta_result`` runs of ``make
       pnr``
   * - L5
     - The engine's reset synchronizer and the reset net to its 12,736 flops
       are laid out in no run, and ``make synth`` does not time recovery or
       removal. The tightest hold check of ``delta_ingress`` is the removal
       check at ``rst_n``.
     - low, timing unchecked
     - None. As in Stord-CDC (Design review, row P4) the reset distribution is
       timed only inside each unit, from the unit's ``rst_n`` port. Listed in
       the known issues.
     - none
