Interval builder and aggregate lane
===================================

``mcs_result_build`` and ``mcs_agg_lane`` sit side by side behind the
predicate lane of each lane slice. The builder turns the matching pieces of a
block into interval records, and the aggregate lane folds them into one block
summary and one partial per bucket the block touches. Both push into the
slice's result queue, the records and partials through ``mcs_part_arbiter``.

Both need the time extent of each piece, so one ``mcs_piece_span`` per slice
computes it once and hands every word to the two units together as a
``span_word_t``. The lane slice forks the word into two skid buffers, one in
front of each unit, and the span stage sees the word taken when both buffers
have room. The records and partials reach the arbiter through a skid buffer
each. A full result queue stalls the last stage of a unit, then the spares of
its buffers fill and the stall reaches the span stage and the predicate lane.
The buffers and the fork are described with the lane slice in the
microarchitecture chapter.

Piece span
----------

``mcs_piece_span`` is a five-stage elastic pipeline whose last stage is the
output register. It forms the span, the start less one step and the end of
both pieces of a word, because the second piece can be a linear piece of any
count. Each 64-bit add is split into two 32-bit halves in consecutive stages,
with the carry of the lower half registered between them. Stage M holds one
copy of each piece's ``count`` for each digit of the step, which keeps the
fan-out of each count bit low.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - M
     - eight 16x8 partial products of ``count * step`` for each piece, one
       for each 16-bit digit of the step and each byte of the count
   * - S
     - each piece's partial products placed as four operands and compressed
       to two, lower halves of their sum and of ``time_start - step``
   * - E
     - upper halves of both, lower half of ``time_start + span``
   * - F
     - upper half of ``time_start + span``
   * - O
     - output register

.. list-table::
   :header-rows: 1

   * - ``span_word_t`` field
     - Contents
   * - ``word``
     - the predicate word
   * - ``span0``, ``span1``
     - ``count * step`` of ``piece[0]`` and ``piece[1]``
   * - ``before0``, ``before1``
     - ``time_start - step`` of each piece
   * - ``stop0``, ``stop1``
     - ``time_start + span`` of each piece, the time after its last sample

Interval builder
----------------

The builder has one stage and a registered output. The stage registers the
end of each piece, the time after its last sample, which is ``stop0`` for
``piece[0]`` and ``stop1`` for ``piece[1]``.

The stage keeps the open interval of the current block (start time, end
time, sample count, ``at_first``, class) and a flag that the block has had a
sample. It walks the two pieces in order. A piece of class hold or recovery
opens an interval of its class when none is open, with ``at_first`` set when
no earlier sample of the block was seen, and then adds its count and moves
the end. A piece of another class closes the open interval first. A linear
piece joins like a run piece, because only its count, its first timestamp and
its end enter the interval. A piece's class is hold when ``match`` is set
and recovery when ``recovery`` is set. Jobs without the pattern flag have no
recovery pieces, so their intervals are the match intervals.

A word closes at most one interval in a job without the pattern flag. In a
pattern job it can close two, when its first piece closes the open interval
and its second closes the one the first opened. The builder then sends the
first record, holds its input ready low for one cycle, and sends the second
record as it takes the word.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
   * - ``RecordInterval``
     - ``start_time`` of the first sample, ``end_time`` after the last sample,
       ``count``, ``at_first``, ``at_last`` set only for the interval that
       is still open at the block end, and ``recovery`` set in an interval of
       class recovery
   * - ``RecordBlockEnd``
     - every other field zero

A word with ``block_end`` first sends the open interval, if there is one, and
then the block end record in the next cycle. The block state is then cleared.
Records of a flagged block are built as usual, and the reorder unit decides
from the summary status whether they count.

In the B phase of a join the builder also ends the interval that is open at
a block end at the end of the last sample's as-of hold. It keeps the next
block's base and trust flag of every block its lane holds, which the lane
slice hands over on ``block_take_i`` and ``block_i``, and adds two output
stages in that phase only. The join chapter describes the rule and the
stages. A plain job sees neither.

Aggregate lane
--------------

The aggregate lane accumulates over the matching pieces of a block and sends
one ``summary_t`` at ``block_end``. In a pattern job these are the hold
pieces, and recovery pieces count nowhere. A word holds up to two pieces, either a
run or sample piece followed by a sample or two linear pieces, and both are
taken in the same cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``status``, ``offset``
     - copied from the block end word
   * - ``count``
     - matching samples
   * - ``time_in_range``
     - sum of ``count * step`` over matching pieces
   * - ``min_value``, ``max_value``
     - raw pattern of the lowest and highest ``value_key``, the earliest
       sample winning a tie
   * - ``first_time``, ``first_value``
     - first matching sample
   * - ``last_time``, ``last_value``
     - last matching sample, at ``time_start + (count - 1) * step`` of its
       piece
   * - ``sum``, ``sum_overflow``
     - signed sum of the matching values with a flag for a sum outside the
       signed 64-bit range, both zero in binary32 jobs

Every field but ``status`` and ``offset`` is zero when no sample of the block
matched. Time in range wraps modulo 2^64.

A matching piece of ``n`` samples from time ``t`` with step ``s`` contributes
as follows. A run or sample piece holds the value ``v`` in every sample. A
linear piece runs from its first value ``a`` (``value``) to its last value
``b`` (``value_last``) and carries ``a + b`` in ``value_sum``.

.. list-table::
   :header-rows: 1

   * - Term
     - Run or sample piece
     - Linear piece
   * - count
     - ``n``
     - ``n``
   * - time in range
     - ``n * s``
     - ``n * s``
   * - minimum
     - ``v``
     - the lower of ``a`` and ``b`` in signed order
   * - maximum
     - ``v``
     - the higher of ``a`` and ``b`` in signed order
   * - first sample
     - ``v`` at ``t``
     - ``a`` at ``t``
   * - last sample
     - ``v`` at ``t + (n - 1) * s``
     - ``b`` at ``t + (n - 1) * s``
   * - sum
     - ``n * v``
     - ``(n * (a + b)) / 2``

Linear pieces occur only in integer jobs. A rising piece holds its minimum in
its first sample and its maximum in its last, and a falling piece the
reverse, so the earliest sample holding each extreme of a piece is the one
named in the table. Both ends are equal for a flat piece or a piece of one
sample. The summary and the partials keep values but no times of the
extremes, so the tie rule only decides between pieces, where the strict
compares below keep the earlier piece. ``n * (a + b)`` is even and below 2^48
in magnitude, and it is halved only after the multiply.

As a word enters, the multiplier operands of each piece are registered: the
count, zero for a piece that does not match, and a 33-bit signed term, which
is ``value_sum`` for a linear piece and twice ``value`` otherwise. Every piece
then adds ``count * term / 2``. The job's value type and bucket count are
copied into flops that load while the first stage is empty. A job start
empties the lane and the job is held until the next start, so the copies are
current before the first word of a job reaches that stage. The key compares
take the value type from the copy.

The key compares do not form the keys. They compare the lower 31 bits of the
two values as they are, and the value type only decides which values count as
negative and in which direction two negative values order. A float ``-0``
counts as positive, so it compares equal to ``+0``, and two negative floats
order by falling magnitude. The result equals a compare of the two
``value_key`` results.

The lane has three stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - ``count * term`` of each piece as two products, the count by the lower
       16 bits of the term and by its signed upper 17 bits; the ends of each
       linear piece ordered by key; every end of ``piece[1]`` compared with
       every end of ``piece[0]`` in parallel, and the pair's minimum and
       maximum chosen from those compares, ``piece[0]`` winning on equal
       keys; the pair's first sample; lower halves of the pair's time in
       range (``span0 + span1``) and of its last sample time
       (``before + span`` of its last matching piece)
   * - B
     - the four products summed into the pair's doubled sum, the pair's
       count, upper halves of the two time adds
   * - F
     - the pair added into the block accumulators, the minimum or maximum
       replaced only on a strictly lower or higher key, so the earliest
       sample keeps a tie across words too

The time in range of the block and of the open partial is kept as two 32-bit
halves. The carry out of the lower half is registered and joins the upper
half at the next update, and the summary or partial adds any carry still
held as it is loaded. The block sum is split the same way, with a 34-bit
upper half whose two guard bits take the place of a sticky overflow flag.
The summary sets ``sum_overflow`` when bits 65 to 63 of the exact block sum
differ. A block of at most 65,535 samples never sets it.

Bucket partials
---------------

The aggregate lane keeps one open partial: position, count, time in range,
minimum and maximum. A partial takes the same count, time in range, minimum
and maximum of each piece as the summary. The matching pieces of one word
share a position, because the predicate lane sends a word in two when a
bucket edge falls inside either piece or between them. The first stage takes
the position from the first matching piece and checks it against
``1 <= position <= bucket_count``. In the third stage a word with a matching
piece at such a position folds into the open partial when the positions are
equal, with the same strict key compares as the summary. Otherwise the open
partial is sent and the word opens a new one. The position compare is
registered one cycle ahead, from the next open position and the next word in
the third stage, so the ready path to the span stage does not pass through
it. Words at position 0 or
``bucket_count + 1`` change only the summary. A word that must send a partial
while the partial register is full waits in the third stage.

At ``block_end`` the open partial is sent first, and the summary is loaded
once the partial register is empty. Positions only grow inside a block, so a
block's partials leave with strictly increasing buckets, and at most
``bucket_count`` of them. A partial is a ``RecordBucket`` record made by
``bucket_record`` with bucket ``position - 1``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``part_valid_o``, ``part_o``, ``part_ready_i``
     - out, out, in
     - bucket partials as ``RecordBucket`` records

Partial arbiter
---------------

``mcs_part_arbiter`` sits in front of the record FIFO of the result queue and
merges the builder's records with the aggregate lane's partials. It counts
the blocks whose summary has entered the queue but whose ``RecordBlockEnd``
has not, in three bits that an assertion keeps from wrapping.

.. list-table::
   :header-rows: 1

   * - Offer
     - Taken when
   * - partial
     - the count is zero and no summary is waiting at the queue's input
   * - ``RecordBlockEnd``
     - the count is above zero and no partial is taken in the same cycle
   * - ``RecordInterval``
     - no partial is taken in the same cycle

A waiting summary belongs to a block whose partials have all been taken,
because the aggregate lane loads it only once its partial register is empty,
and the lane slice offers it to the arbiter and the queue only once the
partial buffer holds no partial that left before it. The rules therefore keep
every partial of block ``k`` after the ``RecordBlockEnd`` of block ``k - 1``
and before that of block ``k``. Intervals and partials of one block may
interleave. A block end waits for its summary, and the summary FIFO drains
through block ends already in the record FIFO, so the two waits cannot form a
cycle.

Abort and job start
-------------------

``abort_i`` and ``job_start_i`` clear every stage, the open interval, the
block accumulators, the open partial, the arbiter's count, the builder's
queue of block bounds and the output registers of all units, and the lane slice clears the spares of its skid
buffers in the same cycle. Words offered to a unit while ``abort_i`` is high
are taken and dropped.

Assumptions
-----------

The units rely on the predicate lane and the span stage for these properties,
each checked by an assertion:

- a word with ``block_end`` carries no valid piece;
- a valid piece holds at least one sample, and ``span`` and ``before`` are
  ``count * step`` and ``time_start - step`` of it, ``stop`` their sum;
- the matching pieces of a word share a bucket position;
- no piece is both ``match`` and ``recovery``, and no piece is ``recovery``
  in a job without the pattern flag;
- a linear piece belongs to an integer job, its ``value_sum`` is
  ``value + value_last``, and a piece of one sample has equal ends.

A block holds at most 65,535 samples, so counts fit 17 bits and a block sum
cannot overflow.

Both units are verified with the predicate lane in ``dv/unit/pred``, which the
predicate chapter describes. The aggregate lane also has its own testbench,
``unit-agg_lane``, which drives span words of runs, samples and linear pieces
with random backpressure and flushes, and compares every summary and partial
with a sample-by-sample computation of the interface specification's rules.
It also checks that words of two linear pieces are taken at one per cycle.
Three in ten of its random jobs are pattern jobs, in which a piece that does
not match may be of class recovery, and a directed pattern job changes class
at every piece, with recovery pieces at the ends of the value range, of long
spans and in buckets of their own.

The builder also has its own testbench, ``unit-result_build``, which drives
words of one or two pieces with random backpressure and compares every
record with intervals formed piece by piece from the rules of the interface
specification. A third of its random jobs are pattern jobs with pieces of
all three classes. Directed pattern jobs cover a literal pair of a recovery
and a hold sample behind an open hold, the reverse behind an open recovery,
and a class change at every piece over all nine ordered pairs of classes,
each with the record consumer always ready, half the time and one cycle in
ten. The testbench checks that the builder takes nothing in the cycle after
it takes a word that closes two intervals.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Run
     - Checks
     - Failed
   * - ``make unit-result_build``
     - seeds 1 to 8, 3,525 to 4,055 recovery records and 481 to 570 words
       closing two intervals per seed, 213 to 281 of them with the consumer
       stalled
     - 205,845 to 212,138 per seed
     - 0
   * - ``make unit-agg_lane``
     - seeds 1 to 8, 79 to 112 pattern jobs and 1,367 to 2,242 recovery
       pieces per seed
     - 66,354 to 85,336 per seed
     - 0
