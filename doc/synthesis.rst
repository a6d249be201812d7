Synthesis
=========

Both blocks are synthesized whole for ASAP7 with the stock OpenROAD flow and
timed at the slow corner before placement. The two builds of ``sd_top`` and the
delta engine (``sd_delta``) are mapped from the same configuration, which reads
the RTL with the slang frontend and maps the RAM wrappers onto the PDK's
``fakeram`` and ``fakeregfile`` macros. Each netlist is then checked in
simulation, from an unknown state through reset in Icarus and under a
top-level test in Verilator.

Setup
-----

``make synth`` runs ``syn/synth.sh`` once per build, one after the other, for
the Rabin build, the Gear build and the delta engine. ``SD_BUILD`` names a
subset (``make synth SD_BUILD=gear``), and ``make synth-delta`` runs the delta
engine alone. The script expands the build's file list, defines
``SD_ASAP7_MACROS`` and the build macro, runs the flow up to the synthesized
netlist (``1_2_yosys.v``) and times that netlist with OpenSTA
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
Constraints), and ``rst_n`` is a false path into the reset synchronizer. A run
fails if the netlist is missing, if any of the worst slack, total negative
slack, cell, flop or macro lines cannot be read from the timing report, if the
report holds no path, or if the worst slack is negative. ``make synth`` runs
every build even after one has failed, and then fails. Each build's figures go
to ``summary_<build>_flat.txt`` in the build folder, together with the commit
of the sources.

``make pnr`` uses these netlists. After the unit layouts it runs ``make netlist
NETLIST_BUILD=rabin``, ``make netlist NETLIST_BUILD=gear`` and ``make
delta-netlist`` on the netlists that ``make synth`` wrote into the same build
folder (sections Netlist tests and Delta engine), and it fails if any of them
fails. It also fails if the commit in a build's summary has other RTL than
``HEAD``, and if a netlist test gives any verdict but PASS, so a test on the
known-failures list fails it too. ``make synth`` must therefore be run first,
on the same sources.

The flow flattens the design, so the whole-design run cannot say where the
cells sit. ``make synth-units`` therefore runs the same flow a second time with
``keep_hierarchy`` set on the nine units that the top instantiates, in
``sd_top`` or in ``sd_delta`` (``syn/keep_units.tcl``, sourced in the flow's
canonicalize step). Everything below a unit is flattened into it, as in the
whole run. Yosys ``stat`` is then
taken per module of that netlist and ``syn/units.py`` adds the cells, flops and
macros of each unit group. The run fails if a unit is missing or if the groups
do not add up to the whole netlist. Because no logic is optimized across a unit
boundary, this netlist is slightly larger than the flat one, and the tables of
units are meant for the share of each unit, not for the total.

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
     - Minutes
     - Peak memory
   * - Rabin
     - f13620d
     - +224.1 ps
     - 0
     - 457,929
     - 75,487
     - 20
     - 28
     - 1.9 GB
   * - Gear
     - f13620d
     - +210.1 ps
     - 0
     - 459,835
     - 75,821
     - 27
     - 26
     - 1.8 GB
   * - delta engine
     - f13620d
     - +185.9 ps
     - 0
     - 100,176
     - 12,737
     - 32
     - 6
     - 0.55 GB

Figures are from one ``make synth`` at commit f13620d, which passed in 61
minutes on a machine shared with two layout runs. Cells include the macros. No
path fails in any build. Minutes are those that ``syn/synth.sh`` writes to the
summary. Peak memory is the resident size of the largest process (Yosys),
sampled every 10 seconds, and ``/usr/bin/time`` around the whole ``make
synth`` gives the same 1.9 GB for its largest process.

The ``sd_top`` sources of release 1.0 (commit e7f0f2d) gave +230.4 ps and
458,927 cells in the Rabin build and +183.7 ps and 456,803 cells in the Gear
build, with the same flops and macros as above. Since then the index queues a
bucket write for W when its AW is loaded, and its idle bit is reset to 1. The
flop counts are unchanged, and the cell counts moved by -998 (Rabin) and
+3,032 (Gear).

In both builds the worst path starts at the stream register of the first
staging stage (``u_staging.s1_stream_q``) and ends at a write data pin of a ring
RAM (``wd_in``). It arrives at 1465 ps (Rabin) and 1479 ps (Gear) of the 1689 ps
left after the macro's setup time. The stream register fans out through a chain
of twelve buffers to the sixteen rings, and the last gate drives sixteen macro
pins. At e7f0f2d the Gear build's worst path ran inside dispatch instead, from
the held tag flags (``u_staging.u_dispatch.held_tags_q``) to the token return
register (``tok_return_q``), with +183.7 ps. That path is unchanged in the RTL,
and in the new netlist it has at least the build's +210.1 ps. ABC maps the
whole netlist afresh, so a change in the index can move paths elsewhere.

The index's path from RLAST back to the AR register (a read ID returned at
RLAST is taken by the next read in the same cycle) is timed in both netlists,
so it has at least the worst slack of its build.

Cells per unit
--------------

The table gives the cells (macros included), flops and RAM macros of each unit
group of ``sd_top``, from ``make synth-units``. Both builds have the RTL of
release 1.0, and the units were not counted again after the index changes of
section Results. The Rabin columns were run at commit e7f0f2d and the Gear
columns at commit 0bfeee4, which adds the delta engine and two macro sizes to
the one-port RAM wrapper that no RAM of ``sd_top`` uses. Staging and dispatch include the block builder and
the tag pool, the loop includes its byte steps, and registers include the
counters.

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
     - 13,179
     - 2,225
     - 1
   * - issue and context
     - 12,705
     - 2,650
     - 1
     - 12,249
     - 2,515
     - 0
   * - loop
     - 8,565
     - 2,224
     - 0
     - 10,596
     - 2,586
     - 8
   * - staging and dispatch
     - 84,633
     - 10,962
     - 16
     - 84,090
     - 10,962
     - 16
   * - SHA-256 bank
     - 165,783
     - 27,798
     - 0
     - 165,223
     - 27,798
     - 0
   * - index
     - 130,775
     - 21,526
     - 0
     - 129,672
     - 21,526
     - 0
   * - record
     - 48,093
     - 7,044
     - 2
     - 48,093
     - 7,044
     - 2
   * - registers
     - 6,930
     - 1,359
     - 0
     - 7,380
     - 1,475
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
     - 470,489
     - 76,133
     - 27

The hierarchy-kept netlists have 2.6% (Rabin) and 3.0% (Gear) more cells than
the flat ones of release 1.0 (section Results), and about 300 more flops, because constants
and unused outputs are no longer propagated across unit boundaries and equal
logic in two units is no longer merged. The SHA-256 bank is the largest unit,
with over a third of the cells and flops, and the staging and dispatch unit
holds all sixteen ring macros. The builds differ in the loop, which holds the
eight Gear table copies in the Gear build, in the context, which holds the Rabin
history macro in the Rabin build, and in the registers, which have the write
path of the Gear table in the Gear build. The ingress, staging and dispatch,
SHA-256 bank, index and record units have the same RTL and the same flops in
both builds, and yet their cell counts differ by up to 0.8% (1,103 cells in the
index). We have not traced that spread to a cause in the flow, so a unit's count
should not be read more finely than that. Each run took 30 to 50 minutes. The
Gear run took 38 minutes and peaked at 4.3 GB, in the ``stat`` step that reads
the netlist back into Yosys.

In the Gear build the units netlist has 13,686 more cells and 312 more flops
than the flat one of release 1.0. Matched by name against a flat netlist of the
same sources, 262 of the extra flops are the record unit's registered digest and
tag (``digest_data_q`` and ``digest_tag_q``). They load the SHA-256 bank's
output under the same condition as the registers of the index's match stage
(``digest_a_q`` and ``tag_a_q``), and the flat run keeps only the index's copy,
which then also writes the record unit's digest RAM. The other 50 are a few bits
each in the record, context, issue, register, loop and index units. The extra
gates are spread over every cell type, because ABC maps each unit on its own.

Netlist tests
-------------

``make netlist`` runs two tests on the netlist of ``make synth`` (the Rabin
build unless ``NETLIST_BUILD=gear``, and ``NETLIST`` can name another netlist
file): the reset check ``make netlist-x`` and the top-level test on the whole
netlist, ``make netlist-test NETLIST_CELLS=liberty``. ``make pnr`` runs it
for both builds. The RAM macros are simulated with our own models of the
macros in ``dv/netlist``. The macro models follow the Liberty pins of each macro and the behaviour of the RTL's own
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
Verilator writes it as 256 C++ files of 1.8 million lines in all, 76 of them
over 10,000 lines (the Rabin build of f13620d). When the whole Rabin netlist of
commit 4268c66 was built by ``make netlist-test`` with the ``-O2`` of the RTL
builds, g++ had finished none of its four compilation units after 17 minutes,
nor at ``-O1`` after 20 minutes. A single file takes 65 seconds at ``-O1`` and
six seconds at ``-O0``, so the netlist build adds ``-CFLAGS -O0`` (``NETLIST_VFLAGS``), which only slows the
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

The table gives the runs of ``make netlist NETLIST_BUILD=rabin`` and ``make
netlist NETLIST_BUILD=gear`` on the netlists of ``make synth`` at commit
f13620d (section Results), with seed 1.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Outcome
     - Compile
     - Run
   * - ``make netlist-x``
     - Rabin, f13620d
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 0.9 min, 5.2 GB
     - 3.3 min, 1.8 GB
   * - ``make netlist-test NETLIST_CELLS=liberty``
     - Rabin, f13620d
     - pass, 83 chunks (61 new, 22 duplicate) in 278,645 cycles
     - 2.6 min, 5.9 GB for the Liberty netlist, then 6.5 min in Verilator at
       6.1 GB and 3.6 min in g++
     - 7.5 min, 37 MB
   * - ``make netlist-x``
     - Gear, f13620d
     - pass, no X or Z in 600 cycles (9 of the 10 outputs were X before reset)
     - 1.0 min, 5.2 GB
     - 3.8 min, 1.8 GB
   * - ``make netlist-test NETLIST_CELLS=liberty``
     - Gear, f13620d
     - pass, 92 chunks (74 new, 18 duplicate) in 272,492 cycles
     - 3.2 min, 5.9 GB for the Liberty netlist, then 7.0 min in Verilator and
       3.5 min in g++, 6.0 GB
     - 14.5 min, 38 MB

Compile figures are wall time and peak resident memory from ``/usr/bin/time``,
on a machine shared with two layout runs, so wall times depend on the load of
the machine. The peak memory of the Verilator build is Verilator's own,
which stays resident while g++ runs two compile jobs of up to 1.9 GB each. In
the Rabin build that left the machine with 1.5 GB free beside two layout runs
in detailed routing, so we stopped Verilator once its C++ was written and
finished g++ with ``make`` in the Verilator output folder, which frees
Verilator's share. The test was then run with ``make netlist-test
NETLIST_CELLS=liberty NETLIST_BUILD=rabin``, which found the simulator up to
date. The Gear build ran through ``make netlist`` unchanged. The netlists ran
at about 620 (Rabin) and 310 (Gear) cycles per second.

Every record of the test is checked against the reference model, so a pass
means the netlist cut, hashed and resolved every chunk as the specification
requires. On the RTL of f13620d the same test and seed give the same 83 chunks
in the same 278,645 cycles (``make top_rabin_single_random``, 14 seconds). The
Gear test was not run on the RTL at this commit. At release 1.0 the counts were
84 chunks in 274,003 cycles for Rabin (e7f0f2d) and 92 chunks in 272,491 cycles
for Gear (0bfeee4). The testbench and the index RTL have both changed since.

Two earlier runs explain the choice of simulator. With the platform's cell
models, Verilator was still elaborating the whole Rabin netlist of commit
4268c66 after 38 minutes (30 minutes of CPU time) at 4.9 GB, and the build was
stopped. The unit harnesses below were run at the same commit. The ``sd_loop``
netlist came from ``make synth-units``, and the ``sd_record`` netlist of that
commit could not be used because it lacks the ``rec_evt_abort_stream`` port of
the current RTL.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Outcome
     - Compile
     - Run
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

The delta engine is synthesized as a block of its own with the same flow,
config and SDC, by ``make synth`` after the two builds of ``sd_top`` or alone by
``make synth-delta`` (``make synth-units-delta`` keeps its units apart). Its RAMs map to 32 macros: eight ``fakeram7_256x256`` for the 64 KiB
base buffer, eight ``fakeregfile_128x64`` for the 8 KiB target window and
sixteen ``fakeram7_256x34`` for the anchor table.

At commit f13620d the whole engine meets 575 MHz at the slow corner before
placement with +185.9 ps of worst slack and no negative slack, at 100,176
cells, 12,737 flops and 32 macros (``make synth``, section Results). Its worst
path runs from the clear flag of the anchor table (``u_table.tbl_clearing``)
to the write enable (``we_in``) of its first bank macro and arrives at 1503 ps
of the 1689 ps left after the macro's setup time. At commit 12fad7e the engine
had +183.8 ps and 99,828 cells. The only change to its RTL since
then is one flop in the anchor table, which opens the input port a cycle after
the table clear. The units, kept apart (``make synth-units-delta``), were
counted at commit b0420d4 and are listed below.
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
   * - whole engine at f13620d (``make synth``)
     - 100,176
     - 12,737
     - 32

No unit is above the 40,000 cells of a layout run. The engine as a whole is
well above the 60,000 cells that its plan expected. Most of the difference is
in two places. The anchor unit holds eight copies of the 256-word hash table
as logic, one per byte lane, and the sketch holds twelve 32-bit constant
multipliers. Since b0420d4 only the register file (its setup decode is reset
again) and the anchor table flop above have changed, and the units were not
counted again after those changes.

Netlist simulation
~~~~~~~~~~~~~~~~~~

The delta engine's netlist is checked in the same two ways as that of
``sd_top`` (section Netlist tests), on the netlist that ``make synth`` or
``make synth-delta`` writes (``DELTA_NETLIST`` can name another file). The RAM macros are simulated with
our models in ``dv/netlist``, which cover the base buffer's
``fakeram7_256x256``, the anchor table's ``fakeram7_256x34`` and the target
window's ``fakeregfile_128x64``.

``make delta-netlist-x`` runs the netlist in Icarus with the platform's cell
models, with every net and cell state unknown at the start. Its bench in
``dv/delta/netlist`` holds every input quiet, drives ``rst_n`` from unknown to
low for eight cycles and releases it. From three cycles after the release it
samples six control outputs at every falling clock edge for 600 cycles, which
covers the 256-cycle clear of the anchor table, and fails on any X or Z:
``s_axis_tready``, ``m_axis_delta_tvalid``, ``m_axis_result_tvalid``,
``pready``, ``pslverr`` and ``irq``.

``make delta-netlist-test`` flattens the netlist into the Liberty cell
functions with ``dv/netlist/liberty_cells.tcl``, to avoid the Verilator race in
the platform's flop models, and runs the delta top-level testbench on it in
Verilator without the bound checkers of ``dv/delta/sva``. The testbench needs
no change for this, because it reads only the ports of ``sd_delta``.
``DELTA_NETLIST_TEST`` names the test (``identical`` unless set) and
``DELTA_SEED`` its seed, and the netlist starts from random state as in the RTL
tests. The test is named ``netlist_delta_liberty_<test>``, and its simulator is
built in ``netlist_delta_liberty`` in the build folder with the C++ at ``-O0``,
as for ``sd_top``. ``DELTA_NETLIST_VMEM`` caps the virtual memory of Icarus,
Yosys and Verilator (6,000,000 KiB unless set), and ``make delta-netlist`` runs
the reset check and then the default test. ``make pnr`` runs ``make
delta-netlist`` after the netlist tests of ``sd_top``.

The table gives the run of ``make delta-netlist`` on the netlist of ``make
synth`` at commit f13620d, with seed 1. It passed in 4.2 minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Outcome
     - Compile
     - Run
   * - ``make delta-netlist-x``
     - pass, no X or Z in 600 cycles (5 of the 6 outputs were X before reset)
     - 12 s, 1.1 GB
     - 30 s, 0.4 GB
   * - ``make delta-netlist-test``
     - pass, 17 records and 17 deltas (46,743 delta bytes) in 84,748 cycles
     - 36 s, 1.3 GB for the Liberty netlist, then 2.5 min, 1.3 GB in Verilator
     - 24 s, 14 MB

The records, deltas and cycles of ``identical`` are the same as on the netlist
of commit 1a3a743 below.

An earlier run covered every data, register and reset test on the netlist.

Its netlist is that of commit 1a3a743, whose delta RTL is that of
12fad7e. Commits 1a3a743, 0282b9f and 9ef9ba7 were made in a checkout whose
history was not kept, and their netlist scripts and bench top were committed
again in 2fc4bc5 and 43481ca, with the same delta RTL. Its synthesis gave the same 99,828 cells and +183.8
ps as at 12fad7e and took 7.6 minutes at 0.55 GB. Every test ran with seed 1 on the bench top that
was committed as 0282b9f, except ``identical``, ``edited``, ``backpressure``,
``overlap``, ``sizes``, ``delta_limit`` and ``anchor_lanes``, which ran on that
of 9ef9ba7. The two differ only in how the cover tests are called.

.. list-table::
   :header-rows: 1

   * - Run
     - Outcome
     - Compile
     - Run
   * - ``make delta-netlist-x``
     - pass, no X or Z in 600 cycles (5 of the 6 outputs were X before reset)
     - 16 s, 1.1 GB
     - 46 s, 0.4 GB
   * - ``make delta-netlist-test``
     - pass, 17 records and 17 deltas in 84,748 cycles
     - 47 s, 1.3 GB for the Liberty netlist, then 4.9 and 3.9 min (one build per testbench), 1.7 GB in Verilator
     - 37 s, 15 MB
   * - ``make delta-netlist-test DELTA_NETLIST_TEST=edited``
     - pass, 50 records and 50 deltas in 251,699 cycles
     - as above
     - 94 s, 16 MB
   * - ``make delta-netlist-test DELTA_NETLIST_TEST=backpressure``
     - pass, 160 records and 155 deltas in 294,768 cycles
     - as above
     - 130 s, 15 MB
   * - ``make delta-netlist-test DELTA_NETLIST_TEST=soak``
     - pass, 960 records and 870 deltas in 2,089,204 cycles
     - as above
     - 23.1 min, 16 MB
   * - ``make delta-netlist-test DELTA_NETLIST_TEST=dense_candidates``
     - pass, 96 records and 85 deltas in 1,939,318 cycles
     - as above
     - 14.8 min, 25 MB
   * - the other 18 data tests
     - pass
     - as above
     - 4 s to 2.5 min each, at most 17 MB
   * - the 19 register, reset and error tests
     - pass
     - as above
     - 1 to 47 s each, at most 17 MB

In every test the records, deltas, delta bytes and cycles are exactly those of
the same test and seed on the RTL, so the netlist stays in step with the RTL
through resets under traffic, backpressure and the anchor table clear. The
netlist ran at 1,500 to 3,300 cycles per second, depending on the load of the
machine, where the RTL without bound checkers runs at about 40,000. The four
performance tests and the cover tests were not run on the netlist. Compile
figures are wall time and peak resident memory from ``/usr/bin/time``, on a
machine shared with two layout runs.
