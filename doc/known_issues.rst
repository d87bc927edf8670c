Known issues
============

This list holds every missed target, every check that fails or could not be
run, and every weakness found by a test, a probe or by reasoning. Each entry
gives its reason. Tests that fail and are allowed to land are listed by name
in ``dv/known_issues.txt``, which ``make test`` and ``make measure`` read.
These are ``throughput`` on seed 5 and ``pattern_throughput`` (see
`Targets and sign-off`_) and one test of the as-of join (see `As-of join`_).
Every feature of the interface specification is built, and no entry below is
a known data corruption or hang.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Throughput
     - ``throughput`` misses the 10.0 GB/s target on seed 5 by 0.2%, with
       9.98 GB/s (8,213,632 payload and 128,000 directory bytes in 300,965
       cycles). Seeds 1 to 4 and 6 to 8 meet it with 10.12, 10.12, 10.17,
       10.19, 10.06, 10.06 and 10.13 GB/s. ``pattern_throughput`` misses it
       by 0.6% on seed 1, with 9.94 GB/s in 301,181 cycles, and meets it on
       seed 5 with 10.04 GB/s. ``linear_throughput`` meets it with 11.11
       GB/s. All were measured by ``make test`` and ``make measure`` on
       ``ea06f16``, whose RTL is that of ``4764c11``. ``throughput:5`` and
       ``pattern_throughput`` are listed in ``dv/known_issues.txt``, and the
       design is not changed for them. ``make credit-compare`` has not been
       run with this count. A lane has no block to decode while all four of
       its credits are held in 1.46% and 1.64% of lane cycles on seeds 1 and
       5, and the dispatcher waits for a credit in 76% to 78% of cycles, so
       the read port and the lanes' decode rate, not the credit loop, bound
       the figure. Archives with many literal groups stay below the target by
       design, because a lane decodes one run or two literal samples per
       cycle.
   * - Throughput with time buckets
     - ``bucket_throughput`` measured 9.65 GB/s in 310,194 cycles on
       ``ea06f16`` (``make measure``) with 1,024 buckets and an edge every
       three runs, against 10.12 GB/s for ``throughput`` on the same archive
       without buckets. The specification sets no target for this case. Each
       edge that falls inside a matching run costs one division on the
       divider that the eight lanes share. The registered divider port adds
       four cycles to each division. A quotient below 2^8 takes 8 steps, and
       a cut with the divider free takes 22 cycles.
   * - XOR decode rate
     - ``xor_rate`` measured 8.57 samples per cycle on ``ea06f16`` (``make
       measure``), on an archive whose codes average 7.5 bits, 40% of them
       repeat codes. The read port bounds the figure at about 31 bits per
       sample, and each group holds its lane for about three cycles beyond
       its codes, so archives of long codes or short groups stay below 7.0
       samples per cycle.
   * - CI time
     - A rehearsal of ``.ci/run`` on two cores (``taskset -c 0,1``) on
       ``f7a19f8`` passed in 49 min 27 s, above the half hour at which CI
       aims and inside its 100 minutes on two cores. ``make test`` takes
       44 min 32 s of it, and its top-level runs take 2,442 s of processor
       time. On the same machine ``9ee1092`` took 50 min 7 s, against
       39 min 44 s on an earlier machine. On all eight cores of that earlier
       machine, beside a synthesis of the one-lane top, ``.ci/run`` on
       ``9ee1092`` passed in 12 min 31 s.
   * - Whole-design timing
     - ``make synth`` on ``e44bcb8`` (RTL of ``4764c11``) meets 2,778 ps in
       its layout estimate with 94.4 ps to spare, at 2,646,329 cells, and
       ``make cross-unit`` finds no failing endpoint between units among
       236,138 (the thinnest runs from the directory scanner's job register
       into a predicate lane's bucket cursor, +166.6 ps). The margin of the
       estimate is thin, because the window splitter's divider path, whose RTL
       did not change from ``8293e35`` to ``5975e7e``, read +24.2 ps and
       -169.7 ps in the runs of those commits (physical design, Synthesis
       results). The latest path runs from the directory scanner's job
       register into a predicate lane's term compare. The plain report, which
       buffers no net, fails on 1,830 endpoints inside units (worst -253.4 ps,
       TNS -118,006.7 ps): 1,060 in the predicate lanes, 539 in the decode
       lanes, 63 in the interval builders, 53 in the aggregate lanes, 52 in
       the pattern unit, 44 in the window splitters and 19 in the piece spans.
       The estimate and the unit layouts meet these paths. Some registers hold
       the same value in every lane and may be merged by synthesis into one:
       the value ranges and term flags of the predicate setup, which has no
       input of its own lane, and the registered abort, restart and flush of
       the decode lane, which every lane must see in the same cycle. On
       ``e44bcb8`` the only crossings from one lane into another start at a
       merged flush register of the decode lanes, with +1,248.4 ps. The front
       end's result ring head reaches the write DMA's free-space registers
       with +495.8 ps.
   * - Layout of the whole design
     - ``make pnr-top`` lays out the whole top with one lane and every other
       size at its product value. On ``4764c11`` it meets timing at both
       corners (WC setup +312.59 ps, BC hold +4.07 ps) with 0 router DRC,
       632,727 cells and 80 macros, the routed netlist is equivalent and the
       reset test passes. The BC hold margin is thin, below the 20 ps that
       hold repair aims at. Every endpoint of that routed top whose worst
       path crosses units meets setup and hold at both corners (57,322 at WC
       setup, the least +408.4 ps from the front end into the pattern unit,
       and 9,153 at BC hold, the least +16.4 ps from the reorder stage into
       the aggregator). The constraints give hold a clock uncertainty
       of 20 ps and keep 50 ps for setup, because hold repair against 50 ps
       does not converge on this top (physical design, Whole top). Paths
       that exist only with several lanes (seven more slices into the
       divider port, the dispatcher, the integrity checker, the reorder stage
       and the error manager) are timed only by synthesis. The equivalence
       check of the top runs without the checker's control rule, which gives
       no answer on the reset synchronizer, so glitches on the reset net are
       not proved. On the routed top of ``4764c11`` the reset net was traced
       apart (``pnr-ends-mcs_top``) and reaches 10,046 clear and 12 set pins
       through 555 buffers and inverters, and one AND gate of a data path.
       Inputs from the bus ports need large hold padding, because the
       constraints give the ports no clock latency while the registers see
       the clock after the tree. The decode lane, the directory scanner, the
       predicate lane, the ramp splitter and the window splitter are laid out
       whole although they are above 40,000 cells. The crossing divider is
       laid out as a unit top with a one-bit tag, while the ramp splitter
       gives it one of 214 bits. There is no DRC or LVS beyond the router's
       and no voltage-drop analysis around the macros.
   * - Unit layouts
     - Every unit top is laid out on RTL that synthesizes to the netlist of
       its current RTL: ``mcs_cross_div``, ``mcs_window_split``,
       ``mcs_div64``, ``mcs_agg_lane`` and ``mcs_result_build`` on
       ``ab6f595``, ``mcs_ramp_split`` and ``mcs_pred_lane`` on ``cc0f31b``,
       ``mcs_lane`` on ``4764c11``, ``mcs_rd_dma`` and ``mcs_front_end`` on
       ``c8d5795``, ``mcs_merge`` and ``mcs_pattern`` on ``6c89713``, eleven
       units on ``8293e35``, and four units whose RTL has not changed since
       (``mcs_window_queue``, ``mcs_integrity``, ``mcs_div_port`` and
       ``mcs_rst_sync``) on earlier commits (physical design, Results). Only
       these four had their hold repaired and signed off against 50 ps of
       uncertainty, which is stricter than the constraints.
   * - Gate-level top test
     - ``make gate-top`` passed on ``4764c11``, the revision of the
       whole-top layout, with ``basic_job`` (6,494 checks) and reset from an
       unknown state (312 checks) on the one-lane netlist of 573,039 cells,
       whose synthesis estimate meets the clock by 8 ps. It runs the one-lane
       configuration, because the eight-lane netlist of over two million cells
       is too slow to build and simulate. The netlist runs without delays, and
       the AXI address, length and write data fields, whose FIFO storage is
       not reset, stay unknown after reset until their valid is raised.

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
       that ends in an XOR group can report ``WATCHDOG`` one line later than a
       block in byte mode, and ``unit-lane`` accepts either line for such
       blocks. A timeout part way through a payload is tested only in
       ``unit-lane``. A line waits in predecode until the next line arrives,
       so the reported position can lie up to a line before the first missing
       byte, and a fault still in the check pipeline when the timeout comes is
       reported as ``WATCHDOG``.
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
       ``k - 1`` when it was the entry re-read just before and passed its own
       checks. A header changed and resealed by the host between the passes,
       and wrong only against an entry that was not re-read, is decoded
       instead of being reported as ``HEADER_CHANGED``. Host memory must not
       change during a job.
   * - Formal depth
     - Two reorder properties (credits only for held blocks, commit within a
       bound) are checked to 20 cycles from reset, not proved, because a PDR
       run of them did not finish in 900 s. With four blocks per lane that
       bounded run is the longest formal job. The proofs run at two lanes,
       queues of four and numbering modulo 8. The ramp splitter's tiling is
       checked to 14 cycles and its piece values and edges to 10 cycles with
       two edges, which covers one crossing segment leaving and not a second
       one, because a run to 11 cycles did not finish in 1,300 s. Its divider
       is proved without a bound. The bucket commit is proved without a bound
       at 8 buckets, starting from zeroed RAMs, so stale RAM contents are
       reached only through a second job. The merge and the bucket walk have
       no formal proof, and the dispatcher proof runs with a bucket count of
       zero.
   * - Failing flush proof
     - When the induction task of the ``flush`` job fails, the proof runner
       with ``--sequential``, as ``make formal`` calls it, was seen to start
       no cover task and to wait without end, so a real failure of this job
       would end ``make formal`` only by the time limit of CI, not by a
       failed task. This was seen twice with a planted fault in a copy of
       the interval builder, and not looked into further.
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
   * - Large result rings
     - ``result_ring_large`` writes 1,000 to 2,000 records a job at each
       ring size, and the host reads them only between jobs. The tail index
       stays below 2^15, so bits 15 to 23 of the ring pointers never change,
       and the free space falls at most about 2,000 records below each
       power of two. A wrap, a ring near full and a tail in the other phase
       than the head are reached only at sizes below 2^16
       (``result_ring_exact``, ``abort_result_ring_full``), because at a
       larger size each needs more than 2^16 records in one test.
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
   * - Other seeds
     - On two to ten seeds each from seed 11 on, 62 eight-lane top-level tests
       of buckets, random jobs, linear segments, the as-of join, duration
       patterns and job fields passed 300 of 304 runs, and the one-lane and
       small-queue subsets passed 100 of 100 runs on seeds 11 to 25. The four
       failures are the tests' own stimulus checks, which refuse a seed whose
       archive does not reach the case aimed at: ``join_buckets`` on seeds 11
       and 15 (no more than two buckets hold matches inside windows),
       ``join_fuzz_b`` on seed 12 (two flagged B blocks) and
       ``join_linear_parts`` on seed 14 (three window edges inside linear
       segments). These tests run on seed 1 only. ``make test`` runs each unit
       testbench on seed 1. On seeds 2 to 40 the testbenches of the two
       dividers, the window and ramp splitters, the aggregate lane, the
       interval builder, the aggregator and the predicate lane pass, and so do
       longer runs of each. ``unit-lane`` fails on seeds 24 and 38, because
       with its 100 blocks the random traffic keeps no fault at a timeout, a
       case that the testbench requires to occur. With 400 blocks both seeds
       pass. ``unit-window_split`` with ``+jobs=5000`` fails on six of seeds 2
       to 9. At the end of a job the testbench waits 200 cycles for the window
       lines to be freed, while its memory can hold the beats of a dropped
       block for about 338 cycles. On seed 6 it also checks a window taken in
       the cycle of a timeout before that timeout. With a wait of 1,000 cycles
       and timeouts checked first, a copy of the testbench passed on all six
       seeds. The testbenches are not changed.
   * - Job copies in the unit testbenches
     - The testbenches of the aggregate lane, the interval builder and the
       decode lane give a job new fields only after the unit has drained and
       stayed idle for 10 to 24 cycles, so a job copy that loads a few cycles
       late is found only by the copies' assertions and the top-level
       ``job_fields`` tests. The load conditions of the copies have no
       mutant row. ``unit-div64`` does not check that its random divisions
       reach the segment boundaries of the 16-bit carry-select start tests,
       and relies on the assertions that compare those tests with plain
       compares.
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
       because linear pieces do not take the bucket walk by addition that runs
       use, so a long segment over many small buckets is slow. The splitter
       trusts the decode lane's crossing mark to take its bypass, and only a
       simulation assertion checks that the mark equals its own compares. The
       lane reads the value edges without a register of its own, so they must
       be stable before the first linear element of a job reaches its range
       check. The setup stage has them 19 cycles after ``job_start``, and the
       directory pass takes far longer. An assertion in the decode lane checks
       that they hold while a block decodes. The fuzz kinds ``linear_slope``
       and ``linear_tag`` can leave a legal block, which the model then
       predicts as ``OK``. ``linear_sum_extreme`` reaches 1/64 of 2^63,
       because the model decodes sample by sample. ``unit-agg_lane`` forms the
       span fields itself, so the span stage's share of linear pieces is
       checked only in ``unit-pred`` and at the top level.
   * - Dense linear crossings
     - ``linear_dense`` measured 0.85 GB/s on ``ea06f16`` (``make measure``)
       when every segment crosses both edges of the value range, with 0.57
       records per cycle. Every such segment gives a record of its own, so the
       result path and not the read port bounds the run. The specification
       sets no target for this case.
   * - Ramp splitter area
     - The ramp splitter keeps its element queue and cut queue in flops,
       because a RAM macro there would add a read cycle to the zero-latency
       path. Its layout as a unit top holds 64,418 cells (``cc0f31b``), about
       515,000 for the eight lanes.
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
       slice has no unit testbench of its own, and ``unit-pred`` wires the
       predicate lane to the piece span stage without the buffers.
   * - Bit-stream decoder
     - A halt of the lane returns the bit decoder's phase, fetch count and
       repeat string to idle and leaves its other registers to be loaded
       when the next group enters. In the one cycle in which a group is
       handed to the bit decoder, ``starved_o`` follows the byte-mode rule
       and can be high although the lane holds the group's bytes.
   * - Divider layout
     - ``make pnr`` lays out ``mcs_div64`` as a unit top with its default of
       eight requesters, while ``mcs_top`` gives it the single requester of
       the divider port.
   * - Power-up state
     - The top-level tests ``powerup_truncated`` and ``powerup_cut_archive``
       depend on the simulator's random initial values to reach a stale
       second window line, so they reach it only on some seeds.
       ``unit-lane`` loads that line with random values from its own seed
       while reset is held, through a testbench port that writes into the
       lane's window, and reaches the case on every seed. The unit test
       covers payloads of one line only.
   * - Read timeout reaction
     - ``watchdog_reenable_timeout`` accepts ``MEM_TIMEOUT`` up to 16 cycles
       after the read passes ``4 * WATCHDOG`` cycles. The specification
       gives no figure for that delay, so the bound is the testbench's own.
       ``unit-rd_dma`` reaches 7 reads in flight around the ``WATCHDOG``
       writes, and the full sweep of failing descriptor beats runs in
       ``unit-front`` and ``descriptor_read_error_fields``.
   * - Lint with ``SYNTHESIS``
     - ``make lint`` reads both file lists with ``SYNTHESIS`` defined. Two
       parameters read only by checks that the macro removes are waived by
       name (``Cfg`` in ``mcs_front_end`` and ``SizesFit`` in
       ``mcs_wr_dma``), and the waiver also covers those names in the
       run without the macro. ``make elab`` does not report undeclared
       signals in these checks, so only lint guards that rule.

As-of join
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - ``join_four_blocks``
     - The test fails and is listed as known, because no lane holds four blocks
       at once in the A phase of its job. The candidate pass keeps at most
       eight candidates read ahead, and with blocks of 1.5 KiB behind a read
       latency of 700 cycles the lanes finish their blocks before more
       candidates arrive. A plain job over the same archive behaves the same.
       ``join_random_four_blocks`` (seeds 1 and 2) fills every lane in the A
       phase of a random join with faults in both tags, behind a long head
       block, and reaches the cover point of the same name. With the
       throughput archive's shape and 200-cycle memory no lane fills, because
       eight lanes decode faster than the read port delivers.
   * - Window waits after the lane moves on
     - A window wait counts for the block that waits, also after its lane has
       taken the next block, on a second count of the lane's watchdog. Both
       counts share the lane's timeout port, so when both reach the limit in
       one cycle the older block's pulse follows a cycle later, and a pulse
       that would fall in a ``job_start`` cycle is dropped. A pulse that names
       a block whose end has already left the splitter is dropped too, which
       can happen only when the wait ends within the watchdog's two or three
       cycles of latency, and the block then ends as its lane sent it. A
       timed-out block's end still waits for one window of its own, which the
       splitter's skip turns into a filler, so a read DMA that did not take
       the skip would leave the block to the fatal read timeout. A decoding
       block that reaches the limit in the cycle of a block start with no
       window wait loses that timeout. ``join_watchdog_earlier`` infers from
       the bus that the held block and the next one share a lane, because lane
       numbers are not visible at the top's ports.
   * - Window splitter proof depth
     - The ``window_split`` job of ``make formal`` checks the window splitter
       by a bounded model check to 12 cycles from reset, the depth at which
       the first part of a cut element reaches the output, at 6-bit times and
       3-bit counts with plan and cut FIFOs of two entries. Its stimulus holds
       two good windows fixed after reset and elements in time order, with no
       end element and no value edges, and a watchdog timeout of the walker's
       block can come at any time. A PDR run did not converge in up to ten
       minutes, and each further cycle of the bounded check costs two to three
       times the one before. Block ends and the drain of a block's windows,
       bad windows, the values and crossing marks of cut linear parts and the
       window queue are checked only in simulation. So are the ``WATCHDOG``
       status and window skip of a timed-out block and the window bits of
       parts decided before a timeout but taken after it, which the bounded
       check leaves out. The cover task reaches a timeout at a block's end.
       The job's divider task is an unbounded induction proof. The job passed
       on ``9ee1092``. The dispatcher's proof covers join jobs, with their
       candidate queue, only to 14 cycles (verification plan, Formal proofs).
   * - Window walk and window writer proofs
     - The window writer is proved without a bound at areas of 1 to 7 windows,
       so the cap of 2^32 - 1 windows in areas of 2^36 bytes or more is
       neither proved nor simulated. The window walk is checked to 17 cycles
       from reset, at up to four windows, 4-bit times and one A-phase job,
       with reads that fail either always or never, and its pass-through of
       plain jobs is left out. The walk has no proof that a candidate leaves
       within a bound, because the specification gives no latency for the
       list read.
   * - Window splitter size
     - The window splitter's layout as a unit top holds 74,116 cells
       (``ab6f595``), above the 40,000 cells up to which a block is normally
       laid out whole, and eight lanes add about 600,000 cells. Its plan queue
       and cut FIFO of 16 entries each are kept in flops, and so is each
       lane's window queue of 16 lines of 256 bits, which is exactly at the
       4,096 bits up to which the FIFO keeps flops. The routed splitter meets
       setup at WC with 70.77 ps to spare.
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
   * - Join throughput
     - ``join_throughput`` gives 9.83 GB/s on ``ea06f16`` (``make measure``),
       whose RTL is that of ``4764c11`` (6,459,008 payload and 128,000
       directory bytes, B phase 150,188 and A phase 91,089 cycles), and meets
       its target of 9.0 GB/s. The A phase takes 705 cycles more than on the
       RTL of ``06c1e5c``, which holds the next-bound rule but not duration
       patterns. They are lost on the pattern path of the A phase, although
       the merge offers the records of plain jobs to the pattern unit in the
       cycle they are pushed (``6c89713``), and the cause is not found. They
       cost 0.3% of the figure, which comes from one seed.
   * - Join abort phase in the harness
     - When a host abort of a join job leaves every B block with its status
       and every A block ``ABORTED``, the testbench places it from the bus. A
       read of A's directory, A's window or the join area places it in the A
       phase, and a B status byte whose write awaits its B response both
       before and after the ``ABORT`` write places it between the phases. An
       abort written after those responses and before the A phase's first
       read cannot be placed, because the specification fixes only that the A
       phase starts after every B response of the B phase, not when it issues
       its first read. Such a case counts toward neither
       ``join_abort_between_phases`` nor ``join_abort_a_phase``, and the test
       prints a line for it. None occurred in the join abort tests on seed 1.

Next bound beside a bad header
------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Unreadable follower
     - A candidate whose nearest header-valid follower returns a read error
       or fails its header CRC in the candidate pass has no next bound, as
       the specification states, so its samples are not checked against the
       base that the directory pass saw. This happens only when memory fails
       or changes between the passes.
   * - Zone map in two passes
     - The directory pass evaluates a block's zone map with block ``k + 1``'s
       base only, and the candidate pass prunes a block whose predicate is
       false with a bound from a later block. Such a block is counted among
       the candidates until then, and a host abort before its re-read leaves
       it ``ABORTED`` instead of ``PRUNED``, as the specification allows. No
       test lands a host abort just before such a prune, and the harness's
       checks of aborts anywhere in a job and of join candidates treat a block
       pruned in the candidate pass as one that was never a candidate, which
       weakens them without a false failure.
   * - Walk past the limit
     - Under the abort policy the candidate walk reads bitmap words past the
       walk limit until a pending follower is found, up to the word of the
       last header-valid block, at two cycles a word.

Duration patterns
-----------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Plain jobs
     - A job without the pattern flag passes the pattern unit's register
       stage and the merge's item queue. The pattern stage adds two cycles to
       ``basic_job`` (1,672 cycles) and one to ``join_basic``. The plain
       throughput figures are unchanged (README, Measured results).
   * - Pattern unit proof
     - The ``pattern`` job of ``make formal`` proves the rewind property by
       k-induction with both write DMAs always ready, and checks it to 17
       cycles with random readiness, at times, ``T`` and ``U`` below 16 and
       jobs of fewer than 63 records. It takes the merge's marker order as
       given (the commit protocol model checks that order), and leaves out a
       job start within a stream, the real write DMA and ``finish_done_o``.
   * - Joined episodes in the unit testbench
     - ``unit-reorder`` forms episodes from its own class intervals, but its
       random blocks join a hold across a block edge rarely (0 to 5 episodes
       a seed), so joined holds are exercised mainly by the top-level tests.
   * - Checker mutants
     - The mutant draw takes lines from the simulation-only checker code of
       ``mcs_pattern`` as well, because it skips assertion lines but not
       blocks kept out of synthesis. M73 is such a line. It is killed by an
       assertion that block starts and ends alternate. M76 is another, on
       the plain compare that the ramp splitter's assertion
       ``compares_exact`` holds its arrival compares against, so of the six
       rows drawn on the lines added since ``5975e7e`` five lie in the
       design, two of them in control logic.
   * - Ring visibility
     - An episode completed by the last recovery of a block becomes visible
       with the records of the next block, because its recovery interval is
       closed only when that block starts or the job ends. The specification
       allows this, and ``pattern_ring_full`` sees ``RR_TAIL`` stop one record
       short of a whole batch for that reason.
