Commit protocol model
=====================

The block commit, rewind and abort-drain protocol is model-checked with a
Murphi model (``model/commit.m``), run by ``make model``. The model covers one
job of three blocks on two lanes with two credits each, up to two interval
records per block, result queues of three entries and a result ring of three
records, which is one block's worst case plus the open interval. It contains
the dispatch in block order, payload reads that return in any order, lanes
that decode out of order and end each block clean or flagged, the reorder
unit streaming only the head block, the merge with its open interval and
copy, interval joins chosen freely, the speculative, committed and visible
ring tails, in-order write responses, the host consuming records, a host
abort at any point, and the end of the job.

The merge sends its closed intervals and its start, commit and rewind markers
as items through a queue of three entries to the pattern unit, as the design
does in every job outside the B phase of a join, and the write DMA commits
and rewinds only when the pattern unit takes a marker. The job is a plain job
or a pattern job, chosen in the start state. In a pattern job every record
has the hold or the recovery class, and whether a hold is long enough or a
recovery comes in time is chosen freely for each record. The pattern unit
keeps one waiting hold with its copy, taken at a start and restored at a
rewind, and writes an episode for a recovery in time behind a long hold. In
a plain job it writes every interval. A record waits in the pattern unit for
ring space, and during an abort it is dropped and counted there.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
   * - a visible ring slot holds the data of its last write, and that write
       has its response
     - ownership
   * - a visible interval covers only blocks that ended ``OK``
     - data
   * - blocks below the head all have their status
     - order
   * - visible tail, committed tail and speculative tail stay ordered
     - order
   * - every block ends with one status and no read outlives the job
     - completion
   * - the head lane's queue holds only the head block at its front
     - assertion inside the rules
   * - a rewind erases only records written since the pattern unit took the
       block's start
     - assertion inside the rules
   * - a second flagged head block in a row is reached behind the restored
       close of an interval (plain job) and of an episode (pattern job)
     - cover
   * - every state that is not finished has a successor that changes it
     - deadlock

The run explores 1,814,182 states in 14 s on eight threads and reaches both
covers. ``make model`` takes 18 s with the compile, and 73 s of processor
time.

Findings
--------

Deriving ``RR_TAIL`` from the ring position of the last acknowledged write
fails the ownership property. A head block writes a record and is then rolled
back, the restored open interval is written to the same slot, and the
response of the older write arrives first and exposes the slot while the new
data is still in flight. The model therefore moves the visible tail with
commit markers in the queue of outstanding writes, and the specification and
the write DMA follow it. The constant ``MARKERS`` selects the failing scheme
for a rerun.

A flagged head block must wait for ring space before it writes the restored
open interval, like any other record. Forcing the write overwrote a visible
record that the host had not consumed.

During an abort the restored interval is dropped and counted when the ring is
full, and the abort still completes.

The merge must send its own commit after a restored close as a marker through
the pattern unit (design review, Duration patterns, row P-1). With the
constant ``RESTORED_COMMIT`` set to false the model fails the rewind
assertion after 97,496 states. In the shortest trace, a plain job, block 0
ends ``OK`` with an interval still open, block 1 is flagged and its restored
interval is written at the speculative tail, block 2 starts, and a host
abort rewinds that interval, which no copy holds any more. With pattern jobs
only, the trace has block 0 close a long hold and leave a recovery open, and
the episode that block 1's restored close writes is rewound in the same way
(350,156 states). With the abort rule also disabled, the episode is erased by
the rewind of block 2, flagged as well, which is the case of row P-1
(471,711 states). With the constant true, as in the design, every later
rewind reaches the write DMA behind that commit.

Each counterexample is a test. The top-level harness checks, whenever software
reads records up to ``RR_TAIL``, that no record is visible before its B
response, which covers the first finding in every test with a flagged block
(``crc_mismatch``, ``structural_codes``, ``random_jobs``) and with a host abort
(``host_abort``). ``result_ring_exact`` runs a block of the worst case on a
ring of exactly 32,769 records with software consuming, which covers the
second. The third, an abort that meets a full result ring, has no top-level
test yet. The fourth is to be covered by the tests
``pattern_two_flagged_heads`` and ``two_flagged_heads``.

Limits
------

The model leaves out the record contents (an interval is reduced to its first
and last block, its class and whether it is long or in time, and an episode
record to the first block of its hold and the last block of its recovery), the
join conditions (any join is allowed, which covers more cases than the design
takes), the status and quarantine writes, the aggregator, ring wrap beyond the
pointer range of 0 to 31, write errors, and the cycle-level timing of the
write DMA and of the pattern unit, which takes one item in a step and has no
pipeline of its own. Times, ``T`` and ``U`` are left out, because the length
of a hold and the timing of a recovery are chosen freely. The merge takes a
step only when the item queue has room for every item of that step, whereas
the design pushes them one per cycle and waits while the queue is full. The
bucket array is left out as well. Its rollback follows the same rule as the
aggregates (a flagged block leaves no trace and an abort keeps the committed
prefix), and the reference model and the bucket tests of the top-level
testbench check it against exact bucket bounds instead. The policy abort is
covered by the host abort, which can arrive at any point, including right
after a flagged commit.

The window list of a join job is left out too. The window writer rewinds and
aborts by the rules of the result ring, and the join tests of the top-level
testbench compare the list in the join area with the reference model after
flagged blocks, overflows and aborts in either phase. The race between an
overflow made final by one commit and the commit of the next block is left
out as well, and ``join_overflow_next_final`` checks that every B block after
the writing block gets ``ABORTED``.
