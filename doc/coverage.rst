Code coverage
=============

``make coverage`` measures how much of the RTL the tests exercise. It builds
the top-level testbench of both builds and the index engine bench with
Verilator's coverage counters, runs every top-level test and every index
test on seed 1, merges the counts with ``verilator_coverage`` and checks the
figures for the files under ``rtl/``. Each build is checked on its own
top-level tests, and all runs are checked together. The same run counts the
cover points of the test plan.

What is counted
---------------

Verilator gives two kinds of code points, which we report as lines and
branches:

* A line point is a block of statements that runs as a whole. Every process
  body, every case item (``default`` included) and every arm of an
  ``if``/``else if`` chain has one.
* A branch point is one outcome of a plain ``if`` or of a ``?:`` operator.
  Both outcomes count, so an ``if`` without an ``else`` also has a point for
  its condition being false.

Between them every arm of every decision in a process is counted once, and
every ``?:`` in a continuous assignment too. For example,
``if (push_ok) write_ptr_q <= write_ptr_q + 1'b1;`` gives two branch points,
and a ``case`` with six items gives six line points. Plain continuous
assignments and instance wiring have no points, which is why ``sd_top.v``, the
RAM wrappers and ``sd_gear_step.v`` do not appear in the tables. Toggle,
expression and FSM coverage are not measured.

A point is one place in the source. Verilator keeps a separate counter for
each parameter set of a module, and each test writes its own file. A point
counts as hit when any instance reached it in any of the runs being merged.
We merge three ways:

* the Rabin build, from its own top-level tests only,
* the Gear build, from its own top-level tests only,
* all runs, both builds and the index bench together.

A build's figures count only the points that exist in that build, so the
Gear step and the code under ``ifdef SD_BUILD_GEAR`` are in the Gear figures
and not in the Rabin ones. The index bench is left out of both build figures,
because it runs one unit outside the top level. Bench code gets no line or
branch counters (``dv/coverage/coverage.vlt``).

The index bench is in the run for one cover point, ``c_equal_retiring``, which
no top-level test reaches. In the run below it adds no line or branch that the
top-level tests miss.

Running it
----------

.. code-block:: sh

   make -j3 coverage
   make -j3 coverage COV_SEED=2 COV_JOBS=4

``-j3`` builds the three simulators side by side. The tests then run
``COV_JOBS`` at a time (every core by default). Everything goes to
``build/cov``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``report.txt``
     - test verdicts, figures per file, figures per unit and total for each
       build and for all runs, exclusions, uncovered places, cover point
       counts per build and the verdict
   * - ``annotate/``
     - each RTL file with a point missed, annotated by ``verilator_coverage``
   * - ``rtl.info``
     - the RTL counts in lcov format, for ``genhtml``
   * - ``dat/``, ``logs/``
     - the counts and log of each test
   * - ``merged*.dat``
     - the merged counts of all runs and of each build

``dv/coverage/coverage.py`` runs the tests through ``dv/bin/run_test.sh`` and
reads the merged file. With ``--no-run`` it reports again on the data already
in ``build/cov``. A test in the known-failures list may fail without failing
the target, but its counts are then missing from the figures.

The target passes when all of these hold:

* the line and branch figures of every unit (a folder of ``rtl/``) and of
  ``rtl/`` as a whole are at least 90% (``COV_MIN``), for each build and for
  all runs,
* every cover point in the data was reached at least once, every cover point
  named in the table below is in the data, and those of the top-level cover
  module were reached on each build,
* every test passed and wrote its counts,
* every exclusion still finds its text on its line, removes at least one
  point, and none of the points it removes was reached.

Cover points
------------

The corner cases of the requirements, and the stress conditions that the
tests are meant to create, are cover properties in
``dv/coverage/sd_cover_points.sv``. That module is bound to ``sd_top`` in the
coverage build only. The cover properties of the bound unit checkers count as
well (``cover_*`` in the loop checker and ``c_*`` in the index checker). The
check takes the names of the test plan from the first column of the table
below, so a point that is renamed or dropped from the design fails the run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Case
   * - ``c_cut_last_byte``
     - a cut on the last byte of a beat
   * - ``c_cut_first_byte``
     - a cut on the first byte of a beat
   * - ``c_tkeep_gap``
     - a beat accepted with a TKEEP that is not a run of lanes from lane 0
   * - ``c_tkeep_empty_last``
     - a TLAST beat with no kept byte
   * - ``c_max_cut``
     - a cut forced by MAX
   * - ``c_match_at_max``
     - a cut at MAX on a matching byte, reported as MATCH
   * - ``c_merge``
     - a digest merged into an entry in flight (equal chunks close together)
   * - ``c_equal_retiring``
     - an equal digest that meets an entry in flight in the cycle the entry
       retires (index checker, reached by the index bench)
   * - ``c_abort_loop_and_slot``
     - an abort of a stream with beats in the loop and its open chunk in a
       hash slot
   * - ``c_read_error``, ``c_write_error``, ``c_chain_error``
     - a result of each error kind
   * - ``c_chain_read``
     - a bucket read through an overflow link
   * - ``c_free_empty``
     - a spill that finds the free list empty
   * - ``c_record_stall``
     - a record beat held by ``m_axis_tready``
   * - ``c_reset_in_traffic``
     - ``rst_n`` asserted while a stream is open
   * - ``c_access_after_reset``
     - an APB access or a stream beat presented in the first cycle after the
       synchronized reset release

Replaying one stream with other segmentations is a check in the
``segmentation`` test rather than a cover point. Two streams cannot cut in
the same cycle, because one beat leaves the loop per cycle, so the case of
two streams closing equal chunks into one bucket at once is covered by its
nearest form: ``c_merge`` and the index checker's ``c_equal_retiring``, where
an equal digest meets an entry in its retire cycle.

Chunk boundary tests
--------------------

Six top-level tests aim at the boundaries themselves. Their records are
checked against the model like every other test, and each one also checks
that the case it was built for happened.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``cut_phases``
     - periodic data and masks that match at one phase only put the first
       cut of an instance exactly at MIN_SIZE, one byte past a rejected
       candidate at MIN_SIZE-1, at AVG_SIZE-1 and AVG_SIZE on either side of
       the strict/loose switch, at MAX_SIZE-1, at MAX_SIZE by a match and at
       MAX_SIZE by force, also with MIN_SIZE, AVG_SIZE and MAX_SIZE equal and
       at 65536. Eight streams shift the data by a lead beat of 1 to 8 bytes,
       so the cut byte sits in every lane, and four more send it with
       scattered lanes.
   * - ``flat_data``
     - zero, 0xFF and short-period data whose hash never matches is cut at
       exactly MAX_SIZE with reason MAX, and data whose hash always matches
       at exactly MIN_SIZE. Instances of 0, 1, 7, 8 and 9 bytes, of
       MIN_SIZE-1, MAX_SIZE-1, MAX_SIZE, MAX_SIZE+1 and of multiples of
       MAX_SIZE, under sizes of 2048, odd sizes, AVG_SIZE equal to MAX_SIZE
       and all three at 65536.
   * - ``size_limits``
     - random data under one-bit, zero, all-ones and low-bit masks and the
       smallest and largest sizes. In the Gear build also a zero table, a
       table of one repeated word (every cut at AVG_SIZE), a table with one
       nonzero entry, a parity table and a new random table.
   * - ``byte_interleave``
     - one byte per beat, in a random lane, with the stream changing on
       every beat across all sixteen streams, and eight streams carrying the
       same bytes in lockstep.
   * - ``record_stall``
     - ``m_axis_tready`` held low for 2000 to 8000 cycles at a time while a
       record waits, with sixteen streams of shared data cutting behind it.
   * - ``cut_storm``
     - zero masks cut all sixteen streams at exactly MIN_SIZE, and two groups
       of eight streams send the same bytes, taking turns beat by beat, so
       equal digests from eight streams meet in the index at every cut and
       merge.

At seed 1 the longest of them, ``cut_phases``, runs 351,000 cycles in 26 s
of CPU time on the Rabin build (``make top_rabin_cut_phases``), and the others
take 7 to 18 s.

TKEEP pattern tests
-------------------

Two more top-level tests send every TKEEP value at the port. A monitor on
``s_axis`` logs the TKEEP and the instance offset of every beat taken, and
after the run each MATCH or MAX record is traced back to the beat that
carried its last byte.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``keep_cuts``
     - the cut byte sits at every kept position of all 255 nonzero TKEEP
       values (1024 cases), with random patterns and zero beats in the beats
       before it. The model places the cuts in random data, and sixteen
       streams take 64 cases each. Instances end on a cut beat, after a
       short tail or on a zero beat with TLAST, and every stream also sends
       one empty instance.
   * - ``keep_last``
     - 2048 instances of 0 to 16 bytes in beats of random TKEEP, with TLAST
       on a beat of each of the 256 TKEEP values eight times, and 32 empty
       instances, all on random streams.

At seed 1 on the Rabin build ``keep_cuts`` runs 281,000 cycles in 18 s of
CPU time and ``keep_last`` 49,000 cycles in 4 s (``make top_rabin_keep_cuts
top_rabin_keep_last``). The Gear build takes about the same.

Exclusions
----------

An exclusion removes points that cannot be reached and must say why. They
are listed in ``dv/coverage/exclusions.tsv`` with the file, line, arm and the
text expected on that line, so that an exclusion that has drifted off its
code fails the run. There are three, all for defensive code.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reason
   * - ``sd_ram_1r1w_model.v`` line 23, ``if`` arm
     - The arm returns X for a read of the address written in the same cycle.
       Every caller avoids that case, and the arm is there to make a caller's
       fault visible. The ingress queue and the history RAM assert it
       (``a_queue_ram_no_collision``, ``a_history_no_collision``). The free
       list reads only entries already stored, so its two pointers differ
       whenever both ports are enabled. The link RAM of the result poster is
       written at the tail of a live entry and read along the chain of a
       retired one, and a tag is in one chain only. The record locator RAM is
       written with a result and read when a record is picked, and the record
       checker asserts that the two addresses differ
       (``a_locator_no_collision``).
   * - ``sd_index_probe.v`` line 155, ``default`` item
     - ``state_q`` is reset to PROBE_FREE and only ever loaded with one of the
       six named states, so codes 6 and 7 never occur.
   * - ``sd_index_wb.v`` line 128, ``default`` item
     - ``state_q`` is reset to WB_FREE and only ever loaded with one of the
       five named states, so codes 5 to 7 never occur.

Results
-------

The figures below come from the coverage stage of ``.ci/run`` (``make -j3
coverage``) at commit e1ca173, on seed 1. The run had 73 top-level tests on
each build and 11 index bench tests, all passing, and it reached every cover
point. The three excluded points are left out of the counts. A unit is a
folder of ``rtl/``, so the register block is part of ``record``. The stage
took 627 s of wall time and 2,664 s of CPU time on a shared 8-core machine
beside two layout runs.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Unit
     - Rabin lines
     - Rabin branches
     - Gear lines
     - Gear branches
     - All lines
     - All branches
   * - common
     - 3/3 (100.0%)
     - 11/11 (100.0%)
     - 3/3 (100.0%)
     - 11/11 (100.0%)
     - 3/3 (100.0%)
     - 11/11 (100.0%)
   * - index
     - 133/133 (100.0%)
     - 236/236 (100.0%)
     - 133/133 (100.0%)
     - 236/236 (100.0%)
     - 133/133 (100.0%)
     - 236/236 (100.0%)
   * - ingress
     - 58/58 (100.0%)
     - 112/112 (100.0%)
     - 53/53 (100.0%)
     - 100/100 (100.0%)
     - 58/58 (100.0%)
     - 112/112 (100.0%)
   * - loop
     - 15/15 (100.0%)
     - 36/36 (100.0%)
     - 14/14 (100.0%)
     - 38/38 (100.0%)
     - 18/18 (100.0%)
     - 40/40 (100.0%)
   * - record
     - 138/144 (95.8%)
     - 116/120 (96.7%)
     - 144/144 (100.0%)
     - 117/120 (97.5%)
     - 144/144 (100.0%)
     - 120/120 (100.0%)
   * - sha
     - 96/96 (100.0%)
     - 54/54 (100.0%)
     - 96/96 (100.0%)
     - 54/54 (100.0%)
     - 96/96 (100.0%)
     - 54/54 (100.0%)
   * - staging
     - 79/79 (100.0%)
     - 181/184 (98.4%)
     - 79/79 (100.0%)
     - 181/184 (98.4%)
     - 79/79 (100.0%)
     - 181/184 (98.4%)
   * - all of ``rtl/``
     - 522/528 (98.9%)
     - 746/753 (99.1%)
     - 522/522 (100.0%)
     - 737/743 (99.2%)
     - 531/531 (100.0%)
     - 754/757 (99.6%)

Each build alone misses a few points that the other build reaches. The
register file has three ``GEAR_BUILD ? ... : SEL_NONE`` selects, and each
build reaches only its own arm of them. The Rabin build also never reaches
the Gear table registers, which it refuses.

Uncovered points
----------------

Every unit is above target on each build. The three points that no run
reaches belong to one rare case of the abort path, which the staging bench
reaches. A top-level test would have to line up the same events.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Place
     - What it is
     - Test that would reach it
   * - ``sd_dispatch.v`` lines 408 and 411, ``sd_tag_pool.v`` line 48
     - An abort drops an open chunk that still waits in the grant queue for a
       hash slot, and the record unit frees its tag before the queue skips
       it. The free is deferred and the tag returns on the second pool port.
     - Every hash slot busy with long chunks of other streams, a new chunk
       opened on one more stream, and that stream aborted before a slot
       frees. The staging bench reaches it in ``abort_fifo``.

Run time in CI
--------------

``.ci/run`` runs lint, elab, test, formal, coverage and the mutant shares of
every unit, one stage after the other, and prints the wall and CPU seconds of
each stage and of the whole run, in lines such as ``ci: test <wall> s, <cpu> s
CPU``. It is meant to end within half an hour on an idle 8-core machine. That
has not been measured, because CI has run only beside other jobs.

Most of the CPU time goes to compiling the Verilator models, so CI sends the
C++ compiles through ccache. The cache starts empty with the build folder. It
serves the Verilator runtime to every build, the mutant baselines from the
test stage, and the files that a mutant leaves unchanged. The two top-level
builds start first in the test stage, with four compile jobs each
(``TOP_JOBS``), and the top-level tests are listed longest first, so the
parallel run does not end on a long test. The mutants of the slowest benches
(SHA-256, index, staging) start first. A mutant is killed by its first failing
test, so in mutant runs the index suite stops there (``INDEX_KEEP_GOING=0``).

Four top-level tests were shortened. Each still runs every case it was written
for, and the performance tests keep their measurement windows:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Before
     - Now
   * - ``release_edge``
     - 8 rounds
     - 6 rounds, so each of the four kinds of round runs at least once
   * - ``counters``
     - 256 KiB of mixed traffic, 160 KiB on an empty free list
     - 192 KiB and 112 KiB
   * - ``perf16``
     - 160 KiB per stream
     - 136 KiB per stream, still queued when the window closes
   * - ``perf1``
     - 224 KiB
     - 184 KiB, still queued when the window closes

Control edge tests
------------------

Four top-level tests drive reset, the registers, the interrupts and ABORT and
RELEASE to the edges of their rules. They run in CI on both builds like every
top-level test, and the seed sweep runs them too.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``reset_storm``
     - seven resets in heavy traffic, placed in a read burst or a write burst
       with both directions open, in a record held by back-pressure, in an APB
       setup or access phase, or with an input beat stalled. Each is a pulse
       between two clock edges, exactly one clock or longer. A write of
       IRQ_ENABLE cut in either APB phase must end with PSLVERR, and
       IRQ_ENABLE must then read 0. A beat and a register read come in the
       first cycle after the reset. Then the index is cleared, four ABORT
       writes to one stream behind a stalled record port show that the ABORT
       records outstanding restart from zero, and traffic is checked end to
       end before the next reset.
   * - ``apb_edges``
     - every access with each PPROT value, the fifteen partial strobes on
       every writable register, and transfers with no idle cycle between
       them: a read right behind each write, ENABLE and configuration writes,
       33 pushes into the free list, DROP around ABORT and RELEASE, six ABORT
       writes to one stream, and STATUS.IDLE against configuration writes as
       the block drains.
   * - ``abort_every``
     - ABORT and RELEASE of all sixteen streams while TLAST beats are taken
       in their access phases and the cycle after, ABORT of every stream with
       the record port stalled for tens of thousands of cycles, and ABORT of
       sixteen idle streams.
   * - ``irq_races``
     - IRQ_STATUS clears and IRQ_ENABLE writes placed cycle by cycle around
       the cycle in which a spill finds the free list empty, including a clear
       of another bit in that cycle, with ``irq`` dated against each event.

The test ``abort_offset_two`` builds the ABORT record that stands for two or
more instances, whose offset lies in the oldest of them (Stord-CDC interface
specification, Abort and release). With MIN_SIZE and AVG_SIZE of 2048 and both
masks 0, every chunk is cut at exactly 2048 bytes. One stream gets whole
chunks and a tail of at least 96 bytes closed by TLAST, in some rounds one or
two short closed instances (some of them empty), and then one beat of an open
instance, all back to back. ABORT is written as soon as that beat is taken. A
stream queues at most 8 beats and the input buffer holds 2, so by then the
last cut has left the chunker and the TLAST beat is still queued. Round 0 is
the example of the specification, 2,144 bytes, which must give one CHUNK
record of 2048 bytes and then an ABORT record with count 2 and offset 2048.
The seven other rounds have 1 to 5 chunks and up to two closed instances, so
the count is 2 to 4 and the offset up to 10240. Every record is also checked
against the model. The test passed on seeds 1 to 3 on both builds when it was
added.

Reset aim tests
---------------

Four top-level tests aim resets at points that the tests above do not reach:
a configuration or Gear table load, the gap between a write address and its
first data beat, a window in which only write responses are open, and a link
write. Each run makes six resets. The bench watches the ports and its own
agents every cycle and asserts ``rst_n`` three time units after the rising
edge at which the point is reached, as a pulse between two edges, for one
clock, or for 2 to 30 clocks, two of each. A round that does not reach its
point within its cycle limit fails the test, and at the end each test also
requires the minimum number of resets at each of its points given below, so
none of them can pass without its resets.

After every reset the same checks follow:

* every output is low in reset and in the first cycle after it, ``pready``,
  ``m_axi_rready`` and ``m_axi_bready`` included, and ``m_axi_rready`` and
  ``m_axi_bready`` are high after the third edge,
* a read of ID set up in the first cycle after reset completes without a wait
  state, then every readable register reads its reset value (where the reset
  cut a write, that write's access phase comes first and the reads follow it),
* a FREE_PUSH_HI write of 0 is refused, because the reset cleared the low word
  held from the last FREE_PUSH_LO and the address would be 0,
* a beat presented in the first cycle after reset stays at the input with
  TREADY low, and no record, read or write leaves the block, through the
  register checks and 150 cycles more,
* the index image holds every digest whose NEW record was delivered before
  the reset, under that record's locator,
* software clears the index and configures the block again, and new traffic
  is checked record by record against the model, followed by the end checks
  of every test (counters, FREE_LEVEL, LOCATOR_NEXT and the index audit).
  Every other round keeps INDEX_BASE, so state left over for an old bucket
  address would stall the new probes.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Aim and checks
     - Resets per run
   * - ``reset_gear_load``
     - Gear build: the table load that software makes with ENABLE clear
       after a run, with a beat waiting at the input. The reset comes in the
       setup or access phase of a GEAR_DATA_LO or GEAR_DATA_HI write of a
       random entry, between the two, or between a FREE_PUSH_LO and its
       FREE_PUSH_HI. A write cut in its setup or access phase must end with
       PSLVERR and have no effect, so GEAR_INDEX and FREE_LEVEL read 0 and
       the held FREE_PUSH_LO word is 0. The first table write after the reset
       is a GEAR_DATA_HI alone, so its entry takes a low word of 0, and the
       model chunks the new traffic with that entry. Rabin build: the Gear
       window is unmapped, so the test aims at the part of the load that both
       builds make, the setup and access phases of FREE_PUSH_LO and
       FREE_PUSH_HI writes, the gap between them and the access phase of a
       size, mask or index register write whose value differs from the reset
       value
     - one at each of six points
   * - ``reset_write_gap``
     - an 8-beat bucket write whose AW has been taken and none of whose W
       beats has, either before the block presents the first beat or while
       WREADY, held low for up to 60 cycles at a time, stalls it. The bench
       memory drops the open AW with the reset, so a W beat of it after the
       reset would fail its check that no W runs ahead of its AW
     - three with WVALID low, three with it high
   * - ``reset_write_responses``
     - no read outstanding, no AR, AW or W presented, the data of every write
       taken and at least one write response pending, with reads of 10 to 60
       cycles and write responses of 300 to 1,500. STATUS must read IDLE
       right after the reset, and the new probes must not wait for the lost
       responses
     - three with BVALID high in that cycle, three with it low
   * - ``reset_link_write``
     - a link write (AWLEN 0) with its AW presented, with its AW taken and its
       beat not, and with its beat taken and its response pending. Four or
       eight home buckets with CHAIN_LIMIT 64 make every third insert of a
       bucket spill
     - two at each of three points

The test ``memory_w_ahead`` checks the bench memory itself, because the
block never presents a W beat before its AW. A small master on a second
port bundle of the testbench, with no block behind it, presents the AW and
all W beats of a burst together while the memory holds AWREADY low, so the
memory takes the data ahead of the address, as AXI4 lets a slave do. It
writes a new bucket, an insert into it and a link, each checked in memory
with its write response. One more burst is cut by a reset of the bundle with
its eight beats held, and must leave memory unchanged and the memory's held
data empty. The test requires 33 beats taken ahead of their AW.

The five tests ran on seeds 1 to 3 on both builds when they were added.

Two more tests place the first valid APB transfer after a reset where the
specification allows it (Stord-CDC interface specification, Clock and reset).
The logic leaves reset on the second rising edge after ``rst_n`` rises and
``pready`` rises on the third, so the transfer has its setup phase in the
cycle that ends on the third edge and its access phase in the cycle that ends
on the fourth. The bench counts the edges from the rise of ``rst_n`` and
fails unless ``psel`` is low in the cycle that ends on the second edge, the
setup phase is in the cycle that ends on the third, and the access phase, with
``pready`` high, is in the cycle that ends on the fourth. Each test makes this
access after power-up and after three resets in traffic, one a pulse between
two edges, one of a single clock and one of 2 to 30 clocks. At each of these
resets an input beat is at the port and the bench memory holds a read or a
write that it has taken. After the access the block is configured and its
traffic is checked against the model, with the end checks of every test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - First access and checks
   * - ``first_access_status``
     - a read of STATUS, which must return 0x00000001 without PSLVERR.
       Traffic on all sixteen streams follows
   * - ``first_access_config``
     - a write of 4096 to MIN_SIZE, which must end without PSLVERR and read
       back as 4096. Before each reset in traffic MIN_SIZE is set to 3072,
       so a lost write cannot read back the right value. The other
       configuration registers are then written, MIN_SIZE is left alone, and
       four random instances are cut by the block and the model with MIN_SIZE
       4096. Their masks of 10 and 8 bits put most cuts soon after MIN_SIZE,
       and the test fails unless the model cuts the same data into MATCH
       chunks shorter than 4096 when MIN_SIZE is 2048

Both tests passed on seeds 1 to 3 on both builds at commit 15d4c49. On the
``sd_top`` RTL of release 1.0 both fail on seed 1 on both builds in the access
after power-up, where STATUS reads 0x00000000 and the MIN_SIZE write ends
with PSLVERR. A copy of the tests that makes each first access one cycle
later passed there on seed 1 of the Rabin build.

Index memory tests
------------------

Most tests use a bench memory that answers in order with a fixed latency.
Seven top-level tests aim at the index and its memory port instead, and the
bench memory checks the master's side of the port in every test:

* a read ID is presented again only after the RLAST of its read was
  accepted, and a write ID only after its write response,
* at most 16 reads and 16 writes are outstanding,
* no W beat is presented before the AW of its burst,
* no bucket is read while a write to it waits for its response, and no
  bucket is written while a read of it is outstanding,
* an insert carries strobes on exactly its entry, its locator and the
  control word, goes into the entry the count names and increments the
  count,
* a new bucket is written whole, with entries 1 and 2 zero, count 1 and no
  overflow, and a link goes only into a bucket without one, after the
  new bucket's write response and never after a failed one.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``mem_reorder``
     - reads of different IDs returned in any order with their beats
       interleaved, and every read and write taking 1 to 1,000 cycles
   * - ``mem_stall``
     - ARREADY, AWREADY, WREADY, RVALID and BVALID toggling every cycle,
       held low for up to 1,000 cycles, or both, WREADY raised without
       waiting for the AW, and write responses 500 to 1,500 cycles behind
       the data
   * - ``mem_beat_errors``
     - SLVERR or DECERR on the first, a middle or the last beat of a read
       and on inserts, new buckets and links, with other probes in flight.
       Every error result is traced to an error response on its chain or to
       the failed write of its locator, and every error response to a result
   * - ``mem_software_index``
     - index content that software can leave: a bucket linked to itself, a
       link back to the home bucket from a bucket with a free entry, a chain
       one bucket longer than CHAIN_LIMIT with a chunk in its last bucket
       and one in the bucket past the limit, and a chain of exactly
       CHAIN_LIMIT buckets with one free entry. Each result is compared with
       the model walking the same image
   * - ``mem_merge_write``
     - six streams sending the same data a few hundred cycles apart with
       write responses over 800 cycles late, so the later copies of a chunk
       merge while its insert or spill waits for its writes, and a copy sent
       afterwards finds every chunk in memory
   * - ``mem_address_wrap``
     - INDEX_BASE just below 2^48, so half of the home buckets wrap to the
       bottom of the address space and one sits at address 0, with results
       compared probe by probe with the model
   * - ``mem_aw_with_w``
     - a memory that raises AWREADY only in a cycle in which AWVALID and
       WVALID are both high, and WREADY only for a burst whose AW it has
       taken, as AXI4 lets a slave do. One instance of 2,100 random bytes on
       stream 0 goes into an empty index with MIN_SIZE and AVG_SIZE 2048,
       MAX_SIZE 4096 and both masks 0x00000000000F0000. Then eight streams
       of random data go into four or eight home buckets, so buckets spill
       and links are written, while the memory also stalls and reorders. A
       master that holds W back until AWREADY hangs at its first insert,
       and the watchdog fails the run after 100,000 cycles without progress.
       The test also fails if no link was written

``mem_aw_with_w`` passed on seeds 1 to 3 on both builds at commit 15d4c49.
On the ``sd_top`` RTL of release 1.0 it fails on seed 1 on both builds,
because the first insert never completes and the watchdog ends the run.

Index and ingress edge tests
----------------------------

Four more top-level tests reach index content and input timing that the
tests above leave alone. Three of them build the index themselves. Software
writes buckets into both the bench memory and the model's memory, and the
chunks aimed at them are sent one at a time, each as an instance of its own
of 1 to 160 bytes, so it is one END chunk. The next one goes out only when the
record has come back, so exactly one probe is in flight. Before each lookup the bench walks the chain
in the model's image, and the block must read exactly those buckets in that
order and write exactly the buckets the walk predicts: the last bucket for an
insert, or the new bucket and then the link into the last one for a spill.
The scoreboard compares the result and the locator with the model. After each
lookup the buckets it read and the new bucket are compared word by word in the
two images (locators through the scoreboard's locator map). At the end the
same is done for every bucket that the bench memory holds or software placed,
and every NEW digest must be found in the block's image under its locator. The model's audit refuses a
bucket reached from two home buckets and more than 2^24 home buckets, so only
``index_reserved_bits`` runs it, after software has cleared the reserved bits
again.

Bits 6:2 and 63:48 of the control word are reserved. The block must ignore
them when it reads a bucket and write them as 0 in every control word it
writes, and the model does the same. The bench memory checks this on every
insert and link of every test. A control word that keeps or sets a reserved
bit fails with the bucket, the word written and the word it overwrote. The
memory also counts the inserts and links written over a word in which
software had set reserved bits. With the bench at commit 539289d,
``make TOP_SEED=n top_rabin_index_reserved_bits top_gear_index_reserved_bits``
passed for seeds 1 to 3. In each of the six runs 2 inserts and 2 links were
written over such a word and every one cleared the bits. Linked with a copy of
the model that keeps the bits, the same test fails at the first of these
writes on every seed of both builds.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it reaches
     - Fails below
   * - ``index_shared_chain``
     - BUCKETS 3 and CHAIN_LIMIT 5 or 6. Four home buckets reach one shared
       bucket S through private chains of 1, 2, CHAIN_LIMIT-1 and
       CHAIN_LIMIT full buckets, so S sits at depth 2, 3 and CHAIN_LIMIT and
       lies past the limit of the fourth chain. S is full and links to T,
       which holds one entry. S, T and the private chains hold chunks of the
       stream. Ten rounds of one new chunk per shared home and one for
       another home, mixed with repeats, fill T, spill from it into the free
       list and then end in CHAIN_ERROR at S for the third chain and before
       S for the fourth
     - 54 lookups; the shared buckets read from 3 home buckets, hit from 2
       and inserted into from 2; one spill from a shared bucket; one
       CHAIN_ERROR at a shared bucket and one before it
   * - ``index_reserved_bits``
     - BUCKETS 2 and CHAIN_LIMIT 3, every control word that software writes
       with random nonzero bits in 6:2, 63:48 or both: a bucket with one
       entry, a full one linked to a full bucket, a full one without a link
       (always with bits 6:2 set, which a link field taken from bits 47:2
       would read as a link) and an empty one. The free buckets hold random
       bytes, which a spill must overwrite. Register bits that no field
       uses, as the register map states: writes of ones to the unused bits of
       CTRL, IRQ_ENABLE, IRQ_STATUS, ABORT and RELEASE are ignored and read
       as 0, and BUCKETS, CHAIN_LIMIT, INDEX_BASE, GEAR_INDEX (Gear build) and
       FREE_PUSH_HI refuse a value with them set and keep their contents
     - 24 lookups; 2 hits and 2 links followed past a control word with
       reserved bits; 1 miss ending at one with bits 6:2 set and no link;
       2 inserts and 2 links written over one, each with the reserved bits
       cleared and counted by the bench memory; at the end 4 of these
       control words cleared, while those the block never wrote still hold
       the bits software set
   * - ``index_large_table``
     - BUCKETS 32 with the table ending at 2^48, then, after a reset,
       BUCKETS 25 to 31 with the upper half of the table wrapped to the
       bottom of the address space. In each, five chunks found by search
       have home buckets in the top 1/4096 of the table, prepared by
       software as empty, with one entry, full without a link, and full with
       a link to an overflow bucket that holds the chunk or has room, and
       each is looked up twice. Then 64 KiB with repeats go to random home
       buckets all over the table. Free and overflow buckets lie outside the
       table, and the bench memory holds only the lines written
     - 10 top-of-table lookups per table, of them 3 inserts, 1 spill, 4
       hits and 4 walks past the home bucket; 2 chunks in each half of the
       table; with the wrapped table every top-of-table lookup and 2 other
       chunks wrapped
   * - ``keep_drop``
     - 32 rounds on one stream that never stops presenting: an instance of 2
       to 4 KiB or a run of 30 instances of 0 to 48 bytes, an ABORT while it
       is taken, a drop state of two cycles (ABORT and RELEASE back to
       back), 1 to 4 cycles or 20 to 300 cycles, a RELEASE, and an instance
       of 5 to 8 KiB behind it, at least MAX_SIZE, so it is cut. Even rounds
       are mostly zero beats and odd rounds mostly sparse beats of one to
       seven lanes, and the ABORT and RELEASE writes carry random bits in
       31:16. A monitor places every beat of the stream against the access
       phases of the two writes. The scoreboard gets only the bytes taken
       outside the drop state, so a dropped byte in a chunk shows as a wrong
       length, offset or digest, and BYTES_IN is checked at the end
     - zero and sparse beats, each: 2 in the ABORT access phase, the abort
       cycle, the RELEASE access phase and the first cycle after it, 8 in
       the 8 cycles before the ABORT and the 7 after the first cycle, and
       20 in the rest of the drop state; 4 zero or sparse TLAST beats
       dropped; half of the rounds cut after RELEASE, and 4 of them starting
       on a zero or sparse beat

At seed 1 on the Rabin build ``keep_drop`` runs 360,000 cycles in 29 s of CPU
time, ``index_large_table`` both tables in 12 s, ``index_shared_chain``
54,000 cycles in 3.7 s and ``index_reserved_bits`` 19,000 cycles in 1.5 s
(``make top_rabin_keep_drop`` and the others by name, on a shared machine).

Seed sweep
----------

CI and the coverage run start every top-level test on seed 1. Before a
release we also run the random tests on other seeds with ``make sweep``,
which is not part of CI:

.. code-block:: sh

   make -j2 JOBS=2 sweep
   make -j2 JOBS=2 sweep SWEEP_SEEDS="21 22" SWEEP_TESTS="aborts collide"

By default it runs seeds 2 to 20 (``SWEEP_SEEDS``) of these tests
(``SWEEP_TESTS``): ``single_random``,
``segmentation``, ``multi_stream``, ``collide``, ``max_match``,
``cut_edges``, ``aborts``, ``abort_edge``, ``reset_mid``, ``index_chain``,
``index_errors``, ``free_empty``, the twenty register, counter,
interrupt, reset and abort tests, the six chunk boundary tests, the seven index
memory tests, the two TKEEP tests, the four reset aim tests other than
``memory_w_ahead``, the two first access tests and the four index and ingress
edge tests. The other
top-level tests (``final_lengths``, ``second_pass`` and the performance tests)
draw at random
too and can be added to ``SWEEP_TESTS``. Each test runs on both builds
(``SWEEP_BUILDS``) with the simulators of the top-level tests, which are
built one after the other. The runs go seed by seed, so a sweep that is
stopped early has covered every test on the same seeds. A run named
``top_gear_aborts_seed7`` runs ``aborts`` on the Gear build with seed 7 and
leaves its verdict in ``results/top_gear_aborts_seed7`` and its log in
``logs/`` under the build folder. The target prints the counts at the end
and fails when any run failed or left no verdict. A run listed in the
known-failures list counts as a known failure there and does not fail it.

Before release 1.0 we ran ``make -j2 JOBS=2 sweep`` on seeds 2 to 14, on the
sources of commit 1fb3697 (the RTL of release 1.0). That is 28 tests on both
builds at 13 seeds, or 728 runs, and all 728 passed. With two simulations at a
time the runs took about 110 minutes on the shared 8-core machine.
``final_lengths`` and ``second_pass`` also passed on seeds 2 to 6 on both
builds, in 20 runs of ``make sweep`` on the same sources. The eighteen tests
added to ``SWEEP_TESTS`` since (the chunk boundary, control edge, index memory
and TKEEP tests) were run on seeds 1 to 3 at least when they were written (the
memory tests on 1 to 9).

We then ran ``make sweep`` on the sources of commit da2eb41, where sd_top
still has the RTL of release 1.0. It took the eighteen later tests on seeds 2
to 6 and the 28 tests above on the default seeds 15 to 20, every test on both
builds:

.. list-table::
   :header-rows: 1
   :widths: 50 20 15 15

   * - Tests
     - Seeds
     - Runs
     - Passed
   * - the eighteen later tests
     - 2 to 6
     - 180
     - 180
   * - the 28 tests of the release sweep
     - 15 to 20
     - 336
     - 336

No run failed. Each build had its own ``make -j1 sweep`` call with
``SWEEP_BUILDS`` set to it, so two simulations ran at a time, at nice 19 and
beside two layout runs and other builds and simulations (a load average of
about 16 on the shared 8-core machine). The 28 tests went seed by seed. The
sweep took 90 minutes of wall time from the first run to the last, not
counting the two simulator builds. In the first 27 minutes only the Rabin
runs went, because the Gear simulator was still waiting for its build. The
runs add up to 149 minutes. Seeds 7 to 20 of the eighteen later tests have
not been run.

Delta engine
------------

``make coverage-delta`` measures the delta engine in the same way. It builds
the delta top-level testbench once with Verilator's line, branch, toggle and
user coverage, runs every delta top-level test on seed 1 (the data, control
and performance tests, and the cover tests below), merges the counts and
checks the figures of each delta unit. The target is in
``dv/delta/coverage.mk`` and the run and the checks in
``dv/delta/coverage.py``. It is not part of CI.

Lines and branches are counted as for sd_top, and we also count toggles, two
points for every bit of every signal in the delta RTL, one for a rise and
one for a fall. Verilator leaves out signals and arrays of more than 256
bits, which include the RAM arrays. A unit is an instance in ``sd_delta``
(``u_regs``, ``u_ingress``, ``u_anchor``, ``u_sketch``, ``u_table``,
``u_store``, ``u_match``, ``u_emit``, ``u_result``), and a point of a shared
file counts in the unit that instantiates it. The RAM wrappers therefore count in the store and the
table, and the reset synchronizer and the wires of ``sd_delta.v`` in
``top``.

Running it
~~~~~~~~~~

.. code-block:: sh

   make coverage-delta
   make coverage-delta DELTA_COV_JOBS=4 DELTA_COV_SEED=2

The simulator is built with ``JOBS`` compile jobs, and the tests run
``DELTA_COV_JOBS`` at a time (2 by default). Everything goes to
``build/cov_delta``, with the same files as ``build/cov`` above. The report
gives the figures per file and per unit, the exclusions, the largest
uncovered areas of each kind, the count of every cover point and the verdict.
``--no-run`` reports again on the data already there.

The target passes when all of these hold:

* the line and branch figures of every unit and of the whole engine are at
  least 90% (``DELTA_COV_MIN``),
* every cover point was reached, every point of the table below is in the
  data, and every point in ``dv/delta/tb/sd_delta_cover_points.sv`` is in
  the table,
* every test passed and wrote its counts,
* every exclusion in ``dv/delta/coverage_exclusions.tsv`` still finds its
  text on its line, removes at least one point, and none of the points it
  removes was reached.

Toggle figures are reported and not checked, because the requirements ask
for lines and branches. The report lists every unit and file whose toggles
are below 90%.

Cover points
~~~~~~~~~~~~

The cover points are in ``dv/delta/tb/sd_delta_cover_points.sv``, which is
bound to ``sd_delta`` in the coverage build only. They are taken from the
ports as far as possible. A monitor parses the delta stream into its
instructions, the records into their fields and the input into parts and
jobs, keeps the base bytes of the current job, and counts the jobs that hold
a result credit. Only three things come from inside: the candidates on the
table-to-match interface, CTRL.ENABLE and the idle state, which decide the
kind of a refused configuration write.

A candidate is false when its target window differs from the base bytes
ending at its base position. When a delta has left, its true candidates are
placed in its COPYs: the first true candidate inside a COPY made it, and
every later one, or one inside a COPY that resumed a diagonal, was dropped
because its window starts before the cursor.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Case
   * - ``c_insert_one``, ``c_insert_short``, ``c_insert_long``, ``c_insert_full``
     - an INSERT of 1, 2 to 256, 257 to 4,095 and 4,096 literals
   * - ``c_insert_run``
     - an INSERT that follows an INSERT of 4,096 (a run of more than 4,096
       literals)
   * - ``c_insert_full_copy``
     - a COPY right after an INSERT of 4,096
   * - ``c_insert_last``
     - a delta that ends with an INSERT
   * - ``c_literal_flush``
     - an INSERT of 4,096 leaving before the last beat of its target was
       accepted
   * - ``c_copy_min``, ``c_copy_mid``, ``c_copy_max``
     - a COPY of 16, 17 to 65,535 and 65,536 bytes
   * - ``c_copy_offset_zero``, ``c_copy_offset_high``
     - a COPY from base offset 0, and from an offset of 32,768 or more
   * - ``c_copy_copy``
     - two COPYs with no INSERT between them
   * - ``c_resume``
     - COPY, INSERT of one byte, and a COPY on the same diagonal
   * - ``c_copy_base_end``, ``c_copy_target_end``
     - a COPY that ends at the end of the base, and a delta whose last COPY
       ends at the end of the encoded target
   * - ``c_cand_false``, ``c_cand_behind_cursor``
     - a false candidate, and a true candidate dropped because its window
       starts before the cursor
   * - ``c_delta_empty``
     - an empty delta, one beat with TKEEP zero and TLAST
   * - ``c_delta_last_lanes_0``, ``c_delta_last_lanes_1``, ``c_delta_last_lanes_2``,
       ``c_delta_last_lanes_3``, ``c_delta_last_lanes_4``, ``c_delta_last_lanes_5``,
       ``c_delta_last_lanes_6``, ``c_delta_last_lanes_7``
     - the last beat of a delta that is not empty, with 0 to 7 bytes
   * - ``c_delta_stall``, ``c_record_stall``
     - a delta beat and a record beat held by their sinks
   * - ``c_over_limit``, ``c_over_limit_empty``
     - a record with OVER_LIMIT, and one whose delta is empty because
       DELTA_LIMIT is below the first instruction
   * - ``c_limit_exact``
     - a delta of exactly DELTA_LIMIT bytes without OVER_LIMIT
   * - ``c_limit_zero``
     - a delta job with a target that is not empty under DELTA_LIMIT 0
   * - ``c_job_no_base``, ``c_job_delta``
     - a sketch job without a base part, and a delta job
   * - ``c_replaced_delta``, ``c_replaced_empty``
     - BASE_REPLACED in a delta job, and in a sketch job whose last base is
       empty
   * - ``c_base_too_long``, ``c_target_too_long_delta``, ``c_target_too_long_sketch``
     - BASE_TOO_LONG, and TARGET_TOO_LONG in a delta job and a sketch job
   * - ``c_base_just_over``, ``c_target_just_over``
     - a base part and a target part of exactly 65,537 bytes
   * - ``c_base_max``, ``c_target_max``, ``c_base_one``
     - a delta job with a base of 65,536 bytes, with a target of 65,536
       bytes, and with a base of one byte
   * - ``c_target_empty_delta``, ``c_target_empty_sketch``
     - an empty target in a delta job and in a sketch job
   * - ``c_no_anchor``
     - NO_ANCHOR for a target that is not empty
   * - ``c_whole_copy``, ``c_all_literal``
     - a delta of one COPY only, and a delta job with INSERTs only
   * - ``c_many_anchors``
     - a target with 4,096 anchors or more
   * - ``c_mask_zero``, ``c_mask_full``
     - a record with anchors under ANCHOR_MASK 0x00 and 0xFF
   * - ``c_bases_256``
     - 256 base parts since reset
   * - ``c_record_first``, ``c_delta_first``
     - a delta job's record that leaves before its delta ends, and a delta
       that ends before its record
   * - ``c_credits_wait``
     - the first beat of a target waiting while four jobs hold result credits
   * - ``c_credits_base``, ``c_credits_later``
     - a base beat and a later target beat accepted while four jobs hold
       result credits
   * - ``c_input_held_by_delta``
     - a beat waiting at the input with a credit free and a delta beat held
       by the delta sink
   * - ``c_keep_sparse``, ``c_keep_zero_mid``
     - an input beat whose TKEEP is not a run of lanes from lane 0, and a
       beat with TKEEP zero before the last
   * - ``c_empty_base_part``, ``c_empty_target_part``
     - a base part and a target part of one beat with TKEEP zero and TLAST
   * - ``c_later_beat_fields``
     - a later beat of a part whose TUSER or TID differs from the first beat
   * - ``c_apb_unaligned``, ``c_apb_unmapped``, ``c_apb_read_only``, ``c_apb_strobes``
     - an access to an address that is not a multiple of 4, to an unmapped
       word, a write to a read-only register and a write with partial
       strobes
   * - ``c_apb_config_enabled``, ``c_apb_config_busy``, ``c_apb_above_field``
     - a configuration write while CTRL.ENABLE is set, while the block is not
       idle, and with bits above the field
   * - ``c_apb_before_release``
     - an access whose setup phase falls before the synchronized release
   * - ``c_irq_record``, ``c_irq_over_limit``, ``c_irq_too_long``, ``c_irq_base_replaced``
     - ``irq`` high with IRQ_ENABLE holding only that cause
   * - ``c_irq_clear_race``
     - a write of 1 to IRQ_STATUS in the cycle the eighth beat of a record is
       transferred
   * - ``c_counter_read_race``
     - a read of a counter's LO word in the cycle the eighth beat of a record
       is transferred
   * - ``c_counter_high_read``
     - a read of a counter's HI word
   * - ``c_config_at_last_record``
     - a configuration write in the cycle the eighth beat of a record is
       transferred
   * - ``c_enable_clear_open``, ``c_enable_set_clearing``
     - a CTRL write that clears ENABLE while a part is open, and one that sets
       it while CLEARING is set
   * - ``c_reset_part_open``, ``c_reset_jobs``, ``c_reset_delta_open``, ``c_reset_record_open``
     - a reset while a part is open, while jobs hold result credits, between
       two beats of a delta and between two beats of a record
   * - ``c_reset_clearing``
     - a reset while the table clear of the reset before runs
   * - ``c_apb_after_release``, ``c_beat_after_release``
     - an APB setup phase and an input beat in the first cycle after the
       synchronized release

Cover tests
~~~~~~~~~~~

The tests in ``dv/delta/tests/sd_delta_cover_tests.svh`` aim at cases that
the data and control tests miss. They run in ``make test`` like every delta
test.

The data and control tests reach every point but ``c_reset_record_open``.
The test ``reset_in_record`` reaches it. Each of seven rounds sends a sketch
job and a delta job with the result sink stopped, takes 1 to 7 beats of the
first record one at a time and then resets the block. In every other round
the delta sink is stopped too, so the delta job's delta is cut short as
well. After each reset the test checks the reset values, sends two jobs and
checks their records, deltas and the counters against the model. It runs
14,500 cycles in about 2 s on the coverage build.

Two more tests reach two waits of the match unit that need a slow delta sink,
and whose branches no other test reached. Neither wait shows at the ports, so
bound monitors in ``dv/delta/sva/sd_delta_match_events.sv`` count the cycles
in which each one happens, and a test fails when its count stays at zero. The
monitors are not in the netlist bench, which does not run these tests. The
scoreboard checks every record and delta against the model, and each test
also checks the instruction counts and delta length that the matching rules
give for its targets.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and wait
   * - ``literal_end_slow_sink``
     - Eight delta jobs, each with a one-byte base (no anchors) and a random
       target of 8,300 to 15,700 bytes, with the delta sink ready in 20% of
       cycles. The match unit sends the literals at the pace of the sink and
       falls behind the input by up to the 8 KiB target window. When a
       flush of 4,096 literals ends, the target's end is already queued with
       4,096 or more literals still to send, and it waits for room in the
       instruction queue (``sd_delta_match.v`` line 231). On seed 1 this
       happens in 7 of the 8 jobs.
   * - ``backward_slow_sink``
     - 51 delta jobs against one random 8 KiB base, with the delta sink
       ready in 2%, 5% and 10% of cycles. A target is 160 literals, 32 bytes
       around a base anchor, a gap of literals, and 200 bytes of the base
       that start 0 to 7 bytes before the window of a second base anchor, 60
       to 76 bytes after the end of the first COPY. The second candidate
       finds a differing byte in its first backward read while the queue is
       still full, so its INSERT waits and its backward reads go on until
       all eight read credits are taken. When its window starts 65 to 72
       bytes after the cursor, the ninth and last backward read then waits
       for a credit (``sd_delta_match_read.v`` line 225). On seed 1 this
       happens in 17 of the 51 jobs, all in that range, and on seeds 2 to 6
       in 12 to 14.

On the plain bench ``literal_end_slow_sink`` runs 65,000 cycles and
``backward_slow_sink`` 112,000, in about 2 s each.

First access after reset
~~~~~~~~~~~~~~~~~~~~~~~~

Three control tests in ``dv/delta/tests/sd_delta_first_access_tests.svh``
make an access on every port in the first cycle after the synchronized
release. They count edges from the rise of ``rst_n``. The logic leaves reset
at the second edge, which starts the first cycle, and ``pready`` must be low
in that cycle and rise at the next edge. Each test asserts that its first APB
transfer is set up in the first cycle, with ``pready`` low, and completes in
its first access phase. ``rst_n`` rises 2 to 8 ns after an edge, so the count
must not depend on the phase.

The first release of each test is the power-up one, from Verilator's random
initial state. The later resets are of two kinds. At an idle reset the
registers hold values other than their reset values, the counters and
IRQ_STATUS are not zero and nothing is in flight. A busy reset adds a record
with 1 to 7 beats taken and a delta job whose delta has sent two beats and is
held. Its target ends in 16,000 random bytes, so the match unit still holds
the job. A test fails when none of its busy resets has a part open at the
input, and in the runs below every busy reset had one. After every reset
both sinks are ready from the first cycle, and no delta or record beat may
leave before new input is accepted. Each round ends with jobs checked against
the model and a check of the counters.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - What it checks
   * - ``reset_first_regs``
     - At power-up a STATUS read in the first access returns CLEARING (2),
       and every register read back to back after it returns its reset
       value. Then, after one idle and one busy reset for each, the first
       access reads one of the 25 register words or writes one register.
       The expected reset values are typed in from the register map. Writes
       to ANCHOR_MASK and DELTA_LIMIT get PSLVERR and leave the reset value,
       writes to CTRL, IRQ_ENABLE and IRQ_STATUS complete and take effect,
       and a write to ID gets PSLVERR. STATUS still reads CLEARING after
       each write.
   * - ``reset_first_beat``
     - The first beat of a delta job waits at the input from the first
       cycle. CTRL.ENABLE is set either in the first access, which must
       complete without PSLVERR, or after the clear. STATUS is read in every
       odd cycle after the first in some rounds and in every even cycle in
       others. ``s_axis_tready`` must stay low in every cycle in which STATUS
       reads CLEARING and up to the end of the access phase of the ENABLE
       write. The job's record and delta are checked against the model.
   * - ``clearing_end_config``
     - Finds the first cycle in which STATUS reads IDLE, from reads in the
       odd cycles after power-up and in the even cycles after a busy reset.
       The two runs must agree, and the cycle must be at least 256 cycles
       after the release. A configuration write whose access phase is that
       cycle must then take effect, and one a cycle earlier must get PSLVERR
       and have no effect. This is done for ANCHOR_MASK and DELTA_LIMIT after
       idle and busy resets and checked by a read back and by jobs that the
       model runs with the configuration in force. With CTRL.ENABLE set in
       the first access, the write in that cycle gets PSLVERR.

We ran the three tests on seeds 1 to 3 (``make delta_reset_first_regs`` and
the others, with ``DELTA_SEED``). On every seed STATUS reads CLEARING up to
cycle 256 and IDLE from cycle 257, counting the first cycle after the release
as cycle 0. ``reset_first_regs`` (390,000 cycles, about 4 s) and
``clearing_end_config`` (73,000 cycles, about 1 s) pass.

``reset_first_beat`` passes on the same seeds. The input port opens in cycle
257, the first cycle in which STATUS reads IDLE, so no beat is accepted while
STATUS reads CLEARING. In the rounds that set CTRL.ENABLE in the first access
and read STATUS in the even cycles, the waiting beat is accepted in cycle 257,
and the records and deltas of every round match the model.

Before the tests were committed, we checked that they can fail. Faults were
forced on the outputs in a scratch copy of the testbench top, which is not
part of the repository, one at a time and on seed 1. The table was made while
``reset_first_beat`` still failed on the design, so for it the table says
whether it reported an error of the fault.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Fault
     - ``reset_first_regs``
     - ``reset_first_beat``
     - ``clearing_end_config``
   * - ``pready`` a cycle late after the release
     - fails
     - fails
     - fails
   * - ``pready`` high in the first cycle
     - fails
     - fails
     - fails
   * - PRDATA 0 in the first access phase
     - fails
     - fails
     - fails
   * - PSLVERR set on a write in the first access phase
     - fails
     - fails
     - fails
   * - PSLVERR cleared on a write in the first access phase
     - fails
     - no error (no refused write there)
     - fails
   * - a result beat in the first cycle
     - fails
     - fails
     - fails
   * - PSLVERR on a write in cycle 257
     - passes (no write there)
     - no error (no write there)
     - fails
   * - STATUS reads IDLE in cycle 255
     - passes
     - no error
     - fails

Exclusions
~~~~~~~~~~

Nine exclusions in ``dv/delta/coverage_exclusions.tsv`` remove points that
no legal input can reach. Five remove the statements of constant functions.
Verilator evaluates them while it elaborates, to build localparams, so they
never run in simulation. The other four are arms of the match unit that its
own structure rules out. Their reasons below come from reading the RTL, not
from a proof, so assertions in ``dv/delta/sva/sd_delta_match_events.sv``
check in every delta test that the four arms stay unreached
(``a_action_named``, ``a_candidate_written`` and ``a_check_credit``). With
the consequent of each one inverted in a scratch copy of the bench, all three
failed in ``backward_slow_sink``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Points
     - Reason
   * - ``sd_delta_sketch.v`` lines 71 to 125, the functions ``crc_rows``,
       ``crc_zero`` and ``naf_positive``
     - They build the CRC-64 rows, the CRC of a zero message and the
       positive digits of each feature multiplier as localparams. The
       super-features built from them are compared with the model in every
       record.
   * - ``sd_delta_anchor.v`` lines 71 to 85, ``t_columns``, and
       ``sd_delta_t.vh``, the table function ``sd_delta_t``
     - ``t_columns`` builds the columns of T as a localparam, and it is the
       only caller of ``sd_delta_t``. The window hashes built from the
       columns are checked through the anchors and super-features of every
       record.
   * - ``sd_delta_match_out.v`` line 135, the ``default`` item of the
       action code case
     - The decision stage gives every action that it marks valid one of the
       six named codes, so a valid registered action never holds
       ``ACT_NONE`` or the unused code 7.
   * - ``sd_delta_match.v`` line 270, the ``else`` of ``cand_written``, a
       candidate waiting for its window to be written
     - The store counts a beat as written two cycles after the anchor
       transfer, and the table queues a candidate from that beat three
       cycles after it. The next delta target, whose first beat restarts the
       count, waits while the match unit holds a job.
   * - ``sd_delta_match_read.v`` lines 208 and 215, the ``else`` of
       ``credit`` for the two window check reads
     - A check command drops every read in flight and every queued entry,
       so the first check read finds all eight read credits free and the
       second seven.

Delta results
~~~~~~~~~~~~~

The figures below come from ``make coverage-delta`` on seed 1 at commit
883398a. All 49 tests passed (23 data tests, 19 control tests, 4 performance
tests and the three cover tests), every one of the 91 cover points was
reached, and the excluded points are left out of the counts. The run took 18
minutes of wall time and 13 minutes of CPU time on the shared 8-core machine
under a load of about 17: 10 minutes to build the simulator with two compile
jobs beside another build, and 7.5 minutes for the tests at two at a time. It
needed 1.6 GB of memory at most. At commit 8864232, before the two match unit
tests and the four new exclusions, the same run gave 279 of 280 lines and 398
of 404 branches.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Toggles
   * - anchor
     - 33/33 (100.0%)
     - 26/26 (100.0%)
     - 6,024/6,030 (99.9%)
   * - emit
     - 17/17 (100.0%)
     - 34/34 (100.0%)
     - 2,195/2,424 (90.6%)
   * - ingress
     - 28/28 (100.0%)
     - 53/54 (98.1%)
     - 1,834/1,976 (92.8%)
   * - match
     - 82/82 (100.0%)
     - 121/121 (100.0%)
     - 7,380/7,824 (94.3%)
   * - regs
     - 42/42 (100.0%)
     - 24/24 (100.0%)
     - 1,130/1,242 (91.0%)
   * - result
     - 16/16 (100.0%)
     - 16/16 (100.0%)
     - 4,264/4,570 (93.3%)
   * - sketch
     - 23/23 (100.0%)
     - 30/30 (100.0%)
     - 5,400/5,526 (97.7%)
   * - store
     - 19/19 (100.0%)
     - 54/54 (100.0%)
     - 5,982/5,984 (99.97%)
   * - table
     - 18/18 (100.0%)
     - 40/40 (100.0%)
     - 2,732/2,754 (99.2%)
   * - top
     - 1/1 (100.0%)
     - 2/2 (100.0%)
     - 3,492/3,640 (95.9%)
   * - whole engine
     - 279/279 (100.0%)
     - 400/401 (99.8%)
     - 40,433/41,970 (96.3%)

Every unit is above 90% in lines and branches, and the engine passes. One
branch is reached by no test and is counted as missed:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Place
     - What it is
   * - ``sd_delta_ingress.v`` line 220, ``?:``
     - the part length saturating at 2^32 - 1, where BASE_LEN and
       TARGET_LEN stop. Legal input reaches it, but only with a part of
       4 GiB, which takes 2^29 beats (about 537 million cycles at 8 bytes per
       cycle), far more than a test can run. It is therefore neither tested
       nor excluded.

Of the other six points that the run at 8864232 missed, the two cover tests
above reach ``sd_delta_match.v`` line 231 and ``sd_delta_match_read.v`` line
225, and the four others are excluded (Exclusions above).

Two files are below 90% in toggles, although their units are above it:
``sd_delta_match_out.v`` at 79.7% (1,601 of 2,010) and ``sd_delta_regs.v``
at 86.5% (678 of 784). The 1,537 toggle points that no test reaches fall
into a few groups:

* 394 in the match unit's second and third instruction push slots, which
  carry only the one-byte INSERT of a same-diagonal resume and its literal,
  and in the lane count of a literal push,
* 167 in the emit unit's COPY and INSERT header words, whose other bits the
  delta format holds constant or leaves unused,
* about 800 in the high bits of the 32-bit part lengths, of the record counts
  and of the anchor count, and in the unused status bits, none of which a
  test reaches (the bits of these groups that did toggle took random values
  from the random initial state and fell at reset),
* 100 in constant bits of the sketch's partial products,
* 30 in the HI capture of the counters, which stays zero because no counter
  reaches 2^32 in simulation.

Delta engine seed sweep
~~~~~~~~~~~~~~~~~~~~~~~

``make test`` and ``make coverage-delta`` start every delta test on seed 1.
``make sweep-delta`` runs the same tests on other seeds. It is defined in
``dv/delta/sweep.mk`` and is part of neither ``make test`` nor CI. In a
top-level test the seed (``+seed``) starts the bench's random generator,
which draws the bytes, sizes and edits of every part, the TKEEP patterns and
beat boundaries, the ready patterns of the two sinks and the points at which
resets and register writes land. The same seed gives Verilator's random
initial state (``+verilator+seed``). In the match unit bench the model builds
the byte pair of job n from seed × 1000 + n, and the seed also drives the
feed and ready draws.

By default the sweep runs seeds 2 to 20 (``DELTA_SWEEP_SEEDS``) of every
delta test in ``make test`` that depends on the seed (``DELTA_SWEEP_TESTS``).
These are the 52 top-level tests (23 data tests, 22 control tests, the four
performance tests and the three cover tests) and the 25 runs of the match
unit bench (its eight tests at the three rates, and ``match_rate``). A test
has the name of its verdict in ``make test``, for example ``delta_soak`` or
``match_basic.slow``, so the list follows the test lists of the make files
when tests are added. The performance tests keep their targets on every seed.
A seed on which sketch jobs fall below 7.5 input bytes per cycle, delta jobs
with 8 edits below 7.0, or ``match_rate`` above 1,314 cycles per 8 KiB job
fails its run.

Only ``delta_model_selftest`` is left out. Its generator starts from a fixed
state and the program takes no seed, so on any seed it would repeat the run
of ``make test``.

.. code-block:: sh

   make -j2 JOBS=2 sweep-delta
   make -j2 JOBS=2 sweep-delta DELTA_SWEEP_SEEDS="21 22" DELTA_SWEEP_TESTS="delta_soak match_basic.slow"

The two simulators are built one after the other, and then the runs go seed
by seed, so a sweep that is stopped early has covered every test on the same
seeds. A run named ``delta_soak_seed7`` leaves its verdict in
``results/delta_soak_seed7`` and its log in ``logs/`` under the build folder.
Each run has a wall-clock limit of 1,200 s (``DELTA_SWEEP_TIMEOUT``), and
``DELTA_SWEEP_ARGS`` passes more plusargs to the top-level runs. The target
prints the counts at the end. It fails when any run failed or left no
verdict, and when a name in ``DELTA_SWEEP_TESTS`` is not a delta test. A run
listed by its run name in the known-failures list counts as a known failure
and does not fail it.

The table gives each sweep as run with ``make -j2 JOBS=2 sweep-delta`` and
its seeds, from the exported sources of the commit given, with both
simulators already built. The wall times are from the shared 8-core machine
under a load of 13 to 18 from other work. Most runs take a few seconds.
``soak`` (36 to 98 s), ``dense_candidates`` (22 to 52 s) and ``overlap``
(up to 21 s) take the longest. The first sweep had 72 tests, because the
cover tests ``literal_end_slow_sink`` and ``backward_slow_sink`` came later.

.. list-table::
   :header-rows: 1
   :widths: 12 8 10 10 24 12 12

   * - Seeds
     - Tests
     - Runs
     - Passed
     - Failed
     - Commit
     - Wall time
   * - 2 to 11
     - 72
     - 720
     - 718
     - 2, ``flush_edges`` on seeds 6 and 8 (below)
     - da2eb41
     - 19.5 min
   * - 2 to 20
     - 74
     - 1,406
     - 1,406
     - 0
     - f47ee03
     - 31.3 min
   * - 21 to 36
     - 74
     - 1,184
     - 1,184
     - 0
     - f47ee03
     - 19.9 min
   * - 37 to 44
     - 74
     - 592
     - 592
     - 0
     - f47ee03
     - 11.6 min

At f47ee03 the sweeps passed 3,182 runs on seeds 2 to 44. The performance
tests measured these figures on those seeds (seed 1 is in the README):

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Figure
     - Seeds 2 to 44
   * - ``delta_perf_sketch``
     - sketch jobs of random 8 KiB chunks, input bytes per cycle (at least 7.5)
     - 8.000 on every seed
   * - ``delta_perf_delta``
     - delta jobs with 8 edits, input bytes per cycle (at least 7.0)
     - 7.609 to 7.641
   * - ``delta_perf_edits1``
     - delta jobs with 1% single-byte substitutions, input bytes per cycle
     - 7.373 to 7.468
   * - ``delta_substitution``
     - jobs of one substituted byte that give exactly 3 instructions
     - 16 of 16 on every seed
   * - ``match_rate``
     - match unit cycles per 8 KiB job with 8 edits (at most 1,314)
     - 1,117.7 to 1,137.6

The first sweep failed ``flush_edges`` on seeds 6 and 8. We ran both again
alone, and they failed in the same way. Both are faults of the test:

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 66

   * - Test
     - Seed
     - Job
     - Expected and seen
   * - ``flush_edges``
     - 6, 8
     - tag 1
     - 4,094 random literals, then the 4,096-byte base, so the first window
       of the base starts at target byte 4,094. The test expected INSERT of
       4,094 and COPY 0, 4,096 (4,101 delta bytes). The block sent 4,103
       bytes, the same delta and record as the model, which on seed 6 is
       INSERT of 4,096 and COPY 2, 4,094.

The test placed its window at target byte 4,094 but did not check that the
base anchor of that window (base position 15) kept its table entry. A copy of
the test that printed the model's anchors showed that on both seeds a later
base anchor had the same table index and took the entry, so the first
candidate lay past byte 4,096. The specification's rules then flush
4,096 literals first, which takes the first two bytes of the match, and the
backward compare stops at the cursor. The test now draws again until the
window's base anchor keeps its entry, as ``min_match`` does. On seed 1 every
window already kept its entry, so the test's run in ``make test`` is the same
as before. The fixed test passed alone on seeds 1 to 40
before it was committed at f47ee03, and the second sweep ran it with the
others.
