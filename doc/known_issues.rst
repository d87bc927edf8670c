Known issues
============

This list holds every missed target, every check that fails or could not be
run, every feature that is specified but not built, and every weakness found
by a test, a probe or by reasoning. Each entry gives its reason. Tests that
fail and are allowed to land are listed by name in ``dv/known_issues.txt``,
which ``make test`` reads.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Time buckets
     - The bucket array of the aggregate area is written as zero. The
       dispatcher already computes each block's starting bucket. The written-bit
       vectors of the plan, and a bank of its own for the head block's partials
       merged on commit (so that a flagged block that streamed into a bucket
       already marked committed cannot keep its samples there), are still to be
       built.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Throughput margin
     - ``make test`` measures 10.03 to 10.15 GB/s on seeds 1 to 4 against
       the 10.0 GB/s target. The margin is under 2%, so another seed or
       memory timing can fall below the target. The lanes decode one
       run or two literal samples per cycle, so archives with many literal
       groups stay below the target by design.
   * - Place and route of ``mcs_rd_dma`` and ``mcs_lane``
     - Both route every net and meet timing at global route, but the router
       reports M4 and M5 spacing and short violations at the pins of the
       ``fakeregfile_128x64`` macro, next to the macro's own supply straps.
       There is therefore no post-route timing for these two units. A different
       1R1W macro, or a waiver of these pins as a platform fault, is needed.
   * - Units not laid out
     - The scanner, dispatcher, reorder and merge, aggregator, predicate lanes
       and divider have not been placed and routed. Paths between units are
       not timed, and no top-level test runs on a synthesized netlist.
   * - Whole-design timing
     - ``make synth`` meets 2,778 ps in its layout estimate with a worst
       slack of only +0.9 ps, so the margin is thin. The tool's plain path
       report, without buffering of high-fanout nets, shows several
       nanoseconds of negative slack on the read reassembly's slot table,
       which only layout of the whole design can confirm as repaired.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason and effect
   * - Decode watchdog position
     - The top-level watchdog tests hold a block's whole payload, so the
       decode position they check is always 0. A block that times out part way
       through its payload, whose offset the specification bounds only from
       above, is not tested at the top level.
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
       aggregator and bucket walk have no formal proof.
   * - Reference model scope
     - The model does not predict ``WATCHDOG`` from timing (a test names the
       blocks whose payload it holds), write errors, result records dropped
       during an abort, or the header byte count. Its aborted reading assumes
       an abort in the candidate pass. Tests check those items against bounds
       or bus counts instead.
   * - Seeds
     - Most top-level tests run on seed 1 only. Random jobs run on eight
       seeds, the throughput measurement on four and reset under traffic on
       three.
   * - Abort with a full result ring
     - ``abort_result_ring_full`` checks the dropped count of the completion
       entry only against bounds from bus counts. At least one record must be
       dropped or written after the abort, and the speculative writes and
       dropped records together must not exceed the head block's records.
   * - Candidate supply
     - The candidate walk holds eight candidates, which leaves lanes without a
       block for about 1% of cycles in the throughput test.
   * - Repeated code
     - The interval builder and the aggregate lane repeat their first pipeline
       stages, the read and write DMA testbenches share their AXI model code,
       and the gate-level testbenches repeat their reset sequence. Each is a
       candidate for a shared module or include.
