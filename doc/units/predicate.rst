Predicate lane and divider
==========================

Every lane slice has one ``mcs_pred_lane``. It takes the decode lane's
``elem_t`` elements, evaluates the job's predicate on them and sends
``pred_out_t`` words in time order to the interval builder and the aggregate
lane. A run whose samples all see the same term results passes as one piece.
A run that a time-term edge crosses is cut into pieces at the edges, and the
cut positions come from the ``mcs_div64`` shared by all lanes.

Job setup
---------

``mcs_pred_setup`` registers the job's predicate in the ``job_start`` cycle.
Terms at or above ``term_count`` and products at or above ``product_count``
are masked off, so they never take part. The registered form of each term
is:

.. list-table::
   :header-rows: 1

   * - Kind
     - Registered bounds
   * - value
     - keys of the low 32 bits of both bounds, from ``mcs_float_key`` for
       binary32 jobs or with bit 31 inverted for integer jobs
   * - time
     - the edges ``low`` and ``high + 1``, and a flag for ``high`` equal to
       2^64 - 1
   * - quality
     - bits 7:0 of both bounds

An edge is valid when its term is a time term below the term count and the
edge can fall strictly inside a run, so ``low`` must be nonzero and ``high``
below 2^64 - 1. The valid edges are then sorted in ascending order by an
odd-even transposition network over the 16 edge registers, one pass per cycle
for 16 cycles. ``elem_ready_o`` is low from ``job_start`` until the sort is
done, so the first element of a job is taken no earlier than 17 cycles after
``job_start``.

Term evaluation
---------------

A value term is true when its low key is at or below the sample's key and the
sample's key is at or below its high key. Under NaN policy 0 in a binary32 job
a NaN sample makes every value term false before negation. A quality term
compares the sample's quality with its 8-bit bounds. A time term at time
``t`` is true when ``t`` is not below ``low`` and, unless ``high`` is
2^64 - 1, is below ``high + 1``. The sum of products takes the products below
the product count, and a product with an empty use mask is true.

Pipeline
--------

The lane is a four-stage elastic pipeline followed by a registered output.
Each stage holds one element and advances when the stage after it is empty or
advancing, so elements without a split pass at one per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - value keys and NaN test for both samples, value and quality terms,
       ``time_start + step`` for the second literal sample, partial products
       of ``(count - 1) * step``
   * - B
     - sum of the partial products, every term edge compared with the first
       and second sample times, time terms
   * - C
     - last sample time ``t_last = time_start + (count - 1) * step``, sum of
       products for both samples
   * - D
     - for a run, every valid edge compared with ``t_last``, then either the
       output word or the piece walk

The output word depends on the element kind:

.. list-table::
   :header-rows: 1

   * - Element
     - Output word
   * - ``ElemRun`` without an edge inside
     - ``piece[0]`` with the whole run and its match
   * - ``ElemRun`` with an edge inside
     - one word per piece, each with ``piece[0]`` only
   * - ``ElemSamples``
     - ``piece[0]`` for ``value0`` at ``time_start`` and ``piece[1]`` for
       ``value1`` one step later, each with a count of 1, the second valid
       only when ``count`` is 2
   * - ``ElemEnd``
     - ``block_end`` set, ``status`` and ``offset`` copied, no piece valid

A run has an edge inside when some valid edge ``e`` satisfies
``time_start < e <= t_last``. Adjacent pieces of one run can have the same
match value.

Piece walk
----------

A run with an edge inside stays in stage D while the walk cuts it. The walk
keeps the start time and remaining count of the current piece and repeats
these steps:

1. The first sorted edge above the piece start is found, and every term edge
   is compared with the piece start. The compares are registered, and the
   piece's match is evaluated from them in the next cycle, because the 64-bit
   compares and the product terms do not fit in one cycle together.
2. When that edge is at or below ``t_last``, the lane requests
   ``(e - start - 1) / step`` from the divider. Otherwise the rest of the run
   is sent as the last piece.
3. The piece holds ``quotient + 1`` samples, which is
   ``ceil((e - start) / step)`` without any risk of overflow because
   ``e > start``.
4. The piece count is multiplied by the step in two cycles, the piece is sent,
   and the next piece starts at ``start + count * step``.

A cut takes about 71 cycles when the divider is free.

Edges that fall between the same two samples are skipped, so a run crossing
``k`` distinct edges costs at most ``k`` divisions. A quotient that would
leave no sample for the rest of the run can only come from an inconsistent
element, and it ends the walk with the last piece so the lane never hangs.

Abort and job start
-------------------

``abort_i`` and ``job_start_i`` clear every stage, the walk and the output
word. While ``abort_i`` is high, elements are accepted and dropped. A division
granted before the flush still returns a response, so the lane marks it and
drops the response when it arrives, and it requests no new division until
then.

Shared divider
--------------

``mcs_div64`` divides one 64-bit unsigned pair at a time by restoring shift
and subtract, one quotient bit per cycle. A grant is given only while the
divider is idle, round-robin from the requester after the last one granted,
so a waiting requester sees at most ``Requesters - 1`` other grants before its
own. The response pulses on ``rsp_valid_o`` of the owner 65 cycles after the
grant, and ``quotient_o`` and ``remainder_o`` hold the result until the next
division ends. A zero divisor gives an all-ones quotient and the dividend as
remainder.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``req_valid_i[i]``
     - in
     - requester ``i`` holds a division, kept until granted
   * - ``dividend_i[i]``, ``divisor_i[i]``
     - in
     - operands of requester ``i``, stable while ``req_valid_i[i]`` is high
   * - ``req_ready_o[i]``
     - out
     - grant, high for at most one requester
   * - ``rsp_valid_o[i]``
     - out
     - one-cycle pulse to the requester that owns the result
   * - ``quotient_o``, ``remainder_o``
     - out
     - shared result, valid with the pulse

Predicate lane ports
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``, ``job_start_i``
     - in
     - job and its start pulse
   * - ``abort_i``
     - in
     - clears the lane and drops elements while high
   * - ``elem_valid_i``, ``elem_i``, ``elem_ready_o``
     - in, in, out
     - elements from the decode lane
   * - ``div_req_valid_o``, ``div_dividend_o``, ``div_divisor_o``,
       ``div_req_ready_i``
     - out, out, out, in
     - division request to the shared divider
   * - ``div_rsp_valid_i``, ``div_quotient_i``
     - in
     - division result
   * - ``out_valid_o``, ``out_o``, ``out_ready_i``
     - out, out, in
     - words to the interval builder and aggregate lane

``elem_ready_o`` never depends on ``elem_valid_i``. ``out_valid_o`` comes from
a register.

Verification
------------

``dv/unit/div64`` drives four requesters and takes the expected values from
64-bit integer division in C++. It covers divisor 1, divisors above the
dividend, all-ones operands, every power of two, a zero divisor, random pairs
of random bit lengths with and without gaps between requests, and a reset in
mid-division. It checks that no waiting requester sees more than three other
grants before its own.

``dv/unit/pred`` runs the predicate lane, the divider, the interval builder
and the aggregate lane together. Each random job has one to five blocks of
runs (up to 5,000 samples) and literal pairs, steps from 1 to 2^40, binary32
values that include NaNs, infinities and both zeros, and integer extremes.
Time bounds are placed on and between sample times, and bounds of 0 and
2^64 - 1 occur. Unused terms, unused products and the upper 32 bits of value
bounds carry noise. Records and summaries see random backpressure, and a
second requester keeps the divider busy. Some jobs abort after a number of
elements or right after a division grant, and one job is cut by a reset. The
expected records and summaries come from expanding every element into samples
and applying the reference predicate of the C++ model. The testbench also
checks that a job makes no more divisions than there are distinct edges
inside its runs, none when no edge is inside, and that a job of 16,004
elements without edges and with ready outputs is taken whole at 0.99 elements
per cycle or more (16,007 cycles are measured). While ``abort_i`` is high, no
record or summary may be valid after the first cycle, which is the one cycle
the output registers take to clear. A job that runs past a cycle limit set by
its elements and edges fails, so a design that repeats outputs cannot keep
the run going.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Run
     - Checks
     - Failed
   * - ``make unit-div64``
     - seed 1, 20,000 random divisions
     - 2,779,059
     - 0
   * - ``make unit-pred``
     - seed 1, 400 random jobs, 69 of them aborted
     - 30,577
     - 0
   * - ``unit-pred`` binary
     - seeds 1 to 30, 1,500 jobs each
     - about 100,000 per seed
     - 0
