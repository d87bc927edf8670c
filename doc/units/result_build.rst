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
output register. Each 64-bit add is split into two 32-bit halves in
consecutive stages, with the carry of the lower half registered between
them. Stage M holds one copy of ``count`` for each digit of the step, which
keeps the fan-out of each count bit low.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - M
     - eight 16x8 partial products of ``count * step`` for ``piece[0]``, one
       for each 16-bit digit of the step and each byte of the count
   * - S
     - the partial products placed as four operands and compressed to two,
       lower halves of their sum, of
       ``time_start - step`` for ``piece[0]`` and of ``time_start + step``
       for ``piece[1]``
   * - E
     - upper halves of the three, lower half of ``time_start + span0`` for
       ``piece[0]``
   * - F
     - upper half of ``time_start + span0``
   * - O
     - output register

.. list-table::
   :header-rows: 1

   * - ``span_word_t`` field
     - Contents
   * - ``word``
     - the predicate word
   * - ``span0``
     - ``count * step`` of ``piece[0]``
   * - ``before0``
     - ``time_start - step`` of ``piece[0]``
   * - ``stop0``
     - ``time_start + span0`` of ``piece[0]``, the time after its last sample
   * - ``stop1``
     - ``time_start + step`` of ``piece[1]``, which always holds one sample

Interval builder
----------------

The builder has one stage and a registered output. The stage registers the
end of each piece, the time after its last sample, which is ``stop0`` for
``piece[0]`` and ``stop1`` for ``piece[1]``.

The stage keeps the open interval of the current block (start time, end
time, sample count, ``at_first``) and a flag that the block has had a sample.
It walks the two pieces in order. A matching piece opens an interval when
none is open, with ``at_first`` set when no earlier sample of the block was
seen, and then adds its count and moves the end. A piece that does not match
closes the open interval. At most one interval closes per sample word.

.. list-table::
   :header-rows: 1

   * - Record
     - Fields
   * - ``RecordInterval``
     - ``start_time`` of the first sample, ``end_time`` after the last sample,
       ``count``, ``at_first``, and ``at_last`` set only for the interval that
       is still open at the block end
   * - ``RecordBlockEnd``
     - every other field zero

A word with ``block_end`` first sends the open interval, if there is one, and
then the block end record in the next cycle. The block state is then cleared.
Records of a flagged block are built as usual, and the reorder unit decides
from the summary status whether they count.

Aggregate lane
--------------

The aggregate lane accumulates over the matching pieces of a block and sends
one ``summary_t`` at ``block_end``.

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
     - signed sum of ``value * count`` with a sticky flag for a signed 64-bit
       overflow, both zero in binary32 jobs

Every field but ``status`` and ``offset`` is zero when no sample of the block
matched. Time in range wraps modulo 2^64.

The aggregate lane has three stages. The first forms the signed product
``value * count`` of ``piece[0]`` as two 16x16 products, one for each half of
the value, with the value of ``piece[1]`` added into the lower product's
adder tree. It also picks the lower and higher of the two pieces by key,
keeping ``piece[0]`` on equal keys, finds the pair's first and last sample
(``before0 + span0`` for ``piece[0]``), and zeroes every operand of a piece
that does not match. The second sums the pair's count and its signed total
from the two products. The pair's time in range and its last sample time are
64-bit adds split over the first two stages, the lower halves in the first
with their carries registered. The third adds the pair into the block
accumulators and replaces the minimum or maximum only on a strictly lower or
higher key, so the earliest sample keeps a tie across words too.

The time in range of the block and of the open partial is kept as two 32-bit
halves. The carry out of the lower half is registered and joins the upper
half at the next update, and the summary or partial adds any carry still
held as it is loaded.

Bucket partials
---------------

The aggregate lane keeps one open partial: position, count, time in range,
minimum and maximum. The matching pieces of one word share a position, which
the first stage takes from the first matching piece and checks against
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
block accumulators, the open partial, the arbiter's count and the output
registers of all units, and the lane slice clears the spares of its skid
buffers in the same cycle. Words offered to a unit while ``abort_i`` is high
are taken and dropped.

Assumptions
-----------

The units rely on the predicate lane for two properties, which the span
stage checks with assertions. A valid ``piece[1]`` holds exactly one sample, and a word
with ``block_end`` carries no valid piece. A block holds at most 65,535
samples, so counts fit 17 bits and a block sum cannot overflow.

Both units are verified with the predicate lane in ``dv/unit/pred``, which the
predicate chapter describes.
