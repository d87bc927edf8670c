# Mineral-CSE

Version 1.1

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
  float total order with a NaN policy, and run splitting at time edges on a
  shared divider behind a registered request port.
- XOR-coded float segments: each lane reads XOR groups through a bit window
  of its own, one code or a string of up to 32 repeat codes per cycle, and
  checks their windows, pad bits and lengths as it goes.
- Lane slices whose units meet at registered ready paths, so no handshake
  passes through more than one unit between registers.
- In-order commit with speculative streaming of the head block, interval
  joins across blocks, rollback of flagged blocks, and skip or abort policy.
- Aggregates (count, minimum, maximum, first, last, time in range, integer
  sum) and up to 1,024 fixed-width time buckets, with the head block's bucket
  partials held apart and merged only when it commits.
- Per-block containment: a status byte and quarantine entry for every flagged
  block, a decode watchdog that ends a block held by memory and lets its lane
  go on, and a fatal read timeout for a read that never returns.

The documents are in `doc/`: the interface specification, the
microarchitecture with a chapter per unit, the verification plan, the design
review, the commit protocol model, physical design and the known issues.
Tool versions and which tool runs each step are described in `tools/`.

## Building and testing

The test command, which CI runs:

    make lint elab test coverage formal mutants

`make test` runs the model self-test, the unit testbenches and the top-level
tests on the product configuration of eight lanes, plus a subset on one lane
and two jobs on small result queues, and the measurements of the targets.
`make model` runs the protocol model, `make synth` synthesizes the whole
design and `make cross-unit` lists its paths between units, `make pnr` places
and routes it unit by unit (the design is far above 40,000 cells), `make
pnr-top` places and routes the whole top with one lane and every other size
at its product value, and `make gate-top` runs
a top-level test on the synthesized netlist of the one-lane configuration.
These run outside CI. The tools behind each target are listed in
`tools/`.

## Measured results

| Measurement | Make target | Result | Target |
|---|---|---|---|
| Throughput, eight lanes | `make test` (`throughput`, seeds 1 to 8) | 10.03 to 10.15 GB/s, lowest on seed 1 | 10.0 GB/s |
| Throughput with 1,024 buckets, an edge every three runs | `make test` (`bucket_throughput`) | 9.49 GB/s | none |
| XOR decode rate, eight lanes | `make test` (`xor_rate`) | 8.50 samples per cycle | 7.0 |
| Payload fetched at 5% admitted | `make test` (`pruning_measure`) | 6.07% | under 8% |
| Structural detection, 20,000 blocks | `make test` (`fuzz_corpus:1:+blocks=20000`) | 9,052 of 9,052, and 2,311 of 2,311 in blocks with XOR groups | 99% |
| Decode lane rate on runs | `make test` (`unit-lane`) | 4.13 bytes per cycle | 4.0 |
| Line and branch coverage | `make coverage` | 97.9% and 98.7% | 90% |
| Cover points of the test plan | `make test` | 82 of 82 | all |
| Formal proofs | `make formal` | 7 jobs pass, the bucket commit without a bound, two reorder properties bounded at 20 cycles | |
| Mutants killed | `make mutants` | 37 of 39, two equivalent and waived | 30 |
| Whole-design setup at 360 MHz | `make synth` (layout estimate) | +78 ps, 1,229,401 cells | no negative slack |
| Whole top, one lane, placed and routed | `make pnr-top` | 0 router DRC, setup and hold met at both corners (worst hold 8.37 ps), equivalent with the checker's control rule off | all |
| Units placed and routed clean | `make pnr` | 20 of 20 unit tops, each on its latest RTL | all |
| Gate-level top test, one lane | `make gate-top` | `basic_job` and reset from X pass | pass |

Open items are listed in the known issues document.
