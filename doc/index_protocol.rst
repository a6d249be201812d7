Index protocol models
=====================

The index engine keeps many lookups of one dedup index in flight. Equal digests
merge into one entry, probes of one home bucket run in arrival order, a probe
entry passes its write work to a write-back entry, and every entry posts its
result to its own tag and to each tag merged into it. Mistakes in these rules
show up as a lost result, a digest reported NEW twice or a broken bucket chain,
usually only when two requests meet in one cycle. We therefore model-checked the
protocol with two Murphi models in ``dv/murphi``. ``make model`` runs them with
rumur (Debian package ``rumur``) outside CI. The runs and their limits are
listed under Runs below.

The message model checks the protocol between the entries, the AXI memory and
software. The pipeline model checks the in-flight table cycle by cycle, with a
compare of one or two cycles. The rules below are what both models implement.
Where the interface specification and the microarchitecture plan leave a choice
open, the decision is listed in its own section.

Protocol
--------

An entry is live from the cycle it is allocated until it retires. Only live
entries take part in the compare.

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Kind
     - Meaning
   * - waiting
     - probe
     - queued behind an older entry of the same home bucket
   * - ready
     - probe
     - bucket known, waiting for the read port and a free read ID
   * - reading
     - probe
     - one bucket read outstanding, with a read ID that it holds until the
       response
   * - handing off
     - probe
     - outcome is an insert or a spill, waiting for a free write-back entry
   * - inserting
     - write-back
     - insert burst outstanding
   * - taking a bucket
     - write-back
     - spill waiting for the free list to hold a bucket
   * - spilling
     - write-back
     - new-bucket burst outstanding
   * - linking
     - write-back
     - link write to the old bucket outstanding
   * - finished
     - both
     - result known, waiting for the poster
   * - draining
     - both
     - retired, still posting its waiters

A digest that reaches the index is compared with every live entry of both
kinds. If an entry holds the same digest, the new tag joins that entry's waiter
set and makes no memory access. Otherwise the digest takes a free probe entry.
If a live entry of the same home bucket is marked as the tail of its bucket, the
new entry becomes that entry's follower and waits, and it takes over the tail
mark. If none is, the new entry is ready to read the home bucket at once. Each
live entry therefore has either a follower or the tail mark, never both.

Reads take an ID from a pool that has fewer IDs than there are probe entries.
The read port takes one ready entry per cycle and gives it a free ID. A read
response returns its ID, and the port may give that ID to the next read in the
same cycle. The response is still routed to the entry that owned the ID before
that cycle.

A reading probe compares the returned bucket. A hit finishes with DUPLICATE and
the stored locator. A miss with an overflow address is ready to read the next
bucket, unless that bucket would make the chain longer than CHAIN_LIMIT, which
gives CHAIN_ERROR. A miss at the end of the chain finishes with CHAIN_ERROR when
the last bucket is full and the chain already has CHAIN_LIMIT buckets, and
otherwise hands off. A read error finishes with READ_ERROR.

The hand-off copies the digest, the bucket, the waiter set, the tail mark and
the follower link into a free write-back entry, assigns LOCATOR_NEXT and frees
the probe entry. An insert writes its burst and finishes on the B response. A
spill pops a bucket, writes it, and on an OKAY response writes the link. The
entry finishes on the link's response. Any write response other than OKAY
finishes the entry with WRITE_ERROR and the assigned locator.

The poster sends one result per cycle. When it is not draining an entry, it
takes one finished entry, posts the primary's result and retires the entry in
that cycle. Retiring takes the entry out of the compare and releases its
follower, which is then ready to read the home bucket. Because a write-back
entry finishes only on its last response, the follower always reads the updated
bucket. An entry with waiters then drains, posting one waiter per cycle (NEW
becomes DUPLICATE, every other code and the locator are copied), and is freed
after its last waiter. An entry without waiters is freed at once.

Bypass rules
~~~~~~~~~~~~

A compare works on the table as registered at the start of its cycle, while
entries retire, hand off and get allocated in the same cycle. The pipeline model
found that these rules are needed. The first is stated in the plan, the others
are not, and all of them belong in the specification and the RTL.

.. list-table::
   :header-rows: 1

   * - Rule
     - Needed for
     - Model constant
   * - The compare ignores the entry that retires in its cycle. A digest equal to
       it starts its own probe, and a digest of its bucket reads at once.
     - both compare variants
     - ``RETIRE_MASK``
   * - A merge or a queue-behind that targets a probe entry handing off in the
       same cycle is applied to the receiving write-back entry.
     - both compare variants
     - ``HANDOFF_REDIRECT``
   * - The second compare stage also ignores the entry that retires in its cycle.
     - two-cycle compare
     - ``STAGE2_RETIRE_MASK``
   * - A hand-off in the first-stage cycle moves the registered match bits (equal
       and tail) from the probe entry to the write-back entry.
     - two-cycle compare
     - ``STAGE2_HANDOFF_FORWARD``
   * - The probe entry allocated by the second stage in the first-stage cycle is
       added to the registered match. An equal digest then matches the new entry,
       and a digest of the same bucket takes the new entry as its only tail.
     - two-cycle compare
     - ``STAGE2_ALLOC_FORWARD``

With a two-cycle compare, ``idx_dig_ready`` needs two free probe entries while
the second stage holds a digest, so the second stage never stalls and its match
is at most one cycle old. Holding ``idx_dig_ready`` low in every hand-off cycle
would replace the hand-off rules at some cost in throughput. That variant is not
modelled.

Message model
-------------

``index_message.m`` has probe entries, write-back entries, an AXI memory and
software as separate agents that exchange messages. Every step is one event: a
digest arrives, the memory returns a bucket, a read error or a write response
(OKAY, or an error with the write applied in full, not at all, or for an insert
with only its control word), a probe entry hands off, a write-back entry takes a
bucket from the free list, or software pushes one. A request goes out in the
step that decides it. Responses to different IDs return in any order. A response that its entry does not expect
stops the check. Memory takes a read snapshot when it responds, and the models
check that the engine never has a read and a write, or two writes, to one bucket
in flight, so no ordering between the read and write channels is assumed.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - ``message``
     - ``message_cap2``
   * - probe entries, write-back entries
     - 2, 2
     - 2, 2
   * - digests (home bucket 0, home bucket 1)
     - 3, 1
     - 4, 1
   * - digests arriving (any order, repeats allowed)
     - 5
     - 4
   * - home buckets, spare buckets held by software
     - 2, 2
     - 2, 2
   * - entries per bucket
     - 1
     - 2
   * - CHAIN_LIMIT, free-list depth
     - 2, 1
     - 2, 1
   * - injected errors per run
     - at most 1
     - at most 1

With one entry per bucket, the first digest of bucket 0 inserts, the second
spills and links, and the third finds a full chain and gets CHAIN_ERROR. The
second size inserts into a bucket that is already partly full, but four
arrivals cannot fill its chain.

Pipeline model
--------------

``index_pipeline.m`` advances the whole table by one clock cycle per step. In a
cycle the environment may present one digest (when ``idx_dig_ready`` is high),
return one read or write response, and push one free bucket, and the poster
picks any finished entry. Within the cycle the model applies, in this order, the
poster (posting, retiring and follower release), the memory response, the read
port, the hand-off of one probe entry to one write-back entry, one free-list pop
and push, and the compare. Every step reads the table as it was at the start of
the cycle. The read port takes any entry that was ready at the start of the
cycle and gives it the lowest free ID, counting the ID that the response of the
cycle has just returned. It never idles while an entry is ready and an ID is
free, which is the rule that keeps the read channel busy.
Arrivals can come in consecutive cycles and in the cycle an entry retires or
hands off. ``COMPARE_STAGES`` selects a compare of one cycle, or of two cycles
with a registered match (equal and tail bits per entry) between the stages.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - ``pipeline``
     - ``pipeline_two``
     - ``pipeline_wb2``, ``pipeline_two_wb2``
   * - compare
     - one cycle
     - two cycles
     - one cycle, two cycles
   * - probe entries, read IDs, write-back entries
     - 2, 1, 1
     - 2, 1, 1
     - 2, 1, 2
   * - digests arriving
     - 4
     - 4
     - 3
   * - digests, buckets, entries per bucket, CHAIN_LIMIT
     - as in the message model
     - as in the message model
     - as in the message model
   * - free-list depth, spare buckets, injected errors
     - 1, 2, at most 1
     - 1, 2, at most 1
     - 1, 2, at most 1

Write errors in this model apply the write in full or not at all. One read ID
is the smallest pool that runs dry. With two home buckets at most two probes
are reading or ready at once, because probes of one bucket wait for each
other, so a pool of two IDs would never leave a probe waiting for one.

Properties
----------

Both models check the same properties. Table invariants hold in every state,
assertions hold at the step where they are written, and the liveness property
holds from every reachable state.

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - each distinct digest is reported NEW exactly once per index
     - NEW twice for a digest fails at once. When no error was injected and all
       digests are resolved, every digest that arrived and got no CHAIN_ERROR
       was reported NEW.
   * - waiters get the primary's result and locator
     - every result goes to a tag of the same digest, waiters carry the
       primary's code (NEW as DUPLICATE) and locator, and each tag gets exactly
       one result
   * - locators are never reused
     - LOCATOR_NEXT is assigned to one digest only. NEW, DUPLICATE and
       WRITE_ERROR carry a locator assigned to that digest.
   * - probes of one bucket run in arrival order
     - a home read is issued only when no older live entry of the bucket
       exists and every younger one is waiting. No read and write, or two
       writes, of one bucket are in flight together.
   * - chains stay intact
     - every committed digest is found in its chain with its locator, no digest
       is stored twice, chains have at most CHAIN_LIMIT buckets, a link points
       only to a bucket whose write returned OKAY, and the free list holds only
       unused buckets
   * - the limit is checked before a spill
     - a bucket is popped only for a chain shorter than CHAIN_LIMIT, and
       CHAIN_ERROR comes only from a probe entry, which never holds a locator or
       a bucket
   * - no false miss
     - an insert or spill decision is made only when the digest is not in its
       chain
   * - table invariants
     - a digest is primary of at most one live entry, every unresolved tag is
       held in exactly one place (primary, one waiter set, or the compare
       register), every waiting entry is the follower of exactly one live entry
       of its bucket, each bucket has at most one active entry, and tags grow along
       every hand-off chain, so no chain has a cycle
   * - one result per cycle
     - the pipeline model fails on a second result in one cycle
   * - read IDs are exclusive
     - the pipeline model fails on a read issued with an ID that is
       outstanding, and checks in every state that each outstanding read
       belongs to the reading entry of its bucket and that a reading entry
       has exactly one read
   * - no deadlock
     - from every reachable state, a state is reachable in which every accepted
       digest has its result, given that memory responds and software pushes
       its spare buckets

Cover properties fail a run when a case is never reached: a probe queued behind
its bucket, a merge, a write-back waiting for the free list, a read through an
overflow link, a linked spill, a CHAIN_ERROR, a lost spare bucket, and a dead
entry left by a failed insert (message model), and a draining entry, two
finished entries waiting for the poster, a probe waiting for a write-back
entry and a ready probe waiting for a read ID (pipeline model). A size that
cannot reach a case has that cover removed by ``run.sh``.

Counterexamples
---------------

Each case below was found by the pipeline model with one bypass rule left out.
``make model`` still runs every such variant and expects its counterexample, so
each rule is shown to be necessary. Every case has its directed test in the
index unit test ``index_collide`` (``make unit-index``). Because the exact
retire and hand-off cycles depend on the RTL, the test holds the last R beat or
the B response of the first digest and releases it at every offset from four
cycles before to four cycles after presenting the colliding digest, with a
memory of fixed latency. The bench counts each kind of collision in the cycle
where it matters (listed with each case below) and fails if one of them never
happens. Every run checks that each tag gets exactly one result and that the
results agree with the reference model.

Arrival in the retire cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Digest A of bucket 0 takes probe entry 0. Its read returns an error in the same
cycle as a copy of A arrives and merges. Entry 0 is finished, and in the next
cycle the poster retires it while digest B of bucket 0 arrives. Without
``RETIRE_MASK`` the compare takes entry 0 as the tail and queues B behind it.
Entry 0 had no follower at the start of the cycle, so it releases nobody, and B
waits forever. In the same way, a copy of A that arrives in the retire cycle
merges into an entry that is freed at the end of the cycle, and never gets its
result. This is finding R8 of the design review, and the rule that fixes it is
the plan's.

Test: ``index_collide``. A inserts (NEW), and B (same bucket) or a copy of A is
swept around A's B response. B must get its own result after A's, and the copy
must get DUPLICATE with A's locator. The same sweep runs with A a hit, so that
a probe entry retires instead of a write-back entry. The bench counts a
retiring entry that the compare matched, for equal digests and for the same
bucket, on probe and on write-back entries.

Arrival in the hand-off cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Digest A takes probe entry 0, and its read returns a miss with room in the
bucket while a copy of A merges. In the next cycle entry 0 hands off to a
write-back entry, and a second copy of A arrives. The compare matches probe
entry 0 and sets its waiter bit, but the waiter set has already been copied, and
entry 0 is freed. Without ``HANDOFF_REDIRECT`` the second copy is lost (or, if
the stale bit survives, it gets the result of the next digest that uses entry
0). A digest of the same bucket that arrives in that cycle loses its follower
link in the same way and hangs.

Test: ``index_collide``. A misses and inserts, and a copy of A or digest B of
the same bucket is swept around A's last R beat. The copy must get DUPLICATE
with A's locator. B must read only after A's B response and see A's entry. The
bench counts a merge and a queue-behind into the probe entry that hands off in
the same cycle.

Retire between the compare stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two-cycle compare. A copy of A is in the first stage in cycle N, while entry 0,
holding A, finishes with a read error. The first stage matches entry 0, which is
not retiring in cycle N. In cycle N+1 the poster retires entry 0, which has no
waiters and is freed, while the second stage adds the copy to its waiter set.
Without ``STAGE2_RETIRE_MASK`` the copy never gets a result. A digest of the
same bucket would queue behind entry 0 and hang.

Test: ``index_collide``, the retire sweep above. The RTL compares in two stages
(A and B), and the counts are taken in stage B, so they show a retire between
the stages. A second sweep holds A with a merged copy and a follower queued
behind it, so that the retiring entry also has waiters to drain and a follower
to release.

Hand-off between the compare stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two-cycle compare. A is in probe entry 0 and misses with room in the bucket. In
cycle N entry 0 hands off to a write-back entry while a copy of A is in the
first stage and matches probe entry 0. In cycle N+1 the second stage merges into
probe entry 0, which is free. Without ``STAGE2_HANDOFF_FORWARD`` the copy is
lost.

Test: ``index_collide``, the hand-off sweep above. The bench counts a stage B
match on the write-back entry loaded in the cycle before, which is the match
moved from the probe entry.

Consecutive arrivals
~~~~~~~~~~~~~~~~~~~~

Two-cycle compare. A arrives in cycle N and a copy of A in cycle N+1. In cycle
N+1 the second stage gives A probe entry 0 and issues its read, while the first
stage of the copy sees a table without entry 0. In cycle N+2 the copy takes
probe entry 1 and reads the bucket while A's probe is live. Without
``STAGE2_ALLOC_FORWARD`` both probes miss and both insert, so A is reported NEW
twice. With a digest of the same bucket instead of the copy, the second probe
overtakes the first.

Test: ``index_collide``, last part. A and a copy of A, then C and D of one
bucket, are presented in consecutive cycles, twenty times with A and C misses.
The copy must get DUPLICATE with A's locator, and only one insert may reach
memory for A. D must queue behind C and read only after C retires. The bench
counts an equal digest and a same-bucket digest in stage B behind a probe entry
allocated in the cycle before.

Decisions
---------

These points are not fixed by the specification or the plan. The models
implement them as stated, and the specification should state the ones visible
at the ports.

* An entry retires in the cycle the poster posts its primary's result. Until
  then it stays in the compare, so a digest that arrives while an entry waits
  for the poster still merges into it.
* The locator is assigned at the hand-off, after the chain-limit check, so
  CHAIN_ERROR never uses one. Every insert attempt uses exactly one locator,
  including one that ends in WRITE_ERROR.
* When the write of a spilled bucket fails, the link is not written, the result
  is WRITE_ERROR with its locator, and the bucket is not returned to the free
  list. It may hold part of the entry and nothing links to it. When the link
  write fails, the new bucket may or may not be linked.
* Waiters of an entry that ends in WRITE_ERROR report WRITE_ERROR with the same
  locator, so one locator can appear in several WRITE_ERROR records. The host
  must store the chunk under it once.
* A failed insert can leave the count raised and the digest unwritten. The slot
  then holds an entry that matches nothing. The index stays consistent but
  loses that slot.
* ``idx_dig_ready`` is high only when a probe entry is free (two with a digest
  in the second compare stage), even for a digest that will merge.
* At most one hand-off, one free-list pop and one result per cycle. The poster
  takes no new finished entry while it drains one.
* The overflow address 0 means no overflow, but the register map accepts
  FREE_PUSH of address 0. A spill into that bucket would write a link of 0 and
  lose the entry while reporting NEW. FREE_PUSH_HI should refuse address 0
  with PSLVERR. The models use bucket identities, not addresses, so they do not
  cover this.

What the models leave out
-------------------------

* Sizes. Two probe entries of 24, one read ID of 16, one or two write-back
  entries of 16, a free list of one of 32, buckets of one or two entries instead
  of three, and three to five digests in a run (see Runs cut down).
* AXI detail. A bucket read is one response rather than eight beats, and the
  compare runs on that response. The two beat stages between RLAST and the
  probe's decision are not modelled, so the decision falls in the cycle that
  returns the ID. The message model keeps one read ID per probe entry. AR, AW
  and W handshakes are not modelled. A read goes out in the cycle the read port
  takes it, a write in the cycle it is decided, and W after AW is not modelled.
* Errors. At most one injected error per run. The pipeline model applies a
  failed write in full or not at all.
* Configuration. The index starts empty, CHAIN_LIMIT never changes, so a chain
  longer than the limit is never read. BUCKETS, INDEX_BASE and address
  arithmetic are not modelled.
* Counters, IRQ_STATUS, STATUS.IDLE, abort and reset, and back-pressure from the
  record unit (results are always accepted).
* Fairness. The liveness check shows that every digest can still get its result
  from every state. It does not show that an unfair arbiter cannot starve an
  entry.

Runs
----

``bash dv/murphi/run.sh build/murphi`` (the ``make model`` target) generates
every variant with rumur and compiles it with ``cc -O2 -mcx16``, ``JOBS`` at a
time. It then runs the variants one at a time, each on two threads. A
counterexample run uses one thread, so its search order and its first error
repeat. A run fails when:

* rumur, cc, timeout or prlimit is missing, or the variant does not generate or
  compile;
* the generated verifier has a search bound, because a bounded search is not
  complete;
* a property, a cover, the deadlock check or the liveness check fails, or a
  counterexample run stops on anything but its own invariant;
* it takes more than 300 s of CPU time per thread, runs out of its 4 GiB of
  address space, or has not finished after 900 s of wall time;
* its log has no summary with a state count, or its time figures are missing.

The limit is set on CPU time because the target runs on a shared machine, where
the wall time follows the load. The wall-clock time-out only catches a hung
verifier. Note that the liveness check at the end of a run uses one thread,
and in the pipeline runs it takes more than half of the time. The user CPU time
is therefore the safer guide to the time on an idle machine, and every run below
also stays under five minutes of it.

The figures below are from one run of ``make model`` with ``JOBS=2`` on a shared
machine at a load average of about 21 on eight cores. The whole target,
including generation and compilation, took ten minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Compare
     - Arrivals
     - States
     - Wall (s)
     - User CPU (s)
     - CPU per thread (s)
   * - ``message``
     - 
     - 5
     - 687,156
     - 111
     - 130
     - 65
   * - ``message_cap2``
     - 
     - 4
     - 245,082
     - 37
     - 43
     - 22
   * - ``pipeline``
     - one cycle
     - 4
     - 136,622
     - 89
     - 101
     - 51
   * - ``pipeline_two``
     - two cycles
     - 4
     - 199,278
     - 136
     - 144
     - 72
   * - ``pipeline_wb2``
     - one cycle
     - 3
     - 28,006
     - 25
     - 26
     - 13
   * - ``pipeline_two_wb2``
     - two cycles
     - 3
     - 35,694
     - 40
     - 40
     - 20

The five counterexample runs take under a second each.

Runs cut down
~~~~~~~~~~~~~

The two runs with two write-back entries take three arrivals instead of four.
``pipeline_wb2`` with four arrivals was run once by hand on two threads at the
same load. It passed with 249,632 states in 291 s of wall time and 308 s of user
CPU time (154 s per thread), which is too close to the limit for a target that
must pass at any load. ``pipeline_two_wb2`` with four arrivals is larger and
has not been run with read IDs.

With three arrivals these runs leave out every case that needs four digests in
flight with two write-back entries, such as both write-back entries busy while
one digest merges and another queues behind its bucket. They still show what
they are meant to, because what a second write-back entry adds is two writes in
flight at once and a hand-off while the other write-back entry is busy, and
three digests reach both. Three arrivals still collide on one bucket (a
follower and a spill), on one entry (a merge of a repeated digest) and on the
single read ID. Every cover of the pipeline model
is reached except the probe waiting for a write-back entry, which cannot happen
with two write-back entries and two home buckets. The four-arrival cases with
one write-back entry are covered by ``pipeline`` and ``pipeline_two``.
