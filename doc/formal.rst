Formal proofs
=============

Simulation finds wrong data easily, but it rarely hits the one interleaving in
which a tag is handed out twice, a queue entry is overwritten or a stream is
starved. We therefore prove these rules with SymbiYosys for the units that carry
them. Each proof is a small wrapper in ``dv/formal`` that instantiates the unit
unchanged, models its neighbours with assumptions and states the rule as
immediate assertions. ``make formal`` runs every proof and fails when any of
them fails, ends with an error, stays undecided or runs past its time limit.

Method
------

The wrappers are read with ``read_slang``, with the include directory and file
lists of the RTL build. Reset is asserted in the first cycle and released for
good in the second, except in ``regs_counter``, where it is free after the
first cycle. Most rules concern one item among many (a tag, a stream, a
byte or a chunk). The wrapper then follows a single item that the solver
chooses, either through a free constant (an uninitialized register that keeps
its value) or through a free input that marks one event as the watched one.
Because the choice is free, the proof covers every item. Counts kept by a
wrapper are allowed to wrap and are only compared as differences, and a
watched item is let go once it has left the unit, so the proofs hold for
traces of any length.

Every proof is complete, by k-induction in ``smtbmc`` with bitwuzla or by PDR
in ``abc``. The two round-robin proofs add a bounded run that must fail with
the bound lowered by one, which shows that the bound is tight. For k-induction the wrapper also asserts the invariants that
make the rule inductive, such as the place of the watched entry in a FIFO. Those
extra assertions are proven along with the rule and are listed with each proof.
Where a unit is large, we cut part of it with ``cutpoint`` so that the cut
signal takes any value in any cycle. This only adds behaviours, so a proof that
passes with the cut also holds for the real logic.

Every assumption about a neighbour is also a concurrent assertion in the bound
checkers under ``dv/sva``, so simulation checks what the proofs take for
granted. Every proven rule is a concurrent assertion there as well, and it
follows all items at once instead of one. These checkers are in a separate
section at the end of each checker file and are bound in the unit benches and
at the top level.

Results
-------

The run times were measured with ``make -j2 formal`` on a machine whose eight
cores were shared with other builds (load average about 20), so they are upper
bounds.

.. list-table::
   :header-rows: 1
   :widths: 14 14 36 14 12 10

   * - Proof
     - Unit
     - Property
     - Engine
     - Method
     - Result
   * - ``tag_pool``
     - ``sd_tag_pool``
     - no tag is handed out while held or twice in one cycle, the free region
       holds each tag at most once, count and pointers agree
     - smtbmc bitwuzla
     - k-induction, depth 4
     - pass
   * - ``ingress_merge``
     - ``sd_ingress``
     - the bytes of a stream reach its queue writes in port order, none lost or
       duplicated, every entry full unless final, final entries at the
       instance ends
     - smtbmc bitwuzla
     - k-induction, depth 2
     - pass
   * - ``ingress_queue``
     - ``sd_ingress``
     - queue entries are read in write order with their data, byte count and
       final flag, no overflow or underflow
     - smtbmc bitwuzla
     - k-induction, depth 3
     - pass
   * - ``issue_fair``
     - ``sd_issue``
     - a stream that stays eligible waits at most 22 cycles for its pick, and
       22 is reached
     - smtbmc bitwuzla
     - k-induction, depth 2, and BMC, depth 40
     - pass
   * - ``record_fair``
     - ``sd_record``
     - a stream whose head stays ready is passed over by at most 15 picks, and
       15 is reached
     - smtbmc bitwuzla
     - k-induction, depth 2, and BMC, depth 40
     - pass
   * - ``sha_engine``
     - ``sd_sha_engine``
     - a block starts only from a full buffer, the empty flag follows the
       buffer, a digest is offered once, by the slot that holds the chunk,
       after its last block started and with its tag
     - abc pdr
     - PDR
     - pass
   * - ``sha_bank``
     - ``sd_sha_bank``
     - the output holds exactly the one digest taken from an engine and
       carries its tag, the release and ``sha_slot_done`` go to that slot, no
       engine is passed over 8 times
     - abc pdr
     - PDR
     - pass
   * - ``grant_order``
     - ``sd_dispatch``
     - new chunks leave the grant queue, granted or skipped, in arrival order,
       never from an empty queue
     - smtbmc bitwuzla
     - k-induction, depth 3
     - pass
   * - ``regs_counter``
     - ``sd_regs_counter``
     - the 64-bit count equals a plain 64-bit reference count in every cycle,
       for 4-bit and 1-bit increments and after a reset in mid-count
     - smtbmc bitwuzla
     - k-induction, depth 2
     - pass
   * - ``regs_snapshot``
     - ``sd_regs``
     - a LO read of any counter returns bits 31:0 of its count and a later HI
       read returns bits 63:32 as they were at that LO read
     - abc pdr
     - PDR
     - pass
   * - ``index_ids``
     - ``sd_index_rd``
     - no read is issued with an ID that is outstanding, every R beat reaches
       the probe that issued its read, and no AR cycle is lost while a probe
       is ready and an ID is free or returning
     - smtbmc bitwuzla
     - k-induction, depth 4
     - pass

.. list-table:: Run times
   :header-rows: 1

   * - Proof
     - Seconds
   * - ``tag_pool``
     - 73
   * - ``ingress_merge``
     - 169
   * - ``ingress_queue``
     - 11
   * - ``issue_fair``
     - 30
   * - ``record_fair``
     - 40
   * - ``sha_engine``
     - 103
   * - ``sha_bank``
     - 21
   * - ``grant_order``
     - 16
   * - ``regs_counter``
     - 2
   * - ``regs_snapshot``
     - 95
   * - ``index_ids``
     - 38

The whole target took 303 seconds of wall time and 340 seconds of processor
time. Run one proof alone with ``make formal-<proof>``, for example
``make formal-tag_pool``. Its log is in ``build/formal/<proof>.log`` and its
SymbiYosys directory next to it.

Tag pool
--------

The wrapper plays dispatch. It takes at most as many tags as the pool holds,
returns only a tag that it holds, never the same tag on both ports, and never
more tags than are out. It follows one tag chosen by the solver and records
whether that tag is held. The pool must never hand the tag out while it is held,
nor twice in one cycle, and the tag must appear in the free region exactly when
it is not held, at most once. The last two rules carry the induction, together
with ``wr_ptr == rd_ptr + count`` and ``count <= 64``. Because the tag is
arbitrary, the count equals 64 less the tags held.

Whether dispatch returns each tag once is not part of this proof. Simulation
checks it with ``a_pool_put_held`` in the staging bench and at the top level.

Ingress
-------

The ingress is split into two proofs, which meet at the queue write
(``push``, ``merged``, ``push_nbytes``, ``push_final``).

``ingress_merge`` runs from the AXI4-Stream port to the queue write. It models
the drop state on its own from ABORT and RELEASE and counts, for one stream
chosen by the solver, the bytes and instance ends taken at the port and those
written to the queue. A free input marks one kept byte of one beat, and another
marks one TLAST. The marked byte must be written in the lane that its count
gives, and the queue write that carries the marked end as its final flag must
end exactly at it. An abort of the stream clears the counts. The queue-full
stall is cut, so the merge stage may be held in any cycle. Beats carry stream
0 or 1, and only bit 0 of every byte is free. The ingress never looks at the
data and moves whole bytes by selection or OR, so a misplaced byte or a byte
ORed into another still shows as a wrong bit 0 for some data. The induction
places the pending bytes in the stream's residue or in the merge stage that
holds it, then in the two buffer entries, and places the marked byte and end
among them.

``ingress_queue`` runs from the queue write to the read by the scheduler. The
merge stage registers are cut, so any stream may be written in any cycle that
its queue allows. The wrapper picks and pops as ``sd_issue`` does. A pick needs
a queued beat, no abort of the stream and no pop of the same stream in that
cycle, and the pop follows a cycle later. This is looser than the issue gap of
8 cycles. One written entry is followed to its read, which must return its
data, byte count and final flag, and a queue never takes a ninth entry. The
induction keeps pointers and occupancy of every queue in step, places the
watched entry in the RAM or in the write stage, and shows that a pop never
reads the entry being written, which the RAM model would return as unknown.

Round-robin bounds
------------------

``issue_fair`` follows one stream. It counts the cycles in which the stream has
a queued beat, ring room, tag room and no hold or abort without being picked,
and clears the count otherwise. The count never exceeds 22. A stream picked in
one cycle sits out 7 cycles of gap, and then at most 15 other streams are picked
ahead of it. A second task runs BMC with the bound set to 21 and must fail,
which shows that 22 is reached. The induction uses the shape of the priority
mask and the number of streams ahead of the watched one in round-robin order.

``record_fair`` does the same for the record unit's pick. The head ready bits
and the table reads that decide whether a pick becomes a record are cut, so any
stream may be ready and any pick may be dropped. The count is the number of
picks of other streams while the watched stream stays ready. It never exceeds
15, and the BMC task shows that 15 is reached. The count starts from zero while
the stream's own pick is still in the pipeline, because its ready bit is then a
cycle old and masked.

SHA-256 bank
------------

The bank proof is split at the engine boundary, because sixteen slots with a
130-cycle block are too deep for one proof.

``sha_engine`` proves one engine with both slots and the full round count. The
wrapper plays dispatch and the bank. One block is written per cycle, only into
an empty buffer. A block written in the cycle its slot is killed may be
anything. Otherwise a first block goes into a slot that holds no chunk, and a
later one into the slot of its open chunk with that chunk's tag. A kill never
hits a slot whose last block was written. The bank takes only an offered
digest and releases only a slot whose digest it took. The proof shows that a
block starts only from a full buffer, that ``sha_buf_empty`` follows the
buffer from the second cycle after reset, and that an offered digest belongs to
the slot that holds the chunk, after its last block started, with its tag, and
is not offered again once taken. The engine may move its offer to the other
slot before it is taken, and the bank copes with that.

``sha_bank`` cuts the digest offers of all eight engines and assumes only the
last engine rule, that a slot whose digest was taken is not offered again until
it is released. It shows that the output holds exactly one taken digest
whenever ``sha_dig_valid`` is high, with the tag taken from the engine, that a
release goes only to that slot, that ``sha_slot_done`` pulses for it in the
next cycle, and that no engine with a digest is passed over by 8 takes. The
last rule is also ``a_round_robin`` in the existing checker.

Grant queue
-----------

``grant_order`` proves the grant queue of ``sd_dispatch`` with its head
register and bypass. The builder's free slots are cut, so a grant may find a
slot or not in any cycle, and every other dispatch input is free. The wrapper
assumes that a beat takes no more tags than the pool holds, that the record
unit frees only appended tags, and that no more than 64 chunks wait, one per
tag. A free input marks one new chunk, and the chunk that leaves the queue in
its turn must carry the marked tag. The induction places the marked chunk in
the head register or in the FIFO at its distance from the read pointer.

Register counters
-----------------

Counters are 64 bits, and their high words only move after 2^32 events, far
beyond any simulation or bounded proof. Both proofs are therefore unbounded and
use the real width.

``regs_counter`` runs two counters, one with the 4-bit increment of BYTES_IN
and one with a 1-bit increment, next to plain 64-bit registers that add the
same increments. The pair ``{cnt_high, cnt_low}`` must equal the reference in
every cycle. Reset is free after the first cycle, so a reset in mid-count is
covered too. The rule is inductive as it stands. Induction starts from any
state that meets it, low words just below a carry included, so the carry into
the high word is covered although no trace from reset reaches it.

``regs_snapshot`` runs the register file with every input free and an APB4
master that keeps a transfer stable from setup to the end of its access. The
solver picks one counter. The outputs of all twelve counters are cut, and
those of the watched counter are held to a reference count of its event port.
This is what ``regs_counter`` proves, and it applies because the wrapper also
asserts that the watched counter gets that event port in the same cycle and
the block reset. A LO read of the watched counter must return bits 31:0 of
the reference without PSLVERR. A HI read of any counter must then return bits
63:32 as they were at that LO read until the next LO read of any counter, and
0 before any LO read. Writes, also those to counter addresses, must leave the
captured word alone. The holding register and the registered decode are
internal, so the rule is proven with PDR.

The snapshot proof was run with wrong rules instead of RTL faults, to make sure
that it can fail. A LO read compared with the count plus one fails at step 2.
A HI read compared with the live high word instead of the captured one stays
undecided after 900 seconds, because the two differ only after 2^32 events.

The APB4 master rules that the wrapper assumes are only partly asserted in
simulation. The top-level bench checks that an access waiting for PREADY holds
its transfer (``a_apb_hold``), but not that a setup phase is followed by its
access phase with the same transfer.

The snapshot is not written as a concurrent assertion, because the register
bench predicts every counter read from its own model. ``a_count_exact`` in the
bound checker of ``sd_regs_counter`` follows every counter instance at the top
level. The register bench writes the counter state directly to reach a carry,
so it does not bind that checker.

Read IDs
--------

``index_ids`` proves the read ID pool of ``sd_index_rd`` with 17 probes and
the 16 IDs of the build, so the pool runs dry and a returned ID is handed
straight to the next read. The wrapper plays the memory and the probes. It
assumes that R beats come only for open IDs, eight to a burst, and that a
probe asks for a read only while it has none open. It follows every ID at the
port, with the probe that issued it, and the beats it has returned. The
induction ties the free mask, the owner table and the beat counters of the
read port to that record, and keeps one open read per probe. The ``index_ids``
run time above was measured alone, with the machine at a load of about 20.

The proof reads the owner table only for open IDs, and every AR writes its
entry, so it does not depend on the table's reset. It still passes on a copy
of ``sd_index_rd`` whose owner table has no reset. Simulation checks the reset
instead, with the assertion ``a_read_owner_reset`` of the index checker
(Design review, row L6).

Seeded faults
-------------

Each proof was run once on a copy of the RTL with a one-line fault, to make sure
that it can fail. A proof that cannot decide counts as failed, so an undecided
induction is enough.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
     - Outcome
   * - ``tag_pool``
     - a second return written to the same entry as the first
     - fails at step 3
   * - ``ingress_merge``
     - the head beat never takes the residue from the merge stage
     - undecided
   * - ``ingress_queue``
     - queue read one entry past the head
     - undecided
   * - ``ingress_queue``
     - stall at occupancy 9
     - undecided
   * - ``issue_fair``
     - round robin replaced by lowest stream first
     - undecided
   * - ``record_fair``
     - round robin replaced by lowest stream first
     - undecided
   * - ``sha_engine``
     - load turn without a full buffer
     - fails at step 136
   * - ``sha_bank``
     - output tag taken from the round-robin pointer
     - fails at step 2
   * - ``grant_order``
     - queue head loaded from the entry after the read pointer
     - undecided
   * - ``grant_order``
     - a new chunk never goes straight into an empty head
     - undecided
   * - ``regs_counter``
     - the carry out of the low word dropped
     - induction fails
   * - ``index_ids``
     - an issued ID is not taken out of the free mask
     - fails at step 2
   * - ``index_ids``
     - a returning RLAST routed to the probe that takes its ID in that cycle
     - undecided
   * - ``index_ids``
     - a returning ID not offered to the AR register
     - undecided

Left out
--------

The proofs leave out the following, which simulation covers:

* the boundary loop, context table, staging rings, block builder, the
  register file apart from the counters and their LO-then-HI read, and the
  index engine apart from its read ID pool
* whether dispatch returns each tag to the pool once, and the tag conservation
  across dispatch and the record unit
* the round-robin arbiters of the index engine (``sd_index_rr``)
* the record order lists of ``sd_record_table``
* data values in the SHA-256 rounds, which the unit bench checks against the
  reference model
* reset in mid-operation, because every proof but ``regs_counter`` resets
  only in its first cycle

The tag pool proof was also tried with yices. Its induction trace, replayed
with Yosys ``sim``, breaks an assertion that the induction assumes in an earlier
step, so yices answers are not used.

Delta engine
------------

The delta engine's proofs use the same method. Their wrappers and SymbiYosys
files are in ``dv/delta/formal``, and ``make formal-delta`` runs them, each
with one solver process. It fails in the same cases as ``make formal``, and a
proof still running after 600 seconds fails as well. CI runs it beside ``make
formal``.

We prove seven units: the counter and the register file, which hold the
64-bit counters whose high words no simulation can move, the result unit with
its report queues, which hold the job order and the credit limit, and the
ingress, because every result of the engine depends on the byte sequence that
it packs. It takes any TKEEP pattern, merges a residue of 0 to 7 bytes with
each beat, cuts a part inside a beat at 65,536 bytes, frames parts and jobs
and keeps the result credits (Delta engine design review, row D4). A byte in
the wrong place changes sketch, anchors and delta without any error, and the
tests only sample the TKEEP patterns and residue lengths.

The emit, table and store units sit between the front end and the match unit
and move bytes, counts and positions that the record and the delta carry
without any check of their own. The emit unit packs instructions of 2 to 8
bytes into beats across a residue and cuts the delta at DELTA_LIMIT. The
table keeps 4,096 entries with an epoch that wraps after 256 base parts, which
no test reaches with a stale entry at every word, and queues candidates and
end entries for the match unit. The store gathers base beats into 32-byte
words, reads 8 unaligned bytes from two banks and keeps an 8 KiB window whose
words are written again while the match unit still reads the target. The
bench drives the epoch past its wrap with ``delta_epoch_wrap``, but only the
proof covers every word and every age of an entry.

.. list-table::
   :header-rows: 1
   :widths: 14 13 37 14 7 15

   * - Proof
     - Unit
     - Property
     - Method
     - Result
     - Make target
   * - ``delta_counter``
     - ``sd_delta_regs_counter``
     - ``{cnt_high, cnt_low}`` equals a plain 64-bit reference count in every
       cycle, for any 32-bit increment in any cycle, is 0 in reset and after
       a reset in mid-count
     - k-induction, depth 2, bitwuzla
     - pass
     - ``formal-delta_counter``
   * - ``delta_snapshot``
     - ``sd_delta_regs``
     - a LO read of any counter returns bits 31:0 of its count without
       PSLVERR, a later HI read of any counter returns bits 63:32 as they were
       at that LO read (0 before any LO read), and a write to a counter
       address fails with PSLVERR and leaves the captured word alone
     - PDR
     - pass
     - ``formal-delta_snapshot``
   * - ``delta_result_fifo``
     - ``sd_delta_result_fifo``
     - the empty flag follows the occupancy, and every entry reaches the head
       in push order with its data
     - PDR
     - pass
     - ``formal-delta_result_fifo``
   * - ``delta_result_order``
     - ``sd_delta_result``
     - records of eight beats with TLAST on the eighth, TVALID, TID and TLAST
       held until the transfer, ``res_done`` and ``res_credit_return`` only
       with the eighth transfer, a record only for a reported job, never more
       than four reported jobs, no queue pushed when full or popped when
       empty, and every job's record in its turn, with its tag, after its
       sketch report and, in a delta job, its emit report
     - PDR
     - pass
     - ``formal-delta_result_order``
   * - ``delta_result_fields``
     - ``sd_delta_result``
     - the eight beats and the ``res_*`` fields of a job's record hold its
       reports as the record and status tables give them, and TDATA is held
       until the transfer
     - BMC, depth 24, bitwuzla
     - pass
     - ``formal-delta_result_fields``
   * - ``delta_ingress_credits``
     - ``sd_delta_ingress``
     - ``s_axis_tready`` is high only with CTRL.ENABLE set and the table
       clear, and the first beat of a target part is taken only while fewer
       than four jobs hold a credit
     - PDR
     - pass
     - ``formal-delta_ingress_credits``
   * - ``delta_ingress_packing``
     - ``sd_delta_ingress``
     - packed beats of 8 bytes except the last of a part, from position 0 in
       steps of 8, lanes from the count up 0, with the kind, tag and delta
       flag of their part and held until taken, every kept byte once at its
       part position, and min(length, 65,536) bytes forwarded per part
     - BMC, depth 12, bitwuzla
     - pass
     - ``formal-delta_ingress_packing``
   * - ``delta_ingress_reports``
     - ``sd_delta_ingress``
     - one job report per target part, in job order, with the target's tag,
       TARGET_LEN, BASE_LEN and the status bits HAS_BASE, BASE_REPLACED,
       BASE_TOO_LONG and TARGET_TOO_LONG of the job rules
     - BMC, depth 14, bitwuzla
     - pass
     - ``formal-delta_ingress_reports``
   * - ``delta_emit_counts``
     - ``sd_delta_emit``
     - at every END, DELTA_LEN, COPIES, INSERTS, COPY_BYTES, INSERT_BYTES and
       OVER_LIMIT of the longest run of whole instructions within
       DELTA_LIMIT, an INSERT counted with its literals
     - k-induction, depth 1, bitwuzla
     - pass
     - ``formal-delta_emit_counts``
   * - ``delta_emit_stream``
     - ``sd_delta_emit``
     - beats held until the transfer, TKEEP 8'hFF but on the last beat, whose
       kept lanes are low and fewer than 8, unkept lanes 0, every byte of an
       instruction that fits in its place with its job's tag, no byte without
       its instruction, the last beat of a job right after its last byte,
       one last beat per END, no stall of the instructions without a beat to
       send, and the last beat of an END offered within two cycles without
       further input
     - k-induction, depth 1, bitwuzla
     - pass
     - ``formal-delta_emit_stream``
   * - ``delta_table``
     - ``sd_delta_table``
     - the table clear takes exactly 256 cycles with ``tbl_ready`` and the
       queue held, ``tbl_clear_done`` rises in the cycle after it, a target
       anchor hits exactly when the current base wrote
       its entry last with the same check field, and its candidate leaves in
       its turn with p, q, window and tag and never after the target's end
       entry, one end entry per delta target with the target length,
       candidates held until taken, the tag of the current target, and a
       front that rises within a target, restarts at the next and stays at or
       below an anchor until its lookup is done
     - k-induction, depth 1, bitwuzla
     - pass
     - ``formal-delta_table``
   * - ``delta_store_window``
     - ``sd_delta_store``
     - ``st_ready`` follows the three input holds of the design, the write
       position and done flag follow the delta beats two cycles later, and a
       target byte read from the window at or above the free position and
       below the write position comes back exactly three cycles after the
       read
     - k-induction, depth 1, bitwuzla
     - pass
     - ``formal-delta_store_window``
   * - ``delta_store_base``
     - ``sd_delta_store``
     - a base byte read after its part has ended comes back exactly three
       cycles after the read, until the next base part, and ``st_base_len``
       holds the length of the job's last base part from its first target
       beat on
     - k-induction, depth 1, bitwuzla
     - pass
     - ``formal-delta_store_base``

The run times were measured at commit 63ffa7a with ``make formal-delta``, one
proof at a time, on the eight shared cores (load average about 17).

.. list-table:: Run times
   :header-rows: 1

   * - Proof
     - Seconds
   * - ``delta_counter``
     - 1
   * - ``delta_snapshot``
     - 10
   * - ``delta_result_fifo``
     - 3
   * - ``delta_result_order``
     - 48
   * - ``delta_result_fields``
     - 32
   * - ``delta_ingress_credits``
     - 1
   * - ``delta_ingress_packing``
     - 54
   * - ``delta_ingress_reports``
     - 35
   * - ``delta_emit_counts``
     - 5
   * - ``delta_emit_stream``
     - 42
   * - ``delta_table``
     - 22
   * - ``delta_store_window``
     - 5
   * - ``delta_store_base``
     - 12

The whole target took 271 seconds of wall time, and SymbiYosys reported 241
seconds of processor time. The five proofs of the emit, table and store units
take 86 of those seconds.

Delta counters
~~~~~~~~~~~~~~

``delta_counter`` drives a single counter with any 32-bit increment in any
cycle, which is more than the register file gives it (one record in at least
eight cycles, with increments of 1, 17 or 32 bits). Reset is free after the
first cycle. The rule is inductive as it stands, so induction starts from any
state that meets it, a low word just below a carry and a count just below
2^64 included. The pending carry that the unit keeps for the high word is
therefore covered in every cycle, although no trace from reset reaches it.

``delta_snapshot`` follows ``regs_snapshot``. The APB4 master holds a transfer
from its setup phase to the end of its access phase and sets up none in
reset. The solver picks one of the nine counters, the outputs of all counters
are cut, and those of the watched one are held to a reference that adds that
counter's row of the counter table at every ``res_done``. The wrapper asserts
that the watched counter gets ``res_done``, that increment and the block
reset, so the ``delta_counter`` result applies. A record that updates the
counter in the access phase of its LO read is covered, and the read returns the
count before the update.

The register checker (``sd_delta_regs_checker``) asserts the master rules at
the top level. ``a_enable_selected`` asserts that PENABLE is high only with
PSEL. ``a_access_after_setup`` asserts that an access phase follows a setup
phase or an access phase that waited. ``a_transfer_held`` asserts that either
of those is followed by the access phase of the same transfer, with PADDR,
PWRITE, PWDATA and PSTRB unchanged. The checker lets a setup phase fall in
reset, because the reset tests set one up there on purpose, and that case is
left out of the proof.

Result unit
~~~~~~~~~~~

The result proofs play the ingress, sketch and emit units. An ingress report
comes only while at most three reported jobs wait, because its job took a
credit at its first target beat, before the report. Sketch and emit reports
come in job order and never ahead of their job's ingress report, emit reports
only for jobs with HAS_BASE, and the ingress sets no status bit other than its
four. The result checker (``sd_delta_result_checker``) asserts each of these
rules on the unit's ports in every top-level test. ``a_report_with_credit``
counts the reported jobs whose record has not left and allows an ingress report
only below four of them. ``a_sketch_after_report`` allows a sketch report only
while a reported job still owes one or in the cycle of its ingress report.
``a_emit_after_report`` does the same for emit reports, counting only reports
with HAS_BASE. ``a_ingress_status_bits`` checks the status of every ingress
report. The ingress does not reset the field, so between reports it can hold
any value, and both the wrapper's assumption and the checker state the rule
only with ``ing_job_valid``. A free input marks one
ingress report, and the wrapper follows that job through the three queues and
out.

The heads and empty flags of the three queues are cut. Each queue is held to
what ``delta_result_fifo`` shows, so the watched job's entry is the head once
every entry ahead of it has been popped, and the queue is empty when its count
is zero. The unit pops the emit queue by the HAS_BASE bit of the ingress head,
so that bit is held to a copy of the queue for every job. The wrapper asserts
the FIFO's own rules at the queue ports, that is, a push only below four
entries and a pop only of a present head. ``delta_result_fifo`` assumes no more
than those two rules. In simulation the queue checker
(``sd_delta_result_fifo_checker``) asserts them at the queue ports of every
instance. ``a_push_below_depth`` counts the entries from the pushes and pops
and rejects a push at four entries, even with a pop in the same cycle.
``a_pop_present`` rejects a pop while ``fifo_empty`` is high.

The data fields are proved apart, because PDR had not finished after six and
a half minutes with the 400 bits of a job's reports in the order proof.
``delta_result_fields`` is bounded. At depth 24 two whole records leave after
reset and a third one starts, so the watched job is checked as the first or
second job and in the first beats of the third. It also asserts where each job sits in the queues (they
are popped with the transfer of the seventh beat), which keeps the run short.

Ingress
~~~~~~~

The ingress proofs play the source, the anchor unit's ready and the credit
returns, which come only while a job holds a credit (shown by
``delta_result_order``, which sends a record only for a reported job). The
ingress checker (``sd_delta_ingress_checker``) asserts this rule as
``a_credit_return_held``, which counts a credit from the first beat of every
target part taken at ``s_axis`` to its return. Only bit 0 of every byte is
free, as in ``ingress_merge``. The wrapper frames the parts at the port
itself. It keeps the kind and tag of the first beat, the part length
saturating at 2^32 - 1, and the base parts of the job with the last base
length. It chooses one part at its first beat and one kept byte of that part
in any of its beats, and follows both to the packed beats and the job report.

``delta_ingress_credits`` is complete. The packing and report proofs are
bounded, because PDR had not finished after four minutes and k-induction
would need invariants over the ingress buffer and residue registers. At depth
12 eight input beats can enter and six packed beats leave after reset, enough
for several parts and jobs with any TKEEP patterns, residues and stalls. The cut at 65,536 bytes,
the two TOO_LONG bits and the length saturation are part of the properties but
lie far beyond these depths.

Emit unit
~~~~~~~~~

The emit wrapper plays the match unit and the delta sink. It keeps a shadow of
the open job from the instructions taken: the delta size charged so far, with
an INSERT charged for its header and all its literals when the header is
taken, the bytes formed so far, the four counts and the OVER_LIMIT flag. An
instruction fits when the shadow is not dropping and the size plus the
instruction stays within DELTA_LIMIT, and the first one that does not fit
starts the drop. This is the longest-run rule of the specification. The
expected bytes of a COPY (``40``, offset and length - 1, little-endian) and of
an INSERT header come from the delta format, not from the unit.

The match unit rules that the wrapper assumes are those that the emit and
match checkers assert in simulation: COPY lengths 16 to 65,536
(``a_copy_length``), INSERT counts 1 to 4,096 (``a_insert_length``), exactly
the literal beats that an INSERT owes, 8 bytes each but the last, and nothing
else while they are owed (``a_literal_owed``, ``a_literal_length``), and 0 in
the lanes above a literal's bytes (``a_literal_clean``). The wrapper also
assumes that every instruction of a job carries the same tag and that
DELTA_LIMIT does not change while a job is open, which the emit checker
asserts as ``a_tag_in_job`` and ``a_limit_in_job``. Only bit 0 of every offset
and literal byte is free, as in the ingress proofs, because the unit moves
whole bytes. The instruction valid may drop or change before it is taken,
which the unit does not rely on.

``delta_emit_counts`` compares the job counts with the shadow at every END.
The decision stage state (open, drop, room and the four counts) is tied to the
shadow, and that is inductive in one step. The counts wrap at 17 bits in both,
which a target of at most 65,536 bytes never reaches.

``delta_emit_stream`` counts the delta bytes over all jobs, at the input when
an instruction is taken and at the output by the kept lanes of every
transfer. Fewer than 48 bytes are ever in the unit, so 8-bit counts that wrap
are enough. A free input marks one byte of a taken instruction that fits, and
the beat whose kept lanes cover its count must carry it in that lane, with the
tag of its job. A second free input marks one END, and the last beat of its
job must end exactly at the byte count of that END. The induction places
every byte in flight in a live queue entry, the residue or the packing stage,
in order, and places the watched byte and the watched END among them. It also
keeps the entries' TKEEP shapes and the number of last entries in step with
the ENDs taken.

Anchor table
~~~~~~~~~~~~

The table wrapper plays the anchor unit, the sketch and store readies and the
match unit's ready. It frames the parts itself and assumes what the anchor,
table and store checkers assert: the first flag starts every part
(``a_first``), positions step by 8 from 0 (``a_pos_step``) and stay below
65,536, the first beat has no anchor (``a_first_no_anchor``), an anchor lies in
its beat (``a_hit_in_beat``), a base part starts only behind the end entry of
the delta target before it (``a_base_behind_end``), and a delta target starts
only once that end entry is taken, which ``a_one_target_open`` of the store
checker implies. The kind of a part is also held from its first beat
(``a_part_kind_held``). Only bit 0 of every window byte is free.

The solver picks one table index, a bank and a word, as a free constant. The
wrapper keeps a shadow of that entry as the current base wrote it, with the
table's one cycle of write delay: cleared at the first beat of every base part
and written by every base anchor at that index. A free input marks one target
anchor at the index. Its hit test two cycles later must match the shadow
(valid and the same check field), and a hit must leave the queue in its turn
with the anchor position, the base position of the shadow, the window and the
target's tag, with no end entry leaving before it. A second free input marks
the last beat of a delta target, whose end entry must leave in its turn with
the target length. The proof reads the watched word of the RAM model in every
bank. The induction ties that word to the shadow once the reset clear has
passed it, and states the epoch rule: an entry of an older base, at age a in
epochs, survives only at a word that lies more than a steps after its own
epoch or at the epoch itself, so every stale entry is cleared before its epoch
comes round. It also places the watched lookup and end entry in the stage
registers and the queue, and keeps the queue level, the claims of the two
stages and the end entries in step with the targets whose end is owed.

Store
~~~~~

The store wrappers play the anchor unit, the other two readies, the table's
end entries and the match unit's reads, free position and idle flags. The
parts are framed as in the table proof, and a delta target follows a base
part of its own job (``a_target_after_base`` in the store checker). The end
entry of a target is taken after its last beat has been written, because the
table queues it two cycles after that beat (``a_end_follows``). The match unit
reads nothing while idle (``a_idle_no_reads``), where its free position is 0
(``a_free_idle``), window reads start at or above the free position and below
the write position (``a_twin_read_range``), and a base read is never issued in
the cycle a base beat is taken (``a_base_read_in_target``) nor inside a base
part (``a_base_read_outside_base``). The free position may move either way, so
the proof does not need ``a_free_forward``. Only bit 0 of every data byte is
free. Both proofs read the RAM models of all eight macros of the watched
word.

``delta_store_window`` asserts ``st_ready`` against the three holds of the
design, counting the open delta targets from the port, and follows one target
byte chosen by the solver from its beat while the match unit can still read
it. A read that covers the byte below the write position must return it
exactly three cycles later. The induction places the byte in the write stage
or in its window word and shows that a write stage beat always lies within
8,192 bytes of the free position at which it was taken, so it never lands on
the word of a watched byte. ``delta_store_base`` follows one base byte from
its beat through the gather word into its RAM word, and a read that covers it
after its part has ended must return it three cycles later, until the next
base part starts. It also checks ``st_base_len`` against the length of the
last base part, taken at the first beat of each delta target.

The six assertions that these proofs added to the emit, table and store
checkers held in all 49 tests of the delta bench at commit 63ffa7a (data,
control, cover and performance tests, seed 1, each run with ``make
delta_<test>``).

Delta engine seeded faults
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
     - Outcome
   * - ``delta_counter``
     - the high word read without the pending carry
     - induction fails
   * - ``delta_snapshot``
     - the high word captured by a HI read instead of a LO read
     - fails at step 4
   * - ``delta_result_fifo``
     - head read one entry past the read pointer
     - fails at step 2
   * - ``delta_result_order``
     - the emit queue popped for every record
     - fails at step 9
   * - ``delta_result_fields``
     - BASE_LEN and TARGET_LEN swapped in beat 1
     - fails at step 4
   * - ``delta_ingress_credits``
     - ``s_axis_tready`` without the credit hold
     - fails at step 9
   * - ``delta_ingress_packing``
     - one residue byte too many kept in the merge
     - fails at step 5
   * - ``delta_ingress_reports``
     - BASE_REPLACED set by a single base part
     - fails at step 6
   * - ``delta_emit_counts``
     - the INSERT header left out of the DELTA_LIMIT check
     - undecided, and BMC of the same copy fails at step 2
   * - ``delta_emit_stream``
     - a full beat pushed only past 8 bytes, so an exact fill stays in the
       residue
     - undecided, and BMC of the same copy fails at step 4
   * - ``delta_table``
     - a base start clears the word of the old epoch instead of the new one
     - undecided
   * - ``delta_table``
     - the end entry written into the slot of the candidate of the same beat
     - undecided
   * - ``delta_store_window``
     - the room hold one beat short
     - undecided, and BMC of the same copy fails at step 1
   * - ``delta_store_window``
     - the even window word of an unaligned read taken one word low
     - undecided, and BMC of the same copy fails at step 8
   * - ``delta_store_base``
     - the last partial gather word of a base part never written
     - undecided, and BMC of the same copy fails at step 2
   * - ``delta_store_base``
     - the even base word of an unaligned read taken one word low
     - undecided, and BMC of the same copy fails at step 4

Delta engine, left out
~~~~~~~~~~~~~~~~~~~~~~

The delta proofs leave out the following:

* the anchor, sketch and match units, and the register file apart from the
  counters and their LO-then-HI read
* in the table, the false candidates that the 8-bit check field lets through,
  which the match unit drops by its window compare
* in the store, reads of bytes past the base or outside the readable window,
  whose data the specification leaves undefined
* the 65,536-byte cut, the TOO_LONG bits and the saturation of the lengths,
  which only the bounded proofs state
* reset in mid-operation, except in ``delta_counter``
* APB transfers set up before the synchronized release
* that ``s_axis_tready`` does not depend on ``s_axis_tvalid``
* concurrent assertions of the rules that follow one job or one byte (record
  fields, byte positions and job reports), which the bench checks against the
  reference model instead

The shape and credit rules are also concurrent assertions in the bound
checkers under ``dv/delta/sva``, for example ``a_last_on_eighth``,
``a_credit_hold``, ``a_credit_return_owed`` and ``a_credit_return_held`` (both
for the ingress wrappers' neighbour rule), and ``a_out_pos_step``.
