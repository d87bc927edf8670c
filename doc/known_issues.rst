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
     - ``make test`` measures 10.03 to 10.15 GB/s on seeds 1 to 4 against the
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
       that falls inside a matching run costs one division (27 cycles when
       the divider is free) on the divider that the eight lanes share, about
       20 cycles per filled bucket in this archive.
   * - Whole-design timing
     - ``make synth`` meets 2,778 ps with 78 ps to spare in its layout
       estimate, but that figure has moved by tens of picoseconds from one
       revision to the next with unrelated changes. The plain path report,
       which buffers no net, still shows 2,734 failing endpoints (worst
       -222 ps), mostly on the predicate lanes' divider requests and the
       decode lane's parse loop. Every unit laid out alone meets timing at
       both corners, and paths between units are timed only by the estimate.
   * - Layout of the whole design
     - ``make pnr`` lays out each unit top alone. The whole design is not
       placed and routed, reset recovery and removal are not checked, and
       there is no DRC or LVS beyond the router's and no voltage-drop
       analysis around the macros. The tightest unit margins are the
       scanner's setup (9.9 ps at the slow corner) and the aggregator's hold
       (8.2 ps at the fast corner).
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
       decode position they check is always 0. A timeout part way through a
       payload is tested only in ``unit-lane``. A line waits in predecode
       until the next line arrives, so the reported position can lie up to a
       line before the first missing byte, and a fault still in the check
       pipeline when the timeout comes is reported as ``WATCHDOG``.
   * - Partial ring hold-back
     - No legal commit stream fills the aggregator's partial ring while a
       bucket record waits, so the path that holds ``commit_ready`` low for a
       bucket record is checked by an assertion and never exercised.
   * - Candidate-pass recheck
     - The candidate pass checks ``ORDER`` and ``LAYOUT`` only against entry
       ``k - 1`` when it was re-read in the same read. A header changed and
       resealed by the host between the passes, and wrong only against an
       entry that was not re-read, is decoded instead of being reported as
       ``HEADER_CHANGED``. Host memory must not change during a job.
   * - Formal depth
     - Two reorder properties (credits only for held blocks, commit within a
       bound) are checked to 20 cycles from reset, not proved. The proofs run
       at two lanes, queues of four and numbering modulo 8. The merge,
       aggregator and bucket walk have no formal proof, and the dispatcher
       proof runs with a bucket count of zero.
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
     - Most top-level tests run on seed 1 only. Random jobs run on eight
       seeds, the throughput measurement and dense bucket jobs on four, and
       reset under traffic on three.
   * - Read DMA skip window
     - The read DMA's skip lookup takes the four payloads from a lane's
       oldest undrained one as not yet drained, which holds because a lane
       holds at most three blocks. A ``job_start`` with a skipped payload
       still queued is caught by an assertion, not handled.
   * - Combinational ready chain
     - The ready from the result queue runs back through the partial
       arbiter, the aggregate lane, the piece span stage and the predicate
       lane to the decode lane in one cycle. It meets timing in every unit
       layout, but only the whole-design estimate times it end to end.
