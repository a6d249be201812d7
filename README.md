# Stord-CDC

Stord-CDC is a sixteen-stream content-defined chunking and deduplication front
end. It cuts each stream into 2 to 64 KiB chunks with a Rabin or Gear rolling
hash at 8 bytes per cycle, hashes every chunk with SHA-256 in eight interleaved
engines, resolves each digest against a dedup index in memory with 24 lookups
and up to 16 bucket reads in flight, and emits one record per chunk in cut
order. The RTL is Verilog-2005 and runs on one clock, with a target of 575 MHz
on ASAP7. The repository also holds a companion block that is used alone, the
delta engine `sd_delta` (see Delta engine below).

```
            +------------+   +----------+   +-----------------+   +-------------+
 s_axis --->| sd_ingress |-->| sd_issue |-->| sd_loop         |-->| sd_staging  |
 (TID,TKEEP)| queues     |   | round    |   | 8 stages, Rabin |   | 16 x 4 KiB  |
            +------------+   | robin    |   | or Gear         |   | rings       |
                             +----------+   +-----------------+   +------+------+
                                  ^ sd_context (state, history)          |
                                                                  +------v------+
 m_axis <---+-----------+   +-----------+   +-----------------+   | sd_dispatch |
 (records)  | sd_record |<--| sd_index  |<--| sd_sha_bank     |<--| grants,     |
            | order     |   | 16 reads  |   | 8 engines x 2   |   | blocks      |
            +-----------+   +-----+-----+   +-----------------+   +-------------+
                                  |
 apb ---> sd_regs            m_axi (index in DRAM)
```

## Features

- AXI4-Stream input of 64 bits with 4-bit TID for sixteen streams, any TKEEP
  pattern, TLAST per stream instance.
- Rabin build (63-bit window fingerprint over a fixed irreducible polynomial)
  and Gear build (64-bit Gear hash with a table loaded through APB), with exact
  MIN, AVG and MAX sizes and strict and loose masks.
- SHA-256 of every chunk, eight engines interleaving two chunks each.
- Dedup index in memory over AXI4 (128-bit): 128-byte buckets of three
  entries with overflow chains, inserts and spills into a free list, merging of
  equal digests in flight, 24 lookups sharing 16 read IDs.
- Per-stream records in cut order on AXI4-Stream, with END and ABORT markers.
- Abort by stream with a refusal that software can poll (ABORT_FULL), APB4
  registers, 64-bit counters and an interrupt.

## Documents

| Title | File | Contents |
| --- | --- | --- |
| Stord-CDC interface specification | `doc/interface.rst` | ports, chunking rules, records, index format, registers |
| Stord-CDC microarchitecture | `doc/design.rst` | units, pipelines and budgets |
| Design review | `doc/design_review.rst` | failing cases found in the plan, their fixes and covering tests |
| Code coverage | `doc/coverage.rst` | tests, coverage, exclusions and the seed sweep |
| Formal proofs | `doc/formal.rst` | SymbiYosys properties and their depths |
| Mutation testing | `doc/mutants.rst` | planted faults and the tests that catch them |
| Index protocol models | `doc/index_protocol.rst` | Murphi models of the index |
| Synthesis | `doc/synthesis.rst` | whole-build synthesis, paths and cells per unit |
| Layout | `doc/layout.rst` | unit-by-unit layout, constraints and results |
| Stord-CDC delta engine interface specification | `doc/delta_interface.rst` | ports, jobs, anchors, sketch, matching, delta format, records, registers |
| Stord-CDC delta engine microarchitecture | `doc/delta_design.rst` | units of the delta engine and the interfaces between them |
| Delta engine design review | `doc/delta_design_review.rst` | failing cases found in the delta engine's plan, their fixes and covering tests |

The register offsets and fields are also given in the C headers `sd_regs.h`
(Stord-CDC) and `sd_delta_regs.h` (delta engine).

## Running

The machine needs Verilator 5 (the results below are from 5.052), slang,
Yosys with the yosys-slang plugin (`read_slang`), SymbiYosys, Python 3, gcc,
make and OpenSSL's libcrypto headers (`libssl-dev`). The sign-off targets also
need the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform, Icarus
Verilog, and `rumur` for the Murphi models. Regenerating the Rabin tables
(`rtl/include/gen_sd_rabin.py`) needs the Python package `galois`. Debian
packages Verilator, Icarus Verilog, rumur and `libssl-dev`. slang, yosys-slang
and SymbiYosys are built from their own sources, because Debian's `slang` is
the unrelated S-Lang library and its Yosys has no `read_slang`.

| Command | What it does |
| --- | --- |
| `make test` | reference model self-tests, unit benches and top-level tests of both builds and of the delta engine (also plain `make`) |
| `make lint` | Verilator `-Wall` and slang on both builds and the delta engine |
| `make elab` | Yosys elaboration of both builds and the delta engine, fails on latches, loops and bad nets |
| `make perf` | throughput, latency, reads in flight and ring stress at the top level |
| `make sweep`, `make sweep-delta` | the random tests of sd_top and of the delta engine on seeds 2 to 20, outside CI |
| `make formal` | SymbiYosys proofs (Formal proofs) |
| `make coverage` | line and branch coverage of the RTL and the cover points, fails below 90% |
| `make mutants` | the planted-fault table of Mutation testing against the unit benches |
| `make delta-perf` | the delta engine's performance figures at the top level |
| `make delta-mutants` | the delta engine's planted-fault table (Mutation testing, section Delta engine) |
| `make formal-delta` | SymbiYosys proofs of the delta engine's units (Formal proofs, section Delta engine) |
| `make delta-netlist` | the delta engine's netlist tests: reset from X in Icarus, and `identical` on the netlist with Liberty cell functions (`DELTA_NETLIST_TEST` names another) |
| `make coverage-delta` | line, branch and toggle coverage of the delta engine per unit and its cover points, fails below 90% of lines or branches |
| `make cutcheck` | the model's cuts of a data file against a cut list (see Known issues) |
| `make synth` | ASAP7 synthesis of both builds and the delta engine (`SD_BUILD=rabin`, `gear` or `delta` for one) and slow-corner timing |
| `make synth-delta`, `make synth-units-delta` | the same for the delta engine, whole and with its units kept apart |
| `make synth-units` | the same with the units kept apart, for the cells per unit |
| `make pnr` | unit-by-unit layout of both blocks on ASAP7, checked at the WC and BC corners (Layout), then `make netlist` for both builds and `make delta-netlist`, on the netlists of `make synth` |
| `make netlist` | netlist tests: reset from X in Icarus, and `single_random` on the whole netlist with Liberty cell functions |
| `make model` | Murphi models of the index protocol |
| `make help` | these targets, the options and the test names |

A single test runs by name, for example `make top_gear_single_random` or
`make unit-staging`. Each test prints one line, `PASS`, `FAIL` or `XFAIL` (a
failure listed in `dv/tests/known_failures.txt`) with its run time. A failing
test also prints the end of its log, and make stops there unless `-k` is
given. `make test` passes only if it ends with `test: every test passed`.
Logs go to `build/logs` and verdicts to `build/results` (`BUILD=<dir>` moves
the whole build), and `dv/bin/summary.sh` counts the verdicts there. A second
run compiles only what changed and runs every test again.

`make test` runs 276 tests, 78 of them the delta engine's. Run it in parallel
with `make -j4 JOBS=2 test`, where `JOBS` is the compile jobs of each Verilator
build (every core by default). At commit 5b59fb8, with 129 tests, that took 44
minutes on an 8-core machine shared at a load of about 20, of which each sd_top
build took 18. A single top-level test spends most of its first run building
sd_top.

The sign-off targets stop at once with a message when `FLOW_HOME` is not set.
CI runs `.ci/run`: lint, elab, test, formal (both blocks), coverage of sd_top,
the mutant shares of every sd_top unit and the 27 killed delta planted faults.

## Release

The RTL of `sd_top` is that of release 1.0 (commit e7f0f2d) with two mends.
The index write port presents the W beats of a bucket write while AWVALID
waits for AWREADY (commit 78ae947), and the index's idle bit resets to idle,
so STATUS reads 0x00000001 and a configuration write is accepted in the first
APB access after reset (commit f5d21bb). The ID register (0x000) still reads
0x53441000 in the Rabin build and 0x53441001 in the Gear build. Other commits
since the release add the delta engine and two macro sizes for it in
`rtl/common/sd_ram_1p.v`, which no RAM of `sd_top` uses, and otherwise change
only documents, verification and layout scripts. The block has every feature
of the specification, and no test or run shows data corruption or a hang.
Every unit of both blocks is laid out and passes, but the paths between units
are not timed in any layout, and the checks listed under Known issues were not
made.

## Measured results

Targets are the required figures of the block. Each figure names the make
target that measured it and the commit it was measured at. The simulation
figures are from seed 1 (`make perf` runs them all). The SHA-256 figure was
measured on the release RTL, whose SHA-256 bank is unchanged.

| Figure | Target | Rabin | Gear | Measured by | Commit |
| --- | --- | --- | --- | --- | --- |
| 16 streams, random data, 8 KiB average, bytes per cycle | at least 7.5 | 7.980 | 7.977 | `make top_rabin_perf16`, `make top_gear_perf16` | 22f3d44 |
| single stream, bytes per cycle | at least 0.48 | 0.751 | 0.687 | `make top_rabin_perf1`, `make top_gear_perf1` | 22f3d44 |
| latency, block with the last byte to the last beat of its record, first-bucket hits, 200-cycle memory, one stream, worst cycles | at most 600 | 492 | 492 | `make top_rabin_latency`, `make top_gear_latency` | 22f3d44 |
| same, every chunk of sixteen streams at full input rate, worst and mean cycles | at most 600 | 492, 377.9 | 495, 381.8 | `make top_rabin_latency_load`, `make top_gear_latency_load` | 22f3d44 |
| mean bucket reads in flight while a digest waits for its read, 300-cycle memory, chains and misses | 16 | 16.0 (15.994) | 16.0 (15.992) | `make top_rabin_inflight`, `make top_gear_inflight` | 22f3d44 |
| same, index alone, all misses and half hits | 16 | 16.0 (16.000), 16.0 (16.000) | | `make unit-index` (tests `index_inflight_miss`, `index_inflight`) | f5d21bb |
| SHA-256 cycles per block, back to back in one slot | 130 (budget of the microarchitecture) | 130 (1.00 block per 130 cycles) | | `make unit-sha` | e42c230 |
| line and branch coverage of `rtl/`, each build's own tests | at least 90% | 98.9% lines (522 of 528), 99.1% branches (746 of 753) | 100.0% lines (522 of 522), 99.2% branches (737 of 743) | `make coverage` | e1ca173 |
| same, all runs together | at least 90% | 100.0% lines (531 of 531), 99.6% branches (754 of 757) | | `make coverage` | e1ca173 |

Throughput counts kept input bytes over a steady window of 200,000 cycles
with every record checked. A bucket read counts from the cycle its ARVALID
rises through its RLAST. The in-flight window holds the cycles in which a
digest waits at the index port or in a lookup entry that is ready to read and
not yet issued. Fill and drain of the run are left out, and at the top level
almost all window cycles are of the second kind, because 24 lookup entries
rarely leave a digest waiting at the port.

## Sign-off runs

| Check | Result | Make target | Commit |
| --- | --- | --- | --- |
| CI on a clean clone with an empty HOME (lint, elab, test, formal, coverage, mutant shares, delta planted faults) | pass, 4,405 s beside two layout runs, 19,402 s of CPU | `.ci/run` | c7f4633 |
| test | 276 passed, 0 failed, in 734 s within `.ci/run` on a clean clone, beside two layout runs | `make test` | c7f4633 |
| formal | 11 proofs passed | `make formal` | e42c230 |
| formal, both blocks | 11 and 13 proofs passed, in 108 s within `.ci/run` | `make formal formal-delta` | c7f4633 |
| coverage of sd_top | pass, in 640 s within `.ci/run` | `make coverage` | c7f4633 |
| planted faults, whole table | 29 killed, 1 waived (m03) | `make mutants` | c06ad5f |
| planted faults, CI shares | 29 killed (m03, waived, is not in the shares), and the 27 delta planted faults of CI killed | `.ci/run` | c7f4633 |
| Murphi models of the index protocol | 6 model runs and 5 counterexample runs as expected, under five minutes of CPU per thread each | `make model` | 13bcd1d |
| seed sweep, 28 random tests on seeds 2 to 14 and 2 more on seeds 2 to 6, both builds | 748 runs passed | `make sweep` | 1fb3697 |
| seed sweep, 18 later tests on seeds 2 to 6 and 28 tests on seeds 15 to 20, both builds | 516 runs passed | `make sweep` | da2eb41 |
| delta seed sweep, 74 random tests on seeds 2 to 44 | 3,182 runs passed | `make sweep-delta` | f47ee03 |

`make synth` maps each whole build of `sd_top` and the delta engine to ASAP7
with the stock OpenROAD flow and times the netlist with OpenSTA at the slow
corner and 575 MHz, before placement, on data pins only. Synthesis gives the
paths and the cells and flops per unit (`make synth-units`).

| Build | Commit | Worst slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- | --- |
| Rabin | f13620d | +224.1 ps | 457,929 | 75,487 | 20 |
| Gear | f13620d | +210.1 ps | 459,835 | 75,821 | 27 |
| delta engine | f13620d | +185.9 ps | 100,176 | 12,737 | 32 |

`make pnr` lays both blocks out unit by unit with the partition and
constraints of Layout (at reduced sizes where a unit of `sd_top` is past
40,000 cells) and checks every run at the WC and BC corners. Every unit port
is timed against the clock as it arrives at a flop of the unit, with minimum
delays of 0 on both sides of a boundary, so the two runs of a boundary path
claim no hold delay that the path does not have (Layout, section
Constraints). The table gives the last attempt of each run. Earlier attempts
and their causes are in Layout, section Results. The runs at c7a05cc are from
one full `make pnr` of that commit. The RTL of every `sd_top` run is that of
the current sources, and later commits change only the settings of the runs
named with their own commit. Slack is in picoseconds, and minutes are the step
times of the flow added up, on a machine shared with simulations and a second
layout.

| Run | Commit | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Minutes | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `regs` | e8443fa | 7,436 | 542.9 | 4.7 | 827.3 | 1.6 | 0 | 0 | 12 | pass |
| `loop_rabin` | 475f97b | 8,597 | 328.1 | 42.8 | 895.9 | 18.0 | 0 | 0 | 34 | pass, 25 ps hold margin |
| `loop_gear` | e8443fa | 10,026 | 66.4 | 50.8 | 776.9 | 22.9 | 0 | 0 | 39 | pass, 25 ps hold margin |
| `front` | 22f3d44 | 25,725 | 19.9 | 61.9 | 738.0 | 8.8 | 0 | 0 | 43 | pass, 25 ps hold margin |
| `sha_bank`, 1 engine and 2 slots | d004fcf | 20,963 | 604.1 | 10.2 | 1047.5 | 3.1 | 0 | 0 | 53 | pass |
| `index_match_harness` | c7a05cc | 30,954 | 426.5 | 20.9 | 762.8 | 1.1 | 0 | 0 | 55 | pass |
| `index_rd_harness` | b30b799 | 21,727 | 281.0 | 54.2 | 700.6 | 21.3 | 0 | 0 | 70 | pass, 25 ps hold margin |
| `index_wr_harness` | d004fcf | 17,704 | 344.7 | 12.3 | 759.0 | 4.4 | 0 | 0 | 37 | pass |
| `index_post_harness` | c7a05cc | 13,111 | 207.3 | 11.4 | 844.5 | 4.1 | 0 | 0 | 23 | pass |
| `index_free` | e8443fa | 7,378 | 721.0 | 26.1 | 1077.4 | 10.4 | 0 | 0 | 14 | pass |
| `index_probe` | e8443fa | 1,921 | 769.7 | 13.7 | 918.9 | 8.4 | 0 | 0 | 8 | pass |
| `index_wb` | e8443fa | 1,472 | 805.1 | 16.3 | 980.4 | 7.3 | 0 | 0 | 9 | pass |
| `record`, 8 tags | 946334e | 26,699 | 627.4 | 38.9 | 1008.6 | 21.2 | 0 | 0 | 42 | pass, 25 ps hold margin |
| `builder` | c7a05cc | 32,384 | 63.1 | 15.9 | 780.8 | 4.8 | 0 | 0 | 46 | pass |
| `staging`, 8 tags and 2 slots | c7a05cc | 33,924 | 119.1 | 6.2 | 780.0 | 0.8 | 0 | 0 | 75 | pass |
| `delta_ingress` | a26278e | 3,217 | 718.6 | 18.4 | 959.2 | 10.3 | 0 | 0 | 14 | pass |
| `delta_anchor` | 48cc9a4 | 23,196 | 411.0 | 18.1 | 859.5 | 7.4 | 0 | 0 | 95 | pass |
| `delta_sketch` | a624d8b | 22,765 | 33.8 | 6.7 | 726.6 | 10.2 | 0 | 0 | 48 | pass |
| `delta_table` | 48cc9a4 | 10,593 | 239.0 | 26.5 | 945.7 | 6.6 | 0 | 0 | 39 | pass |
| `delta_store` | d77b7e0 | 8,950 | 436.7 | 60.3 | 772.1 | 29.2 | 0 | 0 | 105 | pass, 25 ps hold margin, 5 um halos |
| `delta_match` | f826e68 | 15,701 | 252.7 | 15.3 | 745.7 | 3.3 | 0 | 0 | 37 | pass |
| `delta_emit` | f826e68 | 4,108 | 414.8 | 16.4 | 751.3 | 5.1 | 0 | 0 | 10 | pass |
| `delta_result` | f826e68 | 9,457 | 673.3 | 46.7 | 983.7 | 22.3 | 0 | 0 | 24 | pass, 25 ps hold margin |
| `delta_regs` | f826e68 | 4,136 | 315.1 | 56.1 | 803.2 | 24.0 | 0 | 0 | 10 | pass, 25 ps hold margin |

`make netlist` checks the synthesized netlists of `sd_top`, and `make
delta-netlist` that of the delta engine, both run by `make pnr`. Started from
X in Icarus with the platform's cell models, each whole netlist leaves reset
with every control output known in each of the 600 cycles after the
synchronized release (`make netlist-x` for both builds and `make
delta-netlist-x`, all passing at f13620d). With cell functions read from the
ASAP7 Liberty files, the top-level test `single_random` with seed 1, in which
every record is checked against the reference model, passes in Verilator on
the Rabin netlist with 83 chunks in 278,645 cycles (the same chunks and cycles
as the RTL) and on the Gear netlist with 92 chunks in 272,492 cycles, and the
delta engine's test `identical` passes on its netlist with 17 records and 17
deltas in 84,748 cycles (`make netlist-test NETLIST_CELLS=liberty`, `make
delta-netlist-test`, at f13620d, whose RTL is the current one).

## Delta engine

The repository's second block, `sd_delta`, is a companion of Stord-CDC that
is used alone, with its own top, file list `rtl/sd_delta.f`, registers, C
header `sd_delta_regs.h`, documents and tests. For every chunk it computes a
similarity sketch of three 64-bit super-features. When software sends a base
chunk ahead of the chunk, it also encodes the chunk as a delta of COPY and
INSERT instructions against that base, at 8 bytes per cycle on one clock.

```
            +------------+   +-----------+   +-------------+
 s_axis --->| ingress    |-->| anchor    |-+>| sketch      |---------------+
 (TUSER,    | packing,   |   | 8 hashes  | | +-------------+               |
  TID)      | framing    |   | per beat  | +>| table 4,096 |--+ candidates |
            +------------+   +-----------+ | +-------------+  v            |
                                           +>| store       |<>| match     | |
                                             | base 64 KiB |  | cursor,   | |
                                             | window 8 KiB|  | compares  | |
                                             +-------------+  +-----+-----+ |
 m_axis_delta <-------------------------------------------| emit     |<--+ |
 m_axis_result <--- result (records in job order) <--------+----------+<---+
 apb ---> sd_delta_regs
```

- AXI4-Stream input of 64 bits with any TKEEP pattern. TUSER marks base and
  target parts, TID tags the job, parts hold 0 to 65,536 bytes.
- Content-defined anchors from a 16-byte cyclic-polynomial window hash, with a
  programmable mask and an 8-byte gap, the same in base and target.
- Sketch of twelve features and three super-features for every target.
- Anchor table of 4,096 entries with a base epoch, 64 KiB base buffer and an
  8 KiB target window in ASAP7 macros.
- Match unit with backward and forward compares at 8 bytes per cycle, a
  same-diagonal resume after a single differing byte and INSERTs of at most
  4,096 literals, a pure function of the job's bytes and the registers.
- Byte-packed delta on its own AXI4-Stream port with DELTA_LIMIT, and one
  record of eight beats per job in job order, with result credits.
- APB4 registers, nine 64-bit counters and an interrupt.

### Delta engine results

The simulation figures were measured at commit 441488d with seed 1. Only the
register file has changed since (its setup decode, at 8177284), and the tests
`delta_reset_random`, `delta_reset_in_record`, `delta_literal_end_slow_sink`
and `delta_backward_slow_sink` were added later. Input
bytes count base and target bytes over a steady window with both sinks always
ready.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| sketch jobs, random 8 KiB chunks, input bytes per cycle | at least 7.5 | 8.000 | `make delta_perf_sketch` |
| delta jobs, random 8 KiB base, target with 8 edits of 1 to 64 bytes, input bytes per cycle | at least 7.0 | 7.611 | `make delta_perf_delta` |
| same, 1% single-byte substitutions, input bytes per cycle | reported | 7.389 | `make delta_perf_edits1` |
| one substituted byte in a random 8 KiB target, instructions | exactly 3 | 3 in 16 of 16 jobs | `make delta_substitution` |
| random 8 KiB pairs with 1% edits that share a super-feature, C model alone | most | 60 of 100 | `make delta_model_selftest` |
| top-level tests, match unit bench and model self-test | all pass | 71 verdicts, all PASS | the `delta_*` and `unit-delta-match` targets of `make test` |
| worst slack, slow corner, 575 MHz, before placement | at least 0 | +185.9 ps (commit f13620d) | `make synth` |
| cells, whole engine | near 60,000 (plan) | 100,176, with 12,737 flops and 32 RAM macros (commit f13620d) | `make synth` |
| layout of every unit, WC and BC, no negative slack, no DRC violation, every net routed | pass | all nine units pass (commits a26278e to d77b7e0) (Layout, section Results) | `make pnr` |
| netlist from X and `identical` on the netlist | pass | pass (commit f13620d) | `make delta-netlist` |
| largest unit | at most 40,000 cells | anchor unit, 23,387 (commit b0420d4) | `make synth-units-delta` |


## Known issues

- The chunking rules and the Rabin polynomial are the specification's and have
  not been matched against the deployed software chunker, because none of its
  cut lists are available. To tie the builds to it, an integrator supplies a
  sample data file, the deployed chunker's cut list for it (one chunk end
  offset a line) and the register settings it uses (MIN_SIZE, AVG_SIZE,
  MAX_SIZE, MASK_STRICT, MASK_LOOSE and, for the Gear build, its 256-word Gear
  table). For the Rabin build the integrator sets the polynomial constant
  `POLY` in `rtl/include/gen_sd_rabin.py`, regenerates
  `rtl/include/sd_rabin_poly.vh` with it, and sets `RABIN_POLY` in the
  reference model to match (`make test-model` fails while they differ). The
  Gear table and masks need no rebuild, because they are loaded through the
  registers. `make cutcheck BUILD_KIND=rabin|gear CONFIG=<settings>
  DATA=<file> CUTS=<list>` then compares the model's cuts with the list and
  fails on the first difference or a missing input. Until it passes on the
  deployed chunker's data, boundaries may differ from stored data although
  every test passes.
- Reads in flight reach 16 only while write-back keeps up. With 700 tiny
  files (1 to 40 bytes) that all miss a full home bucket (BUCKETS 16, so
  65,536 home buckets, CHAIN_LIMIT 8, every home bucket holding three
  entries and no overflow, 300 cycles of memory latency for reads and for writes), 697 of the 700
  lookups spill, and each spill holds its write-back entry for two serial
  writes. The mean number of bucket reads in flight is then 7.0 with sixteen
  streams and 7.7 to 8.0 with one or four streams, in both builds. With one
  or four streams 15.2 to 15.7 writes are outstanding, close to the 16
  write-back entries, so write-back bounds the reads. With sixteen streams
  only 13.7 to 13.9 are, so the supply of digests sets the figure more than
  write-back does (`make top_rabin_inflight_spill16`,
  `make top_rabin_inflight_spill4`, `make top_rabin_inflight_spill1` and the
  same for `top_gear_`, seed 1; Design review, row L2).
- Every run of both blocks passes at its last attempt (Layout, section
  Results). Five runs needed the 25 ps hold repair margin after missing hold
  by 0.9 to 6.1 ps without it, and `delta_store` needed a legalization move
  limit of 100 um and 5 um macro halos after three failed attempts.
- `sha_bank` is laid out at one engine and its two slots (20,963 cells), the
  piece that the bank repeats, because at two engines and four slots it did
  not finish detailed routing at 14.1 GB. The `staging` run holds the rings,
  dispatch and the tag pool with a stand-in for the block builder (33,924
  cells), and the builder has a run of its own. The `sd_index`, `sd_top` and
  `sd_delta` glue is laid out only within the whole blocks, and no assembled
  block is laid out. A plain `make pnr` runs every layout one after the other
  and then the netlist tests. It has not been run from end to end at one
  commit. Its runs were made at the commits of the table in Measured results,
  and the figures of its runs at c7a05cc were printed by the `check.py` of
  that commit, before the checks of the routed constraints and the
  parasitics were added, and were not checked again.
- The unit runs sign off hold at a boundary only up to the skew between the
  clock trees of the two units, which no unit run can see. The margin is the
  sender's clock-to-Q delay less the receiver's hold time, about 22 ps at BC
  (Design review, row P3). There is no layout of an assembled block, so
  hold across unit boundaries at BC is not timed there. The same holds for
  the delta engine.
- The setup budget of the unit runs gives each side of a boundary 80% of the
  period, so a path with deep logic on both sides of a boundary passes both
  runs and fails in the block (Design review, row P2). No run checks for such
  paths. `make synth` times the whole block flat, across unit boundaries, but
  before placement and without wires. In the delta engine such chains are
  concrete: a ready chain from the anchor table through the match unit, the
  store and the top's AND into the anchor and an ingress flop crosses five
  units in one cycle and takes 1,352 ps of the 1,739 ps period before
  placement, and four more chains have 685 to 923 ps of slack there (Delta
  engine design review, rows L1 and L2). They are not cut by flops in this
  release.
- The reset from the top's synchronizer flop to the other units is timed in
  no run, because it is not a port of the `front` harness and `make synth`
  times data pins only (Design review, row P4). The delta engine's
  synchronizer and its reset net are in no run at all (Delta engine design
  review, row L5).
- `make synth-units` and `make synth-units-delta` have not been run on the
  current RTL. Their cells per unit (Synthesis) are those of the release RTL
  and of commit b0420d4.
- The block builder is 32,384 cells with only 2,687 flops and no per-slot
  block buffer. Each of its 16 slots looks up its stream's staged byte pointer
  and final sequence from all 16 streams every cycle, which takes 8,881 cells,
  and the rotate of the gathered ring words into the block is 64 separate
  byte choices, which take 5,859 (Layout, section Block builder size). The
  builder grows by 1,339 cells per slot, so it stays large in any reduced run.
  The RTL of release 1.0 is frozen, and the builder is laid out as it is.
- The index sub-modules carry their wide internal buses as ports, and alone
  they cannot be laid out at the partition's utilization (`index_rd` and
  `index_post` failed twice that way). They are now laid out in harnesses that
  drive and capture those buses with flops, at 191 to 466 pins and 13,111 to
  30,954 cells. The harness timing on those buses is flop to flop inside one
  die, not held to the 20% port budget of the other runs, so the paths between
  the sub-modules are timed only in `make synth`. All four harness runs
  pass.
- The platform's flop models do not simulate correctly in Verilator 5.052,
  which runs their sequential UDP tables with blocking assignments, so
  `netlist_rabin_sd_loop_single_random` fails and is listed, while every
  netlist test with the Liberty cell functions passes.
- Planted fault m03 of Mutation testing survives and is waived with its
  reason in the same document.
- The test `abort_full` checks that at least 32 records wait with the input
  blocked, not that all 64 chunk tags are held. By the bench's count the input
  blocks at 61 tags, and the specification does not state how many tags a
  blocked input leaves free.
- FREE_EMPTY can count fewer probes than waited. Waiting probes are counted
  one per cycle, lowest write-back entry first, so a probe whose wait ends
  before its turn is not counted, as the specification states. The
  interrupt is raised all the same, and no data is affected.
- Review row S1 (the first item above) has no test of its own.
- Some cases are reached only by chance or not at all in the tests. The
  32-bit carry into a counter's high word and the 64-bit wrap cannot be
  reached in simulation, because no counter can be preloaded. Resets are aimed
  at read and write bursts, record back-pressure, APB phases, a stalled input
  beat, a Gear table load and the other configuration writes, the gap between
  a write address and its first data beat, a window with only write responses
  open, and a link write (Code coverage, section Reset aim tests). In the
  Rabin build, where the Gear window is unmapped, `reset_gear_load` aims at
  the configuration writes only. The block never presents a W beat ahead of
  its AW, so the bench memory's acceptance of that order is exercised only by
  the bench test `memory_w_ahead`, on a port bundle with no block behind it.
- Chains of different home buckets that share a bucket are tested with one
  probe in flight only (`index_shared_chain`). The specification orders probes
  only within one home bucket and does not say what two probes of different
  home buckets do when they meet in a shared bucket. The model's index audit
  cannot walk more than 2^24 home buckets, so `index_large_table` compares the
  bench and model memory images word by word and looks up every NEW digest
  instead.
- A hash that restarted at a cut or at an instance start could not be seen at
  the ports, because MIN_SIZE of at least 2048 keeps the 64-byte window inside
  the chunk. The loop's unit bench compares the hash itself with the model.
- `make sweep` has run its default seeds 2 to 20 on 28 tests (seeds 15 to 20
  at da2eb41), the 18 tests added to the sweep later on seeds 2 to 6, and
  `final_lengths` and `second_pass` on seeds 2 to 6 only. Seeds 7 to 20 of
  the 18 later tests have not been run. The reset aim and edge tests ran on
  seeds 1 to 3 when they were written and have not been swept.
- The dynamic-Huffman LZ77 compressor, the companion block that compresses
  unique chunks at 8 bytes per cycle, is not built. The delta engine was built
  first, and the compressor is the next companion block. It has no plan or RTL
  yet.
- Delta engine: the whole engine synthesizes to 100,176 cells, well above the
  60,000 cells that its plan expected (Synthesis, section Delta engine). The
  anchor unit's eight copies of the hash table in logic and the sketch's twelve
  constant multipliers take most of it. No unit is above the 40,000 cells of a
  layout run.
- Delta engine: its netlist passes the reset check and `identical` with the
  Liberty cell functions in `make pnr` (Synthesis, section Delta engine), but
  not the performance and cover tests, and that run is not in CI.
- Delta engine: its coverage (`make coverage-delta`, Code coverage, section
  Delta engine) is not in CI. One of its code points, the saturation of a
  part length at 2^32 - 1, needs a part of 4 GiB and is counted as missed.
  Four points of the match unit that no input can reach are excluded with
  their reasons, and assertions check in every delta test that they stay
  unreached.
  Its seed sweep (`make sweep-delta`, Code coverage, section Delta engine
  seed sweep) is not in CI either. At f47ee03 it passed 3,182 runs, its 74
  tests on seeds 2 to 44.
- Delta engine: the result record fields and the ingress packing and job
  reports are proved only to depths 24, 12 and 14 (Formal proofs, section
  Delta engine), so the 65,536-byte cut and the TOO_LONG bits are reached by
  no proof. The anchor, sketch and match units have no proofs. The emit,
  table and store proofs are complete, but they follow only bit 0 of each data
  byte and reset only in the first cycle (Formal proofs, section Delta
  engine).
- Delta engine: of its 30 planted faults (Mutation testing, section Delta
  engine) 27 are killed and run in CI, d21 and d22 are proved equivalent and
  d11 is waived. d22 changes only the positive part of each sketch
  multiplier, whose difference with the negative part stays the same, so it
  survives every test. A SymbiYosys miter of the sketch unit proves the two
  designs equal (Mutation testing, section Proof of d22), and the same job
  fails on two controls that are not equivalent (`make
  delta-proof-controls`). `make delta-mutants` reports d21 and d22 as proven,
  but the whole table has not been run in one go since.
- Delta engine: with 1% single-byte edits, 60 of 100 random 8 KiB pairs share
  a super-feature with their base in the model's self-test. That is most of
  them, as the plan asks, but a sketch of fewer features per super-feature
  would find more of them.
- Delta engine: a 64-bit counter's high word cannot become non-zero in
  simulation. The proofs `delta_counter` and `delta_snapshot` (Formal proofs,
  section Delta engine) show the carry and the LO-read capture of the high
  word for any count.
- `reset_storm` fails in the Rabin build on seed 3 (not a CI seed). Its
  second round never reaches its aim of a reset inside a write burst while a
  read is open, within the test's limit of 200,000 cycles, although every
  record of the round matches the model. The test passes on that seed with
  the release RTL, so the mend of the index write port moved its timing. Why
  the aim is missed has not been looked into.
- The tests `mem_aw_with_w`, `first_access_status`, `first_access_config`,
  `abort_offset_two` and the three `inflight_spill` tests have run on seeds 1
  to 3 only, and the delta engine's `reset_first_regs`, `reset_first_beat`
  and `clearing_end_config` on seeds 1 to 3 only. In the first-access tests
  every reset in traffic fell with a read open and no write open, so a reset
  with a write in flight before the first access was never reached.
- The `inflight_spill` tests see only the ports, so they report reads and
  writes in flight but not how often a digest waited for its read.
- Delta engine: its older tests take the register offsets and reset values
  from the include `rtl/include/sd_delta_regs.vh`, so a wrong constant there
  would pass them. The first-access tests type the values in from the
  register map.
- The CI time has not been measured on an idle machine. At c7f4633
  `.ci/run` took 4,405 s beside two layout runs on 8 cores (test 734 s,
  formal 108 s, coverage 640 s, mutants 428 s, delta planted faults 2,440 s)
  and 19,402 s of CPU, so the aim of half an hour is missed. The delta planted
  faults take most of it, each about 330 s there.
