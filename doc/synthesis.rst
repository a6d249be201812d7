Synthesis
=========

The block is synthesized whole for ASAP7 with the stock OpenROAD flow and timed
at the slow corner before placement. Both builds are mapped from the same
configuration, which reads the RTL with the slang frontend and maps the RAM
wrappers onto the PDK's ``fakeram`` and ``fakeregfile`` macros. The netlist is
then checked in simulation, from an unknown state through reset in Icarus and
under a top-level test in Verilator.

Setup
-----

``make synth`` runs ``syn/synth.sh`` once per build, one build after the other
(``make synth SD_BUILD=gear`` runs one). The script expands the build's file
list, defines ``SD_ASAP7_MACROS`` and the build macro, runs the flow up to the
synthesized netlist (``1_2_yosys.v``) and times that netlist with OpenSTA
(``syn/sta.tcl``). The settings that matter are:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - clock
     - one clock, 1739 ps (575 MHz)
   * - input and output delay
     - maximum 20% of the period, minimum 0
   * - corner
     - slow (``RVT_SS`` Liberty), macros from their own Liberty files
   * - operators
     - ``SYNTH_ARGS = -noabc`` with the flow's Kogge-Stone adder map
   * - checks
     - setup on data pins only, ideal clock, no wire load

The reset tree is not built before placement, so recovery and removal checks on
the asynchronous reset pins are left to the layout runs (Layout, section
Constraints), and ``rst_n`` is a false path into the reset synchronizer. The
run fails if the netlist is missing, if any of the worst slack, total negative
slack, cell, flop or macro lines cannot be read from the timing report, if the
report holds no path, or if the worst slack is negative. Its figures go to
``summary_<build>_flat.txt`` in the build folder, together with the commit of
the sources.

The flow flattens the design, so the whole-design run cannot say where the
cells sit. ``make synth-units`` therefore runs the same flow a second time with
``keep_hierarchy`` set on the nine units that ``sd_top`` instantiates
(``syn/keep_units.tcl``, sourced in the flow's canonicalize step). Everything
below a unit is flattened into it, as in the whole run. Yosys ``stat`` is then
taken per module of that netlist and ``syn/units.py`` adds the cells, flops and
macros of each unit group. The run fails if a unit is missing or if the groups
do not add up to the whole netlist. Because no logic is optimized across a unit
boundary, this netlist is slightly larger than the flat one, and the table below
is meant for the share of each unit, not for the total.

Results
-------

.. list-table::
   :header-rows: 1

   * - Build
     - Commit
     - Worst slack
     - Total negative slack
     - Cells
     - Flops
     - Macros
   * - Rabin
     - e7f0f2d
     - +230.4 ps
     - 0
     - 458,927
     - 75,487
     - 20
   * - Gear
     - e7f0f2d
     - +183.7 ps
     - 0
     - 456,803
     - 75,821
     - 27

Figures are from ``make synth``. Cells include the macros. No path fails in
either build. The sources of commit e7f0f2d are those of release 1.0. On a
machine shared with two layout runs the Rabin run took 121 minutes and the
Gear run 64 minutes, nearly all of it in ABC mapping, and each peaked at 1.9
GB of memory. Before the index read ID pool and the record locator RAM (commit
4268c66) the figures were +233.8 ps and 457,300 cells for Rabin, and +113.1 ps
and 454,314 cells for Gear.

In the Rabin build the worst path starts at the stream register of the first
staging stage (``u_staging.s1_stream_q``) and ends at a write data pin of a ring
RAM (``wd_in``). It arrives at 1459 ps of the 1689 ps left after the macro's
setup time. The stream register fans out through a chain of eleven buffers to
the sixteen rings, and the last gate drives sixteen macro pins.

In the Gear build the worst path runs inside dispatch, from the held tag flags
(``u_staging.u_dispatch.held_tags_q``) to the token return register
(``tok_return_q``), and arrives at 1521 ps of the 1705 ps available. At commit
4268c66 the Gear build's worst path ran from the issue stage's stream register
through the 64-bit Gear add into the hash register after loop stage 1, with
+113.1 ps. That path is unchanged in the RTL and now has more slack than the
dispatch path, because ABC maps the whole netlist afresh.

The index's path from RLAST back to the AR register (a read ID returned at
RLAST is taken by the next read in the same cycle) is timed in both netlists,
so it has at least the worst slack of its build.

Cells per unit
--------------

The table gives the cells (macros included), flops and RAM macros of each unit
group, from ``make synth-units``. The Rabin columns are from the release sources
(commit e7f0f2d), and the Gear columns from commit 4268c66, before the index
read ID pool and the record locator RAM, which moved about 25,000 cells into
the index and 23,000 out of the record unit in the Rabin build. Staging and
dispatch include the block builder and the tag pool, the loop includes its
byte steps, and registers include the counters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rabin cells
     - Rabin flops
     - Rabin macros
     - Gear cells
     - Gear flops
     - Gear macros
   * - ingress
     - 13,199
     - 2,225
     - 1
     - 13,184
     - 2,225
     - 1
   * - issue and context
     - 12,705
     - 2,650
     - 1
     - 12,284
     - 2,515
     - 0
   * - loop
     - 8,565
     - 2,224
     - 0
     - 10,161
     - 2,586
     - 8
   * - staging and dispatch
     - 84,633
     - 10,962
     - 16
     - 84,315
     - 10,962
     - 16
   * - SHA-256 bank
     - 165,783
     - 27,798
     - 0
     - 164,556
     - 27,798
     - 0
   * - index
     - 130,775
     - 21,526
     - 0
     - 106,043
     - 17,705
     - 0
   * - record
     - 48,093
     - 7,044
     - 2
     - 70,873
     - 11,135
     - 1
   * - registers
     - 6,930
     - 1,359
     - 0
     - 7,071
     - 1,426
     - 0
   * - top level and reset synchronizer
     - 7
     - 2
     - 0
     - 7
     - 2
     - 0
   * - total
     - 470,690
     - 75,790
     - 20
     - 468,494
     - 76,354
     - 26

The hierarchy-kept netlists have 2.6% (Rabin) and 3.1% (Gear) more cells than
the flat ones of the same sources, and about 300 more flops, because constants
and unused outputs are no longer propagated across unit boundaries. The SHA-256
bank is the largest unit, with over a third of the cells and flops, and the
staging and dispatch unit holds all sixteen ring macros. The builds differ in
the loop, which holds the eight Gear table copies in the Gear build, in the
context, which holds the Rabin history macro in the Rabin build, and in the
registers, which have the write path of the Gear table in the Gear build. Each
run took 30 to 50 minutes.

Netlist tests
-------------

``make netlist`` runs two tests on the netlist of ``make synth`` (the Rabin
build unless ``NETLIST_BUILD=gear``, and ``NETLIST`` can name another netlist
file): the reset check ``make netlist-x`` and the top-level test on the whole
netlist, ``make netlist-test NETLIST_CELLS=liberty``. The RAM macros are
simulated with our own models of the four macros in ``dv/netlist``. The macro
models follow the Liberty pins of each macro and the behaviour of the RTL's own
RAM models: read data holds while the macro is not enabled, is undefined after
a write and, in the 1R1W register file, is undefined when the row being read is
written in the same cycle. An unknown enable or address gives unknown read data
and spoils every row it may have written.

``make netlist-x`` starts the netlist in Icarus with the platform's cell models
(``*RVT*.v`` and ``empty.v`` from the ASAP7 standard cell folder of the flow),
with every net and cell state unknown and no random initial values. The bench
holds every input quiet (valid and ready low, data zero, no APB select), drives
``rst_n`` from unknown to low for eight cycles and releases it. Starting three
cycles after the release, when the synchronized reset has risen, it samples ten
control outputs
at every falling clock edge for 600 cycles and fails on any X or Z:
``s_axis_tready``, ``m_axis_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready``, ``pready``, ``pslverr``
and ``irq``.

``make netlist-test`` compiles the top-level testbench and the reference
model in Verilator against the whole netlist instead of ``rtl/`` and runs one
test (``single_random`` unless ``NETLIST_TEST`` names another). The bound
checkers of ``dv/sva`` are left out, because they bind to RTL modules that the
netlist no longer has. The define ``SD_NETLIST`` removes the probe of the
performance tests, which reads signals inside the SHA-256 bank, so a
performance test fails at once on a netlist. The netlist starts from random
state (``--x-initial unique`` and ``+verilator+rand+reset+2``), as the RTL
tests do.

Verilator 5.052 cannot run the platform's flop models correctly. They are
built on sequential UDP tables (``altos_dff`` and its relatives), and Verilator
turns every row of such a table into a blocking assignment in one block that
runs on the clock edge. The rows of all flops on that clock are merged and
ordered freely, so a flop whose input comes from another flop, directly or
through gates, can read that flop's new output instead of the old one. A
four-flop bench, run by hand and not kept in the repository, shows it. With
the check at the falling edge, Icarus has no mismatch in 200 cycles, while in
Verilator the ``DFFASRHQNx1`` at the end of the chain takes the new output of
the ``DFFHQx4`` before it in 55 of them.
Whether a given pair races depends on the order Verilator picks, which is why
the loop netlist leaves the RTL's path within a few beats in Verilator and not
in Icarus. We found no Verilator option that changes this.

With ``NETLIST_CELLS=liberty`` the netlist is therefore simulated with cell
functions taken from the Liberty instead of the cell models. Yosys reads the
slow-corner RVT Liberty files that static timing also reads, reads the netlist
with the RAM macros as black boxes, flattens every cell into its function and
writes one plain module, in which each flop is an ``always`` block with
nonblocking assignments (``dv/netlist/liberty_cells.tcl``). The macros are
still simulated with our models. This checks the logic of the synthesized
netlist but not the cell models themselves, and timing is ignored in both
cases. The test is named with ``_liberty`` after the build
(``netlist_rabin_liberty_single_random``), and its build goes to a folder of
the same suffix.

The flat netlist of the whole block has over a million one-bit variables, and
Verilator writes it as about 160 C++ files of functions with 10,000 to 20,000
lines each. When the whole Rabin netlist of commit 4268c66 was built by
``make netlist-test`` with the ``-O2`` of the RTL builds, g++ had finished
none of its four compilation units after 17 minutes, nor at ``-O1`` after 20
minutes. A single file takes 65 seconds at ``-O1`` and six seconds at ``-O0``, so the
netlist build adds ``-CFLAGS -O0`` (``NETLIST_VFLAGS``), which only slows the
simulation. ``NETLIST_VMEM`` caps the virtual memory of Yosys and Verilator
(10,000,000 KiB unless set), so a build that outgrows its share of the machine
fails instead of crowding other jobs. With the platform's cell models the whole
netlist is not usable in Verilator, because of the race above and because its
build did not finish (see Outcome).

To narrow a failure down, ``make netlist-unit`` takes one unit (``NETLIST_UNIT``,
``sd_loop`` by default) from the netlist of ``make synth-units``, puts it in
place of that unit's RTL and runs the same test with the rest of the block and
every other bound checker in RTL. It takes ``NETLIST_CELLS=liberty`` in the same
way, and the test is then named with ``_liberty`` after the unit
(``netlist_rabin_sd_loop_liberty_single_random``).

Outcome
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Outcome
     - Compile
     - Run
   * - ``make netlist-x``
     - Rabin, e7f0f2d
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 1.2 min, 5.2 GB
     - 4.6 min, 1.8 GB
   * - ``make netlist-x``
     - Gear, e7f0f2d
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 1.2 min, 5.2 GB
     - 4.3 min, 1.8 GB
   * - ``make netlist-test NETLIST_CELLS=liberty``
     - Rabin, e7f0f2d
     - pass, 84 chunks (66 new, 18 duplicate) in 274,003 cycles
     - 4.7 min, 5.9 GB for the Liberty netlist, then 8.1 min in Verilator and 5.5 min in g++, 5.7 GB
     - 23.8 min, 36 MB
   * - ``make netlist-test NETLIST_CELLS=liberty``
     - Gear, e7f0f2d
     - not run, stopped in Verilator after 47 minutes at 5.7 GB, before any
       C++ was written, to keep memory for two layout runs in detailed
       routing
     - 6.5 min, 5.8 GB for the Liberty netlist, Verilator not finished
     -
   * - ``make netlist-test NETLIST_CELLS=liberty``
     - Rabin, 4268c66
     - pass, 84 chunks (66 new, 18 duplicate) in 274,003 cycles
     - 4.5 min, 5.8 GB for the Liberty netlist, then 13.0 min, 6.0 GB
     - 24.8 min, 35 MB
   * - ``make netlist-x``
     - Rabin, 4268c66
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 1.2 min, 5.2 GB
     - 3.9 min, 1.8 GB
   * - ``make netlist-x``
     - Gear, 4268c66
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 1.3 min, 5.1 GB
     - 4.7 min, 1.8 GB
   * - ``make netlist-test``
     - Rabin, 4268c66
     - not run, Verilator stopped after 38 minutes
     - more than 38 min, 4.9 GB
     -
   * - ``make netlist-unit``
     - Rabin, 4268c66, ``sd_loop``
     - fails, see below
     - 8.5 min, 0.9 GB
     - fails at cycle 341
   * - ``make netlist-unit NETLIST_CELLS=liberty``
     - Rabin, 4268c66, ``sd_loop``
     - pass, 84 chunks (66 new, 18 duplicate) in 274,003 cycles
     - 2.2 min, 0.7 GB
     - 17 s
   * - ``make netlist-unit NETLIST_CELLS=liberty``
     - Rabin, 4268c66, ``sd_index``
     - pass, 84 chunks (66 new, 18 duplicate) in 274,003 cycles
     - 9.0 min, 1.4 GB
     - 67 s
   * - ``make netlist-unit NETLIST_CELLS=liberty``
     - Rabin, 4268c66, ``sd_record``
     - not run, the netlist lacks the ``rec_evt_abort_stream`` port of the current RTL
     - stopped at elaboration
     -

The commit is that of the synthesized sources. Compile figures are wall time
and peak resident memory from ``/usr/bin/time``, on a machine shared with two
layout runs and other builds, so wall times are long. The whole-netlist
Verilator build of commit 4268c66 spent 83 s elaborating, 354 s converting and
295 s in g++ at ``-O0``. Its peak memory is Verilator's, which holds its model
while g++ runs. For commit e7f0f2d the build was stopped in g++ when the
machine ran short of memory, and g++ was finished with ``make`` in the
Verilator output folder, which frees Verilator's share. The figures are read
from the file times and ``ps`` for that run. With the platform's cell models,
Verilator was still elaborating the netlist of commit 4268c66 after 38 minutes
(30 minutes of CPU time) at 4.9 GB, and the build was stopped.

The whole netlist of commit 4268c66 cannot run the current testbench, because
its RTL predates the value of the ID register and the bring-up check fails on
it. Its test was run from a copy of the sources of that commit, with the
current ``dv/netlist`` and with the probe of the performance tests left out
under ``SD_NETLIST`` as in the current testbench. It ran ``single_random`` with
seed 1 at about 180 cycles per second. On the RTL of commit e7f0f2d, the same
test and seed pass with the same 84 chunks in the same 274,003 cycles, in 22
seconds or about 12,600 cycles per second (``make top_rabin_single_random``),
and so does the Rabin netlist of that commit with the current testbench. The
Gear netlist of commit e7f0f2d has been through the reset check only.

The ``sd_loop`` harness fails. In cycle 341, within the first beats of the
test, the staging checker reports that the stream's write pointer passed its
reservation. We traced the cause to the simulator, not the design. A
random-stimulus comparison of the loop netlist against the loop RTL, run by
hand with both in one bench, differs from the first beats in Verilator 5.052,
while in Icarus the same bench and netlist stay in step with the RTL over 3,000
cycles (1,478 beats and 236 cuts). The cause is the UDP race described above.
The test is listed in the known failures. With the Liberty cell functions the
same unit netlist passes the same test, and seeds 2 and 3 pass as well.

Delta engine
------------

The delta engine is synthesized on its own with the same flow, config and SDC
(``make synth-delta``, and ``make synth-units-delta`` with its units kept
apart). Its RAMs map to 32 macros: eight ``fakeram7_256x256`` for the 64 KiB
base buffer, eight ``fakeregfile_128x64`` for the 8 KiB target window and
sixteen ``fakeram7_256x34`` for the anchor table.

At commit 12fad7e, whose RTL is the current one, the whole engine meets 575
MHz at the slow corner before placement with 183.8 ps of worst slack and no
negative slack (``make synth-delta``). The units, kept apart (``make
synth-units-delta``), were counted at commit b0420d4 and are listed below.
Keeping them apart stops some optimization across their ports, so the sum is a
little above the flat count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
   * - ingress
     - 3,081
     - 574
     - 0
   * - anchor
     - 23,387
     - 2,180
     - 0
   * - sketch
     - 22,618
     - 2,251
     - 0
   * - anchor table
     - 10,826
     - 1,714
     - 16
   * - store
     - 9,814
     - 589
     - 16
   * - match
     - 15,676
     - 2,504
     - 0
   * - emit
     - 4,110
     - 563
     - 0
   * - result
     - 9,409
     - 1,830
     - 0
   * - registers
     - 4,029
     - 674
     - 0
   * - top level and reset synchronizer
     - 9
     - 2
     - 0
   * - total (units kept apart)
     - 102,959
     - 12,881
     - 32
   * - whole engine at b0420d4 (``make synth-delta``)
     - 100,219
     - 12,738
     - 32
   * - whole engine at 12fad7e (``make synth-delta``)
     - 99,828
     - 12,736
     - 32

No unit is above the 40,000 cells of a layout run. The engine as a whole is
well above the 60,000 cells that its plan expected. Most of the difference is
in two places. The anchor unit holds eight copies of the 256-word hash table
as logic, one per byte lane, and the sketch holds twelve 32-bit constant
multipliers. Between b0420d4 and 12fad7e only the register file changed (its
setup decode is reset again), and the units were not counted again after that
change.
