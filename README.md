# Mineral-CSE

Mineral-CSE is a compressed time-series search engine. It evaluates range
predicates directly on run-length-encoded historian blocks in host memory and
writes match intervals, per-block statuses and aggregates back. It reads 32
bytes of compressed data per cycle from a 256-bit AXI4 port, decodes in
parallel lanes, queues 64 jobs, and contains corrupt blocks: a bad block is
reported and skipped and never stalls the engine.

```
  AXI4-Lite ──► front end ─────────────────────────────────────► completion ring, irq
                   │ job                                 ▲
                   ▼                                     │
  AXI4 AR/R ◄─► read DMA ◄── directory scanner ──► dispatcher ──► reorder ──► merge ──► write DMA ──► AXI4 AW/W/B
                  │   ▲          (zone maps)           │   ▲         │     └► aggregator ──┘  ▲
                  │   └────────── payload fetch ◄──────┘   │         └► error manager ────────┘
                  ▼                                        │
              integrity ──► decode lane ──► predicate ──► interval builder ──► result queue
              (CRC-32C)      (x lanes)      (+ divider)    + aggregate lane
```

## Features

- AXI4-Lite registers, 64-entry submission and completion rings, doorbells
  and a coalesced level interrupt.
- AXI4 read DMA with 16 outstanding 1 KiB bursts, out-of-order reassembly by
  ID and a window check on every address.
- Directory pass with header checks, header CRC and zone-map pruning in
  three-valued logic, then a candidate pass that fetches only candidate
  payloads.
- CRC-32C at 32 bytes per cycle, decode lanes that check every structural
  rule, a predicate of up to eight range terms in up to eight products,
  float total order with a NaN policy, and run splitting at time edges.
- In-order commit with speculative streaming of the head block, interval
  joins across blocks, rollback of flagged blocks, and skip or abort policy.
- Aggregates (count, minimum, maximum, first, last, time in range, integer
  sum). Time buckets are specified, and this version writes them as zero.

The documents are in `doc/`: the interface specification, the
microarchitecture with a chapter per unit, the verification plan, the design
review, the commit protocol model, physical design and the known issues.
Tool versions and which tool runs each step are described in `tools/`.

## Building and testing

The test command, which CI runs:

    make lint elab test coverage formal mutants

`make test` runs the model self-test, the unit testbenches and the top-level
tests on the product configuration of eight lanes, plus a subset on one lane.
`make model` runs the protocol model, `make synth` synthesizes the whole
design, and `make pnr` places and routes it unit by unit. These three run
outside CI. The tools behind each target are listed in `tools/`.

## Measured results

| Measurement | Make target | Result | Target |
|---|---|---|---|
| Throughput, eight lanes | `make test` (`throughput`) | 10.04 to 10.23 GB/s | 10.0 GB/s |
| Payload fetched at 5% admitted | `make test` (`pruning_measure`) | 6.07% | under 8% |
| Structural detection, 1,000 blocks | `make test` (`fuzz_corpus`) | 448 of 448 | 99% |
| Decode lane rate on runs | `make test` (`unit-lane`) | 4.13 bytes per cycle | 4.0 |
| Line and branch coverage | `make coverage` | 97.1% and 98.0% | 90% |
| Formal proofs | `make formal` | 3 jobs pass, one bounded at 20 cycles | |
| Mutants killed | `make mutants` | 29 of 30, one equivalent and waived | 30 |
| Whole-design setup slack at 360 MHz | `make synth` (layout estimate) | +0.9 ps, 920,760 cells | 0 ps |
| Units placed and routed clean | `make pnr` | 4 of 6 laid out | all |

The throughput margin is thin, and time buckets are written as zero in this
version. These and every other open item are listed in the
known issues document.
