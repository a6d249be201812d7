Design review
=============

Each row below is a failing case worked through the plan of the block before
design began (rows R1 to R13 and S1 to S7), or through the change of the index
engine from one read ID per probe entry to 24 probe entries sharing a pool of
16 read IDs (rows L1 to L7), or through the port budgets of the unit layouts
(rows P1 to P4). The design carries the fix or the reason for none. The same
review worked through two mends of the index engine, W beats presented while
AWVALID waits for AWREADY and the idle bit reset to idle, and found no fault
in them (their tests are ``mem_aw_with_w``, ``index_write_join``,
``first_access_status`` and ``first_access_config``). The last column names the test or run that covers the
case, and says so where none does yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - One stream with a full ring. Chunk A is cut with 4 KiB unread and chunk B
       gets a second slot. If the builder's first read of B frees ring space,
       the loop overwrites A's unread bytes and A hashes B's data.
     - serious, wrong digest
     - Ring space is released only up to the read position of the oldest live
       chunk of the stream.
     - staging unit bench test ring_full (block bytes checked against the
       bench's copy of each chunk); top-level test ring_full_cut (every cut
       past the first 8 KiB made with the ring full, digests checked against
       the model)
   * - R2
     - The oldest unread byte is in the upper half of a ring word. An 8-byte
       room test passes and the full-word write (no write mask) overwrites it.
     - serious, wrong digest
     - Room is counted in whole 16-byte words and release is rounded down to a
       word.
     - staging unit bench test offsets (chunk starts at every byte offset with
       rings full); top-level test ring_offsets (chunk starts at all sixteen
       word offsets on every stream while the port stalls)
   * - R3
     - Two tiny files on one stream close before either chunk has a slot. One
       close position per stream keeps only the second, and the first file
       takes the second's end while the second waits forever.
     - serious, wrong record and hang
     - Chunk tags are allocated when a chunk opens, and each tag holds its own
       close position, so closes cannot overwrite each other. Tags are
       reserved at issue.
     - staging unit bench test tiny_files; top-level test tiny_files
   * - R4
     - Files ending in short or empty final beats. Padding without releasing
       leaks ring space until the stream never gets room and the shared port
       blocks.
     - serious, hang
     - A final beat of 1 to 7 bytes is padded to a half word and released with
       its chunk. A final beat of zero bytes takes no ring space.
     - staging unit bench test small_files (600 files, every final-beat length
       0 to 8); top-level test small_files
   * - R5
     - A TLAST beat whose kept bytes and residue come to 9 to 15 needs two
       queue writes through one write port.
     - build fault, data loss
     - Exactly 8 sets the final flag on the full beat. With 9 to 15, the merge
       stage holds the beat for a second cycle and writes the two queue
       entries one after the other, each when its entry is free, while the
       input buffer backs up to TREADY.
     - ingress unit bench test tlast (every residue 0 to 7 with every kept count 0 to 8, queue full)
   * - R6
     - An abort squashes the slot but leaves the chunk tag in the order list
       and the bytes counted in the ring. The ABORT record and every later
       record of the stream never leave.
     - serious, hang
     - The abort marks the open chunk's tag dropped and rewinds the ring write
       pointer and reservation.
     - staging unit bench tests abort_slot, abort_fifo and abort_reuse; top-level test aborts
   * - R7
     - C1 is cut at MAX with 4 KiB unhashed and C2 is short and already at the
       index. An abort that squashes C1 but keeps C2 leaves a hole.
     - serious, data loss
     - An abort drops only the open chunk, so the records of an aborted stream
       are a prefix of its chunks.
     - top-level test aborts (random aborts, prefix check of the aborted
       stream, and a last abort made while two cut chunks of one stream are
       still in flight, which must both keep their records); top-level test
       abort_digest (the abort is swept across the cut of a chunk, which must
       keep its record from some position on and for every later one, and
       always when the abort meets its bucket read)
   * - R8
     - An equal or same-bucket digest arrives in the cycle an index entry
       retires. The waiter is never answered, gets a reused entry's locator, or
       the follower waits forever.
     - serious, hang or wrong locator
     - The compare ignores retiring entries, and followers are released by an
       explicit hand-off.
     - index unit bench tests index_collide (all nine collision kinds at retire, at hand-off and back to back) and index_merge; the counterexample of the Murphi pipeline model without the retire mask (make model)
   * - R9
     - The Gear table is undefined after reset, but TREADY rises at release, so
       a beat in the first cycle is chunked with garbage.
     - serious, wrong boundaries
     - CTRL.ENABLE resets to 0 and holds TREADY low. Configuration is written
       while ENABLE is clear and the block is idle.
     - ingress unit bench test enable (beat in the first cycle after reset
       waits for CTRL.ENABLE); top-level test reset_first_cycle
   * - R10
     - After an abort, the beat already presented at the port is taken as a
       new instance, and the next real stream on that TID is appended to it.
     - serious, wrong offsets
     - An abort puts the stream into a drop state until RELEASE.
     - ingress unit bench test drop (abort with the stream's beat stalled at
       the port); top-level test abort_stalled
   * - R11
     - C1 is cut with 4 KiB unhashed and C2 of 2 KiB hashes in a second slot.
       C2's record waits for C1 far beyond 600 cycles.
     - serious, missed target
     - The block that holds a chunk's last byte, and any padding block after
       it, is not started before the previous chunk of the stream has started
       its final block. The plan held only the final block, which let the
       block with the last byte start thousands of cycles early when the
       padding needed its own block. Latency is measured from the start of the
       block that holds the last byte.
     - staging unit bench test tail_hold (rule checked on every block by the
       bench and the dispatch checker); top-level tests latency (one stream) and
       latency_load (sixteen streams at full input rate) on both builds
   * - R12
     - Gear stage: table access, a 64-bit add, the masked zero test and the cut
       select leave about 140 ps for the RAM.
     - serious, missed clock
     - The table address is issued two stages ahead and the word is registered
       before the add.
     - make synth of the Gear build. At commit 4268c66 the path through the
       Gear add into the stage 1 hash register was the worst of the build, with
       +113.1 ps of slack at the slow corner, and at the release sources the
       whole build meets timing (Synthesis, section Results). make pnr run
       loop_gear passes at both corners in its third attempt, with a 25 ps
       hold repair margin: +230.0 ps of setup slack at WC, and 21.3 ps of hold
       slack at BC on the Gear table macro pin that the second attempt missed
       by 1.6 ps (Layout, section Results).
   * - R13
     - Random data mostly misses. Entries held through their write response
       keep only 8 to 12 reads outstanding.
     - serious, missed target
     - Probe entries hand misses to write-back entries, which keep the bucket
       locked and take part in merges. With the plan's 8 write-back entries
       the reads in flight fell well below 16 with all digests missing, so the
       block has 16, and its 24 probe entries share 16 read IDs (rows L1 to L7).
     - index unit bench tests index_inflight and index_inflight_miss (reads in
       flight at 300 cycles with chains, and with all misses); top-level test
       inflight
   * - S1
     - The chunking rules are taken from the plan, and the reference model is
       written from the same rules. If the deployed software chunker uses
       another polynomial, start state or match test, every test passes while
       the cuts differ from stored data.
     - serious, lost deduplication
     - Open. The polynomial, Gear table, start state, match test and size rules
       must be confirmed against the deployed chunker, and its cut lists for
       sample data added as fixtures.
     - none yet (README, Known issues). ``make cutcheck`` compares the
       reference model's cuts with a cut list of the deployed chunker once
       one is available
   * - S2
     - After an abort, the write pointer is rewound into the middle of a ring
       word whose other half holds the last bytes of a closed, unread chunk.
       The next full-word write overwrites them. The rewind can also put the
       write pointer behind the release pointer.
     - serious, wrong digest
     - The rewound pointer is rounded up to a whole word. When no closed chunk
       remains unread, the write and release pointers are set to the same word
       boundary.
     - staging unit bench test abort_rewind (closed chunk unread while the
       open chunk straddles a ring word). The bench counts the aborts whose
       unread closed chunk ends in the lower half of a ring word and fails
       without one.
   * - S3
     - An entry is inserted, its NEW record is lost in a reset, and the same
       data sent again is reported DUPLICATE of a chunk the host never stored.
     - serious, data loss
     - The specification states that a reset during traffic invalidates the
       index, which software must clear or rebuild before enabling the block.
     - top-level test reset_mid. The record port is held from before an index
       write until a reset in traffic. The index left in memory must hold
       every digest whose NEW record was delivered, under that locator, and
       the test fails unless it also holds an entry whose NEW record was lost.
       After software clears the index, the data taken before the reset is
       sent again, and those chunks must be reported NEW.
   * - S4
     - An insert write returns SLVERR although memory was updated. A later
       lookup reports DUPLICATE with a locator that was never announced.
     - serious, data loss
     - A write error reports WRITE_ERROR with the assigned locator, which is
       never reused, and the host stores the chunk under it.
     - top-level test index_errors (the memory performs a write that it
       answers with SLVERR). Every DUPLICATE must carry a locator that a NEW
       or WRITE_ERROR record of its digest gave, and the test fails unless
       some DUPLICATE finds the entry of a failed insert. When the random
       errors give none, an instance is sent with every write failing and
       then sent again. Index unit bench test index_errors at every write
       step.
   * - S5
     - An abort squashes the queued tail of a finished instance together with
       the open one, and one ABORT record stands for two instances. With no
       open instance, whether an ABORT record follows was undefined.
     - moderate, wrong pairing
     - Exactly one ABORT record per stream bit written, with the number of
       instances squashed.
     - top-level tests abort_idle, abort_twice and abort_two_instances
   * - S6
     - A spill at a chain of CHAIN_LIMIT full buckets links a further bucket,
       and every later probe of the digest fails the chain limit.
     - serious, lost entries
     - The limit is checked before a spill. A full chain of CHAIN_LIMIT
       buckets gives CHAIN_ERROR without taking a bucket, writing or using a
       locator.
     - index unit bench test index_chain, top-level test index_chain and the reference model self-test
   * - S7
     - The record sink stalls and software writes ABORT to one stream six
       times in a row. The fifth marker finds the stream's four-deep marker
       queue full, so a marker is lost or the stream never drains. Software
       cannot see when ABORT records leave.
     - serious, lost record or hang
     - A stream has at most four ABORT records outstanding. An ABORT write that
       selects a stream with four is refused with PSLVERR and has no effect,
       and ABORT_FULL shows the full streams.
     - register unit benches (make unit-regs-rabin and unit-regs-gear), in
       their ABORT_FULL part (refusals, whole-mask refusal, a record leaving in
       the access phase); top-level test abort_full (sink
       stalled, six writes to one stream, masks over all sixteen, every record
       checked after release)
   * - L1
     - A read counted at the port from the cycle after its AR handshake through
       its RLAST spans 307 of every 308 cycles at 300 cycles of latency, even
       with its ID presented again in the cycle after RLAST. The mean is then
       15.948, which prints 15.9, and no design that keeps one read per ID can
       reach 16.0 by that count.
     - serious, missed target if measured so
     - The figure counts a read from the cycle its ARVALID rises through the
       cycle of its RLAST, over the cycles in which a digest waits for its
       read, at the port or in a ready probe that is not issued, so fill and
       drain are left out. Stord-CDC microarchitecture states it with the
       budget (section Budgets).
     - index unit bench tests index_inflight and index_inflight_miss, top-level
       test inflight on both builds, all counting that way
   * - L2
     - Every lookup misses and spills. A write-back entry then holds each miss
       for two serial writes of 300 cycles or more, the eight spare probe
       entries fill with probes waiting to hand off, and reads fall to about
       16 x 308 / 602 = 8.2.
     - moderate, the figure holds only while write-back keeps up
     - No change. The requirement's case is bucket chains with inserts, where
       write-back time per lookup is about the read time. The bound and the
       condition are stated with the budget in Stord-CDC microarchitecture,
       section Budgets.
     - index unit bench test index_inflight_miss (all misses, one spill in
       about nine lookups, writes as slow as reads, 16.000), and the
       top-level tests inflight_spill1, inflight_spill4 and inflight_spill16
       (697 of 700 lookups spill, 7.0 to 8.0 reads in flight, both builds)
   * - L3
     - The owner of an ID is read with the registered RID one cycle after the
       RLAST. When the ID was loaded again in the RLAST cycle, the last beat
       goes to the new owner, which decides on another digest's bucket, while
       the old owner waits forever with its waiters.
     - serious, hang and wrong result if built so
     - The owner is read with the port RID in the handshake cycle and
       registered with the beat, so the new owner written at the clock edge is
       not seen. Stord-CDC microarchitecture states it and the input path
       (section Index engine).
     - assertion a_read_beat_route of the index checker (every beat reaches
       the probe that issued its read, owner tracked from the AR handshake) in
       all index unit tests and top-level tests. ID reuse in the cycle after
       RLAST occurs on most reads of index_inflight and index_inflight_miss,
       which count those reads and fail when they are fewer than half.
   * - L4
     - A probe stays in READ for two cycles after its RLAST, while its ID may
       already carry another read. Up to 18 probes are in READ, so a check or
       counter built on "READ holds an ID" fails.
     - minor
     - Stord-CDC microarchitecture says that READ holds its ID only until
       RLAST and gives the bound of 18. The checker tracks IDs from the port
       and not from probe states.
     - assertions a_read_owner_once and a_read_owner_live of the index
       checker, which follow IDs from the port. Assertion a_read_state_count
       of the same checker counts the probes in READ every cycle and requires
       the IDs in use plus the last beats in the two beat stages, and
       a_read_state_bound requires at most 18. Both are bound in the index
       unit bench and at the top level. index_inflight, index_inflight_miss
       and index_random print the highest count, and the two inflight tests
       fail when it stays at 16 or below. All three reach 18 on seeds 1 to 5
       (make unit-index, commit 0636242). With the bound lowered to 16 in a
       copy of the checker, all three fail on a_read_state_bound.
   * - L5
     - The specification still gave ARID as the probe entry, had no rule for an
       ID presented again after its RLAST or for which lookup gets a freed ID,
       and left the number of lookups in flight unstated next to the
       requirement's figure of 16.
     - minor
     - The specification gives ARID as a read ID, states that an ID can go out
       in the cycle after its RLAST, that the order in which waiting lookups
       get IDs is free, and that up to 24 digests are in lookup with up to 16
       bucket reads outstanding.
     - specification only, because the fault was a gap in its text. The ID
       rules it added are checked by assertion a_read_id_free of the index
       checker (an ID goes out again only after its RLAST) and by
       index_inflight, where most reads take their ID in the cycle after its
       RLAST.
   * - L6
     - The ID owner table was not reset, although it steers R beats.
     - minor
     - The owner table is reset with the pool.
     - assertion a_read_owner_reset of the index checker (every owner entry
       holds zero in the first cycle after reset), bound in the index unit
       bench and at the top level. Traffic cannot show the fault, because
       every AR writes its owner entry before its first beat, so the checker
       reads the table itself. Every test checks it after its first reset,
       from random initial state, and index_reset also after a reset in
       mid-traffic. A copy of sd_index_rd without the table's reset fails
       every index unit test on it, and index_reset fails on it at its
       mid-traffic reset when started from zeros.
   * - L7
     - The pipeline model had one read ID per probe entry, so a probe ready to
       read without an ID, while an equal or same-bucket digest compares or its
       predecessor retires, was never explored.
     - minor
     - The pipeline model has a ready state, a pool of read IDs smaller than
       the probe entries, a read port that reuses a returned ID in the same
       cycle, and checks that IDs are exclusive and routed to their owner. No
       counterexample was found.
     - make model (all pipeline runs with two probe entries and one read ID)
   * - P1
     - Every unit port had a minimum delay of 87 ps against a virtual clock
       with 200 ps of latency at both corners. The Gear table write data is a
       flop in ``sd_regs`` wired straight to the data pins of the table macros
       in ``sd_loop``. The ``regs`` run held that output only to 113 ps after
       the edge and the ``loop_gear`` run saw it at 287 ps against a macro
       hold of about 50 ps, so neither run repaired a path that in the block
       is a flop driving a macro pin.
     - serious, wrong Gear table words and cut points
     - Ports are timed against the clock at a flop of the unit (its own
       insertion delay at each corner), with minimum delays of 0 on inputs and
       outputs, so the two halves of a boundary path claim no delay that the
       path does not have (Layout, section Constraints).
     - ``make pnr`` runs ``regs`` and ``loop_gear`` at the new constraints
       (commit e8443fa), both passing at WC and BC (Layout, section Results),
       and every other run listed there with its constraints
   * - P2
     - The setup budget gives each side of a boundary 80% of the period. A
       unit with a flop and 47 buffers to its output passes its run with
       +71.1 ps at WC, a unit with an input and 47 buffers to a flop passes
       with +143.9 ps, and the joined path misses by 833.5 ps. A path with
       deep logic on both sides of a boundary thus passes both runs.
     - serious as a gap in sign-off, no path of the block shown
     - None in the unit runs. A sound budget (outputs within 20% of the
       period of their clock, with matching input budgets where an output is
       combinational) needs a budget per port and new runs of every unit.
       ``make synth`` times the whole block flat, so its paths across unit
       boundaries are held to the clock there, without wires.
     - ``make synth`` (whole block, before placement), listed in the known
       issues of the README
   * - P3
     - The hold margin across a boundary is the sender's clock-to-Q delay less
       the receiver's hold time, about 22 ps at BC, when the receiver's
       reference flop is its latest clock sink. A flop-to-flop path that
       passes both runs with +29.0 and +11.3 ps misses by 2.6 ps once the
       receiving unit's clock arrives 48.7 ps after the sender's.
     - minor, no path of the block shown
     - None in the unit runs, which cannot see the skew between the trees of
       two units. An assembled block must keep that skew below the margin or
       be timed for hold across the boundaries at BC.
     - none, there is no layout of the assembled block (README, known issues)
   * - P4
     - The reset from the top's synchronizer flop to every other unit's
       ``rst_n`` is timed in no run. It is not a port of the ``front``
       harness, and ``make synth`` times data pins only.
     - minor, no path of the block shown
     - None. Each unit run times recovery and removal from its ``rst_n`` input
       with the same port budgets as the data inputs.
     - none (README, known issues)
