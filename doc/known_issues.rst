Known issues
============

This list holds every missed target, every check that fails or could not be
run, and every weakness found by a test, a probe or by reasoning. Each entry
gives its reason. Tests that fail and are allowed to land are listed by name
in ``dv/known_issues.txt``, which ``make test`` reads. Only tests of the
as-of join are listed there today (see `As-of join`_). Every feature of the
interface specification is built except the limit on the windows that a join
block uses (design review, row JR-4), and no entry below is a known data
corruption or hang.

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
       (66,577 cells), the directory scanner (95,611), the predicate lane
       (109,390) and the ramp splitter (53,268) are laid out whole although
       they are above 40,000 cells. The crossing divider is laid out as a
       unit top with a one-bit tag, while the ramp splitter gives it one of
       214 bits.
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
       or linear segments, dense bucket jobs and random join jobs on four,
       and random four-block jobs and reset under traffic on three.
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
   * - Ramp splitter area
     - The ramp splitter keeps its element queue and cut queue in flops,
       because a RAM macro there would add a read cycle to the zero-latency
       path. It synthesizes to 53,268 cells on its own (``5db6539``), about
       426,000 for the eight lanes.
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

As-of join
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Window use past a block's last sample (JR-4)
     - ``join_wide_range`` and ``join_list_read_error`` fail and are listed as
       known. The interface specification ends a block's window use at the
       first window that starts at or after the end of its last sample, and
       settles a candidate without a next bound by its first window, as the
       design review decided in row JR-4. The RTL does not do so yet. The
       window walk pops every window to the end of the list for a candidate
       without a next bound, and the window splitter pops and checks every
       window of its block's range before the end element leaves. A read error
       in the list past the windows that a block uses therefore stops the A
       phase with ``WINDOW_READ_ERROR``, and a bad window after a block's last
       sample gives it ``JOIN_WINDOWS``. Each such candidate also makes the
       walk read the whole list, and a later candidate reads it again from
       window 0.
   * - ``join_four_blocks``
     - The test fails and is listed as known, because no lane holds four blocks
       at once in the A phase of its job. The candidate pass keeps at most
       eight candidates read ahead, and with blocks of 1.5 KiB behind a read
       latency of 700 cycles the lanes finish their blocks before more
       candidates arrive. A plain job over the same archive behaves the same.
       Window reads beside payload reads at four blocks per lane are therefore
       reached only in ``unit-rd_dma`` (window backpressure), and this test
       does not reach the cover point of the same name.
   * - Decode watchdog and window waits (JR-7)
     - The design review leaves open, for the designers to decide, that the
       decode watchdog can blame the next block for a window wait of the
       previous one. The watchdog times the block that the decode lane is
       decoding, while the window splitter behind the lane can still wait for
       windows of the block before it. No test covers the case.
   * - Window splitter proof depth
     - The ``window_split`` job of ``make formal`` checks the window splitter
       by a bounded model check to 12 cycles from reset, the depth at which the
       first part of a cut element reaches the output, at 6-bit times and 3-bit
       counts with plan and cut FIFOs of two entries. Its stimulus holds two
       good windows fixed after reset and elements in time order, with no end
       element and no value edges. A PDR run did not converge in up to ten
       minutes, and each further cycle of the bounded check costs two to three
       times the one before. Block ends and the drain of a block's windows, bad
       windows, the values and crossing marks of cut linear parts and the
       window queue are checked only in simulation. The job's divider task is
       an unbounded induction proof. No run of the job is recorded on a named
       commit, and the window walk and the window writer have no formal proof.
   * - Window splitter port budget
     - The placed and routed window splitter (``make pnr-mcs_window_split``)
       meets the clock on every path between registers. At WC its paths from
       ``elem_i`` to ``elem_valid_o`` and ``elem_o[1]``, the pass-through with
       its exact compares and about 1.46 ns of logic, have down to -396 ps of
       slack against the unit's budget of 30% of the clock at each port, so the
       unit fails its setup criterion. In the lane slice these paths start at
       the decode lane's element head register and end at stage A of the
       predicate lane, and no layout of the top with the join times them. The
       join chapter does not give the revision of this layout.
   * - Window splitter size
     - Synthesized alone, the window splitter gives 67,007 cells (15,846
       registers) and its layout 105,128, above the 40,000 cells up to which a
       block is normally laid out whole, and eight lanes add about 536,000
       cells. Its plan queue (16 entries of 387 bits) and cut FIFO (16 entries
       of 179 bits) are kept in flops. Its synthesis estimate misses the clock
       in the radix-4 stages of its crossing divider at a 64-bit divisor, whose
       trial subtractions are ripple adders, while the layout meets it.
   * - Window splitter testbench
     - In a block with a bad window, a read error or filler beats,
       ``unit-window_split`` checks only the place of each part in its element
       and the end status, not the fields and window bits of the parts.
   * - Reorder proof in the B phase
     - The unbounded reorder proof holds the window writer's room report low,
       so a B-phase block that goes on with room instead of the writer's commit
       report is checked only in simulation. The bounded reorder properties
       (credits only for held blocks, commit within seven ready cycles) run
       outside the B phase only.
   * - Timed-out join blocks with bad windows
     - A join block that times out while a window of its range is bad may end
       ``WATCHDOG`` or ``JOIN_WINDOWS``, depending on whether the window was
       checked first. The reference model predicts ``JOIN_WINDOWS`` and lists
       the block as unspecified, so its status is not compared.
   * - Join throughput margin
     - ``make measure`` (``join_throughput``) measured 9.02 GB/s on ``12e9894``
       against the target of 9.0 GB/s, a margin of 0.2%. The candidate queue
       ahead of the dispatcher's hold stage added in that commit raised it from
       8.95 GB/s. The plan's budget, recomputed in the design review, gave
       about 9.6 GB/s. The figure comes from one seed, ``join_dense`` has no
       target and no recorded figure, and no measured share of window traffic
       or of read slots held by window reads is recorded against the budgets of
       the microarchitecture.
   * - Whole-design runs with the join
     - ``make synth``, ``make cross-unit``, ``make pnr-top`` and ``make
       gate-top`` have not been run on RTL that holds the join, and their
       figures above are from ``4733e49`` and ``9833f22``. The paths between
       the join's units and their neighbours (the window walk between the
       candidate walk and the dispatcher, window fetch in the read DMA, the
       window writer into the write DMA, the window queue and window splitter
       in each lane slice, and the reorder unit's wait on the window writer)
       are timed only against the port budgets of the unit layouts. The whole
       design's cells and timing with eight window splitters are not known.
   * - Unit layouts with the join
     - The results of the physical design document predate the join, whose
       wider job and dispatch entries reach many unit tops. The join chapter
       gives the layouts of the window walk, which passes, and of the window
       splitter. Neither document records a layout of the window writer, the
       window queue or the units that the join changed.
   * - Figures from before the join
     - The coverage figures, the mutant results and the CI rehearsal of the
       verification plan are from ``6e097d9``, before the join. Mutant rows M58
       to M63, drawn on the window walk, window writer and window splitter,
       have no recorded result, and neither has the line, branch and cover
       point coverage with the join's tests. The CI time with the 39 join runs
       that ``make test`` now holds is not known. The plain-job rates in the
       rows above come from the same revision, and the join's units are built
       to leave a plain job's cycles as they were.
