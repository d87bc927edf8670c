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

The interface is specified in `doc/interface.rst`, the units in
`doc/microarchitecture.rst` and `doc/units/`, the tests in
`doc/verification.rst`, and the design review in `doc/design_review.rst`.
Tool versions and which tool runs each step are in `tools/README.rst`.

## Building and testing

The test command, which CI runs:

    make lint elab test

`make model` runs the protocol model. Other targets are listed in the
Makefile.

## Measured results

Results are filled in from the make target that measured them.

## Known issues

See `doc/known_issues.rst`.
