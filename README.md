# Stord-CDC

Stord-CDC is a sixteen-stream content-defined chunking and deduplication front
end. It cuts each stream into 2 to 64 KiB chunks with a Rabin or Gear rolling
hash at 8 bytes per cycle, hashes every chunk with SHA-256 in eight interleaved
engines, resolves each digest against a dedup index in memory with 24 lookups
and up to 16 bucket reads in flight, and emits one record per chunk in cut
order. The RTL is
Verilog-2005 and runs on one clock, with a target of 575 MHz on ASAP7.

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

The ports, registers and formats are specified in `doc/interface.rst`. The
microarchitecture is described in `doc/design.rst`, and the review findings
with their covering tests in `doc/design_review.rst`.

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
| `make test` | reference model self-test, unit benches and top-level tests of both builds (also plain `make`) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, fails on latches, loops and bad nets |
| `make perf` | throughput, latency, reads in flight and ring stress at the top level |
| `make formal` | SymbiYosys proofs of `doc/formal.rst` |
| `make coverage` | line and branch coverage of the RTL and the cover points, fails below 90% |
| `make mutants` | the planted-fault table of `doc/mutants.rst` against the unit benches |
| `make cutcheck` | the model's cuts of a data file against a cut list (see Known issues) |
| `make synth` | ASAP7 synthesis of both builds (`SD_BUILD=rabin` or `gear` for one) and slow-corner timing |
| `make synth-units` | the same with the units kept apart, for the cells per unit |
| `make pnr` | unit-by-unit layout on ASAP7, checked at the WC and BC corners (`doc/layout.rst`) |
| `make netlist` | netlist tests: reset from X in Icarus, and a top-level test with a unit netlist |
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

`make test` builds 12 simulators and runs 129 tests. Run it in parallel with
`make -j4 JOBS=2 test`, where `JOBS` is the compile jobs of each Verilator
build (every core by default). On an 8-core machine shared at a load of about
20, that took 44 minutes, of which each sd_top build took 18, and a serial run
had finished 57 tests after 30 minutes. A single top-level test spends most of
its first run building sd_top.

The sign-off targets stop at once with a message when `FLOW_HOME` is not set.
CI runs `.ci/run`: lint, elab, test, formal, coverage and the mutant shares of
every unit.

## Measured results

Targets are the customer's. Each figure names the make target that measured
it. The simulation figures are from seed 1 at commit 94b7826.

| Figure | Target | Rabin | Gear | Measured by |
| --- | --- | --- | --- | --- |
| 16 streams, random data, 8 KiB average, bytes per cycle | at least 7.5 | 7.984 | 7.972 | `make top_rabin_perf16`, `make top_gear_perf16` |
| single stream, bytes per cycle | at least 0.48 | 0.746 | 0.756 | `make top_rabin_perf1`, `make top_gear_perf1` |
| latency, block with the last byte to the last beat of its record, first-bucket hits, 200-cycle memory, one stream, worst cycles | at most 600 | 492 | 492 | `make top_rabin_latency`, `make top_gear_latency` |
| same, every chunk of sixteen streams at full input rate, worst and mean cycles | at most 600 | 492, 379.2 | 492, 377.5 | `make top_rabin_latency_load`, `make top_gear_latency_load` |
| mean bucket reads in flight while a digest waits for its read, 300-cycle memory, chains and misses | 16 | 16.0 (15.993) | 16.0 (15.993) | `make top_rabin_inflight`, `make top_gear_inflight` |
| same, index alone, all misses and half hits | 16 | 16.0 (16.000) | | `make unit-index` (tests `index_inflight_miss`, `index_inflight`) |
| SHA-256 cycles per block, back to back in one slot | 130 | 130 | | `make unit-sha` |
| line and branch coverage of `rtl/`, seed 1, both builds | at least 90% | 100.0% lines, 99.6% branches | | `make coverage` |

Throughput counts kept input bytes over a steady window of 200,000 cycles
with every record checked. A bucket read counts from the cycle its ARVALID
rises through its RLAST. The in-flight window holds the cycles in which a
digest waits at the index port or in a lookup entry that is ready to read and
not yet issued. Fill and drain of the run are left out, and at the top level
almost all window cycles are of the second kind, because 24 lookup entries
rarely leave a digest waiting at the port.

## Sign-off runs

`make synth` maps each whole build to ASAP7 with the stock OpenROAD flow and
times the netlist with OpenSTA at the slow corner and 575 MHz, before
placement, on data pins only. `doc/synthesis.rst` gives the paths and the
cells and flops per unit (`make synth-units`).

| Build | Commit | Worst slack | Cells | Flops | RAM macros |
| --- | --- | --- | --- | --- | --- |
| Rabin | 4268c66 | +233.8 ps | 457,300 | 75,708 | 19 |
| Gear | 4268c66 | +113.1 ps | 454,314 | 76,042 | 26 |

`make pnr` lays the block out unit by unit with the partition and constraints
of `doc/layout.rst` and checks every run at the WC and BC corners. Slack is in
picoseconds.

| Run | RTL at | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `loop_rabin` | 4268c66 | 8,597 | 294.1 | 57.1 | 772.8 | 27.6 | 0 | 0 | pass |
| `loop_gear` | 4268c66 | 10,026 | 234.3 | 43.3 | 774.9 | -1.6 | 0 | 0 | fail, BC hold |
| `regs` | 4268c66 | 7,011 | 529.3 | 83.1 | 820.8 | 12.8 | 0 | 0 | pass |
| `index_probe` | 4268c66 | 1,842 | 736.2 | 84.2 | 901.9 | 8.6 | 0 | 0 | pass |
| `index_wb` | 4268c66 | 1,466 | 785.4 | 79.6 | 979.4 | 9.4 | 0 | 0 | pass |

`make netlist` starts each whole synthesized netlist (commit 4268c66) from X
in Icarus with the platform's cell models. Every control output is known in
each of the 600 cycles after the synchronized release, on both builds. The
top-level test `single_random` passes in Verilator with the synthesized
netlist of `sd_loop` and, separately, of `sd_index` (from `make synth-units`,
commit 4268c66) in place of their RTL, with cell functions read from the
ASAP7 Liberty files (`make netlist-unit NETLIST_CELLS=liberty`,
`NETLIST_UNIT=sd_loop` or `sd_index`).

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
- Reads in flight reach 16 only while write-back keeps up. If every lookup
  spills, a write-back entry holds each miss for two serial writes and reads
  fall to about 8 at 300 cycles of memory latency (design review row L2).
  Over every cycle in which any lookup is ready, the top-level figure is 15.5,
  because upstream (64 chunk tags) does not always supply 16 lookups.
- Layout is incomplete. Only the five runs above have been laid out, all from
  commit 4268c66, before the index read ID pool and the record locator RAM.
  The front end, the reduced SHA-256 bank, the other index sub-modules, the
  reduced record unit, the block builder and the reduced staging run have been
  synthesized only, and `regs`, `index_probe` and `index_wb` must be laid out
  again on the current RTL.
- The Gear boundary loop misses hold at the BC corner by 1.6 ps after two
  layout attempts (`make pnr`, run `loop_gear`). The path runs from a stage
  register into an address pin of a Gear table macro whose clock arrives about
  94 ps late. Setup has 234 ps of margin.
- The `staging` layout run is 45,665 cells even at 8 tags and 2 slots, above
  the 40,000-cell limit of a run, because the block builder does not shrink.
  The `sd_index` and `sd_top` glue is laid out only within the whole block.
- `make synth` and the netlist tests were run at commit 4268c66, before the
  index read ID pool (24 lookup entries, a new RLAST-to-AR path) and the record
  locator RAM. The whole design has not been synthesized since.
- No top-level test has run on the whole netlist. With the platform's cell
  models it did not finish elaborating in Verilator (stopped after 38 minutes
  at 4.9 GB), and the Liberty cell functions have not been tried on it. The
  platform's flop models do not simulate correctly in Verilator 5.052, which
  runs their sequential UDP tables with blocking assignments, so
  `netlist_rabin_sd_loop_single_random` fails and is listed, while the same
  test with Liberty cell functions passes.
- Planted fault m03 of `doc/mutants.rst` survives and is waived with its
  reason in the same document.
- The test `abort_full` checks that at least 32 records wait with the input
  blocked, not that all 64 chunk tags are held. By the bench's count the input
  blocks at 61 tags, and the specification does not state how many tags a
  blocked input leaves free.
