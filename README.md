# Stord-CDC

Stord-CDC is a sixteen-stream content-defined chunking and deduplication front
end. It cuts each stream into 2 to 64 KiB chunks with a Rabin or Gear rolling
hash at 8 bytes per cycle, hashes every chunk with SHA-256 in eight interleaved
engines, resolves each digest against a dedup index in memory with up to 16
probes in flight, and emits one record per chunk in cut order. The RTL is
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
            | order     |   | 16 probes |   | 8 engines x 2   |   | blocks      |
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
  equal digests in flight.
- Per-stream records in cut order on AXI4-Stream, with END and ABORT markers.
- Abort by stream, APB4 registers, 64-bit counters and an interrupt.

The ports, registers and formats are specified in `doc/interface.rst`. The
microarchitecture is described in `doc/design.rst`, and the review findings
with their covering tests in `doc/design_review.rst`.

## Running

The machine needs Verilator 5, slang, Yosys with read_slang, gcc and OpenSSL's
libcrypto headers (`libssl-dev`).

| Command | What it does |
| --- | --- |
| `make test` | reference model self-test, unit benches and top-level tests of both builds |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, fails on latches, loops and bad nets |
| `make perf` | throughput, latency, reads in flight and ring stress at the top level |
| `make formal` | SymbiYosys proofs of `doc/formal.rst` |
| `make coverage` | line and branch coverage of the RTL and the cover points, fails below 90% |
| `make mutants` | the planted-fault table of `doc/mutants.rst` against the unit benches |
| `make synth` | ASAP7 synthesis with the OpenROAD flow and slow-corner timing (needs `FLOW_HOME`) |
| `make model` | Murphi models of the index protocol (needs `rumur`) |

A single test runs by name, for example `make top_gear_single_random` or
`make unit-staging`. Logs go to `build/logs` and verdicts to `build/results`.
CI runs `.ci/run`, which installs the packages it needs and runs lint, elab,
test, formal, coverage and the mutant shares of every unit.

## Measured results

Targets are the customer's. Each figure names the make target that measured it.

| Figure | Target | Rabin | Gear | Measured by |
| --- | --- | --- | --- | --- |
| 16 streams, random data, 8 KiB average, bytes per cycle | at least 7.5 | 7.984 | 7.972 | `make top_rabin_perf16`, `make top_gear_perf16` |
| single stream, bytes per cycle | at least 0.48 | 0.746 | 0.756 | `make top_rabin_perf1`, `make top_gear_perf1` |
| latency, block with the last byte to record out, first-bucket hits, 200-cycle memory, worst cycles | at most 600 | 485 | 485 | `make top_rabin_latency`, `make top_gear_latency` |
| mean bucket reads in flight while probes wait, 300-cycle memory, chains and misses | 16 | 15.54 | 15.43 | `make top_rabin_inflight`, `make top_gear_inflight` |
| same, all misses, index alone | 16 | 15.36 | | `make unit-index` (test `index_inflight_miss`) |
| SHA-256 cycles per block, back to back in one slot | 130 | 130 | | `make unit-sha` |
| line and branch coverage of `rtl/`, seed 1, both builds | at least 90% | 99.8% lines, 99.5% branches | | `make coverage` |

Throughput counts kept input bytes over a steady window of 200,000 cycles
with every record checked. The figures are from seed 1.

`make synth` (Rabin build, commit 914ae9a) maps the whole block to ASAP7 with
the stock OpenROAD flow and times the netlist with OpenSTA at the slow corner
and 575 MHz, before placement, with an ideal clock and no wire load, on data
pins only. The worst slack is +233.8 ps with no failing path, and the netlist
has 457,300 cells. The worst path runs from the staging exit stage into a ring
RAM. The Gear build was not synthesized as a whole, only its boundary loop
(worst slack +335 ps).

## Known issues

- The chunking parameters (the polynomial, start state, match test and size
  rules) are the plan's. They have not been checked against the deployed
  software chunker, because no cut lists from it are available. Until they
  are, boundaries may differ from stored data although every test passes.
- Bucket reads in flight average 15.5, not 16, while probes wait at 300
  cycles of latency. Every probe entry is busy, and about ten cycles per probe
  go to the response pipeline, posting and the compare stages.
- Planted fault m03 of `doc/mutants.rst` survives and is waived with its
  reason in the same document.
- At most four ABORT records of one stream can wait for a chunk tag. A fifth
  ABORT write to that stream before they leave is not supported, and only a
  bound assertion catches it.
- No layout has been run (`make pnr` does not exist yet). The SHA-256 bank
  alone is about 146,000 cells, so layout must go per unit or at reduced size.
- The index bench's image audit rejects CHAIN_LIMIT 0, so `index_random` with
  `+chain_limit=0` fails in the bench although the design's results match the
  model. The register file refuses CHAIN_LIMIT 0 anyway.
