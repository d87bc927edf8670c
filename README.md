# Mineral-CSE

Version 1.3

Mineral-CSE is a compressed time-series search engine. It evaluates range
predicates directly on run-length-encoded historian blocks in host memory and
writes match intervals, per-block statuses and aggregates back. It reads 32
bytes of compressed data per cycle from a 256-bit AXI4 port, decodes in
parallel lanes, queues 64 jobs, and contains corrupt blocks: a bad block is
reported and skipped and never stalls the engine.

```
  AXI4-Lite ──► front end ─────────────────────────────────────────────────────► completion ring, irq
                   │ job, phase                                          ▲                    ┌► window writer ────────────┐
                   ▼                                                     │                    │                            ▼
  AXI4 AR/R ◄─► read DMA ◄── directory scanner ──► window walk ──► dispatcher ──► reorder ──► merge ──► pattern ──► write DMA ──► AXI4 AW/W/B
                  │ ▲ ▲         (zone maps)             │            │  ▲            │      └► aggregator ────────────┘  ▲
                  │ │ └─────── window list ─────────────┘            │  │            └► error manager ───────────────────┘
                  │ └─────── payload and window fetch ◄──────────────┘  │
                  ├────────────────────────► window queue               │
                  ▼                                ▼                    │
              integrity ──► decode lane ──► window splitter ──► predicate ──► interval builder ──► result queue
              (CRC-32C)      (x lanes)                          (+ divider)   + aggregate lane
```

## Features

- AXI4-Lite registers, 64-entry submission and completion rings, doorbells
  and a coalesced level interrupt.
- AXI4 read DMA with 16 outstanding 1 KiB bursts, out-of-order reassembly by
  ID and a window check on every address.
- Directory pass with header checks, header CRC and zone-map pruning in
  three-valued logic, then a candidate pass that fetches only candidate
  payloads and bounds each block by the base of the next header-valid block,
  past any bad headers between them.
- CRC-32C at 32 bytes per cycle, decode lanes that check every structural
  rule, a predicate of up to eight range terms in up to eight products,
  float total order with a NaN policy, and run splitting at time edges on a
  shared divider behind a registered request port.
- XOR-coded float segments: each lane reads XOR groups through a bit window
  of its own, one code or a string of up to 32 repeat codes per cycle, and
  checks their windows, pad bits and lengths as it goes.
- Swinging-door linear segments in integer blocks: each lane decodes a
  straight line of integer slope at up to one segment per cycle with its exact
  end values, and a ramp splitter cuts it at the job's value edges with a
  pipelined crossing divider of its own, two pieces per word, so the
  segment is never expanded. Aggregates take the exact sum of every piece.
- Four blocks per lane, one decoding and three filling, with lane credits
  returned at commit.
- Lane slices whose units meet at registered ready paths, so no handshake
  passes through more than one unit between registers.
- In-order commit with speculative streaming of the head block, interval
  joins across blocks, rollback of flagged blocks, and skip or abort policy.
- Aggregates (count, minimum, maximum, first, last, time in range, integer
  sum) and up to 1,024 fixed-width time buckets, with the head block's bucket
  partials held apart and merged only when it commits.
- Per-block containment: a status byte and quarantine entry for every flagged
  block, a decode watchdog that ends a block held by memory and lets its lane
  go on, also while the block's windows are still awaited after its lane has
  moved on, and a fatal read timeout for a read that never returns.
- As-of join: a join job points at a second descriptor, for tag B. A B phase
  evaluates tag B, as last recorded up to an as-of limit, and writes the times
  at which its predicate held as a list of windows into a join area. The A
  phase then evaluates tag A only inside those windows. Each lane cuts runs
  and linear segments at window edges, so intervals, aggregates and buckets on
  tag A stay exact. Both tags get their block statuses, and a join area that
  overflows or a window list that cannot be read ends the job with a
  completion status of its own.
- Duration patterns: a pattern job divides its products into a hold and a
  recovery predicate and writes one episode record for every hold interval
  of at least T that a recovery interval follows within U. Each sample gets
  a class in the predicate lane, class intervals join across blocks as match
  intervals do, and a pattern unit behind the merge matches them against T
  and U, with a copy of its waiting hold for the head block's rollback.
  Aggregates and buckets cover the hold samples.

The documents are in `doc/`: the interface specification, the
microarchitecture with a chapter per unit, the verification plan, the design
review, the commit protocol model, physical design and the known issues.
Tool versions and which tool runs each step are described in `tools/`.

## Building and testing

The test command, which CI runs:

    make lint elab test coverage formal mutants

CI runs these goals in one `make -j --output-sync=target`, so the stages run
side by side, as described in the verification plan (Continuous integration).

`make test` runs the model self-test, the unit testbenches and the top-level
tests on the product configuration of eight lanes, plus a subset on one lane
and two jobs on small result queues. It also runs `throughput` on seeds 1 and
5, `pruning_measure`, and the structural detection corpora of 1,000 and
20,000 blocks. `make measure` runs `throughput` on the other six seeds, the
linear, bucket and XOR rate measurements and the join's `join_throughput` and
`join_dense`, and is run before every release. `make coverage` sums the line
and branch coverage of the eight-lane top-level runs of `make test` and of the
unit testbenches, so it runs after `make test`.
`make model` runs the protocol model (it needs Debian's `rumur` package), `make synth` synthesizes the whole
design and fails on a negative layout estimate, `make cross-unit` lists its
paths between units and fails on any that misses the clock, `make pnr` places
and routes it unit by unit (the design is far above 40,000 cells), `make
pnr-top` places and routes the whole top with one lane and every other size
at its product value, `make gate-top` runs a top-level test on the
synthesized netlist of the one-lane configuration, and `make credit-compare`
measures the throughput test with three and with four blocks per lane.
These and `make measure` run outside CI. The tools behind each target are
listed in `tools/`.

## Measured results

| Measurement | Make target | Result | Target |
|---|---|---|---|
| Throughput, eight lanes, four blocks per lane, payload and directory each counted once | `make test` (`throughput`, seeds 1 and 5) and `make measure` (seeds 2 to 4 and 6 to 8) | 9.98 to 10.19 GB/s: seeds 1 to 8 10.12, 10.12, 10.17, 10.19, 9.98, 10.06, 10.06 and 10.13 GB/s (seeds 1 and 5 on `f7a19f8`, the others on `ea06f16`). Seed 5 misses the target (known issues) | 10.0 GB/s |
| Throughput with three and with four blocks per lane | `make credit-compare` | 10.03 to 10.15 GB/s with three and 10.13 to 10.34 GB/s with four, on the RTL of `37ed1e4`, with the header bytes of both passes counted | none |
| Lane cycles idle with every credit held, four blocks per lane | `make test` (`throughput`, seeds 1 and 5) | 1.46% and 1.64% (`f7a19f8`) | none |
| Linear segment throughput, eight lanes | `make measure` (`linear_throughput`) | 11.11 GB/s, 7.71 pieces per cycle (`ea06f16`) | 10.0 GB/s |
| Linear segments crossing both edges | `make measure` (`linear_dense`) | 0.85 GB/s (`ea06f16`) | none |
| Throughput with 1,024 buckets, an edge every three runs | `make measure` (`bucket_throughput`) | 9.65 GB/s, 310,194 cycles (`ea06f16`) | none |
| XOR decode rate, eight lanes | `make measure` (`xor_rate`) | 8.57 samples per cycle (`ea06f16`) | 7.0 samples per cycle |
| As-of join throughput, two archives of 1,000 blocks | `make measure` (`join_throughput`) | 9.83 GB/s, B phase 150,188 and A phase 91,089 cycles (`ea06f16`) | 9.0 GB/s |
| As-of join with a window edge in every A run | `make measure` (`join_dense`) | 0.35 GB/s (`ea06f16`) | none |
| Duration pattern throughput, hold and recovery intervals at most once per 64 bytes | `make measure` (`pattern_throughput`) | 9.94 GB/s, 10,556 episodes (`ea06f16`), below the target (known issues) | 10.0 GB/s |
| Duration patterns with a class change at every run | `make measure` (`pattern_dense`) | 1.52 GB/s with `T` of 0 and with `T` of all ones (`ea06f16`) | none |
| Payload fetched at 5% admitted | `make test` (`pruning_measure`) | 6.07% (`f7a19f8`) | under 8% |
| Structural detection, 1,000 blocks | `make test` (`fuzz_corpus`) | 464 of 464 faulty blocks, 116 of 116 with XOR groups, 113 of 113 with linear segments (`f7a19f8`) | 99% |
| Structural detection, 20,000 blocks | `make test` (`fuzz_corpus:2` to `:5`, `+blocks=5000`, summed) | 9,118 of 9,118 faulty blocks, 2,325 of 2,325 with XOR groups, 2,303 of 2,303 with linear segments (`f7a19f8`) | 99% |
| Decode lane rate on runs and on linear segments | `make unit-lane SEED=1` to `8` | 4.13 bytes per cycle on runs and 0.99 linear segments per cycle, lowest of the eight seeds (`12c2126`) | 4.0 bytes per cycle on runs |
| Line and branch coverage | `make coverage` | 98.5% of lines (1,337 of 1,357) and 99.3% of branches (1,913 of 1,926), summed over every top-level run (`f7a19f8`) | 90% |
| Cover points of the test plan | `make test` | 178 of 178 (`f7a19f8`) | all |
| Formal proofs | `make formal` | 23 tasks in 13 jobs, the flush equivalence among them, all passed (`f7a19f8`). The pattern unit's rewind property is proved by induction with both write DMAs ready and bounded at 17 cycles with random readiness. The ramp splitter is bounded at 14 and 10 cycles, the window splitter at 12, the window walk at 17, the reorder credits at 20 and the dispatcher in join jobs at 14, and the other tasks are unbounded proofs or cover runs | |
| Commit protocol model | `make model` | two flagged head blocks in a row behind an interval and behind an episode: 1,814,182 states, no error | |
| Mutants killed | `make mutants` | 67 rows, 65 killed and two waived as equivalent (`f7a19f8`) | 30 |
| CI on a clean clone | `.ci/run` | 49 min 27 s on two cores (`taskset -c 0,1`), with 276 runs passed, and `throughput:5` and `join_four_blocks` failing as listed (`f7a19f8`), above the half hour (known issues) | half an hour, and 100 min on two cores |
| Whole-design setup at 360 MHz | `make synth` (layout estimate) | +94.4 ps on `e44bcb8` (RTL of `4764c11`), +94 ps for the whole design by the estimate, 2,646,329 cells | no negative slack |
| Paths between units, whole design | `make cross-unit` | 0 failing of 236,138 endpoints between units, the worst +166.6 ps (`e44bcb8`) | no negative slack |
| Whole top, one lane, placed and routed | `make pnr-top` | meets timing at both corners (WC setup +312.59 ps, BC hold +4.07 ps), no failing path between units (`make pnr-ends-mcs_top`), 0 router DRC, equivalent with the checker's control rule off, reset test passed, 632,727 cells (`4764c11`) | all |
| Units placed and routed clean | `make pnr` | 27 of 27 unit tops: `mcs_cross_div`, `mcs_window_split`, `mcs_div64`, `mcs_agg_lane` and `mcs_result_build` on `ab6f595`, `mcs_ramp_split` and `mcs_pred_lane` on `cc0f31b`, `mcs_lane` on `4764c11`, `mcs_rd_dma` and `mcs_front_end` on `c8d5795`, `mcs_merge` and `mcs_pattern` on `6c89713`, eleven units on `8293e35`, and four units whose RTL has not changed on earlier commits, with the same netlists from the RTL of `9ee1092` (physical design, Results) | all |
| Gate-level top test, one lane | `make gate-top` | `basic_job` (6,494 checks) and reset from an unknown state (312 checks) pass on the one-lane netlist of 573,039 cells (`4764c11`) | pass |

Open items are listed in the known issues document.
