Duration patterns
=================

A pattern job reports every hold of at least ``T`` that is followed by a
recovery within ``U`` (interface specification, section Duration patterns).
Runs are still evaluated once. Each sample gets a class in the predicate
lane, the lane slice and the merge form hold and recovery intervals as they
form match intervals today, and a new unit, ``mcs_pattern``, matches the
merged intervals against ``T`` and ``U`` on the way to the result ring. The
pattern therefore costs one step per interval and nothing per sample.


Overview
--------

.. list-table::
   :header-rows: 1

   * - Unit
     - Change for patterns
   * - front end
     - reads and validates the pattern extension after the job descriptor,
       and waits for ``mcs_pattern`` before the completion entry
   * - ``mcs_pred_lane``
     - forms the hold and the recovery sum and gives every element, part and
       literal sample a class in its ``match`` and ``recovery`` bits
   * - ``mcs_result_build``
     - keeps one open interval with its class and writes the class into
       every interval record
   * - ``mcs_agg_lane``
     - takes the hold class as its match
   * - ``mcs_merge``
     - joins a record across a block edge only to an open interval of the
       same class, and sends markers in order with its closed intervals
   * - ``mcs_pattern``
     - new, between the merge and the write DMA's result port
   * - ``mcs_wr_dma``
     - unchanged, its commit and rewind now come from ``mcs_pattern``

Nothing else in the lane slice changes. Every cut that a lane takes, at
time-term edges, bucket edges, value edges of linear segments and window
edges, already lies at the edges of all terms, so a class can change only
between two pieces. The zone map evaluates the whole predicate as in any job,
which admits a block whenever ``H`` or ``R`` may hold on it.

Job fields
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``job_t.pattern_job``
     - the descriptor's pattern flag
   * - ``job_t.pattern_addr``
     - the extension address, descriptor field 0x48
   * - ``job_t.hold_min``
     - ``T`` from the extension
   * - ``job_t.recovery_wait``
     - ``U`` from the extension, all ones for no limit
   * - ``job_t.recovery_mask``
     - recovery product mask, eight bits, zero in every other job

The front end reads the extension as a one-beat read on read client 0 once
the job descriptor has passed, in the way it reads the B descriptor of a
join job, and marks the read with ``rd_second_o`` so that the read DMA
waives the submission ring check for it. A read error ends the job with
``READ_ERROR``, and a failed check of the extension with
``DESCRIPTOR_ERROR``. The ``RR_SIZE`` check follows. ``job_start`` pulses
only after the extension has passed, so the query phase starts there. The
fetch, the checks and their timing are given in the Job front end chapter,
section Pattern jobs. Every pattern field is zero in other jobs, so a plain
job behaves as a pattern job with an empty recovery mask whose classes are
hold and none.

Classes in the lane slice
-------------------------

A piece carries its class in two bits of ``piece_t``: ``match`` is set in
class hold, ``recovery`` in class recovery, and both are clear in class none.
Every unit that reads ``match`` therefore sees the hold class without a
change. At ``job_start`` ``mcs_pred_setup`` registers two product masks from
the job fields:

.. list-table::
   :header-rows: 1

   * - Mask
     - Products
   * - ``product_hold_o``
     - below ``product_count`` and clear in ``recovery_mask``
   * - ``product_recovery_o``
     - below ``product_count``, set in ``recovery_mask``, in a job with
       ``pattern_job`` set

The recovery mask is taken only with the pattern flag, so a job without it
has every product in use in the hold mask and no recovery piece, and its
pieces and records are those of a plain job.

Stage C of ``mcs_pred_eval`` forms the product bits of both samples once,
ORs them under each mask to give ``H`` and ``R``, and ANDs ``in_window`` into
both. ``match`` is ``H`` and ``recovery`` is ``R`` with ``H`` clear. The two
ORs sit side by side where one stood, and the select adds one gate, so the
stage keeps its depth. The piece walk classifies every piece it cuts at a
time-term edge in the same way, one cycle after its edge compares. Each
element, each part that a splitter cuts and each sample of a literal pair
gets its own class, so the two samples of a pair can differ. Stage D carries
``recovery`` beside ``match`` into the output word.

Bucket cuts are taken in hold pieces only, as they are taken in matching
pieces of a plain job, and a piece that the bucket walk sends is always a
hold piece. A recovery piece can therefore span a bucket edge, and its
``bucket_pos`` has no meaning.

``mcs_result_build`` keeps one open interval with its class. A piece of the
same class that follows it joins it, and a piece of another class closes it,
opening a new interval when its class is hold or recovery. ``record_t``
gains ``recovery``, which is set in a ``RecordInterval`` record of class
recovery. ``at_first`` and ``at_last`` keep their meaning for either class.
In other jobs no piece has class recovery, so the records are those of
today.

With three classes one word can close two intervals. Behind an open hold, a
literal pair of a recovery sample and a hold sample closes the hold with its
first piece and the recovery with its second, and a linear segment cut where
``H`` and ``R`` share an edge does the same. Such a word takes two cycles.
The builder holds its input ready low, sends the first record and sets a
flag, and in the next cycle sends the second record and takes the word. The
open interval moves only when the word is taken, so both cycles walk the
same pieces from the same state. The skid in front of the builder absorbs
the stall, so only words with two class changes pay for it. The assertion
that at most one interval closes per word is kept for jobs without the
pattern flag.

``mcs_agg_lane`` takes ``match`` as its match, so the summary and the bucket
partials of a pattern job cover the hold samples and nothing else. An
assertion checks that a recovery piece adds no count.

Merge
-----

The open interval of ``mcs_merge`` gains its class. A ``CommitRecord`` joins
it only when the classes are equal and the rule of the commit path chapter
holds (adjacent block indices, ``at_last``, ``at_first``, and the open end at
or after the record's start), so a gap in time splits a hold as it splits a
match interval. A record of the other class closes the open interval.

In every job except the B phase of a join, the merge's output queue carries
``pattern_item_t`` items instead of bare records, with the commit and rewind
pulses turned into items of the same stream. The queue leaves on
``item_valid_o``, ``item_o`` and ``item_ready_i`` to ``mcs_pattern``. In the
B phase it leaves on ``res_valid_o``, ``res_o`` and ``res_ready_i`` with the
pulses ``res_commit_o`` and ``res_rewind_o``, exactly as before, and
``item_valid_o`` stays low. Outside the B phase the pulses stay low.

.. list-table::
   :header-rows: 1

   * - Item
     - Sent
   * - ``ItemInterval``
     - a closed interval as ``result_record_t`` with its class in ``recovery``
   * - ``ItemStart``
     - at every ``CommitStart``, ahead of any interval that the block's start
       closes
   * - ``ItemCommit``
     - where the merge pulses ``res_commit`` in the B phase: a ``CommitEnd``
       with status ``OK``, the commit after a restored interval is closed,
       and the commit after the interval closed at ``finish``
   * - ``ItemRewind``
     - at a ``CommitEnd`` with any other status, ahead of the restored
       interval

A flagged head block therefore gives ``ItemRewind``, the restored interval
and ``ItemCommit``, in that order. Under an abort the same sequence ends the
block that streams, and the interval closed at ``finish`` follows with its
own ``ItemCommit``.

The queue takes one item per cycle. A ``CommitStart`` that also closes the
open interval, which happens only when the block does not follow the open
interval's block, pushes ``ItemStart`` and leaves the close pending. The
closed interval is pushed in the next cycle from the copy, which holds the
same interval. No interval is open in that cycle, so the record taken with it
cannot close one, and the commit stream waits only while the queue is full.
The state machine of the merge takes the same cycles per block as before.
Outside the B phase each block adds ``ItemStart`` and its marker to the
queue, which the pattern unit takes at one item per cycle.

Outside the B phase an item that finds the queue empty is also offered to
the pattern unit in the cycle it is pushed, and enters the queue only if the
unit does not take it. A record of a job without the pattern flag therefore
reaches the write DMA in the cycle it did before the pattern unit was added,
and a commit or rewind pulse one cycle after the cycle the merge settles the
block. Through the queue every record would arrive one cycle later and every
pulse two cycles later, which cost the throughput test up to 1.4 % of its
cycles.

A marker is pushed where the pulse was given, once the queue is empty and no
close is pending. The merge thus still waits for the receiver to take the
restored interval before it sends the commit, and takes no commit while a
marker waits. ``finish_done_o`` rises once the commit after ``finish`` has
left the queue.

Pattern unit
------------

``mcs_pattern`` sits between the merge and the write DMA's result port. In a
job without the pattern flag it passes each interval as its record, turns
``ItemCommit`` and ``ItemRewind`` into ``res_commit_o`` and ``res_rewind_o``
pulses and drops ``ItemStart``, through one register stage, the output
register, which is loaded from the item itself. In a pattern job it writes
only episode records.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and asynchronous reset, active low
   * - ``job_i``, ``job_start_i``
     - in
     - ``pattern_job``, ``join_phase_b``, ``hold_min``, ``recovery_wait`` and
       ``job_id`` are read, all state clears at ``job_start_i``
   * - ``item_valid_i``, ``item_i``, ``item_ready_o``
     - in, in, out
     - intervals and markers from the merge
   * - ``res_valid_o``, ``res_o``, ``res_ready_i``
     - out, out, in
     - result records to the write DMA's result port
   * - ``res_commit_o``, ``res_rewind_o``
     - out
     - commit or rewind of every record taken in earlier cycles
   * - ``finish_done_i``
     - in
     - the merge's ``finish_done``
   * - ``finish_done_o``
     - out
     - ``finish_done_i`` with no item left in the unit, to the front end

Pipeline
~~~~~~~~

In a pattern job every item passes four stages, one per cycle. All stages
advance together whenever the output register is empty, holds a commit or
rewind pulse (which leaves in the cycle it is shown), or holds a record that
the write DMA takes, so the unit takes one item and gives one record or
pulse per cycle and stalls only behind the write DMA.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - length
     - for a hold interval, ``long`` is the sign of ``e - s - T``, formed in
       66 bits by a carry-save row and one carry-select adder
   * - deadline
     - for a long hold, ``e + U`` on a carry-select adder, held at 2^64 - 1
       when it carries out
   * - match
     - applies the item to the waiting state (below) and forms the episode
       record
   * - output
     - holds one record or one pulse for the write DMA

``e - s`` cannot wrap, because ``e`` is above ``s``, and the unit never forms
``s + T``, which would saturate and pass a short hold near the end of time.
A subtract followed by a compare would chain two 64-bit adders in the stage,
so the two are folded into one. The carry-save row adds ``e`` to the
inverses of ``s`` and ``T``, and the two ones that the inverses owe enter as
the low bit of the carry row and as a one in the low bit of both operands of
a 67-bit ``mcs_carry_select``. The hold is long when bit 66 of that sum, the
sign of the 66-bit difference, is clear. The difference lies between
-(2^64 - 2) and 2^64 - 1, so its bit 64 is a sign bit as well, and a change
between the two bits cannot be seen at the ports. The deadline uses a 65-bit
``mcs_carry_select`` whose top bit selects all ones. Each adder's segments
of 24 bits and their select fit one cycle at the slow corner.

The item is registered as it is taken, so the length stage works on a
register and not on the merge's queue output. The stage registers hold the
item with the ``long`` bit and the deadline beside it, only their valid bits
are reset, and in a job without the pattern flag the valid bits stay low.

The match stage holds the waiting state, one waiting hold at most.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - ``wait_valid``
     - a long hold is waiting for its recovery
   * - ``wait_start``, ``wait_end``
     - ``s`` and ``e`` of the waiting hold
   * - ``wait_deadline``
     - its deadline, ``e + U`` held at 2^64 - 1
   * - ``wait_count``
     - its sample count
   * - ``wait_joined``
     - its first and last block differ
   * - ``copy_*``
     - a copy of the five registers above, with ``copy_valid``

.. list-table::
   :header-rows: 1

   * - Item at the match stage
     - Action
   * - ``ItemInterval``, hold, long
     - load the waiting state from the item, replacing any waiting hold
   * - ``ItemInterval``, hold, not long
     - clear ``wait_valid``
   * - ``ItemInterval``, recovery
     - when ``wait_valid`` is set and ``r`` is at or below ``wait_deadline``,
       send the episode record. Clear ``wait_valid`` in either case
   * - ``ItemStart``
     - copy the waiting state, set ``copy_valid``, send nothing
   * - ``ItemCommit``
     - clear ``copy_valid``, send ``res_commit_o``
   * - ``ItemRewind``
     - restore the waiting state from the copy, clear ``copy_valid``, send
       ``res_rewind_o``

The episode record holds ``wait_start``, ``wait_end``, ``r``, ``wait_count``,
``job_id`` and flags with bit 0 set and bit 1 from ``wait_joined``. The only
loop is the compare of ``r`` with ``wait_deadline`` into ``wait_valid``, one
64-bit compare. A hold that is still waiting at the end of the job is
cleared at the next ``job_start``, so it gives no episode.

Speculation
~~~~~~~~~~~

The copy follows the merge's own copy of its open interval. It is taken at
the head block's ``ItemStart``, dropped at its commit and restored at its
rewind, before the restored interval arrives behind the rewind. That
interval is then matched against the waiting state as it stood before the
flagged block, which is the stream the specification defines. The merge's
own commits after the restored close, at ``finish`` and under an abort
reach the write DMA as pulses in order, so an episode that such an interval
completes is committed before the next block starts. Without them a second
flagged head block in a row would rewind that episode, and no copy would be
left to bring it back.

The write DMA commits and rewinds its speculative tail on the pulses as they
leave the unit, behind every record they cover, so the unit's pipeline can
never separate a block's records from their commit or rewind. A pulse
leaves the output register in a cycle of its own, which keeps the write
DMA's rule that no pulse falls in a cycle in which a record is taken.
Episode records of the head block occupy ring space like intervals. Each
episode takes the place of a recovery interval that the block closes, and a
block closes no more intervals of one class than a plain job's block closes
match intervals, so the ring size of 32,769 records still holds.

Job end and abort
~~~~~~~~~~~~~~~~~

``finish_done_o`` rises when ``finish_done_i`` is high and no item is left in
the four stages, and the front end waits for it before it writes the
completion entry, so the entry counts every episode of the job. Under an
abort the merge's rewind of the head block reaches the unit first, then the
restored interval and the interval closed at ``finish``, each with its
commit. Records that the write DMA cannot place during an abort are dropped
and counted there as today. A hold still waiting is dropped.

Assertions
~~~~~~~~~~

The concurrent assertions at the end of ``mcs_pattern`` check that:

- ``item_i`` is held while ``item_valid_i`` waits for ``item_ready_o``, and
  ``res_o`` while ``res_valid_o`` waits for ``res_ready_i``;
- ``res_commit_o`` and ``res_rewind_o`` are never high together, nor in a
  cycle in which a record is taken;
- no item arrives while ``job_i.join_phase_b`` is set;
- in a pattern job every hold interval has its end above its start (the
  unit passes the records of other jobs as they come);
- every ``ItemRewind`` follows an ``ItemStart`` with no ``ItemCommit``
  between them, and an ``ItemCommit`` follows every ``ItemRewind`` before
  the next ``ItemStart``;
- in a pattern job every record sent is an episode whose end less start is
  at least ``hold_min`` and whose ``r`` is at or below the end plus
  ``recovery_wait`` held at 2^64 - 1, both recomputed in the assertion, with
  bit 0 of its flags set and bits 15:2 clear;
- in other jobs each record sent equals the interval taken one stage before;
- a rewind at the match stage finds a copy held;
- ``finish_done_o`` is never high while an item is in the unit.

The marker order, the recomputed length and deadline of every episode and
the record last taken in other jobs are kept in flops outside synthesis,
beside the assertions that use them.

Unit testbench
~~~~~~~~~~~~~~

The unit testbench in ``dv/unit/pattern`` (``make unit-pattern``) drives
``mcs_pattern`` alone. Its C++ harness builds item streams as the merge sends
them: blocks framed by ``ItemStart`` and ``ItemCommit``, or by
``ItemStart``, ``ItemRewind``, an optional restored interval and
``ItemCommit``, with the close at ``finish`` and its commit last. Flagged
head blocks come in runs of one to four. Hold lengths are drawn at
``T - 1``, ``T`` and ``T + 1`` and recovery starts at the deadline and one
either side of it, or before the hold's end, with ``T`` and ``U`` of 0,
powers of two, all ones and values just below 2^64 - 1, and a quarter of the
jobs place their intervals against the end of time. A quarter of the jobs
are without the pattern flag, a few B phases with no items are mixed in, and
the item bus carries noise while it is idle. Four jobs in five offer items
and take records with random readiness, and the others keep both sides
ready.

.. list-table::
   :header-rows: 1

   * - Check
     - Reference
   * - every record and pulse in order, with all record fields
     - the waiting-state table above, applied to each item as it is taken
   * - records committed by the end of the job, through a stand-in write DMA
       that commits and drops its speculative list on the pulses
     - the episode rules of the specification on the stream without the
       rewound blocks, or the intervals of the kept blocks in other jobs
   * - with both sides always ready, no item refused and every output
       exactly four cycles (pattern job) or one cycle (other jobs) after its
       item
     - cycle count
   * - no pulse with a taken record, no two pulses together, nothing after
       the finish, ``finish_done_o`` only behind ``finish_done_i`` and after
       every output
     - the harness's own count

Directed jobs come first: the episode (905, 1005, 1000) with ``T`` of 100
and ``U`` of 0, a short hold that cancels a long one, holds of ``T - 1`` and
``T`` ending at 2^64 - 1 for ``T`` of 1, 200 and 2^64 - 1 with ``U`` of 0, 5
and all ones, ``T`` and ``U`` of 0, an episode closed by a restored recovery
and followed by two flagged head blocks, and 40 blocks of back-to-back holds,
recoveries, episodes and markers with both sides ready, once in a pattern job
and once in a plain job. Each run covers 600 random jobs. Seeds 1 to 8 pass
with 470,070 to 513,199 checks each, and seed 1 gives 12,314 records of
which 2,778 are episodes, 13,133 commits and 5,734 rewinds.

The harness was run against eight changes to the RTL: a strict compare with
the deadline, no restore from the copy, no saturation of the deadline, no
advance on a pulse, a lost joined flag, a short hold that keeps the wait, a
lost carry-in of the length adder and a sign taken from bit 63 of the
difference. Each one fails on seed 1, the last by an assertion and the others
with 524 to 25,408 failed checks. A change of the sign bit from bit 66 to
bit 65 passes, and is equivalent by the range above.

Top-level connections
---------------------

``mcs_top`` places ``mcs_pattern`` on the merge's item port. The merge's
record port and its pulses go to the window writer, so in the B phase of a
join the window list is written as before and the unit sees nothing.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
   * - ``item_valid``, ``item``, ``item_ready``
     - ``mcs_merge`` item port
     - ``mcs_pattern`` item port
   * - ``merge_valid``, ``merge_result``, ``merge_commit``, ``merge_rewind``
     - ``mcs_merge`` record port and pulses
     - ``mcs_window_writer``, gated by ``join_phase_b``
   * - ``result_valid``, ``result``, ``result_ready``, ``result_commit``,
       ``result_rewind``
     - ``mcs_pattern`` result port and pulses
     - ``mcs_wr_dma`` result port
   * - ``merge_finish_done``
     - ``mcs_merge``
     - ``finish_done_i`` of ``mcs_pattern``
   * - ``pattern_finish_done``
     - ``mcs_pattern``
     - ``finish_done_i`` of the front end, ANDed with those of the
       aggregator and the error manager

The write DMA's commit and rewind inputs are no longer gated by the phase,
because the unit takes no item in the B phase. Two assertions in the top
check that the record port is valid only in the B phase and the item port
only outside it.

Rates
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
   * - pattern throughput
     - at least 10.0 GB/s under the conditions of the throughput target
       (2,000-block archive, mean encoded run of 4 bytes or more, 200-cycle
       memory, no write backpressure), with a hold and a recovery predicate
       of one value term each, on an archive whose hold and recovery
       intervals together start at most once per 64 bytes of payload on
       average
   * - ``mcs_pattern``
     - one interval in and one record or pulse out per cycle, with no stall
       of its own
   * - dense classes
     - a class change at every run, reported by its own test with no target
   * - earlier figures
     - the throughput, linear, bucket, XOR and join figures must not fall,
       and jobs without the pattern flag see only the unit's register stage

Verification
------------

The reference model computes episodes from their definition. It decodes
every block, drops the samples of blocks that do not end ``OK``, classifies
every sample, forms the class intervals sample by sample and matches them
against ``T`` and ``U``. The top-level tests are listed in the verification
plan, section Duration pattern tests. ``unit-pattern`` drives random interval
streams with start, commit and rewind markers, runs of flagged head blocks,
times and limits near 2^64 - 1 and random backpressure, and compares every
record and pulse with a model of the tables above (section Unit testbench).
The formal job ``pattern`` proves that the records after a rewind equal those
of a stream in which the rewound block never appeared, and the commit
protocol model of ``make model`` holds two flagged head blocks in a row
(verification plan, Formal proofs, and the protocol model chapter).
