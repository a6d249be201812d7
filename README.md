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
| `make test` | reference model self-test, unit benches and top-level tests |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, fails on latches, loops and bad nets |
| `make synth` | ASAP7 synthesis with the OpenROAD flow and slow-corner timing |
| `make model` | Murphi models of the index protocol (needs `rumur`) |

CI runs `.ci/run`, which installs the packages it needs and runs lint, elab and
test.

## Measured results

No figure has been measured yet.

## Known issues

- The chunking parameters (polynomial, Gear table, start state, match test)
  have not been checked against the deployed software chunker, because no cut
  lists from it are available.
