Mutation testing
================

A mutant is a bug that we put into the RTL on purpose, to see whether the
tests notice it. Each mutant changes exactly one line. It is applied to a copy
of the RTL tree under ``build/mutants/<id>/tree`` and is never applied to
``rtl/`` or to any shipped file. The copy is then built and run against one
named test. A mutant is killed when that test fails by its own checks, by an
assertion of a bound checker or by its cycle watchdog. A build error or a
wall-clock time-out is not a kill.

How the lines are drawn
-----------------------

``dv/mutants/draw.py`` reads the RTL of the seven units (ingress, loop,
staging, sha, index, record, regs) and keeps the lines that carry logic and fit
on one line: continuous and procedural assignments, ``if`` conditions and case
items. Declarations, comments, port lists, instance connections, ``for``
headers, preprocessor lines and statements that span lines are left out. A net
declaration with an assignment (``wire pick = ...``) counts as a continuous
assignment. Reset branches are left out too, because most of them clear data
flops whose value never gets past a valid bit. The glue in ``sd_top`` and the
RAM and reset wrappers have no unit bench and are not drawn.

Every kept line is put in one of two classes. A line is control logic when it
is a condition, when the signal it assigns is named as state, a handshake, an
enable, a counter or a pointer (``state_q``, ``ar_valid_q``, ``queue_pop``,
``level_q``), or when its value contains a compare or a logical operator.
Every other line is data. Half of the draw comes from each class.

The lines are picked with ``shuf`` from the sorted list of each class. Its
``--random-source`` is a SHA-256 stream seeded by the draw's seed, so the same
seed on the same RTL draws the same lines. The operator of each line is then
picked with ``shuf`` from the faults that the line allows, from this fixed
list:

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Operator
     - Fault
     - Example
   * - ``invert``
     - negate an ``if`` condition
     - ``if (push)`` becomes ``if (!(push))``
   * - ``and_or``
     - swap ``&&`` and ``||``
     - ``a && b`` becomes ``a || b``
   * - ``eq_ne``
     - swap ``==`` and ``!=``
     - ``x == TAG`` becomes ``x != TAG``
   * - ``relational``
     - move a compare by one (``<`` and ``<=``, ``>`` and ``>=``)
     - ``n < MAX`` becomes ``n <= MAX``
   * - ``constant``
     - add one to a constant, or subtract one at its largest value
     - ``3'b000`` becomes ``3'b001``
   * - ``drop_term``
     - drop one operand of ``&``, ``|``, ``^``, ``+``, ``-``, ``&&`` or ``||``
     - ``a - b`` becomes ``a``
   * - ``reset_value``
     - hold a register at its reset value
     - ``x_q <= x_d`` becomes ``x_q <= 1'b0``
   * - ``mux_swap``
     - swap the two arms of a ``?:``
     - ``s ? a : b`` becomes ``s ? b : a``
   * - ``bit_index``
     - move a constant bit select by one
     - ``v[1]`` becomes ``v[0]``

Each line also gets its test: the unit bench that compiles it. Lines under
``ifdef SD_BUILD_GEAR`` and the Gear step go to the Gear build of the bench,
and all others to the Rabin build.

The table
---------

The mutants live in ``dv/mutants/mutants.tsv``, one row each with its id,
unit, class, file, line, operator, test, old text and new text. The table was
committed before any mutant was run. A row leaves the table only when its
mutant does not build or its line is gone from the RTL. Later draws only add
rows, with a new seed, for example ``python3 dv/mutants/draw.py --seed 2
--count 10``, and they skip lines that are already in the table.

The line numbers follow the RTL. When a change moves a drawn line, its row is
re-matched: the old text must still be found on the moved line, and the row
takes the new number. The runner takes the copy of the old text nearest to the
recorded line and says so when the two differ. Whitespace is ignored in this
match, because the formatter re-aligns lines. A line whose old text no longer
appears is reported as gone, and its row leaves the table.

Running
-------

``make mutants`` runs every row, and ``make mutants MUTANTS="m02 m05"`` runs
only the listed ids. ``MUTANT_JOBS`` sets how many copies are built and run at
once, and ``JOBS`` the compile jobs of each build. The runner first builds and
runs each named test on an unmutated copy. A target with a failing test there
cannot kill anything, so its mutants are reported as not run. A test in the
known-failures list is skipped when a mutant is judged. Each mutant then gets
its own copy, build folder and logs under ``$(BUILD)/mutants/<id>``.

A survivor listed in ``dv/mutants/waivers.tsv`` (id and reason) is reported as
waived. The list may hold at most two rows, each with a written reason, and
the run fails when it holds more. A survivor listed in a proof list (id and
the arguments of ``dv/mutants/prove.py``) is then proven equivalent to the
design, and it is reported as proven when the proof passes. The last line of
the run reads ``N passed, M failed, W waived, P proven``, where a pass is a
killed mutant. Every verdict other than killed, waived or proven is a failure
of the run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - ``KILLED``
     - the test failed with a ``SD_TEST_RESULT: FAIL`` line or an assertion
       error from a checker or the bench
   * - ``SURVIVED``
     - every test of the target passed with the mutant in place
   * - ``WAIVED``
     - a survivor listed in the waivers, with its reason
   * - ``PROVEN``
     - a survivor whose equivalence proof in the proof list passed
   * - ``TIMEOUT``
     - the test or the build reached its wall-clock limit
   * - ``BUILD ERROR``
     - the mutant copy did not compile
   * - ``ERROR``
     - the simulator stopped without a failure of the test, for example on a
       combinational loop that does not settle
   * - ``NO BENCH``
     - make has no target for the named test
   * - ``NOT RUN``
     - the line is gone, or the test fails without the mutant

A survivor needs either a new test that kills it or a proof with ``eqy`` or
``mcy`` that the mutant is equivalent to the design. The reason of each waived
survivor is given under Survivors below.

The mutants
-----------

The first draw used seed 1 and took 30 lines. Mutant m04 was then taken out
because its line left ``sd_record`` in a rewrite of the grant logic, and a
second draw with seed 2 added m31 in its place. The table holds 15 control
and 15 data mutants: nine each in index and staging, four in sha, three in
ingress, two each in loop and record, and one in regs.

The RTL changed after the draws in the block builder (the hold of a chunk's
final block), the index engine (the read ID pool, the W order queue and the
reset value of its idle bit), the record unit (the locator RAM) and the
register file (ABORT_FULL). Every drawn line still holds its old text, so no
row has left the table and no row was drawn again. Twenty-one rows moved and
now carry the line they moved to: m02, m03, m05 to m14, m16 to m21 and m25 to
m27. The rows whose file changed after their last run (m03, m09, m12, m21 and
m25) were run again on their own before the whole table, and the rows of the
index write port and the index top (m02, m05, m11, m14 and m27) were run again
on their own after the change of the W order queue and the idle bit, and each
is killed.

.. list-table::
   :header-rows: 1
   :widths: 5 8 8 22 27 27 13

   * - Id
     - Unit
     - Class
     - Line
     - Old text
     - New text
     - Test
   * - m01
     - ingress
     - control
     - ``sd_ingress.v:356``
     - ``if (push) begin``
     - ``if (!(push)) begin``
     - ``unit-ingress-rabin``
   * - m02
     - index
     - control
     - ``sd_index_wr.v:223``
     - ``end else if (beat_q == BEAT_LOCATORS) begin``
     - ``end else if (!(beat_q == BEAT_LOCATORS)) begin``
     - ``unit-index``
   * - m03
     - staging
     - control
     - ``sd_block_builder.v:165``
     - ``assign dsp_rd_valid = job_valid_q && !job_killed && job_left_q != {COUNT_W{1'b0}};``
     - ``assign dsp_rd_valid = job_valid_q && !job_killed && job_left_q != {COUNT_W{1'b1}};``
     - ``unit-staging``
   * - m05
     - index
     - control
     - ``sd_index.v:265``
     - ``if (entry_retire[p] && entry_follower[p]) begin``
     - ``if (!(entry_retire[p] && entry_follower[p])) begin``
     - ``unit-index``
   * - m06
     - index
     - control
     - ``sd_index_post.v:144``
     - ``walk_q     <= !walk_end;``
     - ``walk_q     <= 1'b0;``
     - ``unit-index``
   * - m07
     - loop
     - control
     - ``sd_loop.v:177``
     - ``assign lookup_en[0] = iss_la_valid;``
     - ``assign lookup_en[1] = iss_la_valid;``
     - ``unit-loop-gear``
   * - m08
     - sha
     - control
     - ``sd_sha_slot.v:216``
     - ``sha_buf_last_q <= dsp_blk_last;``
     - ``sha_buf_last_q <= 1'b0;``
     - ``unit-sha``
   * - m09
     - record
     - control
     - ``sd_record.v:508``
     - ``wire pipe_quiet = !(pick_valid_q || fmt_valid_q || prep_valid_q || out_valid_q || skip_pending_q || rec_free_valid);``
     - ``wire pipe_quiet = !(pick_valid_q || fmt_valid_q || out_valid_q || skip_pending_q || rec_free_valid);``
     - ``unit-record``
   * - m10
     - staging
     - control
     - ``sd_staging.v:150``
     - ``tok_valid_q <= reg_abort_valid;``
     - ``tok_valid_q <= 1'b0;``
     - ``unit-staging``
   * - m11
     - index
     - control
     - ``sd_index_wr.v:220``
     - ``if (beat_q == BEAT_CONTROL) begin``
     - ``if (!(beat_q == BEAT_CONTROL)) begin``
     - ``unit-index``
   * - m12
     - record
     - control
     - ``sd_record_table.v:216``
     - ``end else if (take_pop) begin``
     - ``end else if (!(take_pop)) begin``
     - ``unit-record``
   * - m13
     - staging
     - control
     - ``sd_staging.v:139``
     - ``s1_final_q <= lp_out_final;``
     - ``s1_final_q <= 1'b0;``
     - ``unit-staging``
   * - m14
     - index
     - control
     - ``sd_index_wr.v:116``
     - ``if (aw_load) begin``
     - ``if (!(aw_load)) begin``
     - ``unit-index``
   * - m15
     - index
     - control
     - ``sd_index_probe.v:199``
     - ``end else if (end_chain) begin``
     - ``end else if (!(end_chain)) begin``
     - ``unit-index``
   * - m16
     - staging
     - data
     - ``sd_dispatch.v:514``
     - ``dsp_app0_tag <= tag_a;``
     - ``dsp_app0_tag <= {SD_TAG_W{1'b0}};``
     - ``unit-staging``
   * - m17
     - staging
     - data
     - ``sd_staging.v:138``
     - ``s1_nbytes_q <= lp_out_nbytes;``
     - ``s1_nbytes_q <= {SD_NBYTES_W{1'b0}};``
     - ``unit-staging``
   * - m18
     - staging
     - data
     - ``sd_staging.v:140``
     - ``s1_base_q <= lp_out_base;``
     - ``s1_base_q <= {SD_OFFSET_W{1'b0}};``
     - ``unit-staging``
   * - m19
     - loop
     - data
     - ``sd_loop.v:111``
     - ``limit2_min_q <= reg_min_size - TWO;``
     - ``limit2_min_q <= reg_min_size;``
     - ``unit-loop-rabin``
   * - m20
     - staging
     - data
     - ``sd_staging.v:241``
     - ``used_words = rsv_words - rel_d[s];``
     - ``used_words = rsv_words;``
     - ``unit-staging``
   * - m21
     - staging
     - data
     - ``sd_block_builder.v:344``
     - ``wire [SD_LEN_W+2:0] bit_length = {form_len_q, 3'b000};``
     - ``wire [SD_LEN_W+2:0] bit_length = {form_len_q, 3'b001};``
     - ``unit-staging``
   * - m22
     - sha
     - data
     - ``sd_sha_engine.v:154``
     - ``6'd36: round_constant = 32'h650a7354;``
     - ``6'd36: round_constant = 32'h650a7355;``
     - ``unit-sha``
   * - m23
     - ingress
     - data
     - ``sd_ingress.v:182``
     - ``buf_data_q[0] <= s_axis_tdata;``
     - ``buf_data_q[1] <= s_axis_tdata;``
     - ``unit-ingress-rabin``
   * - m24
     - sha
     - data
     - ``sd_sha_engine.v:164``
     - ``6'd46: round_constant = 32'hf40e3585;``
     - ``6'd46: round_constant = 32'hf40e3586;``
     - ``unit-sha``
   * - m25
     - regs
     - data
     - ``sd_regs.v:284``
     - ``config_q    <= config_d;``
     - ``config_q    <= 1'b0;``
     - ``unit-regs-rabin``
   * - m26
     - staging
     - data
     - ``sd_dispatch.v:270``
     - ``tok_return = {COUNT_W{1'b0}};``
     - ``tok_return = {COUNT_W{1'b1}};``
     - ``unit-staging``
   * - m27
     - index
     - data
     - ``sd_index.v:254``
     - ``merge_waiters = merge_waiters | entry_waiters[p];``
     - ``merge_waiters = merge_waiters;``
     - ``unit-index``
   * - m28
     - sha
     - data
     - ``sd_sha_engine.v:158``
     - ``6'd40: round_constant = 32'ha2bfe8a1;``
     - ``6'd40: round_constant = 32'ha2bfe8a2;``
     - ``unit-sha``
   * - m29
     - index
     - data
     - ``sd_index_probe.v:240``
     - ``waiters_q  <= 1'b0;``
     - ``waiters_q  <= 1'b1;``
     - ``unit-index``
   * - m30
     - ingress
     - data
     - ``sd_context.v:85``
     - ``read_hash   = {SD_HASH_W{1'b0}};``
     - ``read_hash   = {SD_HASH_W{1'b1}};``
     - ``unit-ingress-rabin``
   * - m31
     - index
     - control
     - ``sd_index_wb.v:124``
     - ``if (wb_posted) begin``
     - ``if (!(wb_posted)) begin``
     - ``unit-index``

Results
-------

The whole table was run with ``make mutants MUTANT_JOBS=2 JOBS=1`` at commit
``c06ad5f``, whose RTL is that of release 1.0, and the run ended with
``29 passed, 0 failed, 1 waived``. The runner's baseline passed on all eight
targets. 29 of the 30 mutants were killed, and m03 survived and is waived.
Every kill came from the named test's own check, an assertion of a bound
checker or the bench's cycle watchdog (``no progress``), and no row was decided
by a build error or a time-out. A killed mutant is listed with its first
failing test and the check that tripped, so ``index_chain`` stands for
whichever index test came first by name.

The time of a row covers copying, building and running one mutant. Two runners
shared a loaded eight-core machine (load average about 20) with one compile job
each. The baselines took 320 s (ingress) to 1432 s (sha) each, and the whole
run took 92 minutes of wall time and 101 minutes of CPU time.

Before that run, the five rows whose file had changed since their last run
were run on their own at commit ``ab62a08`` with
``make mutants MUTANTS="m03 m09 m12 m21 m25" MUTANT_JOBS=2 JOBS=1``. m09, m12,
m21 and m25 were killed by the same checks as below, and m03 survived and was
waived.

.. list-table::
   :header-rows: 1
   :widths: 6 12 62 10

   * - Id
     - Verdict
     - Failing test and its check
     - Time
   * - m01
     - killed
     - ``ingress_random_rabin``, assertion ``a_queue_order``
     - 119 s
   * - m02
     - killed
     - ``index_chain``, write to 10000080 beat 0 strobes 00ff, expected 0000
     - 229 s
   * - m03
     - waived
     - all tests passed, waived (see Survivors)
     - 236 s
   * - m05
     - killed
     - ``index_chain``, assertion ``a_follower_waits``
     - 229 s
   * - m06
     - killed
     - ``index_chain``, assertion ``a_idle_settled``
     - 277 s
   * - m07
     - killed
     - ``unit-loop-gear``, stream 2 beat 0 hash 5a4524d8a263e029, model 987ba4b4d6348529
     - 125 s
   * - m08
     - killed
     - ``unit_sha``, no progress (cycle 4005)
     - 435 s
   * - m09
     - killed
     - ``unit-record``, rec_idle with 1 tags held
     - 83 s
   * - m10
     - killed
     - ``staging_abort_slot``, sd_staging_checker: stream 0 reserves 504 words
     - 174 s
   * - m11
     - killed
     - ``index_chain``, write to 10000080 beat 0 strobes ff00, expected 0000
     - 184 s
   * - m12
     - killed
     - ``unit-record``, stream 8 tag 12 beat 0: 0000eb4f00000864, expected 0000000000000801
     - 90 s
   * - m13
     - killed
     - ``staging_ring_full``, stream 0: node kind 0, want END (cycle 12481)
     - 202 s
   * - m14
     - killed
     - ``index_chain``, assertion ``a_write_id_free``
     - 230 s
   * - m15
     - killed
     - ``index_chain``, insert into bucket 10000180 does not follow its control word 1
     - 240 s
   * - m16
     - killed
     - ``staging_ring_full``, tag 0 appended while in use (cycle 3849)
     - 215 s
   * - m17
     - killed
     - ``staging_ring_full``, sd_staging_checker: stream 0 write pointer passed its reservation
     - 174 s
   * - m18
     - killed
     - ``staging_ring_full``, stream 0: node offset 1 count 0, want 3833 and 0 (cycle 3849)
     - 185 s
   * - m19
     - killed
     - ``unit-loop-rabin``, stream 13 beat 255 cut 0, model 1 (pos 7 len 2048)
     - 107 s
   * - m20
     - killed
     - ``staging_ring_full``, no progress (cycle 37768)
     - 176 s
   * - m21
     - killed
     - ``staging_ring_full``, chunk 0 (stream 0 offset 0 length 3833) block 60 byte 63 is c9, want c8 (cycle 7767)
     - 167 s
   * - m22
     - killed
     - ``unit_sha``, digest of tag 51 (length 0) is 017e544c4e1ea88042177ac9a9b5986062d0da19c09eb8d366dd5d1d05db7bed, expected 55b852781b9995a44c939b64
     - 386 s
   * - m23
     - killed
     - ``ingress_random_rabin``, assertion ``a_byte_order``
     - 100 s
   * - m24
     - killed
     - ``unit_sha``, digest of tag 51 (length 0) is d5f1daa5c8b7ff0413acfbfab404ea87c1097b2504f3d6b388d3e9207473bf7d, expected 55b852781b9995a44c939b64
     - 334 s
   * - m25
     - killed
     - ``unit-regs-rabin``, write 0x020 data 00001000 strb f: pslverr 0, expected 1
     - 78 s
   * - m26
     - killed
     - ``staging_ring_full``, unit not idle at the end (cycle 61510)
     - 130 s
   * - m27
     - killed
     - ``index_chain``, DUPLICATE tag 15 with locator ffffffffffff02
     - 146 s
   * - m28
     - killed
     - ``unit_sha``, digest of tag 51 (length 0) is 78a36fe009cc3434b52db30cf61a288c721d822cb05158ae4aed2c54839cc9ab, expected 55b852781b9995a44c939b64
     - 311 s
   * - m29
     - killed
     - ``index_chain``, assertion ``a_result_owed``
     - 135 s
   * - m30
     - killed
     - ``ingress_random_rabin``, stream 9 state ffffffffffffffff/0/0, expected 0000000000000000/0/0 (cycle 16)
     - 68 s
   * - m31
     - killed
     - ``index_chain``, assertion ``a_post_frees``
     - 122 s

Survivors
---------

m03 is waived, and it is listed with its reason in ``dv/mutants/waivers.tsv``,
because it cannot change anything seen at the staging ports.
The mutant lets the block builder request a ring read for a job with no words
left. Such a job has a fill of zero (the padding-only block after a block of
56 to 63 data bytes, or the final block of a chunk whose length is a multiple
of 64), so its block takes no ring bytes. The extra read writes only gather
word 0, which that job never uses and which the next job rewrites with its
own first word before it forms a block. Its other effects are one more RAM
read and a new value in ``rd_stream_q``, and every real read sets
``rd_stream_q`` again. We did not prove this with ``eqy``, because the mutant
changes a port of the builder and the read registers of the ring RAMs, so the
two designs only agree at the staging outputs. A staging checker that asserts
every ring read addresses a word holding staged bytes of its stream could
still kill it, when such a job ends at the write position of its stream. The
reason was checked again after the block builder began to hold a chunk's
final block for the previous chunk of its stream. That change decides only
which slots may take the read port, and a job with a fill of zero still reads
no ring bytes.

m31 survived the first run. The mutant frees a write-back entry that reaches
``WB_POST`` when the poster does not take it in that cycle, so the entry can
be handed a new digest while the poster still queues the old result. No index
test reused an entry in that window. A bound checker on every write-back entry
(``dv/sva/sd_index_wb_checker.sv``) now asserts that an entry holds
``WB_POST`` until the poster takes its result and is free right after, and
``unit-index`` kills m31 through it.

Delta engine
------------

The delta engine has a table of its own, ``dv/mutants/delta_mutants.tsv``,
with ids ``d01`` on. Like the table above, it holds deliberate test bugs, each
applied to a copy of ``rtl/`` and never to a shipped file. It was drawn with
``python3 dv/mutants/draw.py --block delta --seed delta-2026-12`` over the
nine units of ``rtl/delta`` and committed before any of its mutants ran. The
match unit has a bench of its own, so its mutants run ``unit-delta-match``.
The other units are tested at the top level of ``sd_delta``, so their mutants
run ``delta-suite``, which builds the top-level bench with the mutant and runs
24 of its tests in turn, stopping at the first failure. Row ``d15`` left the
table because its line left the register file, and ``d31`` was added by a
second draw (``--seed delta-2026-12-b --count 1``). ``make delta-mutants``
runs the table, with the same runner, verdicts and waiver rules as above, the
waivers in ``dv/mutants/delta_waivers.tsv`` and the proofs in
``dv/mutants/delta_proofs.tsv``.

The rows were run in two batches. The first took the match unit's rows and
d01, d03, d06 and d14, at commits 9078d70 and f310a85. The second took the
other 19 rows, one mutant at a time, at commit 0bfeee4 with::

   JOBS=1 OBJCACHE=ccache CCACHE_SLOPPINESS=pch_defines,time_macros \
     python3 dv/mutants/run.py --table dv/mutants/delta_mutants.tsv \
     --waivers dv/mutants/delta_waivers.tsv --timeout 1800 --jobs 1 <ids>

It ended with ``19 passed, 0 failed, 0 waived``, so every one of the 19 was
killed. The RTL of the delta engine is the same at all three commits. The
baseline (``delta-suite`` on the unmutated copy) passed its 24 tests. Every
kill came from a test's own check, a bound checker or the bench's no-progress
watchdog, and no row was decided by a build error or a time-out. The runner
found the register file's rows on their old text a few lines above their
drawn numbers, and those rows now carry the lines they moved to: d08 line
182, d10 181, d25 118 and d28 245.

Rows d22 and d11 were then run in the same way at commit e00ecf4 (made in a
checkout whose history was not kept), whose delta RTL is the same, and both survived all 24 tests (606 s and 648 s). d11 is
reported as waived. d22 failed that run, because it was neither waived nor
proven, and it has since been proven equivalent (Proof of d22, below). No row
of the table is left unrun.

The time of a row covers copying, building and running one mutant, with one
compile job on a shared machine. The bench's objects came from ccache, so most
mutants took 56 to 78 s, and d08, whose first failing test is the suite's
15th, took 111 s. A mutant that changes the bench's generated C++ headers
also changes its precompiled header, and the whole bench is then compiled
again, so d25, d28 and d31 took 506 to 568 s. The baseline, with an empty
cache, took 699 s. Without ccache every row takes 7 to 15 minutes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 15 55

   * - Id
     - Unit
     - Verdict
     - How
   * - d02
     - match
     - killed
     - checker property ``a_literal_expected`` (run at b0420d4, whose match
       unit is the same)
   * - d05
     - match
     - killed
     - ``match_basic`` sees an instruction after END
   * - d13
     - match
     - killed
     - every match unit test fails, the candidates are never taken
   * - d20
     - match
     - killed
     - checker property ``a_free_frontier``. The mutant frees the target
       window 8 bytes late and leaves every instruction right, so the
       property was added to the match checker to catch it
   * - d21
     - match
     - equivalent
     - ``python3 dv/mutants/prove.py d21 --table dv/mutants/delta_mutants.tsv
       --top sd_delta_match --files rtl/delta/sd_delta_match_read.v
       rtl/delta/sd_delta_match_out.v rtl/delta/sd_delta_match.v`` proves it
       with Yosys (``equiv_make``, ``equiv_simple``, ``equiv_induct``). The
       left operand of the shift is widened to the 8 bits of its context before
       the shift, so the narrower constant gives the same value. The same
       script reports d20 as not proven
   * - d01
     - emit
     - killed
     - ``delta_identical`` finds no COPY where one is expected
   * - d03
     - ingress
     - killed
     - ``delta_identical`` stops on its no-progress watchdog
   * - d06
     - anchor table
     - killed
     - checker property ``a_clear_length`` of the table
   * - d14
     - result
     - killed
     - checker property ``a_last_on_eighth`` of the result unit
   * - d04
     - ingress
     - killed
     - ``delta_identical`` stops on its no-progress watchdog, because no beat
       leaves the ingress unit
   * - d16
     - ingress
     - killed
     - ``delta_identical`` sees the wrong TID on the first delta and record
       beats. The mutant swaps the tag of a part's first beat with that of its
       later beats, which carry random TIDs in the bench
   * - d18
     - ingress
     - killed
     - ``delta_identical`` reads ANCHORS 193 where the model has 192, because
       the second entry of the input buffer never takes a beat's part kind
   * - d19
     - ingress
     - killed
     - checker property ``a_residue_count`` of the ingress unit
   * - d30
     - anchor
     - killed
     - checker property ``a_hit_mask`` of the anchor unit, because an anchor
       in lane 0 is given the hash of lane 1
   * - d24
     - sketch
     - killed
     - ``delta_identical`` sees all three super-features differ from the
       model's
   * - d12
     - anchor table
     - killed
     - checker property ``a_front_forward`` of the table
   * - d17
     - anchor table
     - killed
     - checker property ``a_level_pointers`` of the table
   * - d29
     - anchor table
     - killed
     - ``delta_identical`` finds STATUS.IDLE clear and CLEARING set after
       100,000 cycles, and then stops on its no-progress watchdog
   * - d31
     - store
     - killed
     - checker property ``a_done_at_end`` of the store unit
   * - d07
     - emit
     - killed
     - checker property ``a_bytes_bound`` of the emit unit, because every
       COPY is counted as an INSERT as well
   * - d09
     - emit
     - killed
     - ``delta_identical`` sees a delta of 4 bytes where the model's is 8,196
       bytes, and the delta does not decode
   * - d23
     - emit
     - killed
     - ``delta_identical`` sees delta byte 8 as 00 where the model has FF,
       and the delta does not decode
   * - d26
     - emit
     - killed
     - checker property ``a_last_not_full`` of the emit unit
   * - d27
     - emit
     - killed
     - ``delta_identical`` reads COPIES 0 where the model has 1
   * - d08
     - registers
     - killed
     - ``delta_regs`` reads IRQ_ENABLE as 0 after writing 0xA
   * - d10
     - registers
     - killed
     - ``delta_identical`` stops on its no-progress watchdog, because
       CTRL.ENABLE never sets
   * - d25
     - registers
     - killed
     - ``delta_identical`` gets PSLVERR on its first write to CTRL and then
       stops on its no-progress watchdog
   * - d28
     - registers
     - killed
     - checker property ``a_idle_read_zero`` of the register file
   * - d11
     - anchor
     - waived
     - all 24 tests passed, and its reason is in
       ``dv/mutants/delta_waivers.tsv``. The default lane is taken only when
       no lane holds an anchor, so the mutant changes only fields that every
       reader ignores while the anchor flag is low. A proof of this needs the
       whole engine, because the anchor unit's own ports do change
   * - d22
     - sketch
     - equivalent
     - all 24 tests passed. The sketch forms each constant M as a positive part P
       minus a negative part P - M, and only the difference of the two
       products is used, so any P gives M * h modulo 2^32. The mutant sets
       every bit of P. The two product registers of each feature then hold
       other values than in the design and only their difference agrees,
       which ``equiv_induct`` does not find. ``python3 dv/mutants/prove.py d22
       --table dv/mutants/delta_mutants.tsv --top sd_delta_sketch --files
       rtl/delta/sd_delta_sketch.v --sby dv/mutants/equiv/sketch.sby`` proves
       it with a SymbiYosys job of its own (Proof of d22, below)

CI runs every killed row, 27 in all, with the three rows that rebuild the
whole bench (d25, d28 and d31) first. d11 is waived, and d21 and d22 are
proven equivalent, so none of the three is in its list. Both proofs are listed
in ``dv/mutants/delta_proofs.tsv``, so ``make delta-mutants`` reports d21 and
d22 as proven. At commit 09b7af3, ``make JOBS=1 MUTANT_JOBS=2
DELTA_MUTANTS="d21 d22" delta-mutants`` ended with ``0 passed, 0 failed, 0
waived, 2 proven``. Both baselines passed (25 and 24 tests). d21 passed the
25 tests of ``unit-delta-match`` and was proven, in 287 s in all, and d22
passed the 24 tests of ``delta-suite`` and was proven, in 595 s, of which
its two SymbiYosys tasks took 1 s and 37 s. The whole table has not been run in one go.

Proof of d22
~~~~~~~~~~~~

The proof is a miter of two copies of the sketch unit
(``dv/mutants/equiv/sd_fv_delta_sketch_equiv.sv``). ``prove.py`` copies
``rtl/`` twice, applies the mutant to the second copy and renames its module
to ``sd_delta_sketch_mutant``. Both copies take the same inputs. Reset is
asserted in the first cycle and is free after it, and both copies power up in
the same state, which matters only for the registers without a reset. The job
asserts that every output is equal in both copies in every cycle. Induction
closes at depth 1 with these helper assertions, each of which is proven along
with the outputs:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Equal in both copies
     - Why it holds
   * - the pipeline tokens, ``count_q``, ``snap_valid_q`` and
       ``snap_step_q``
     - none of them depends on the hash
   * - ``snap_q`` and ``snap_count_q``
     - they are loaded from the features and the count
   * - ``pos_s1_q - neg_s1_q`` of each feature
     - both copies load P * h - N * h = M * h in the same cycle
   * - ``diff_s2_q``, ``value_s3_q`` and ``feature_q`` of each feature
     - each is loaded from the stage before it

The solvers do not find the identity P * h - N * h = M * h when the products
sit behind the load enables of their registers. With every assertion in one
task we stopped the induction step after 19 minutes with bitwuzla and 8 with
yices, and z3 with a cofactoring tactic gave up after 157 s. The job is
therefore split into two tasks. The ``products`` task asserts, for every
feature and every hash, that P * h - N * h is the same in both copies, with P
and N read from each copy. The ``step`` task cuts every multiplier output free
(``cutpoint``), assumes that identity of the cut values and proves the
assertions above. Its one assumption beyond reset and power-up is thus the
assertion that ``products`` proves, and ``prove.py`` passes only when both
tasks pass. The checker's multiplies are merged with those of the copies
(``opt_merge``) before the cut, so the assumption constrains the very values
that the product registers load. A product that did not merge would stay free,
and the step would fail rather than pass.

The same job fails on two planted changes that are not equivalent, kept in
``dv/mutants/delta_controls.tsv``. ``make delta-proof-controls`` runs the job
on both and passes only when neither is proven and each ends on a failed
assertion rather than an error of the job.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Id
     - Change
     - Outcome
   * - c01
     - the positive product multiplies by all ones and the negative product
       is unchanged, so M becomes -1 - N (d22 with the negative part kept)
     - not proven. ``products`` passes, because the copy's P and N are
       unchanged, and the induction of ``step`` fails on the product
       difference (sby ends it as UNKNOWN)
   * - c02
     - the negative constant is P + M instead of P - M (line 181), so M
       becomes -M
     - not proven. ``products`` fails in its first step for all twelve
       features

At commit 09b7af3 the three runs of ``prove.py``, one at a time on a shared
machine, took 34 s (d22, proven), 7 s (c01) and 19 s (c02). At commit
99d7324 ``make delta-proof-controls`` passed in 30 s.
