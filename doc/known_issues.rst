Known issues
============

This list holds every missed target, every check that fails or could not be
run, and every weakness found by a test, a probe or by reasoning. Each entry
gives its reason. Tests that fail and are allowed to land are listed by name
in ``dv/known_issues.txt``, which ``make test`` reads. None is listed today.
Every feature of the interface specification is built, and no entry below is
a known data corruption or hang.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Throughput margin
     - ``make test`` measures 10.13 to 10.34 GB/s on the eight seeds of
       ``throughput`` (``6e097d9``) against the 10.0 GB/s target, lowest on
       seed 5, a margin of 1.3%. ``make credit-compare`` on the RTL of
       ``37ed1e4`` measured the same figures with four blocks per lane and
       10.03 to 10.15 GB/s with three. A lane has no block to decode while
       all four of its credits are held in 1.02% to 1.64% of lane cycles,
       and the dispatcher waits for a credit in 73% to 78% of cycles, so the
       read port and the lanes' decode rate, not the credit loop, now bound
       the figure. Lanes are busy 93 to 98% of cycles. The three-block
       figures were measured while the decode lane's bucket queue kept four
       entries, which it now sizes from the block count.
       Archives with many literal groups stay below the target by design,
       because a lane decodes one run or two literal samples per cycle.
   * - Throughput with time buckets
     - ``make test`` (``bucket_throughput``) measures 9.80 GB/s
       (``6e097d9``, 9.49 GB/s at release 1.1) with 1,024 buckets and an edge every three runs, against 10.0 GB/s without
       buckets. The specification sets no target for this case. Each edge
       that falls inside a matching run costs one division on the divider
       that the eight lanes share. The registered divider port adds four
       cycles to each division, and a quotient below 2^8 now takes 8 steps
       instead of 18, so a cut with the divider free takes 22 cycles instead
       of 27.
   * - XOR decode rate
     - ``make test`` (``xor_rate``) measures 8.57 samples per cycle
       (``6e097d9``, 8.50 at release 1.1) on an
       archive whose codes average 7.5 bits, 40% of them repeat codes. The
       read port bounds the figure at about 31 bits per sample, and each
       group holds its lane for about three cycles beyond its codes, so
       archives of long codes or short groups stay below 7.0 samples per
       cycle.
   * - Whole-design timing
     - ``make synth`` on ``4733e49`` meets 2,778 ps with 33 ps to spare in
       its layout estimate at 1,787,228 cells, a figure that moves by tens of
       picoseconds from one revision to the next with unrelated changes. Its
       plain path report, which buffers no net, fails on 5,321 endpoints, all
       inside units: 3,952 in the decode lanes (worst -237.2 ps, from the bit
       decoder's position to its group register), 1,257 in the predicate
       lanes (-256.4 ps, from the read index of the splitter's cut queue to
       its output word, whose sums are still plain adds) and 112 in the
       aggregate lanes (-120.0 ps). No path between units fails (worst
       crossing +128.3 ps). Five runs of that work moved untouched paths by
       up to 144 ps, and one of them put the crossing from the front end
       into the directory scan at -7.8 ps, so a single run of the plain
       report does not settle a path within that margin. Synthesis merges
       equal job copies of several lanes into one register (the aggregate
       lanes' value type, the setup stage's edges), whose fan-out layout
       must then repair. The decode lane synthesized alone fails its
       plain report by 41 ps on the parse pointer loop and routes with
       +359.5 ps at the slow corner.
   * - Layout of the whole design
     - ``make pnr-top`` lays out the whole top with one lane and every other
       size at its product value, which meets timing at both corners with
       0 router DRC (585,763 cells) on ``9833f22``, which holds the read DMA's
       command per held block and the splitter timing change. The later
       decode lane commits (``6e097d9``, ``fda62ec``) are not in the layout.
       Their one-lane synthesis gives the same cells, area and slack, and the
       range stage's move was proved equivalent on the RTL, but the two
       netlists were not compared. Paths that exist only
       with several lanes (seven more slices into the divider port, the
       dispatcher, the reorder stage and the error manager) are timed only by
       synthesis. The equivalence check of the top runs without the checker's
       control rule, which gives no answer on the reset synchronizer, so
       glitches on the reset net are not proved. The reset net was traced
       apart and reaches every clear and set pin through buffers and
       inverters only. The thinnest hold margin at the fast corner is
       6.37 ps, against the 20 ps that the repair aims at, and the reset
       removal margin fell from 73.73 ps to 26.72 ps. The decode lane
       (66,577 cells), the predicate lane (about 101,000) and the ramp
       splitter (46,038) are laid out whole although
       they are above 40,000 cells. The crossing divider is laid out as a
       unit top with a one-bit tag, while the splitter gives it a wide one.
       There is no DRC or LVS beyond the router's and no voltage-drop
       analysis around the macros.
   * - Gate-level top test
     - ``make gate-top`` passed on ``9833f22``, the revision of the
       whole-top layout, with ``basic_job`` and reset from an unknown state on
       the one-lane netlist. It runs the one-lane configuration, because the
       eight-lane netlist of over a million cells is too slow to build and simulate. The
       netlist runs without delays, and the AXI address, length and write data
       fields, whose FIFO storage is not reset, stay unknown after reset until
       their valid is raised.
   * - CI time
     - A rehearsal of ``.ci/run`` on a clean clone of ``6e097d9`` passed in
       34 min 13 s on eight otherwise idle cores, with 259 min of processor
       time, against the half hour that CI aims at. The measurements that
       the requirements set (eight ``throughput`` seeds and the linear,
       bucket, XOR and corpus runs) take about 130 min of it on the
       simulator, and the other top-level tests about 48 min, so eight cores
       need at least 32 min. No test was dropped to shorten the run. The CI
       run of the previous landing, with the corpus of 20,000 blocks in one
       run, took 42 min 53 s and stopped that run at its 900 s processor
       limit.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Decode watchdog position
     - The top-level watchdog tests hold a block's whole payload, so the
       decode position they check is always 0. In bit-stream mode the bit
       decoder reads to the end of the last line it holds, so a held block
       that ends in an XOR group can report ``WATCHDOG`` one line later than
       a block in byte mode, and ``unit-lane`` accepts either line for such
       blocks. A timeout part way through a
       payload is tested only in ``unit-lane``. A line waits in predecode
       until the next line arrives, so the reported position can lie up to a
       line before the first missing byte, and a fault still in the check
       pipeline when the timeout comes is reported as ``WATCHDOG``.
   * - Decode watchdog restart
     - The wait count restarts in every cycle in which a block is not
       waiting on an issued read. ``unit-front`` reaches long waits only in a
       directed case (waits of 59 cycles against a limit of 60, separated by
       each kind of non-waiting cycle), because its random inputs change
       every few cycles, so only limits of 1 to 12 time out there. At the top
       level ``random_four_blocks`` on seed 4 is the test whose healthy long
       blocks would time out under a summed count.
   * - Simulation-only assertions
     - The formal flow drops concurrent assertions from its copies of the
       sources, so the assertions of the crossing divider (requests, latency,
       flush), the predicate lane's element gate and the decode lane's range
       stage run only in simulation. The lint waivers match signals by name
       within a file, so a waiver also hides later unused bits of the same
       signal.
   * - Partial ring hold-back
     - No legal commit stream in simulation fills the aggregator's partial
       ring while a bucket record waits, so the path that holds
       ``commit_ready`` low for a bucket record is exercised only by the
       ``bucket`` proof of ``make formal``, whose stimulus has no limit on
       partials per block.
   * - Candidate-pass recheck
     - The candidate pass checks ``ORDER`` and ``LAYOUT`` only against entry
       ``k - 1`` when it was re-read in the same read. A header changed and
       resealed by the host between the passes, and wrong only against an
       entry that was not re-read, is decoded instead of being reported as
       ``HEADER_CHANGED``. Host memory must not change during a job.
   * - Formal depth
     - Two reorder properties (credits only for held blocks, commit within a
       bound) are checked to 20 cycles from reset, not proved, because a
       PDR run of them did not finish in 900 s. With four blocks per lane
       that bounded run is the longest formal job. The proofs run at two
       lanes, queues of four and numbering modulo 8. The ramp splitter's
       tiling is checked to 14 cycles and its piece values and edges to 10
       cycles with two edges, which covers one crossing segment leaving and
       not a second one, because a run to 11 cycles did not finish in
       1,300 s. Its divider is proved without a bound. The bucket commit is proved
       without a bound at 8 buckets, starting from zeroed RAMs, so stale RAM
       contents are reached only through a second job. The merge and the
       bucket walk have no formal proof, and the dispatcher proof runs with
       a bucket count of zero.
   * - Mutant waivers
     - Two survivors are waived as equivalent, the most the rules allow. M25
       is waived by a written argument without a tool proof. M07 is proved
       equivalent by SymbiYosys induction in ``make formal``, not by eqy or
       mcy, because eqy's partitioned check cannot follow an equivalence that
       holds only across several cycles. Its proof assumes two interface
       rules (``abort`` held until ``job_start``, and an idle interval
       builder at a ``job_start`` without an abort) that the lane slice does
       not check itself.
   * - Reference model scope
     - The model does not predict ``WATCHDOG`` from timing (a test names the
       blocks whose payload it holds), write errors, result records dropped
       during an abort, or the header byte count. Its aborted reading assumes
       an abort in the candidate pass. Tests check those items against bounds
       or bus counts instead.
   * - Abort with a full result ring
     - ``abort_result_ring_full`` checks the dropped count of the completion
       entry only against bounds from bus counts. At least one record must be
       dropped or written after the abort, and the speculative writes and
       dropped records together must not exceed the head block's records.
   * - Seeds
     - Most top-level tests run on seed 1 only. Random jobs and the
       throughput measurement run on eight seeds, random jobs with XOR groups
       or linear segments and dense bucket jobs on four, and random
       four-block jobs and reset under traffic on three.
   * - Four blocks per lane in random traffic
     - ``random_four_blocks`` holds four blocks on every lane in random jobs
       with faults, read errors, a host abort and a reset, on three seeds.
       The job cut off by the reset has no completion entry, so it is not
       checked, and most resets land with no write or one write in flight.
       The lane meter counts a block that a lane has taken from the
       dispatcher but not yet accepted as held. ``unit-lane`` holds four
       blocks in a mix of its own.
   * - Linear segments
     - A time-term or bucket edge inside a matching linear piece costs one
       division on the divider that the eight lanes share, about 22 cycles,
       because linear pieces do not take the bucket walk by addition that
       runs use, so a long segment over many small buckets is slow. The
       splitter trusts the decode lane's crossing mark to take its bypass,
       and only a simulation assertion checks that the mark equals its own
       compares. The lane reads the value edges without a register of its
       own, so they must be stable before the first linear element of a job
       reaches its range check. The setup stage has them 19 cycles after
       ``job_start``, and the directory pass takes far longer. An assertion
       in the decode lane checks that they hold while a block decodes. The fuzz kinds ``linear_slope`` and
       ``linear_tag`` can leave a legal block, which the model then predicts
       as ``OK``. ``linear_sum_extreme`` reaches 1/64 of 2^63, because the
       model decodes sample by sample. ``unit-agg_lane`` forms the span
       fields itself, so the span stage's share of linear pieces is checked
       only in ``unit-pred`` and at the top level.
   * - Dense linear crossings
     - ``make test`` (``linear_dense``) measures 0.87 GB/s when every segment
       crosses both edges of the value range, with 0.57 records per cycle.
       Every such segment gives a record of its own, so the result path and
       not the read port bounds the run. The specification sets no target
       for this case.
   * - Splitter area
     - The ramp splitter keeps its element queue and cut queue in flops,
       because a RAM macro there would add a read cycle to the zero-latency
       path. It synthesizes to 46,038 cells per lane, about 370,000 of the
       whole design's 1,787,228.
   * - Read DMA skip window
     - The read DMA's skip lookup takes the five payloads from a lane's
       oldest undrained one as not yet drained, which holds because a lane
       holds at most four blocks and payload positions count modulo 16. A
       ``job_start`` with a skipped payload still queued is caught by an
       assertion, not handled.
   * - Lane slice boundaries
     - The skid buffers between the slice units register every ready, while
       valid and data pass a 2:1 multiplexer from the sending unit's flops.
       The partial arbiter and the aggregate lane's summary reach the result
       queue without a buffer, because the queue's readies come from a level
       compare with only the arbiter's multiplexer behind them. The hold that
       keeps a block summary behind a bucket partial still between two units
       is reached only with result queues of eight records
       (``TOP_TESTS_SMALL_QUEUE``), never with the product's 128. The lane
       slice has no unit testbench of its own, and ``unit-pred`` still wires
       the predicate lane to the piece span stage without the buffers.
   * - Bit-stream decoder
     - A halt of the lane returns the bit decoder's phase, fetch count and
       repeat string to idle and leaves its other registers to be loaded
       when the next group enters. In the one cycle in which a group is
       handed to the bit decoder, ``starved_o`` follows the byte-mode rule
       and can be high although the lane holds the group's bytes.
   * - Divider layout
     - ``make pnr`` lays out ``mcs_div64`` as a unit top with its default of
       eight requesters, while ``mcs_top`` now gives it the single requester
       of the divider port.
