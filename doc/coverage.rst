Code coverage
=============

``make coverage`` measures how much of the RTL the tests exercise. It builds
the top-level testbench of both builds and the index engine bench with
Verilator's coverage counters, runs every top-level test and every index
test on seed 1, merges the counts with ``verilator_coverage`` and checks the
figures for the files under ``rtl/``. The same run counts the cover points of
the test plan. The target fails when a figure is under 90%, a cover point was
never reached, a test failed or an exclusion no longer holds.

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
each parameter set of a module, and each build and bench writes its own file.
We merge them, and a point counts as hit when any instance in any of the runs
reached it. Bench code gets no line or branch counters
(``dv/coverage/coverage.vlt``).

The index bench is in the run for one cover point, ``c_equal_retiring``, which
no top-level test reaches. In the run below it adds no line or branch that the
top-level tests miss.

Running it
----------

.. code-block:: sh

   make -j3 coverage
   make -j3 coverage COV_SEED=2 COV_JOBS=4

``-j3`` builds the three simulators side by side. The tests then run
``COV_JOBS`` at a time (default: every core). Everything goes to
``build/cov``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``report.txt``
     - test verdicts, figures per file, unit and total, exclusions, uncovered
       places, cover point counts and the verdict
   * - ``annotate/``
     - each RTL file with a point missed, annotated by ``verilator_coverage``
   * - ``rtl.info``
     - the RTL counts in lcov format, for ``genhtml``
   * - ``dat/``, ``logs/``
     - the counts and log of each test

``dv/coverage/coverage.py`` runs the tests through ``dv/bin/run_test.sh`` and
reads the merged file. With ``--no-run`` it reports again on the data already
in ``build/cov``. A test in the known-failures list may fail without failing
the target, but its counts are then missing from the figures.

The target passes when all of these hold:

* the line and branch figures of every unit (a folder of ``rtl/``) and of
  ``rtl/`` as a whole are at least 90% (``COV_MIN``),
* every cover point was reached at least once,
* every test passed and wrote its counts,
* every exclusion still finds its text on its line, removes at least one
  point, and none of the points it removes was reached.

Cover points
------------

The corner cases of the requirements, and the stress conditions that the
tests are meant to create, are cover properties in
``dv/coverage/sd_cover_points.sv``. That module is bound to ``sd_top`` in the
coverage build only. The cover properties of the bound unit checkers count as
well (``cover_*`` in the loop checker and ``c_*`` in the index checker).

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
       retired one, and a tag is in one chain only.
   * - ``sd_index_probe.v`` line 155, ``default`` item
     - ``state_q`` is reset to PROBE_FREE and only ever loaded with one of the
       six named states, so codes 6 and 7 never occur.
   * - ``sd_index_wb.v`` line 128, ``default`` item
     - ``state_q`` is reset to WB_FREE and only ever loaded with one of the
       five named states, so codes 5 to 7 never occur.

Results
-------

The figures below come from ``make -j3 coverage`` on seed 1: 37 top-level
tests on each build and 10 index bench tests, all passing. The three excluded
points are left out of the counts. A unit is a folder of ``rtl/``, so the
register block is part of ``record``. The run took seven minutes on a shared
8-core machine, about half of it to build the three simulators.

.. list-table::
   :header-rows: 1
   :widths: 24 19 12 19 12

   * - Unit
     - Lines hit/total
     - Lines
     - Branches hit/total
     - Branches
   * - common
     - 3/3
     - 100.0%
     - 11/11
     - 100.0%
   * - index
     - 127/127
     - 100.0%
     - 228/228
     - 100.0%
   * - ingress
     - 58/58
     - 100.0%
     - 112/112
     - 100.0%
   * - loop
     - 18/18
     - 100.0%
     - 40/40
     - 100.0%
   * - record
     - 135/136
     - 99.3%
     - 113/114
     - 99.1%
   * - sha
     - 96/96
     - 100.0%
     - 54/54
     - 100.0%
   * - staging
     - 79/79
     - 100.0%
     - 181/184
     - 98.4%
   * - all of ``rtl/``
     - 516/517
     - 99.8%
     - 739/743
     - 99.5%

Uncovered points
----------------

Every unit is above target. The points still missed are rare cases of the
abort path, and each has a unit bench test that reaches it. They need a
top-level test that lines up the same events.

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
   * - ``sd_record.v`` lines 458 and 464
     - A dropped node reaches the head of the order list in the cycle in
       which another record sends its last beat, so its tag is freed a cycle
       later.
     - Aborts of several streams while records of other streams are sent
       under ``m_axis_tready`` back-pressure, over several seeds. The record
       bench reaches it.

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
``index_errors``, ``free_empty`` and the sixteen register, counter,
interrupt, reset and abort tests. The other top-level tests
(``final_lengths``, ``second_pass`` and the performance tests) draw at random
too and can be added to ``SWEEP_TESTS``. Each test runs on both builds
(``SWEEP_BUILDS``) with the simulators of the top-level tests, which are
built one after the other. The runs go seed by seed, so a sweep that is
stopped early has covered every test on the same seeds. A run named
``top_gear_aborts_seed7`` runs ``aborts`` on the Gear build with seed 7 and
leaves its verdict in ``results/top_gear_aborts_seed7`` and its log in
``logs/`` under the build folder. The target prints the counts at the end
and fails when any run failed or left no verdict. A run listed in the
known-failures list counts as a known failure there and does not fail it.

Before release 1.0 we ran ``make -j2 JOBS=2 sweep`` on seeds 2 to 14, which
is 28 tests on both builds at 13 seeds, or 728 runs. All 728 passed. The
default seeds 15 to 20 were not run. With two simulations at a time the runs
took about 110 minutes on the shared 8-core machine. ``final_lengths`` and
``second_pass`` also passed on seeds 2 to 6 on both builds (20 runs).
