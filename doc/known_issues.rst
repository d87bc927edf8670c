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
     - ``make test`` measures 10.03 to 10.15 GB/s on seeds 1 to 8 against the
       10.0 GB/s target, so the margin is under 2%. Lanes wait for a lane
       credit (three per lane, returned at commit) for 2 to 3% of cycles and
       for a candidate for about 0.6%. A candidate walk of 16 entries removed
       the second wait but did not raise the figure, so it was not adopted.
       More credits per lane would need a fourth block slot in the lane and
       the integrity checker. Archives with many literal groups stay below
       the target by design, because a lane decodes one run or two literal
       samples per cycle.
   * - Throughput with time buckets
     - ``make test`` (``bucket_throughput``) measures 9.49 GB/s with
       1,024 buckets and an edge every three runs, against 10.0 GB/s without
       buckets. The specification sets no target for this case. Each edge
       that falls inside a matching run costs one division on the divider
       that the eight lanes share. The registered divider port adds four
       cycles to each division, and a quotient below 2^8 now takes 8 steps
       instead of 18, so a cut with the divider free takes 22 cycles instead
       of 27.
   * - XOR decode rate
     - ``make test`` (``xor_rate``) measures 8.50 samples per cycle on an
       archive whose codes average 7.5 bits, 40% of them repeat codes. The
       read port bounds the figure at about 31 bits per sample, and each
       group holds its lane for about three cycles beyond its codes, so
       archives of long codes or short groups stay below 7.0 samples per
       cycle.
   * - Whole-design timing
     - ``make synth`` meets 2,778 ps with 78 ps to spare in its layout
       estimate at 1,229,401 cells, but that figure moves by tens of
       picoseconds from one revision to the next with unrelated changes (it
       read 3 ps on the revision before the predicate lane's last adders were
       changed). No path between units fails in the plain path report, which
       buffers no net, but 1,995 endpoints inside units still fail there
       (worst -272.1 ps): 1,823 in the decode lanes, 113 in the predicate
       lanes' span multiply and 59 in the aggregate lanes. The lane's failing
       paths start at the bit decoder's position or the parse pointer and end
       at registers that load when the parse drops a line or issues a group
       (the window, line base, remaining length, literal count and the bit
       decoder's group register), so they pass enables of many loads, which
       the plain report does not buffer. The same lane synthesized alone
       (``make pnr-synth-mcs_lane``) has no failing path in its plain report
       (+69 ps) and routes with +431 ps at the slow corner. Two RTL changes
       to the lane's paths did not clear the whole-design report, whose best
       lane figure is -272.1 ps, and -168.5 ps on the parse pointer loop.
   * - Layout of the whole design
     - ``make pnr-top`` lays out the whole top with one lane and every other
       size at its product value, which meets timing at both corners with
       0 router DRC. Paths that exist only with several lanes (seven more
       slices into the divider port, the dispatcher, the reorder stage and
       the error manager) are timed only by synthesis. The equivalence check
       of the top runs without the checker's control rule, which gives no
       answer on the reset synchronizer, so glitches on the reset net are not
       proved. The reset net was traced apart and reaches every clear and set
       pin through buffers and inverters only. The thinnest hold margin at the fast
       corner is 8.37 ps on the latest layout, and was 4.94 ps inside the
       aggregator and 6.7 ps between units on the revision before. There is no DRC or LVS beyond the router's and no
       voltage-drop analysis around the macros.
   * - Gate-level top test
     - ``make gate-top`` runs the one-lane configuration, because the
       eight-lane netlist of over a million cells is too slow to build and
       simulate. The netlist runs without delays, and the AXI address, length
       and write data fields, whose FIFO storage is not reset, stay unknown
       after reset until their valid is raised.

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
       PDR run of them did not finish in 900 s. The proofs run at two lanes,
       queues of four and numbering modulo 8. The bucket commit is proved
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
       and dense bucket jobs on four, and reset under traffic on three.
   * - Read DMA skip window
     - The read DMA's skip lookup takes the four payloads from a lane's
       oldest undrained one as not yet drained, which holds because a lane
       holds at most three blocks. A ``job_start`` with a skipped payload
       still queued is caught by an assertion, not handled.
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
