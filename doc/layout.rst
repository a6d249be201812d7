Layout
======

Both blocks are laid out with the stock OpenROAD flow on ASAP7, at 575 MHz
(1739 ps) on one clock, and signed off at the slow (WC) and fast (BC) corners.
Whole, the Rabin build of Stord-CDC synthesizes to 457,929 cells and the delta
engine to 100,176 (``make synth`` at f13620d), far past the limit of 40,000
cells for one run. We therefore lay both out unit by unit, and where a unit of
Stord-CDC is still too large, at reduced sizes. ``make pnr`` runs every unit of
the partition below one after the other, with one config and one SDC, checks
every run, and then runs the netlist tests of both blocks on the netlists of
``make synth`` (Synthesis). It fails when any run or test fails.

Partition
---------

Each run has one top module. Most runs lay out a unit of the RTL unchanged.
The front end is a small harness under ``syn/pnr`` that wires the reset
synchronizer, ingress, issue scheduler and context table exactly as
``sd_top`` does, so the paths between them are timed as in the block.
Four sub-modules of the index are laid out in harnesses as well (see Index
harnesses below), and the ``staging`` run reads a stand-in in place of the
block builder (see Staging without the builder).

The sizes of the block (streams, engines, slots, tags, index entries) are
localparams in the size include, not module parameters. A reduced run
therefore gets its own copy of that include with the listed values changed,
placed ahead of ``rtl/include``, and the RTL itself is read unchanged. For
example the ``sha_bank`` run builds the bank with one engine and its two
interleaved slots instead of eight engines and sixteen slots. An engine with
its two slots is the piece that the bank repeats, and at two engines and four
slots (40,522 cells) the run needed 14.1 GB in detailed routing and did not
finish. A reduced run is a layout of the same logic at fewer copies and is not
a configuration of the product.

The cell counts are those of the flow's own synthesis of each top module, read
from its ``synth_stat`` report (``syn/pnr/run.sh -s``, the synthesis step of
``make pnr``). Every count is that of the release sources except that of
``loop_rabin``, which was taken at 4268c66 with the same loop RTL.
Full-size counts of units that exceed the run limit are given for reference.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 24 10 30

   * - Run
     - Top module
     - Build
     - Sizes
     - Cells
     - Contains
   * - ``loop_rabin``
     - ``sd_loop``
     - Rabin
     - full
     - 8,597
     - ``sd_loop_stage``, ``sd_rabin_step``
   * - ``loop_gear``
     - ``sd_loop``
     - Gear
     - full
     - 10,026
     - ``sd_loop_stage``, ``sd_gear_step``, eight Gear table macros
       (``fakeram_256x64``) behind ``sd_ram_1p``
   * - ``front``
     - ``sd_pnr_front`` (harness)
     - Rabin
     - full
     - 25,725
     - ``sd_reset_sync``, ``sd_ingress`` (13,050 alone), ``sd_issue`` (938),
       ``sd_context`` (11,776), beat queue and history macros
       (``fakeregfile_128x64``) behind ``sd_ram_1r1w``
   * - ``regs``
     - ``sd_regs``
     - Gear
     - full
     - 7,436
     - ``sd_regs_counter``, Gear table port
   * - ``sha_bank``
     - ``sd_sha_bank``
     - Rabin
     - 1 engine and 2 slots of 8 and 16
     - 20,963
     - one ``sd_sha_engine`` (19,472 alone) with its two ``sd_sha_slot``
   * - ``index_match_harness``
     - ``sd_pnr_index_match`` (harness)
     - Rabin
     - full (40 entries)
     - 30,954
     - ``sd_index_match`` (20,208 alone), load of the stored digests, fold
       of the stage B digest
   * - ``index_rd_harness``
     - ``sd_pnr_index_rd`` (harness)
     - Rabin
     - full
     - 21,727
     - ``sd_index_rd`` (14,692 alone) with ``sd_index_rr``, load of the probe
       buckets and digests, fold of the beat data
   * - ``index_wr_harness``
     - ``sd_pnr_index_wr`` (harness)
     - Rabin
     - full
     - 17,205
     - ``sd_index_wr`` (9,058 alone) with ``sd_index_rr``, load of the
       write-back buckets, locators and digests
   * - ``index_post_harness``
     - ``sd_pnr_index_post`` (harness)
     - Rabin
     - full
     - 13,111
     - ``sd_index_post`` (10,078 alone) with its waiter links behind
       ``sd_ram_1r1w``, load of the retired entry fields
   * - ``index_free``
     - ``sd_index_free``
     - Rabin
     - full
     - 7,378
     - free list behind ``sd_ram_1r1w``
   * - ``index_probe``
     - ``sd_index_probe``
     - Rabin
     - full (one entry of 24)
     - 1,921
     -
   * - ``index_wb``
     - ``sd_index_wb``
     - Rabin
     - full (one entry of 16)
     - 1,472
     -
   * - ``record``
     - ``sd_record``
     - Rabin
     - 8 chunk tags of 64
     - 26,699
     - ``sd_record_table``, digest table
   * - ``builder``
     - ``sd_block_builder``
     - Rabin
     - full
     - 32,384
     -
   * - ``staging``
     - ``sd_staging``
     - Rabin
     - 8 chunk tags of 64, 2 slots of 16
     - 33,924
     - ``sd_dispatch``, ``sd_tag_pool``, stand-in for ``sd_block_builder``,
       sixteen ring macros (``fakeram_256x128``) behind ``sd_ram_1p``

At full size and the release sources (``make synth-units``, Rabin build) the
bank is 165,783 cells, the index 130,775, the record unit 48,093 and staging
with dispatch 84,633. The index cannot be reduced through its
sizes, because its entry numbers are tied to the 4-bit AXI ID (the posting
queue needs more than 16 entries in all, and a build with 2 probe and 2
write-back entries does not elaborate). It is therefore laid out by its
sub-modules, four of them inside harnesses. The block builder alone is 32,384
cells (see Block builder size), and with it ``staging`` was 45,665 cells even
at 8 tags and 2 slots. The ``staging`` run therefore holds the rings, the
space accounting, dispatch and the tag pool with a stand-in in place of the
builder, and the builder is laid out in a run of its own at full size.

Together the runs contain every module under ``rtl/``. Three pieces of glue are
laid out only inside the full blocks. One is ``sd_top`` itself, which is wiring,
the idle AND and the reset synchronizer, and the synchronizer is laid out in
``front``. The other is the top of ``sd_index`` (about 1,000 cells), which
wires the entries to the compare, read, write and posting logic. The ports
between dispatch and the builder are timed on both sides, but each side
against a flop or a port budget, not against the other (see Staging without
the builder). The third is ``sd_delta`` itself, which is wiring, three AND
gates of ready and idle signals, and its own reset synchronizer (see Delta
engine).

The Gear build differs from the Rabin build only in the loop, the context's
history and the register file's Gear table port. The loop is therefore laid
out on both builds, ``regs`` on the Gear build and ``front`` on the Rabin
build, whose context has the history.

Delta engine
------------

The delta engine has no unit above 40,000 cells, so each of its nine units is
laid out alone at full size, with the delta engine's own file list and only
its three macro types in the flow (``fakeram7_256x256`` for the base buffer,
``fakeregfile_128x64`` for the target window and ``fakeram7_256x34`` for the
anchor table). The runs take the unit's RTL unchanged, and no harness is
needed, because no delta unit has more than 630 port bits.

.. list-table::
   :header-rows: 1
   :widths: 16 20 10 54

   * - Run
     - Top module
     - Cells
     - Contains
   * - ``delta_ingress``
     - ``sd_delta_ingress``
     - 3,217
     - packing and framing of the input beats, result credits
   * - ``delta_anchor``
     - ``sd_delta_anchor``
     - 23,196
     - eight window hashes per beat and the anchor selection
   * - ``delta_sketch``
     - ``sd_delta_sketch``
     - 22,765
     - twelve features and their constant multipliers, three super-features
   * - ``delta_table``
     - ``sd_delta_table``
     - 10,593
     - anchor table of 4,096 entries in sixteen ``fakeram7_256x34``,
       candidate queue, clear
   * - ``delta_store``
     - ``sd_delta_store``
     - 8,950
     - base buffer in eight ``fakeram7_256x256``, target window in eight
       ``fakeregfile_128x64``
   * - ``delta_match``
     - ``sd_delta_match``
     - 15,701
     - ``sd_delta_match_read``, ``sd_delta_match_out``, cursor and compares
   * - ``delta_emit``
     - ``sd_delta_emit``
     - 4,108
     - byte packing of the delta
   * - ``delta_result``
     - ``sd_delta_result``
     - 9,457
     - ``sd_delta_result_fifo`` (three queues), the records
   * - ``delta_regs``
     - ``sd_delta_regs``
     - 4,136
     - ``sd_delta_regs_counter`` (nine 64-bit counters), APB decode

The engine's top wires its units together, so some ready and valid chains
cross several units in one cycle. The longest runs from the anchor table's
queue level through the match unit, the store and the top's AND into the
anchor and the ingress, and takes 1,352 ps of the period before placement.
Each unit run times only its own part of such a chain against the port
budgets, so the chains are timed whole only in ``make synth``, before
placement (Delta engine design review, rows L1 and L2). The engine's reset
synchronizer is in no run (row L5).

Index harnesses
---------------

Four sub-modules of the index carry the index's internal buses as ports. At
the sizes that ``sd_index`` gives them, ``sd_index_match`` has 10,946 I/O
pins, ``sd_index_rd`` 7,549, ``sd_index_wr`` 6,759 and ``sd_index_post``
3,583, far more than a die at 40% utilization has room for (see Results). Each
is therefore laid out inside a harness under ``syn/pnr`` that instantiates the
sub-module once, with the parameters of ``sd_index``, and reads its RTL
unchanged. The harness keeps as ports the ports of the index itself (the AXI
channels, the digest from the SHA-256 bank and the register fields) and the
narrow control between sub-modules, such as the per-entry request, issue,
grant and waiter bits and the beat and retirement signals. Every per-entry
field wider than two bits and every data bus wider than 64 bits between the
sub-modules is driven or captured inside the harness instead.

A wide input bus is driven by ``sd_pnr_load``, a shift register of one flop
per bit that is loaded from eight input pins (``load_in``) and shifts every
cycle. Synthesis can neither merge its flops nor tie any of them to a
constant, so every input bit of the sub-module keeps its own logic. A wide
output bus is captured by ``sd_pnr_fold`` in one flop per bit, and the
captured bits are folded by XOR trees into eight registered outputs, so every
output bit of the sub-module stays observable and is kept. We chose a shift
register over a register bank written through an address for two reasons.
The bank needs a multiplexer per bit on top of the flop, which would add
about 10,000 cells to the match harness and take it past 40,000. And although
a link of the chain has no logic between its flops, it had 37.6 ps of hold
slack at BC when we timed the synthesized ``index_match_harness`` netlist with
OpenSTA and ideal clocks, so hold repair only has work where the clock tree
skews two neighbouring flops by more than that.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 10 12 12 10

   * - Run
     - Pins
     - Loaded bits
     - Folded bits
     - Sub-module alone
     - Harness cells
     - Total cells
   * - ``index_match_harness``
     - 466
     - 10,240
     - 256
     - 20,208
     - 10,752
     - 30,954
   * - ``index_rd_harness``
     - 309
     - 7,128
     - 128
     - 14,692
     - 7,384
     - 21,727
   * - ``index_wr_harness``
     - 335
     - 6,432
     - 0
     - 9,058
     - 6,432
     - 17,205
   * - ``index_post_harness``
     - 191
     - 3,400
     - 0
     - 10,078
     - 3,400
     - 13,111

The harness cells are the load and capture flops, eight fold flops per folded
bus and the XOR gates of the fold. Each run keeps every flop of its sub-module
(502 in ``sd_index_rd``, for example, alone and in the harness), so synthesis
has removed none of the sub-module's state.

The total is read from the run's ``synth_stat`` report (``syn/pnr/run.sh -s``).
The count of a sub-module alone is that of the flow's synthesis with the
sub-module as top module, except for ``sd_index_match``, whose default of 32
entries differs from the 40 (24 probe and 16 write-back entries) that
``sd_index`` gives it. Alone at 32 entries it is 16,731 cells, which is the
earlier ``index_match`` run, and its 20,208 cells at 40 entries are read from
the harness run synthesized with ``SYNTH_HIERARCHICAL=1``, which keeps it as a
module of its own in the report. Because the flow synthesizes the harness and
the sub-module flat, it maps the sub-module's select logic somewhat differently
when the inputs come from flops, so a total differs from the sum of its parts
by -367 (``index_post``) to +1,715 cells (``index_wr``).

The timing of a harness run means less than that of the other runs on the
loaded and folded buses. Their paths start or end at harness flops inside the
same die, with a whole clock period and the same clock tree, and are not
held to the 20% port budget of the other runs. A pass shows that the
sub-module's own logic on those buses fits the clock, for example the compare
of the 40 stored digests in ``sd_index_match``, but it says nothing of the
neighbouring sub-module that drives the bus in ``sd_index`` or of the wires
between them. Those paths are timed only before placement, in the
whole-design synthesis (``make synth``). The ports that a harness keeps are
constrained like those of every other run.

Staging without the builder
---------------------------

The ``staging`` run reads ``syn/pnr/stand_in/sd_block_builder.v`` in place of
the builder's RTL file. The stand-in has the builder's module name and ports,
so ``sd_staging``, ``sd_dispatch`` and ``sd_tag_pool`` are read unchanged. Its
502 input bits are captured by ``sd_pnr_fold`` and folded into eight bits,
and these eight bits feed an ``sd_pnr_load`` chain that drives its 681 output
bits. Every output of dispatch into the builder thus ends at a flop and stays
observable, and every input of dispatch from the builder starts at a flop and
cannot be tied to a constant, so synthesis keeps the logic on both sides. The
stand-in adds at most 1,700 cells (the capture, fold and load flops and the
XOR gates), and the run is 33,924 cells instead of 45,665.

``run.sh`` makes the swap for one run only. A run that names a module in its
stand-in column gets the RTL file of that module removed from its file list
and the file of the same name under ``syn/pnr/stand_in`` added. The stand-in
is not under ``syn/pnr`` itself, so no other run and no lint of the product
reads a second ``sd_block_builder``. ``make lint`` lints it with Verilator and
slang in the file list of the ``staging`` run (``run.sh -l`` writes the list
without running the flow), at the full sizes.

As with the index harnesses, the paths between dispatch and the builder are
timed in two halves. In ``staging`` they run from dispatch to a capture flop
or from a load flop to dispatch, with a whole clock period, and in ``builder``
they are ports with the 20% budget of every run. The whole path is timed only
before placement, in ``make synth``.

Block builder size
------------------

The block builder is 32,384 cells in the flow's synthesis at the release
sources, of which only 2,687 are flops. It holds no per-slot block buffer (the
64-byte buffer of each hash slot sits in the SHA-256 bank). Its flops are the
five gathered ring words (640) and the block register (512), the slot table
of 16 entries and the per-stream sequences. The cell types of the
``synth_stat`` report give 3,461 two-input buffers (``BUFx2``) and about
26,000 gates.

To find where the gates go, we synthesized copies of the builder with one
construct replaced at a time, in a scratch folder outside the repository, with
the flow's synthesis as in ``run.sh -s``. The RTL itself is unchanged. The
cells that each construct costs are the difference to the release count.

.. list-table::
   :header-rows: 1
   :widths: 52 24 12 12

   * - Construct
     - Replaced by
     - Cells
     - Cost
   * - release sources, 16 slots
     -
     - 32,384
     -
   * - byte pointer of each slot's stream, ``wr_byte[slot_stream_q[q]]``
       (16 slots, 13 bits from 16 streams) in the eligibility test
     - ``wr_byte[q]``
     - 26,510
     - 5,874
   * - final sequence of each slot's stream,
       ``fin_seq_q[slot_stream_q[q]]`` (16 slots, 7 bits from 16 streams)
     - ``fin_seq_q[q]``
     - 29,377
     - 3,007
   * - rotate into place, one 640-bit shift per byte lane by
       ``{form_off_q, 3'b000} + 8 * lane`` (64 lanes)
     - ``gather_flat[8*lane+:8]``
     - 26,525
     - 5,859
   * - the same rotate written as a 16-way byte choice per lane
     - ``gather_flat[8*lane+:128] >> {form_off_q, 3'b000}``
     - 32,778
     - (+394)
   * - all three constructs replaced
     -
     - 16,969
     - 15,415
   * - release sources at 2 slots (``SD_NUM_SLOTS = 2``)
     -
     - 13,643
     - 1,339 per slot

Two per-slot look-ups of per-stream state account for 8,881 cells, more than
a quarter of the builder. Every cycle each of the 16 slots selects its
stream's staged byte pointer and final sequence from all 16 streams, which
is a 16 by 16 crossbar of 20 bits. The rotate costs 5,859 cells, because
each of the 64 byte lanes has its own 16-way choice of byte (about 7,700
two-input multiplexers in all) and none is shared, and the flow maps the
other form to the same size. A shift of the whole block in four shared
stages would need about 2,000 multiplexers. With the look-ups and the slot
table, the builder grows by 1,339 cells per slot. It does not shrink with the
tags, and at two slots it is still 13,643 cells.

These figures point at the RTL, not at the flow. A change there would reduce
the builder by up to half, but the RTL of release 1.0 is frozen, so it is
listed under the known issues of the README and the builder is laid out as it
is.

At the partition's 40% utilization and placement density of 0.5 the crossbar
and the rotate left 9,801 routing violations after the first detailed routing
pass, and that first attempt was stopped in the second pass at 9.9 GB when the
machine ran out of memory. Global routing had reported no overflow, so the
violations were local, among the densely packed multiplexers. The second
attempt spreads the cells at 25% and 0.35. It still had 9,383 violations after
the first pass, but then 1,274, 575, 11 and 0, in 50 minutes and 13.0 GB, and
it passes at both corners with 95.7 ps of WC setup slack.

Constraints
-----------

One SDC serves every run. ``clk`` carries the 1739 ps clock, and every other
port is timed against the same clock as it arrives at one flop of the unit
(``-reference_pin`` on that flop's clock pin). The flops on the far side of a
unit port sit on the same clock tree as the unit's own flops, so the port's
clock latency is the unit's own insertion delay, at each corner. Before CTS
the clocks are ideal and the reference arrival is the ideal edge. The SDC
takes the first flop that ``all_registers`` lists. A unit's tree keeps its
sinks within the skew of each other, so the choice moves the port budgets by
at most that skew.

Every input and output has a maximum delay of 20% of the period (348 ps),
which leaves the logic of the neighbouring unit its share. The minimum delays
are 0 on inputs and on outputs. A path from a flop of unit A to a flop of
unit B is cut at the boundary into two halves, and each half is held by one
run. A's run requires the output to change no earlier than the clock edge at
A's reference flop, and B's run holds its input paths against an input that
changes at that same edge. Between them the two runs therefore claim no delay
that the path does not have, at WC and BC alike, and the receiving unit
repairs its own hold time (about 20 ps for a flop at WC, 50 ps for a RAM macro
pin). The sender's clock-to-Q delay is left as margin for the skew between
the trees of A and B in the assembled block, which no unit run can see.

The setup budget is a convention, not a proof. Each side assumes that the
other uses at most 20% of the period, so a boundary path is covered only
where one of its two halves fits in 348 ps, for example where A's output comes
straight from a flop. A path with deep logic on both sides of a boundary
would pass both runs and fail in the block. The runs do not check for such
paths.

Inside a unit, ``rst_n`` comes from the flop of the top-level reset
synchronizer. It is an ordinary synchronous input with the same delays, so
the recovery and removal checks of every asynchronously reset flop are timed
with setup and hold. The one timing exception is a false path from
``rst_async_n``, the synchronizer's own input in the ``front`` harness. That
input is asynchronous to ``clk`` by definition, and the two synchronizer flops
resynchronize its release.

Earlier runs used a virtual clock with a fixed source latency of 200 ps (the
WC insertion delay of a unit's tree) and minimum delays of 87 ps on inputs and
outputs. A positive minimum output delay relaxes the sender's hold check, and
the receiver assumed the same 87 ps again, so a boundary path could pass both
runs with up to 174 ps less delay than hold needs, and at BC the 200 ps
latency gave the inputs credit that the faster tree does not give. Those runs
are kept in Results as records of what was run. They do not sign off hold at
the unit boundaries.

Flow settings
-------------

``syn/pnr/config.mk`` takes the unit, the build and the size include from the
command line, so every run uses the same settings:

- ``CORNERS = WC BC`` with the NLDM libraries and the RAM macro libraries at
  both corners, ``CORNER = WC`` for synthesis and repair, and only the macros
  of the block being laid out;
- slang front end and ``-noabc`` synthesis, so adders are not mapped to ripple
  chains;
- core utilization 40% and placement density 0.5 in every run but
  ``builder``, which is spread at 25% and 0.35 (the util and density columns
  of ``run.sh``), and macro halo 2 um (the pin-bound index sub-modules are
  laid out in harnesses, so they need no larger die) in every run but
  ``delta_store`` (see below);
- last-gasp timing repair skipped to save run time, because a unit that
  misses is fixed in the RTL;
- a hold repair margin of 25 ps (``HOLD_SLACK_MARGIN``) in ``loop_gear``,
  ``front``, ``record``, ``index_rd_harness`` and ``loop_rabin``, whose
  earlier attempts missed hold by 0.9 to 6.1 ps (see Results), and in
  ``delta_store``, ``delta_regs`` and ``delta_result`` from their first run,
  because they wire flops or inputs straight into flops or RAM macro pins
  with little hold slack before CTS (Delta engine design review, row L4). The flow uses the margin in the hold repair after
  CTS and after global routing, so that repair overfixes hold by 25 ps on the
  estimated wires and keeps the headroom after detailed routing. The margin
  is set in the hold column of a run's line in ``run.sh``, and ``config.mk``
  passes it to the flow.
- a legalization move limit of 100 um in ``staging`` (the move column of
  ``run.sh``). The macro placer puts twelve of its sixteen rings side by side
  along one edge, a wall 84 um high, and resizing and CTS buffer long wires
  along their route, over the wall too. The stock steps legalize without a
  limit of their own, and the default (500 sites and 100 rows, about 27 um)
  left 32 cells (31 buffers and one flop of the stand-in's load chain)
  without a legal site in detailed placement and two clock buffers in CTS. ``syn/pnr/move_limit.tcl`` is sourced before detailed
  placement, CTS and global routing and gives every legalization the run's
  limit. ``delta_store`` has the same limit, because its first attempt left
  112 cells (the tie cells of a target window macro boxed into a corner, and
  resizer buffers) without a site in detailed placement.
- a macro halo of 5 um in ``delta_store`` (the halo column of ``run.sh``).
  Every pin of its RAMs is on one edge, and with 2 um halos the macro placer
  turned pin edges to face each other across 4 um. With 10 um halos it finds
  no tiling of the die. The clock buffers of the
  macros then sat far from their clock pins, the macro clocks arrived 260 ps
  after those of the flops that write the macros, and hold repair after CTS
  stopped at its buffer limit with 338 ps of hold still missing at the base
  buffer's data pins.

After the final report the flow sources ``syn/pnr/signoff.tcl``. It writes the
worst setup and hold slack of each corner, recovery and removal included,
with extracted parasitics and propagated clocks, and counts the nets with two
or more pins and no wire (clock and reset nets included, only the power grid
is left out). It also runs OpenSTA's ``check_setup`` for unclocked registers,
ports without a delay and combinational loops, and writes each problem it
finds. It lists every net driver that has loads but no extracted parasitics
(the dummy loads of CTS left out), because a net missing from the SPEF would
be timed with no wire at all. The unrouted count is written last. The worst
path of each check and corner goes to a second report for reading.

``syn/pnr/check.py`` then reads the reports of each run and prints one line per
run. A run passes only when the route metrics and the DRC report agree on zero
router violations, no net is left without a wire, the worst setup and hold
slack at WC and BC is zero or more (a slack printed as -0.00 counts as
negative), both clocks are at 1739 ps, every port but the clock has a minimum
delay of 0 and a maximum delay of 347.8 ps against the clock and a reference
pin, the routed constraints hold nothing else but the clock, the propagated
clock and the false path from ``rst_async_n``, ``6_final.sdc`` equals the
``6_1_fill.sdc`` that the final report timed, every driver has parasitics, and
``check_setup`` found nothing. A run also fails when a
report it reads is missing, cut short or has a line it cannot parse, when a
step log shows an error or no elapsed time, when the final report was timed on
global-route estimates instead of extracted parasitics, and when a report is
older than ``commit.txt`` or than a report of an earlier step, which marks
files left from an earlier run (run folders are therefore copied with
``cp -a``). The hold repair margin changes only repair, so the reported slack
is always the one timed after routing. ``run.sh`` fails when a flow or a
sign-off fails, whatever ``check.py`` finds, and ``make pnr`` fails when any
run fails. Before the netlist tests it checks that the summary of each ``make
synth`` build names a commit with the RTL of the checkout, and it fails on any
netlist verdict but PASS, also one on the known-failures list.

``syn/pnr/run.sh -r`` writes the sign-off report of a finished run again from
its routed design and extracted parasitics (``syn/pnr/signoff_final.tcl``),
for a run made before a change of ``signoff.tcl``. The reports of
``loop_gear`` and ``sha_bank`` (ad64a21) and of the fourth ``front`` were
written again that way, with the same slack as before and no problem found by
``check_setup``. The earlier runs in Results (``loop_rabin``, ``index_free``,
``index_probe``, ``index_wb``, ``regs`` and ``index_post_harness``) were signed
off with the earlier form of the script, which counted only signal nets as
unrouted and did not run ``check_setup``. Their run folders were not kept, so
those two checks are not part of their pass. The routed-constraint and
parasitics checks came later still (commits 65d6a9f and 48cc9a4). Runs made
before them in Results were checked without them, except ``delta_ingress``
and ``index_rd_harness``, whose reports were written again at bad2776 and
pass every check. ``make pnr`` takes hours and is not part of CI.

Results
-------

Every run in the table below uses the constraints of section Constraints, and
together they cover every unit of both blocks. At commit e8443fa every
Stord-CDC unit in them has the RTL of release 1.0 (e7f0f2d). From d004fcf on,
the index write port carries its mend of commit 78ae947, which only
``index_wr_harness`` contains (499 cells more than at the release), and the
index's idle bit resets to idle (f5d21bb), which is in no run. Later commits
change only ``syn/pnr``, documents and verification, so the RTL of every
Stord-CDC run is that of the current sources. The delta engine's runs have its
current RTL. The runs at c7a05cc come from one full ``make pnr`` of that
commit on an 8-core machine, whose run folders are not kept here. Its other
runs gave exactly the figures of the runs listed at earlier commits, as the
flow is repeatable for the same sources and settings. The figures are those
printed by ``syn/pnr/check.py``, slack is in picoseconds and includes recovery
and removal, and the minutes are the step times of the flow added up, on a
machine of 8 cores shared with simulations and a second layout.

.. list-table::
   :header-rows: 1
   :widths: 13 9 8 8 8 8 8 5 7 7 19

   * - Run
     - Commit
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Minutes
     - Result
   * - ``regs``
     - e8443fa
     - 7,436
     - 542.9
     - 4.7
     - 827.3
     - 1.6
     - 0
     - 0
     - 12
     - pass
   * - ``loop_rabin``, first attempt
     - f826e68
     - 8,597
     - 334.9
     - -2.0
     - 904.4
     - -4.1
     - 0
     - 0
     - 28
     - fail, WC and BC hold
   * - ``loop_rabin``, second attempt
     - 475f97b
     - 8,597
     - 328.1
     - 42.8
     - 895.9
     - 18.0
     - 0
     - 0
     - 34
     - pass, 25 ps hold margin
   * - ``loop_gear``
     - e8443fa
     - 10,026
     - 66.4
     - 50.8
     - 776.9
     - 22.9
     - 0
     - 0
     - 39
     - pass, 25 ps hold margin
   * - ``front``
     - 22f3d44
     - 25,725
     - 19.9
     - 61.9
     - 738.0
     - 8.8
     - 0
     - 0
     - 43
     - pass, 25 ps hold margin
   * - ``sha_bank``, 1 engine and 2 slots
     - d004fcf
     - 20,963
     - 604.1
     - 10.2
     - 1047.5
     - 3.1
     - 0
     - 0
     - 53
     - pass
   * - ``index_match_harness``
     - c7a05cc
     - 30,954
     - 426.5
     - 20.9
     - 762.8
     - 1.1
     - 0
     - 0
     - 55
     - pass
   * - ``index_rd_harness``, first attempt
     - c7a05cc
     - 21,727
     - 283.5
     - 7.1
     - 703.4
     - -0.9
     - 0
     - 0
     - 37
     - fail, BC hold
   * - ``index_rd_harness``, second attempt
     - b30b799
     - 21,727
     - 281.0
     - 54.2
     - 700.6
     - 21.3
     - 0
     - 0
     - 70
     - pass, 25 ps hold margin
   * - ``index_wr_harness``
     - d004fcf
     - 17,704
     - 344.7
     - 12.3
     - 759.0
     - 4.4
     - 0
     - 0
     - 37
     - pass
   * - ``index_post_harness``
     - c7a05cc
     - 13,111
     - 207.3
     - 11.4
     - 844.5
     - 4.1
     - 0
     - 0
     - 23
     - pass
   * - ``index_free``
     - e8443fa
     - 7,378
     - 721.0
     - 26.1
     - 1077.4
     - 10.4
     - 0
     - 0
     - 14
     - pass
   * - ``index_probe``
     - e8443fa
     - 1,921
     - 769.7
     - 13.7
     - 918.9
     - 8.4
     - 0
     - 0
     - 8
     - pass
   * - ``index_wb``
     - e8443fa
     - 1,472
     - 805.1
     - 16.3
     - 980.4
     - 7.3
     - 0
     - 0
     - 9
     - pass
   * - ``record``, 8 tags, first attempt
     - 22f3d44
     - 26,699
     - 626.4
     - -6.1
     - 1007.2
     - -4.8
     - 0
     - 0
     - 51
     - fail, WC and BC hold at an input into a flop
   * - ``record``, 8 tags, second attempt
     - 946334e
     - 26,699
     - 627.4
     - 38.9
     - 1008.6
     - 21.2
     - 0
     - 0
     - 42
     - pass, 25 ps hold margin
   * - ``builder``
     - c7a05cc
     - 32,384
     - 63.1
     - 15.9
     - 780.8
     - 4.8
     - 0
     - 0
     - 46
     - pass
   * - ``staging``, 8 tags and 2 slots
     - c7a05cc
     - 33,924
     - 119.1
     - 6.2
     - 780.0
     - 0.8
     - 0
     - 0
     - 75
     - pass
   * - ``delta_ingress``
     - a26278e
     - 3,217
     - 718.6
     - 18.4
     - 959.2
     - 10.3
     - 0
     - 0
     - 14
     - pass
   * - ``delta_anchor``
     - 48cc9a4
     - 23,196
     - 411.0
     - 18.1
     - 859.5
     - 7.4
     - 0
     - 0
     - 95
     - pass
   * - ``delta_sketch``
     - a624d8b
     - 22,765
     - 33.8
     - 6.7
     - 726.6
     - 10.2
     - 0
     - 0
     - 48
     - pass
   * - ``delta_table``
     - 48cc9a4
     - 10,593
     - 239.0
     - 26.5
     - 945.7
     - 6.6
     - 0
     - 0
     - 39
     - pass
   * - ``delta_store``, first attempt
     - a26278e
     - 8,950
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail, detailed placement
   * - ``delta_store``, second attempt
     - f826e68
     - 8,950
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail, hold repair after CTS
   * - ``delta_store``, third attempt
     - 5230809
     - 8,950
     - -
     - -
     - -
     - -
     - -
     - -
     - -
     - fail, macro placement
   * - ``delta_store``, fourth attempt
     - d77b7e0
     - 8,950
     - 436.7
     - 60.3
     - 772.1
     - 29.2
     - 0
     - 0
     - 105
     - pass, 25 ps hold margin, 5 um halos
   * - ``delta_match``
     - f826e68
     - 15,701
     - 252.7
     - 15.3
     - 745.7
     - 3.3
     - 0
     - 0
     - 37
     - pass
   * - ``delta_emit``
     - f826e68
     - 4,108
     - 414.8
     - 16.4
     - 751.3
     - 5.1
     - 0
     - 0
     - 10
     - pass
   * - ``delta_result``
     - f826e68
     - 9,457
     - 673.3
     - 46.7
     - 983.7
     - 22.3
     - 0
     - 0
     - 24
     - pass, 25 ps hold margin
   * - ``delta_regs``
     - f826e68
     - 4,136
     - 315.1
     - 56.1
     - 803.2
     - 24.0
     - 0
     - 0
     - 10
     - pass, 25 ps hold margin

Five runs missed hold in an attempt without the 25 ps hold repair margin, by
0.9 to 6.1 ps. The first ``record`` attempt missed on an input wired straight
into a flop (``dsp_app0_offset[0]`` into ``app0_offset_q[0]``), whose clock
arrived 14.5 ps after the reference flop's. Hold repair had met the path on the
estimated wires, and the extracted wires took the margin back, as in
``loop_gear`` and ``front`` before. ``index_rd_harness`` and ``loop_rabin``
missed the same way, and their second attempts, like that of ``record``, keep
the margin and pass.

``delta_store`` needed four attempts (Flow settings). The first stopped in
detailed placement with 112 cells left without a site. The second, with a
move limit of 100 um and the hold margin, was placed, but after CTS the clocks
of the base buffer macros arrived 260 ps after those of the flops that write
them. Hold repair inserted 3,443 buffers, reached its buffer limit and stopped
with the worst hold slack at -292.7 ps. The third asked for 10 um halos, for
which the macro placer found no tiling of the die. The fourth keeps 5 um halos.
It passes, with the macro clocks within reach of hold repair and every
net routed.

Runs with the earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of release 1.0 is that of commit e7f0f2d, and the runs of that commit
were made on a clone of it. Commits 930ab54 and 1587913 have the same RTL and
differ from e7f0f2d in documents, verification scripts and ``syn/pnr``. The loop runs are from commit 4268c66, whose loop
(``sd_loop``, its stages and byte steps, ``sd_ram_1p``) is the same at
e7f0f2d, and the checkouts 812794a and 32696ff differ from 4268c66 only under
``syn/pnr``. Commit ad64a21 has the RTL of e7f0f2d and adds the hold margin,
the stand-in column and the one-engine size of ``sha_bank`` to ``syn/pnr``.
Commits 2f16bdf and 0fa4c17 were made in a checkout whose history was not
kept. They have the RTL of e7f0f2d, and their changes to ``syn/pnr`` (the move
limit and, at 2f16bdf, the current ``signoff.tcl``) were committed again in
4683ab8 together with the re-sign option of ``run.sh``. The runs at 57ce9ea and 7323da8 contain an earlier index and
record unit, and they show only where those runs stop. The figures are those
printed by ``syn/pnr/check.py`` (``make pnr`` runs it on every run). Slack is
in picoseconds and includes recovery and removal. The run time is the sum of
the step times in the flow's logs, on a machine of 8 cores shared with other
builds at a load of 5 to 25, so it is an upper bound.

.. list-table::
   :header-rows: 1
   :widths: 13 9 8 8 8 8 8 5 7 7 19

   * - Run
     - Commit
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Minutes
     - Result
   * - ``loop_rabin``
     - 4268c66
     - 8,597
     - 494.1
     - 27.7
     - 972.8
     - 28.1
     - 0
     - 0
     - 84
     - pass, with the earlier SDC (see below)
   * - ``loop_rabin``, timed again with the final SDC
     - 4268c66
     - 8,597
     - 294.1
     - 57.1
     - 772.8
     - 27.6
     - 0
     - 0
     -
     - pass
   * - ``loop_gear``, first attempt
     - 812794a
     - 10,026
     - -
     - -
     - -
     - -
     - -
     - -
     - 21
     - stopped in CTS, see below
   * - ``loop_gear``, second attempt
     - 32696ff
     - 10,026
     - 234.3
     - 43.3
     - 774.9
     - -1.6
     - 0
     - 0
     - 99
     - fail, BC hold
   * - ``front``, first attempt
     - e7f0f2d
     - 25,725
     - -
     - -
     - -
     - -
     - -
     - -
     - 55
     - stopped at 70% of detailed routing, killed for memory (see below)
   * - ``front``, second attempt
     - e7f0f2d
     - 25,725
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped in detailed routing, not finished
   * - ``front``, third attempt
     - 930ab54
     - 25,725
     - 224.6
     - 47.7
     - 771.6
     - -2.1
     - 0
     - 0
     - 141
     - fail, BC hold (see below)
   * - ``loop_gear``, third attempt, 25 ps hold margin
     - ad64a21
     - 10,026
     - 230.0
     - 58.9
     - 779.4
     - 21.3
     - 0
     - 0
     - 163
     - pass
   * - ``sha_bank``, first attempt, 2 engines and 4 slots
     - 930ab54
     - 40,522
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped in detailed routing at 14.1 GB, 5,443 violations open (see below)
   * - ``sha_bank``, second attempt, 1 engine and 2 slots
     - ad64a21
     - 20,963
     - 593.6
     - 89.7
     - 968.3
     - 36.5
     - 0
     - 0
     - 162
     - pass
   * - ``front``, fourth attempt, 25 ps hold margin
     - 0bfeee4
     - 25,725
     - 223.2
     - 64.1
     - 768.8
     - 15.8
     - 0
     - 0
     - 114
     - pass
   * - ``staging``, first attempt, builder stand-in
     - 0bfeee4
     - 33,924
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - legalization failed with 31 buffers and one flop over RAM macros, then, resumed at 0fa4c17, with 2 clock buffers in CTS (see below)
   * - ``staging``, second attempt, builder stand-in, 100 um move limit
     - 2f16bdf
     - 33,924
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped at 40% of the first detailed routing pass, 2,439 violations open, at 18.3 GB
   * - ``index_wr_harness``
     - 2f16bdf
     - 17,205
     - 309.2
     - 49.3
     - 699.5
     - 15.9
     - 0
     - 0
     - 113
     - pass
   * - ``index_rd_harness``, started again
     - 4683ab8
     - 21,727
     - 233.7
     - 50.6
     - 681.2
     - 21.9
     - 0
     - 0
     - 122
     - pass
   * - ``record``, 8 tags
     - 4683ab8
     - 26,699
     - 721.2
     - 65.5
     - 993.0
     - 37.7
     - 0
     - 0
     - 75
     - pass
   * - ``builder``, first attempt, 40% utilization, density 0.5
     - 4683ab8
     - 32,384
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped in the second detailed routing pass at 9.9 GB, with 9,801 violations left by the first, when the machine ran out of memory
   * - ``builder``, second attempt, 25% utilization, density 0.35
     - 6c9b153
     - 32,384
     - 95.7
     - 46.4
     - 745.2
     - 16.7
     - 0
     - 0
     - 74
     - pass
   * - ``index_post_harness``
     - 1587913
     - 13,111
     - 194.5
     - 50.6
     - 932.7
     - 23.6
     - 0
     - 0
     - 65
     - pass
   * - ``index_free``
     - e7f0f2d
     - 7,378
     - 701.1
     - 89.4
     - 968.7
     - 14.5
     - 0
     - 0
     - 27
     - pass
   * - ``index_probe``
     - e7f0f2d
     - 1,921
     - 768.5
     - 87.0
     - 917.7
     - 8.7
     - 0
     - 0
     - 9
     - pass
   * - ``index_wb``
     - e7f0f2d
     - 1,472
     - 774.9
     - 80.8
     - 978.6
     - 8.2
     - 0
     - 0
     - 8
     - pass
   * - ``regs``
     - e7f0f2d
     - 7,436
     - 550.3
     - 84.0
     - 817.7
     - 24.8
     - 0
     - 0
     - 29
     - pass
   * - ``index_rd``, first attempt
     - 57ce9ea
     - 9,963
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - I/O placement refused at 40% (PPL-0024)
   * - ``index_rd``, second attempt
     - e7f0f2d
     - 14,692
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped at 30% of detailed routing at 17.9 GB
   * - ``index_match``
     - e7f0f2d
     - 16,731
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - I/O placement refused at 40% (PPL-0024)
   * - ``index_wr``
     - 57ce9ea
     - 9,058
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - I/O placement refused at 40% (PPL-0024)
   * - ``index_post``, first attempt
     - 57ce9ea
     - 7,098
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - I/O placement refused at 40% (PPL-0024)
   * - ``index_post``, second attempt
     - 7323da8
     - 7,098
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped at 80% of detailed routing, 1,475 violations open
   * - ``record``
     - 57ce9ea
     - 26,435
     - -
     - -
     - -
     - -
     - -
     - -
     -
     - stopped at 20% of detailed routing, 5,552 violations open

``loop_rabin`` was laid out from a copy of 4268c66 with an earlier draft of
``config.mk`` and the SDC. The flow settings were the same, but the ports were
timed against ``core_clock`` itself, with no insertion delay at the far side,
and the sign-off report was not yet sourced by the flow. We ran
``syn/pnr/signoff.tcl`` on its routed result afterwards and then timed the same
routed result again with the final SDC. The port paths lose or gain the 200 ps
of the virtual clock (the worst WC setup path starts at an input), and every
check still passes. The layout itself has not been rerun with the final SDC.

The first ``loop_gear`` attempt (checkout 812794a) had the same port
constraints as the draft. Hold repair after CTS stopped at its buffer limit
(RSZ-0060) with a worst hold slack of -226.4 ps at WC. The failing paths ran
from the ``iss_data`` input into the stage 0 data register, which is the
effect that the virtual clock removes.

The second ``loop_gear`` attempt, with the final SDC, passed CTS with 699 hold
buffers and routed without DRC violations, but misses hold at BC by 1.6 ps.
The failing path runs from a stage 2 data register (``g_stage[2].data_q``)
into an address pin of the Gear table macro of byte 6. After global routing
the clock reached that macro about 94 ps after the launching register, and the
macro asks for 50 ps of hold. Hold repair fixed the path against the
global-routing estimates, and the extracted wires after detailed routing left
it 1.6 ps short. This is a matter of the clock tree and of hold repair, not of
the RTL. The third attempt therefore raises ``HOLD_SLACK_MARGIN``, so that
hold repair keeps headroom at the macro pins. Setup has 234 ps of margin at
WC.

The first ``front`` attempt reached 70% of detailed routing, with 2,424
violations still open, when the machine ran out of memory and the kernel
stopped its router. The second ``index_rd`` attempt was routing beside it at
17.6 GB. The second ``front`` attempt was stopped in detailed routing before
it finished.

The third ``front`` attempt routed without DRC violations and passes setup at
both corners (224.6 ps at WC), but misses hold at BC by 2.1 ps, in the same way
as ``loop_gear``. The failing path runs from the issue scheduler's data
register (``u_issue.iss_data[53]``) into a write data pin of the context's
history macro (``fakeregfile_128x64``). The clock reaches the macro 8.9 ps after
the launching register, and the macro asks for 50 ps of hold at every corner,
while the register's clock-to-output delay is only 51 ps at BC. Hold repair
fixed the path against the global-routing estimates, and the extracted wires
left it 2.1 ps short. Its detailed routing took 99 minutes and peaked at 9.4
GB, beside the ``sha_bank`` run. This is the third attempt at ``front`` and
the miss is listed with its figure. The change we would make for a fourth is
the one given for ``loop_gear``.

``index_post_harness`` is the first index sub-module with its internal buses
that passes layout. Its worst WC setup path ends at the output port
``post_grant[39]``, and its worst hold path at BC is a link of the load shift
register (23.6 ps), so the chain needed no more than ordinary hold repair.

The ``sha_bank`` run (two engines and four slots) placed, passed CTS and global
routing with 358.4 ps of WC setup slack on the global-routing estimates, and
entered detailed routing. There it peaked at 14.1 GB, more than any other run,
and after its first pass and 60% of the second it still had 5,443 violations
open. We stopped it there, because its remaining passes would not have ended
in several more hours, and at 14.1 GB it could not run beside a second layout
and CI. It is a miss after one attempt at these sizes.

The third ``loop_gear`` attempt and the second ``sha_bank`` attempt, at one
engine and two slots, ran side by side at three threads each, on a machine
loaded to 11 to 17 by other builds. ``loop_gear`` ran with a hold margin of
25 ps. Hold repair after CTS inserted 1,127 hold buffers (699 in the second
attempt) and 57 more after global routing, and on the global-routing
estimates the worst hold path was the one that had failed, from
``g_stage[2].data_q`` into the Gear table macro of byte 6, now with 25.4 ps of
slack at BC. The worst WC setup slack on the same estimates was 231.5 ps.
Detailed routing took five passes (3,540, 607, 660, 14 and 0 violations),
144 minutes and 8.3 GB. After extraction the same macro pin
(``addr_in[3]`` of the byte 6 table) is still the worst hold endpoint at BC,
with 21.3 ps, so the routed wires took 4.1 ps of the margin and the run
passes at both corners.

``sha_bank`` at one engine and two slots is 20,963 cells, about half of the
40,522 at two engines. It needed no hold repair, and on the global-routing
estimates it had 564.7 ps of WC setup slack and 42.3 ps of hold slack.
Detailed routing took five passes (4,248, 364, 141, 1 and 0 violations), 129
minutes and 7.8 GB, against 14.1 GB and no end at two engines. The run passes
at both corners. Its worst setup path at WC ends in the engine's
``sha_hkw_pair_s2`` register, and its worst hold path at BC ends at a slot's
``sha_last_block`` flag (36.5 ps).

The fourth ``front`` attempt was made from commit 0bfeee4, whose sources
under ``rtl`` differ from e7f0f2d only by two macro sizes in ``sd_ram_1p``
that the front end does not use, with the hold margin of 25 ps. Hold repair
inserted 88 buffers after CTS and 259 after global routing. Detailed routing
took five passes (6,592, 622, 285, 1 and 0 violations), 81 minutes and 10.2
GB, beside the ``staging`` run. The worst hold endpoint at BC is again a RAM macro
pin, now the write address pin ``waddr_in[5]`` of the ingress beat queue's
``fakeregfile_128x64``, with 15.8 ps, and WC setup has 223.2 ps, so the run
passes at both corners. The checkout was moved to commit 2f16bdf while the run
was in detailed routing, so its final report read ``syn/pnr/signoff.tcl`` of
that commit. Between the two commits ``config.mk`` changed only in the
move-limit settings, which ``front`` does not use.

The ``staging`` run holds the sixteen stream rings (``fakeram_256x128``, 84 um
high), dispatch and the tag pool, with the block builder replaced by its
stand-in. The macro placer put twelve rings side by side along the lower edge
and four more beside them, and in the first attempt resizing placed 31
buffers, and global placement one flop of the stand-in, over that wall of
macros, farther from a free row than detailed
placement moves a cell by default, so legalization failed (DPL-0036). We
resumed it from placement at commit 0fa4c17, with a larger move limit for
detailed placement alone, and CTS then failed in the same way on two clock buffers, because the
stock CTS and global-routing steps legalize with the default limit. The second
attempt resumed the same run folder from CTS with ``move_limit.tcl`` of commit
2f16bdf, which gives every legalization a limit of 100 um. It placed every cell, inserted 3,259
hold buffers after CTS, had 150.7 ps of WC setup slack on the global-routing
estimates, and entered detailed routing. At 40% of the first pass, after 22
minutes, the router held 18.3 GB with 2,439 violations open, more than any
other run, and it would have run the machine out of memory beside a second
layout, so we stopped it. Both attempts were made beside a second layout and
with the earlier constraints. The run with the same settings at the current
constraints passes (``staging`` at c7a05cc in the first table of Results).

The ``index_match``, ``index_rd``, ``index_wr`` and ``index_post`` attempts
laid out the index sub-modules alone, with the index's internal buses as
ports. ``sd_index_match`` had 8,882 I/O pins (at its default of 32 entries),
``sd_index_rd`` 7,549, ``sd_index_wr`` 6,759 and ``sd_index_post`` 3,583. At
40% utilization their dies have room for 2,000 to 3,300 pins, and the I/O
placer refuses them (PPL-0024). With the die enlarged for its pins (4%
utilization), ``index_rd`` was placed and passed CTS, but detailed routing
over the large and nearly empty die needed 17.9 GB at 30% and we stopped it.
``index_post`` at 15% reached 80% of detailed routing with 1,475 violations
open before it was stopped for time. These runs say nothing about the logic,
only that the sub-modules cannot be laid out with their buses as ports. The
four index harness runs replace them at 40% utilization with 191 to 466 pins
(see Index harnesses). A layout of the whole index at reduced sizes would
still need its entry numbers to be separated from the 4-bit AXI ID first,
which has not been done.

Not run
-------

No block is laid out whole, so the paths between units are timed at their
port budgets in the unit runs and whole only in ``make synth``, before
placement (section Constraints, and the Delta engine design review, rows L1
and L2). Each run in Results was last made at the commit it names. The runs
at c7a05cc and earlier were not made again after ``config.mk`` began to take
the macro list per block and the halo per run, which give every Stord-CDC run
the same flow settings as before, and after ``check.py`` and ``signoff.tcl``
gained the checks of the routed constraints and the parasitics. A plain
``make pnr`` of one commit, from the first run to the netlist tests, has not
been run since those changes.
