Interval builder and aggregate lane
===================================

``mcs_result_build`` and ``mcs_agg_lane`` sit side by side behind the
predicate lane of each lane slice and take every ``pred_out_t`` word
together. The builder turns the matching pieces of a block into interval
records, and the aggregate lane folds them into one block summary. Both push
into the slice's result queue. The top level offers a word to each unit only
while the other is ready, and neither ``in_ready_o`` depends on its own
``in_valid_i``, so the fork cannot lock up.

Both units are four-stage elastic pipelines with a registered output. A word
is taken whenever the first stage is free, and a full result queue stalls the
last stage and, through it, the whole pipeline and the predicate lane.

Interval builder
----------------

The first three stages compute the end of each piece, that is the time after
its last sample. For ``piece[0]`` this is ``time_start + count * step``,
formed from four 16x16 partial products, their sum and a final add. For
``piece[1]``, which always holds one sample, it is ``time_start + step``.

The last stage keeps the open interval of the current block (start time, end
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
matched.

The first stage forms the partial products of ``count * step`` and the signed
product ``value * count`` of ``piece[0]``, and picks the lower and higher of
the two pieces by key, keeping ``piece[0]`` on equal keys. The second and
third stages sum the pair's count, product and time in range and find the
pair's first and last sample. A piece that does not match is zeroed when its
span and step are registered, so the time in range of the pair is a plain
64-bit sum. The last stage adds the pair into the block
accumulators and replaces the minimum or maximum only on a strictly lower or
higher key, so the earliest sample keeps a tie across words too.

Abort and job start
-------------------

``abort_i`` and ``job_start_i`` clear every stage, the open interval, the
block accumulators and the output register of both units. Words offered while
``abort_i`` is high are taken and dropped.

Assumptions
-----------

Both units rely on the predicate lane for two properties, which they check
with assertions. A valid ``piece[1]`` holds exactly one sample, and a word
with ``block_end`` carries no valid piece. A block holds at most 65,535
samples, so counts fit 17 bits and a block sum cannot overflow.

Both units are verified with the predicate lane in ``dv/unit/pred``, which the
predicate chapter describes.
