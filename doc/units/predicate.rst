Predicate lane and divider
==========================

Every lane slice has one ``mcs_pred_lane``. It takes the decode lane's
``elem_t`` elements, evaluates the job's predicate on them and sends
``pred_out_t`` words in time order to the interval builder and the aggregate
lane. A run whose samples all see the same term results passes as one piece.
A run that a time-term edge crosses is cut into pieces at the edges, and the
cut positions come from the ``mcs_div64`` shared by all lanes, reached through
the divider port ``mcs_div_port``. The lane also keeps the bucket cursor of
the current block, cuts matching pieces at bucket edges and tags every piece
with its bucket position.

``mcs_pred_lane`` contains the modules below and no logic of its own beyond
the flush that an abort or a job start raises and the element handshake:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mcs_pred_setup``
     - registered term bounds, edges and their sort, product masks
   * - ``mcs_ramp_split``
     - the ramp splitter and its crossing divider, ahead of stage A
   * - ``mcs_pred_eval``
     - pipeline stages A to C
   * - ``mcs_piece_walk``
     - stage D with the split decision, the piece walk, its divisions and the
       values of cut linear pieces
   * - ``mcs_bucket_cut``
     - the bucket cursor, the registered compares against its high bounds and
       the cuts by addition, inside ``mcs_piece_walk``
   * - ``mcs_piece_word``
     - the output word and its register, inside ``mcs_piece_walk``

The walk holds the control of stage D. ``mcs_bucket_cut`` and
``mcs_piece_word`` hold no state machine and follow strobes that the walk
decodes from its state, so the three share one state register.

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
below 2^64 - 1. The edge registers take ``high`` as it is at ``job_start`` and add
1 in the next cycle, away from the job port. The valid edges are then sorted
in ascending order by an odd-even transposition network over the 16 edge
registers, one pass per cycle for 16 cycles. ``elem_ready_o`` is low from
``job_start`` until the sort and the packing of the value edges are done, so
the first element of a job is taken no earlier than 19 cycles after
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

In a pattern job the products are split into a hold sum ``H`` and a recovery
sum ``R`` by the recovery mask, and each piece carries its class in ``match``
(hold) and ``recovery``, with hold taking precedence. In every other job the
recovery mask is empty and ``match`` is the whole sum of products. The
duration pattern chapter describes the masks and where the classes are
formed.

Pipeline
--------

The lane is a four-stage elastic pipeline followed by a registered output.
Each stage holds one element and advances when the stage after it is empty or
advancing, so elements without a split pass at one per cycle. Stage A takes
the splitter's ``split_word_t``, which the splitter drives combinationally on
its pass-through, into registers before any logic. Stages A to C lie in
``mcs_pred_eval`` and hand stage C's element, pieces, match bits, term hits,
second sample time, ``t_last`` and edge compares to ``mcs_piece_walk``, which
holds stage D and returns its ready.

Stage A sees a linear word as a run over its first piece: ``time_start``,
``count`` and ``value0`` are taken from ``piece[0]``, and ``value1`` and the
second sample time from ``piece[1]``. The value terms of each piece are
evaluated once, at its first value, because no value term changes inside a
piece. Quality terms use the element's quality, and time terms are evaluated
at each piece's first sample. ``t_last`` is the last sample of the word, in
``piece[1]`` when the word has two pieces.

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
     - last sample time ``t_last = time_start + (count - 1) * step``, hold
       and recovery sums and the class of both samples
   * - D
     - for a run, every valid edge compared with ``t_last``, the first
       sample, ``t_last`` and the second literal sample compared with the
       cursor's high bound, then a cursor step, the output word or the piece
       walk

The output word depends on the element kind:

.. list-table::
   :header-rows: 1

   * - Element
     - Output word
   * - ``ElemRun`` without an edge inside
     - ``piece[0]`` with the whole run and its match
   * - ``ElemRun`` with an edge inside, or matching with ``t_last`` at or
       above the high bound
     - one word per piece, each with ``piece[0]`` only
   * - ``ElemSamples``
     - ``piece[0]`` for ``value0`` at ``time_start`` and ``piece[1]`` for
       ``value1`` one step later, each with a count of 1, the second valid
       only when ``count`` is 2
   * - ``ElemSamples`` whose second sample is at or above the high bound
     - a word with ``piece[0]`` for ``value0``, then a word with ``piece[0]``
       for ``value1``
   * - ``ElemLinear`` without an edge inside
     - the splitter's pieces in ``piece[0]`` and ``piece[1]``, each with its
       match
   * - ``ElemLinear`` with an edge inside, or matching with ``t_last`` at or
       above the high bound
     - one word per piece, each with ``piece[0]`` only
   * - ``ElemLinear`` whose second piece starts at or above the high bound
     - a word with the first piece, then a word with the second
   * - ``ElemEnd``
     - ``block_end`` set, ``status`` and ``offset`` copied, no piece valid

A run or linear word has an edge inside when some valid edge ``e`` satisfies
``time_start < e <= t_last``. Adjacent pieces of one run can have the same
match value. Every piece carries the cursor's position in ``bucket_pos``.

The value fields of a piece depend on its kind:

.. list-table::
   :header-rows: 1

   * - Piece
     - ``linear``
     - ``value``
     - ``value_last``
     - ``value_sum``
   * - run or literal sample
     - 0
     - the sample value
     - ``value``
     - ``2 * value``, 33 bits (``{value, 1'b0}``)
   * - linear
     - 1
     - first sample
     - last sample
     - first plus last, 33-bit signed

A run or sample piece carries ``value_sum`` as twice its value, so every
piece adds ``count * value_sum / 2`` to an integer sum. For binary32 jobs the
field is the pattern shifted left and has no meaning.

Piece walk
----------

A run that goes to the walk stays in stage D while the walk cuts it. The walk
keeps the start time and remaining count of the current piece and repeats
these steps:

1. The first sorted edge above the piece start is found, and every term edge
   is compared with the piece start. The compares are registered, and the
   piece's match is evaluated from them in the next cycle, because the 64-bit
   compares and the product terms do not fit in one cycle together. The term
   edge cuts the run when it is at or below ``t_last``.
2. The cursor steps forward while the piece start is at or above the high
   bound. A matching piece with ``t_last`` at or above the high bound is cut
   at the high bound when that bound is at or below the term edge, otherwise
   at the term edge. Without a cut the rest of the run is sent as the last
   piece.
3. The lane forms ``e - start - 1`` for the cut edge ``e`` in two cycles,
   the lower half first, and requests ``(e - start - 1) / step`` from the
   divider. The piece holds ``quotient + 1`` samples, which is
   ``ceil((e - start) / step)`` without any risk of overflow because
   ``e > start``.
4. The piece count is multiplied by the step in two cycles, the piece is sent,
   and the next piece starts at ``start + count * step``. After a cut at a
   bucket edge the cursor steps, and the cuts by addition below take over
   while the rest of the piece still reaches the next bucket edge.

The walk takes a linear word as it takes a run, first piece then second,
each with its own value-term hits. A time-term edge or a bucket edge strictly
inside a linear piece is found with the same division. The quotient is the
cut piece's count less one, so the walk multiplies it by the slope (two
16 x 16 products, summed in the next cycle, wrapping to 32 bits like the
samples) while the span is formed, and adds the result to the piece's first
value to give its last. The next piece starts at that last value plus the
slope. The last piece of a linear piece takes the last value the splitter
gave it. The sum of first and last is formed in the output stage, so every
linear piece the walk sends carries its own ends and ``a + b``. A linear
piece takes no part in the cuts by addition below, because a bucket there
holds a varying count whose values would need a multiply per cycle. Each
further bucket edge inside a matching linear piece costs one more division.

A cut takes 22 cycles when the divider is free and the quotient is below
2^8, and 31 cycles for a larger quotient. Edges that fall between the
same two samples are skipped, so a run crossing
``k`` distinct term edges costs at most ``k`` divisions for them. A quotient
that would leave no sample for the rest of the run can only come from an
inconsistent element, and it ends the walk with the last piece so the lane
never hangs.

Buckets
-------

The cursor (``mcs_bucket_cursor``) holds a position and a 65-bit high bound.
It is loaded from ``bucket_pos`` and ``bucket_edge`` of the first element of
each block as that element enters stage D, and it only steps forward inside
the block. A step adds one to the position and ``bucket_width`` to the high
bound, saturating at 2^64. A step into position ``bucket_count + 1`` sets the
bound to 2^64, so the cursor never passes that position, because no
timestamp reaches 2^64. Positions and bounds follow the table of the
microarchitecture document, and a bucket count of zero gives every block
position 1 and a bound of 2^64. The cursor also keeps the bound one position
ahead, and the lane registers each compare that decides a step against both
bounds. The bound the cursor holds in the next cycle picks the right one, so
a step never waits on a 64-bit compare.

The cursor reads the job's bucket count and width from copies that load
while its high bound is 2^64. A job start sets that bound for the next cycle,
in which no element reaches stage D, and the copies are current before the
first element of the job loads the cursor.

A piece leaves only once its first sample is below the high bound, so every
sample of a matching piece lies in the piece's position. A piece that does
not match is never cut at a bucket edge, and its position has no meaning. A
literal pair whose second sample is at or above the high bound leaves as two
words, with the cursor stepped in between, so the pieces of one word always
share a position.

The first cut of a matching piece at a bucket edge ``E`` uses the divider like
a term edge. Its remainder ``r1`` gives the offset ``o = step - 1 - r1`` of
the first remaining sample above ``E``. When the rest still reaches the next
bucket edge and no term edge comes first, the lane needs ``width / step``
(quotient ``q``, remainder ``r``). It keeps the last such result with its
step and asks the divider again only for a new step. From then on each
bucket edge costs one cycle: the bucket holds ``q + 1`` samples and ``o``
becomes ``o + step - r`` when ``o < r``, and otherwise ``q`` samples with
``o`` becoming ``o - r``. The compare of ``o`` with ``r`` for the next edge
is registered alongside ``o`` itself, from ``o + step - 2r`` or ``o - 2r``,
so the count of a bucket does not wait on a 64-bit subtract. The piece is
sent from ``E + o`` (none when the count is zero), ``E`` takes the high bound
and the cursor steps. Once the rest no longer reaches the high bound, or a
term edge lies below it, the walk resumes from ``E + o`` at step 1 one cycle
later.

.. list-table::
   :header-rows: 1

   * - Edge crossed
     - Cost
   * - between two elements, or inside a piece that does not match
     - one cycle for the cursor step, taken when a later piece starts past
       the edge
   * - inside a matching piece, the first of the piece
     - one division, 22 cycles with the divider free and a quotient below 2^8
   * - inside a matching piece, the second for a new step
     - one more division, 16 cycles with the divider free and a quotient
       below 2^8
   * - inside a matching piece, any further one
     - one cycle

An element that crosses no edge passes at the full rate of one run or two
literal samples per cycle.

The 64-bit and 65-bit sums and differences on the single-cycle paths are
built from carry-select adders with 16-bit segments. These are the span sum
of stage B, the next piece start, the bucket start ``E + o``, the offset
updates of the bucket loop with their compare against ``r``, and the
differences ``step - r``, ``step - 2r`` and ``-r`` formed when a new step is
set. A difference ``a - b`` is taken as the complement of ``~a + b``, which
needs no carry in.

Abort and job start
-------------------

``abort_i`` and ``job_start_i`` clear the splitter's queue and its
divisions in flight, every stage, the walk and the output word, and the next
element loads the cursor. The lane has no other flush. A watchdog timeout
leaves as the block's end element in order. ``job_start_i`` also drops the
kept ``width / step``. While ``abort_i`` is high, elements are accepted and
dropped. A division
granted before the flush still returns a response, so the lane marks it and
drops the response when it arrives, and it requests no new division until
then.

Shared divider
--------------

The eight lanes reach the divider through ``mcs_div_port``, which registers
their requests and grant and holds one division for ``mcs_div64``. In
``mcs_top`` the divider has the port as its only requester.

The port registers the lanes' ``req_valid_i`` every cycle. From the registered
requests it grants one lane, round-robin from the lane after the last one
granted, and the registered grant is that lane's ``req_ready_o``. The lane's
operands are taken in the cycle of the grant through a multiplexer selected by
the registered grant, and are held until the divider takes them. A grant is
given only when the held division is empty or is taken by the divider in the
same cycle, so the next division waits in the port while the divider works and
starts in the divider's first idle cycle. A lane that withdrew its request
after an abort can still receive a grant, which then transfers nothing. The
port registers the divider's response with the lane that owns it, so the lane
sees its ``rsp_valid_o`` pulse one cycle after the divider's. A waiting lane
sees at most seven other grants before its own.

``mcs_div64`` divides one 64-bit unsigned pair at a time by restoring shift
and subtract, one quotient bit per cycle. A grant is given only while the
divider is idle, round-robin from the requester after the last one granted,
so a waiting requester sees at most ``Requesters - 1`` other grants before its
own. When the dividend shifted right by 17 is below the divisor, the quotient
is below 2^17 and its upper 47 digits are zero, so the divider starts with the
partial remainder already shifted in and runs 17 steps instead of 64. When the
dividend shifted right by 8 is below the divisor, it runs 8 steps. The lanes
only ask for quotients below 2^17, because a piece holds at most 65,535
samples, and a cut with fewer than 256 samples before its edge gives a
quotient below 2^8. The step subtracts on a carry-select adder of 16-bit
segments, and both start tests are the signs of ``(dividend >> n) - divisor``
on adders of the same kind, so no carry ripples through more than 16 bits in
one cycle. ``quotient_o`` and ``remainder_o`` hold the result until
the next division ends. A zero divisor gives an all-ones quotient and the
dividend as remainder.

.. list-table:: Latency in cycles with the divider free
   :header-rows: 1

   * - Quotient
     - ``mcs_div64``, grant to response
     - ``mcs_div_port``, request to grant
     - ``mcs_div_port``, grant to response
   * - below 2^8
     - 9
     - 2
     - 11
   * - below 2^17
     - 18
     - 2
     - 20
   * - any other
     - 65
     - 2
     - 67

Both modules share the ports below on the requester side.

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

``mcs_div_port`` drives the divider through the ports below, which connect
to a ``mcs_div64`` with one requester.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``div_req_valid_o``, ``div_dividend_o``, ``div_divisor_o``
     - out
     - the held division, all three from registers
   * - ``div_req_ready_i``
     - in
     - the divider takes the held division
   * - ``div_rsp_valid_i``, ``div_quotient_i``, ``div_remainder_i``
     - in
     - the divider's result, registered once more on its way to the lanes

Value edges
-----------

For an integer job the setup stage also forms the value edges that the decode
lane's crossing mark and the ramp splitter use. Every value term below
``term_count`` whose low bound is at or below its high bound, both taken as
the low 32 bits in signed order, gives two edges: ``low`` and ``high + 1``,
sign-extended to 33 bits so that a high bound of 2^31 - 1 gives the edge 2^31
that no sample reaches. An empty term gives none, and a binary32 job has no
value edges. The 16 edge registers are loaded at ``job_start``, the high
bounds take their + 1 in the next cycle together with the test for an empty
term, and the edges are then sorted by the same odd-even transposition
passes as the time edges. One more cycle packs them: an edge equal to its
lower neighbour is dropped, and every kept edge moves down past the dropped
ones below it, so the distinct edges ascend from entry 0 with their valid bits
set and the rest clear. ``ready_o`` rises 19 cycles after ``job_start``, and
``value_edge_o`` and ``value_edge_valid_o`` come straight from the registers
and hold until the next ``job_start``.

Ramp splitter
-------------

``mcs_ramp_split`` is the first stage of the predicate lane. It passes every
element as a ``split_word_t`` and cuts each ``ElemLinear`` element into pieces
over which no value edge changes sides. A word carries the element and up to
two pieces in order, with ``first_word`` and ``last_word`` marking the
segment's first and last word.

.. list-table::
   :header-rows: 1

   * - Element
     - Words
   * - any kind but ``ElemLinear``
     - one word, the element unchanged, no piece valid
   * - ``ElemLinear`` with ``crossing`` clear
     - one word with the whole segment in ``piece[0]``
   * - ``ElemLinear`` crossing ``c`` edges
     - at most ``c`` words of one or two pieces, ``c + 1`` pieces or fewer in
       all

A piece holds its count, its first and last sample, their signed sum and the
timestamp of its first sample. ``word.elem`` is the element as it arrived,
count included.

Path through the splitter
~~~~~~~~~~~~~~~~~~~~~~~~~

An element arrives through ``elem_valid_i`` and ``elem_ready_o``. When the
queue and the output register are both empty and the element is not a linear
one with ``crossing`` set, its word is driven combinationally from ``elem_i``
and leaves in the same cycle. If ``word_ready_i`` is low it is loaded into the
output register instead, so the offered word stays valid and unchanged. Every
other element enters the in-order queue, and the queue head fills the output
register. ``elem_ready_o`` comes from registers only. It is low while the
queue is full, while a crossing element still has more than one division to
issue and while its last division waits for a credit of the cut FIFO.

The lane's ``crossing`` mark only chooses between the pass-through and the
queue. On arrival the splitter compares both ends of the segment with every
valid edge itself. An edge ``B`` is crossed when it lies in
``(first, last]`` or ``(last, first]``, and because the edges ascend, the
crossed ones are consecutive. A linear element whose compares find no crossed
edge leaves whole from the queue. An assertion checks that the mark equals the
OR of the compares.

The element reaches the splitter through the element skid and the window
splitter's pass-through, whose valid depends on time compares, so the arrival
logic is built to keep the valid and the 33-bit arithmetic apart. The
compares and the piece sum of the pass-through are parallel prefix trees,
because synthesis builds a plain compare or a carry-select adder there as a
33-bit ripple. Assertions check them against the plain operators. The
crossed edges are kept as a mask (``issue_crossed_q``) that loses one bit per
issued division, with no count after the compares. The issue registers load
in every cycle in which no crossed edge is left to issue, or exactly one is
left and a credit is free, whether or not an element is taken. The output
register loads whenever it is free. Only the mask, the queue and the output
valid look at ``elem_valid_i``.

A crossing element issues one division per crossed edge, one per cycle, in
ascending edge order for a rising segment and descending order for a falling
one, so that the cut indices never fall. The division request is registered
before the divider.

.. list-table::
   :header-rows: 1

   * - Slope
     - Dividend
     - Cut before sample ``k``
   * - ``s > 0``
     - ``B - first - 1``
     - ``k = q + 2``, the first sample at or above ``B``
   * - ``s < 0``
     - ``first - B``
     - ``k = q + 2``, the first sample below ``B``

The divisor is ``|s|``. The values on both sides of the cut come from the
remainder ``r`` by addition, with no multiply: the sample before the cut is
``B - 1 - r`` for a rising segment and ``B + r`` for a falling one, and the
sample at the cut is that value plus ``s``. The timestamp at the cut is
``time_start + (q + 1) * step``, formed from four 16 x 16 partial products in
one stage and a carry-save add with a carry-select adder in the next.

A cut is kept when its index is above the last kept one (1 at the segment's
start) and at or below the count, so two edges between the same two samples
give one cut and no piece is ever empty. This is decided in the same stage as
the timestamp, before the cut enters the cut FIFO. The head takes the cuts in
the order in which they are pushed, so the push side keeps its own copy of the
index and value at which the open piece starts. The division tag carries the
segment's count and both end values for this purpose. Each entry of the cut
FIFO holds the keep flag, the values on both sides of the cut, the timestamp
after it, and the count and sum of both the piece that the cut closes and the
rest of the segment. The sum of the value after the cut and the segment's last
value is formed in one carry-save step from the value before the cut, the
slope and the last value. Its top bit comes from the signs of the two
addends, because the value after the cut wraps at the value width.

The head takes one cut per cycle and does no arithmetic. It selects between
the fields of the entry and its own start value and timestamp, which come from
the element at the segment's start and then from each kept cut. A kept cut
closes the piece before it, and the segment's last cut also sends the piece
after it, so a word has two pieces only at the end of a segment. A dropped cut
that is not the last sends no word. A segment that crosses ``c`` edges
therefore leaves in at most ``max(1, c)`` cycles once its cuts are back. The
cut FIFO gives a credit back for every cut the head takes, and a division is
issued only while a credit is free, so the FIFO never overflows although the
divider cannot stall.

``flush_i`` (abort or ``job_start``) empties the queue, the cut FIFO, the
divider and the output register in one cycle. While it is high no word is
offered, and an element taken in that cycle is dropped.

.. list-table:: Splitter figures
   :header-rows: 1

   * - Item
     - Value
   * - crossing divider latency, request register to result
     - 8 cycles
   * - element accepted to first word of a crossing segment, output ready
     - 13 cycles
   * - queue
     - 16 entries of 355 bits (the element and a split flag), held as two
       flop FIFOs of 177 and 178 bits
   * - cut FIFO
     - 16 entries of 228 bits, in flops
   * - division tag
     - 214 bits
   * - divisions in flight or waiting
     - at most 16

.. list-table:: ``mcs_ramp_split`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``flush_i``
     - in
     - abort or ``job_start``, empties the splitter
   * - ``value_edge_i``, ``value_edge_valid_i``
     - in
     - the job's value edges from the setup stage, valid entries first and
       ascending
   * - ``elem_valid_i``, ``elem_i``, ``elem_ready_o``
     - in, in, out
     - elements from the decode lane
   * - ``word_valid_o``, ``word_o``, ``word_ready_i``
     - out, out, in
     - words to stage A, combinational from ``elem_i`` on the pass-through

The parameters ``ValueBits`` and ``CountBits`` narrow the value and count
arithmetic for the formal proof and default to 32 and 16. ``QueueDepth`` and
``CutDepth`` default to 16.

Crossing divider
----------------

``mcs_cross_div`` divides an unsigned dividend below 2^33 by a divisor below
2^32 when the quotient is below 2^16, and accepts one division per cycle. It
is a non-stalling pipeline of radix-4 restoring steps, two quotient bits per
stage. Each stage forms the partial remainder times four plus the next two
dividend bits and subtracts the divisor, twice the divisor and three times
the divisor in parallel. The first stage sees only the top 19 bits of the
dividend (``DividendWidth - QuotientWidth + 2``) and the same number of low
divisor bits, and it treats a wider divisor as too large. Its third trial
subtracts one and two divisors from the partial remainder in carry-save
form. A row of full adders reduces the partial remainder and the two
inverted divisors to a sum and a carry, and one carry-select adder adds
them. The first stage also forms the full ``3 * divisor`` for the later
stages. A quotient that would reach 2^16 gives an undefined result and is
never requested.

Every trial subtraction and the sum ``3 * divisor`` are carry-select adders
(``mcs_carry_select``) of 12-bit segments. A difference ``x - y`` is taken as
the upper bits of ``{x, 1} + {~y, 1}``, which needs no carry in. A later
stage is therefore one 12-bit segment of full adders, one carry multiplexer
for each further segment, the digit choice and the remainder multiplexer
deep, whatever the width (35-bit trials here, 67-bit trials in the window
splitter). The first stage has the carry-save row ahead of its third trial
and the test for a wide divisor in its digit choice in addition. Assertions
compare every trial and ``3 * divisor`` with the plain operators.

.. list-table:: ``mcs_cross_div`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``flush_i``
     - in
     - clears the valid bit of every stage
   * - ``req_valid_i``, ``dividend_i``, ``divisor_i``, ``tag_i``
     - in
     - one division, taken every cycle it is valid, from registers
   * - ``rsp_valid_o``, ``quotient_o``, ``remainder_o``
     - out
     - the result, ``QuotientWidth / 2`` cycles after the request
   * - ``divisor_o``, ``tag_o``
     - out
     - the divisor and tag of that request

Divider verification
--------------------

``make unit-cross_div`` runs the two shapes of ``mcs_cross_div`` that the
design uses side by side. The window splitter's divider has a 64-bit dividend
and divisor and the ``window_cut_tag_t`` tag (226 bits). The ramp splitter's
has a 33-bit dividend, a 32-bit divisor and a 214-bit tag. Both have a 16-bit
quotient. Every response is compared with 128-bit integer division in C++,
and its divisor and tag with those of its request. A response must come
exactly ``QuotientWidth / 2`` cycles after its request, one must come for
every request that no flush or reset removed, and none may come otherwise.

Requests arrive in bursts of up to 200 back-to-back cycles between gaps of up
to 32 cycles, and the inputs carry random values while ``req_valid_i`` is low.
A flush comes about once in 300 cycles, sometimes held for up to three
cycles, and the asynchronous reset is asserted once with divisions in flight.
A division that a flush or the reset removed is requested again later. The
ports leave two flush cases open, a request in the cycle of a flush and a
result due in that cycle. Either outcome is accepted if every occurrence of
the case gives the same one, and the run prints what it saw. The divider
drops such a request and still shows such a result.

The directed divisions take every all-ones divisor and every single-bit
divisor of the width, ones followed by zeros, ``2^b + 1``, alternating bits
at several lengths and the divisors 1 to 7. Each is paired with dividends
around its first four multiples, the largest dividend whose quotient fits
(``min(2^DividendWidth, d * 2^16) - 1``) and the all-ones dividend where that
fits. Further dividends place a trial of exactly ``d``, ``2d`` and ``3d``,
and one less than ``d`` to ``4d``, at each digit position. The 100,000
random divisions per shape draw divisor lengths evenly. Half of them place
a trial at a random digit position, near a multiple of the divisor or with
low bits that set or clear the carry into a chosen bit of a chosen
subtraction. The others draw a quotient length and a remainder of 0,
``d - 1`` or any, or lie just below the largest dividend.

The testbench counts what was reached against a radix-4 restoring step of its
own. At digit position ``i`` the trial is ``floor(n / 4^i)`` less
``4 * floor(n / (d * 4^(i+1))) * d``, and d, 2d and 3d are subtracted from it
over ``DivisorWidth + 2`` bits. A carry fault flips the carry into one bit of
one subtraction, as a carry-select segment that takes the wrong sum would. It
counts as reached when the step would then choose another digit or partial
remainder, with the largest trial that does not borrow chosen. The carry into
bit 0 and the carry into bit 1 of the 2d subtraction are always set, so no
extra carry can occur there and those bins are left out. Only divisions whose
response was checked are counted, and the run fails unless every bin below
is reached.

.. list-table:: Stimulus bins of ``unit-cross_div``
   :header-rows: 1

   * - Bin
     - Window
     - Ramp
   * - quotient digit 0 to 3 at each of the eight positions
     - 32
     - 32
   * - trial exactly ``d``, ``2d`` or ``3d`` at each position
     - 24
     - 24
   * - trial of ``d - 1``, ``2d - 1``, ``3d - 1`` or ``4d - 1`` at each
       position
     - 32
     - 32
   * - carry lost or extra at each bit of each subtraction at each position
     - 3,136
     - 1,600
   * - all-ones divisor of each length
     - 64
     - 32
   * - single-bit divisor at each position
     - 64
     - 32
   * - divisor 1, 2 or 3 with a quotient of ``2^16 - 1``
     - 3
     - 3
   * - remainder 0, remainder ``d - 1``, quotient ``2^16 - 1``, that
       quotient with remainder ``d - 1``, all-ones dividend, all-ones
       divisor, divisors ``0x5...5`` and ``0xA...A``
     - 8
     - 8

On seeds 1 to 12 every run passed with every bin reached, checking 118,934
window and 109,236 ramp responses on seed 1 in 132,123 cycles and under 3 s.

Legal archives and jobs ask less of the two dividers than the unit testbench
does. A segment with a slope of -2^31 holds one sample only, as does an
element with a step of 2^63 or more, so no cut divides by such a divisor. A
cut falls inside an element of at most 65,535 samples, so its quotient stays
below 65,535. In the full design ``linear_cut_limits``, ``join_step_limits``
and ``join_step_patterns`` come close to those bounds, with divisors of
2^31 - 1 and 2^63 - 1, quotients of 65,533 by the cut rules, and dividends of
0xFFFEFFF9 and 0xFFFEFFFEFFFEFFFD.

Splitter verification
---------------------

``make unit-ramp_split`` drives the splitter with an independent reference in
C++ that expands every segment sample by sample, finds the edges each sample
is at or above and ends a piece wherever that set changes. Directed jobs
cover a steep segment that jumps three edges between two samples with two
value bands, edges on samples, beside them and at both ends of segments,
sixteen edges inside one segment, zero slopes, counts of 1 and 65,535, the
ends of the signed range and the largest slopes. Random jobs of up to 16
edges mix linear segments with the other kinds, with idle input cycles, an
output ready from 25 % to 100 % of cycles and flushes in mid-segment, some of
them with new edges. Every word is compared with the reference: the element
fields, the pieces of the segment in order, the first and last word marks,
and no more than ``max(1, c)`` words. With the output always ready a segment's
words must span at most ``max(1, c)`` cycles, a stream of 200 back-to-back
segments must take no more than the sum of ``max(1, c)`` plus 24 cycles, and
an element that arrives at an empty splitter without a crossing mark must be
offered in the same cycle. The run fails unless the queue has been full, a
two-piece word, a repeated cut and a flush with divisions in flight have all
occurred. The testbench also holds the formal properties below as concurrent
assertions over every word. Assertions in the splitter compare each sum of a
cut entry with a plain add, as the entry is pushed and again at the head, where
the head's own start value and the element's last value are used.

``make unit-value_edges`` runs 20,000 random jobs through ``mcs_pred_setup``
and compares the value edges with a sorted set built in C++. Bounds are drawn
to repeat across terms, to lie next to each other, to make empty and
one-value terms and to reach both ends of the signed range, the upper halves
of the bounds are random, and other term kinds and term counts up to 15
occur. The job port changes right after ``job_start``, a tenth of the jobs
restart during the setup, ``ready_o`` must rise exactly 19 cycles after the
last ``job_start`` and the edges must hold while it is high.

``formal/ramp_split.sby`` checks the splitter with 8-bit values, counts below
16, four edges, a queue and a cut FIFO of four entries and a divider of two
stages. The edges are free but fixed for the run, the elements are free
within those limits, and flushes and output stalls may come in any cycle.
One linear element is watched. Every word of it must carry its fields, and
its pieces must tile its samples once, in order, with none empty. Each
piece's first and last value and their sum must be those of its samples, and
every valid edge must lie at or below every sample of a piece or above them
all. Every word of any element must have its pieces in order and none
empty. The proof is bounded. The ``tiling`` task checks the tiling and
ordering properties to a depth of 14 cycles from reset, and the ``values``
task adds the value and edge properties, with two edges, to a depth of 10
cycles, the first depth at which a crossing segment can leave. A ``divider``
task proves by induction that the two-stage divider's quotient and remainder
satisfy ``q * d + r`` equal to the dividend with ``r < d`` whenever the
quotient fits, and the other tasks cut the divider's quotient and remainder
free under that relation. The ``cover`` task shows that a
watched segment can end in a two-piece word and in a one-piece word after an
earlier word (within 10 cycles), that the queue fills, that a cut repeats
and that a flush meets divisions in flight. An unbounded proof by property
directed reachability did not converge within 30 minutes, because the values
of a cut relate to its element only through the division.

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
   * - ``value_edge_o``, ``value_edge_valid_o``
     - out
     - the job's value edges from the setup stage's registers, for the decode
       lane's crossing mark
   * - ``div_req_valid_o``, ``div_dividend_o``, ``div_divisor_o``,
       ``div_req_ready_i``
     - out, out, out, in
     - division request to the shared divider
   * - ``div_rsp_valid_i``, ``div_quotient_i``, ``div_remainder_i``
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
dividend, all-ones operands, every power of two, a zero divisor, quotients
just below and at 2^17, random pairs of random bit lengths with and without
gaps between requests, and a reset in mid-division. It checks that no
waiting requester sees more than three other grants before its own, that
every response comes within 66 cycles of its grant, and within 18 cycles for
a quotient below 2^17.

The same folder holds the testbench of the divider port (``make
unit-div_port``), which drives eight requesters into ``mcs_div_port`` and a
``mcs_div64`` with one requester and takes the expected values from C++ in the
same way. It adds quotients on both sides of 2^8, a run of divisions from one
requester alone, requests withdrawn before their grant as an abort does, and
a batch of 800 divisions from all requesters with quotients from 2^8 to 2^12.
It checks the grant and response rules above, the latencies of the table for
every division that found the divider free, that a transfer waits no more
than one full division of another requester (132 cycles), and that the batch
takes no more than 18 cycles per division plus 24, so the divider never idles
while a division waits.

``dv/unit/pred`` runs the predicate lane, the divider, the piece span stage,
the interval builder, the aggregate lane, the partial arbiter and the result
queue together. Each random job has one to five blocks of
runs (up to 5,000 samples) and literal pairs, steps from 1 to 2^40, binary32
values that include NaNs, infinities and both zeros, and integer extremes.
Time bounds are placed on and between sample times, and bounds of 0 and
2^64 - 1 occur. Unused terms, unused products and the upper 32 bits of value
bounds carry noise. Records and summaries see random backpressure, and a
second requester keeps the divider busy. Some jobs abort after a number of
elements or right after a division grant, and one job is cut by a reset. The
expected records and summaries come from expanding every element into samples
and applying the reference predicate of the C++ model. Bucket partials are
expected from the bucket of every matching sample, found by exact 128-bit
division by the testbench itself, and each block's elements carry the
position and high bound of its first sample, as the dispatcher gives them.
Records of one block are checked in two streams, intervals in order and
partials in order, and the block end must follow both. Random jobs take 0,
1, up to 1,024 buckets with origins on, before and after sample times and
widths from 1 to 2^64 - 1, and some have runs of short blocks with a slow
summary consumer, which holds summaries while partials of later blocks wait.
Directed jobs, each once with every sample matching and once with a random
predicate, cover a run that straddles edges with a step that does not divide
the width, steps above the width, one run over all 1,024 buckets from before
the origin to past the last bucket, a width of 1, a bucket whose end is held
at 2^64, literal pairs across an edge and a pair starting past it, bucket
counts of 0 and 1 over the same samples, a time term cutting runs inside
buckets, and the slow summary consumer. The testbench also
checks that a job makes no more divisions than there are distinct term edges
inside its runs plus two for each piece they leave in a run that crosses a
bucket edge, none when no edge is inside, and that a job of 16,004
elements without edges and with ready outputs is taken whole at 0.99 elements
per cycle or more (16,004 cycles are measured). A second such job has 1,024
buckets of 300 samples whose edges all fall between runs, and must take no
more than one cycle per element and one per edge crossed, plus 16 (16,153
cycles are measured for 16,004 elements and 159 edges).

Integer jobs also carry linear segments. Random ones take a third of the
non-literal elements, with slopes of 0, 1, up to 100, up to 100,000 and up to
the largest that keeps every sample in range, of either sign, and half of
their value bounds lie on or beside sample values so that edges fall inside
segments. The testbench sets each segment's ``crossing`` mark from its own
list of value edges. Directed linear jobs, each once without buckets and once
with buckets that cut the segments, cover a falling segment cut at two edges,
a word whose second piece holds six samples, a bucket edge between the two
pieces of a word, two samples that jump three edges with two value bands,
time-term edges and bucket edges inside long matching pieces with a negated
term, a value cut, a time edge and a bucket edge at the same sample, segments
at both ends of the signed range with an edge at 2^31, and one segment cut
six times. Every predicate word is also checked against the expanded samples
before it reaches the later units: each piece must cover the next samples of
its block, all with its match, its step and times, one element only and, when
it matches, its bucket position. A linear piece must carry its first and last
sample and their sum, and any other piece its value, the same value as last
and twice it as sum. A job may make at most one division per term edge and
per bucket edge inside each linear segment. A job of 16,004 linear segments
of three or four samples, one in eight crossing one or two edges, with ready
outputs must take no more than ``max(1, c)`` cycles per segment that crosses
``c`` edges, plus 16 (16,515 cycles are measured against 16,515 due).

A third of the random jobs with two or more products are pattern jobs, with a
random recovery mask that sets some but not all of the products below the
count. The testbench classifies every sample by evaluating the reference
predicate on the hold products and on the recovery products apart, and expects
intervals of either class with their class, and summaries and partials over
the hold samples alone. Every piece of a predicate word must carry the class
of all its samples. Directed pattern jobs, with ``H`` from 410 up and ``R`` up
to 379, cover a pair of 370 at 1300 and 420 at 1310 behind the hold [1000,
1300), all 27 orders of an open class and the two classes of a following pair,
1,200 binary32 literal pairs of random classes as an XOR group gives them,
linear segments cut where ``H`` and an ``R`` up to 409 share the edge at 410
in both directions behind an open interval of either class, 1,200 runs with a
class change at every run, and long runs that a time term cuts into a hold
piece and a recovery piece while bucket edges fall in both.

While ``abort_i`` is high, no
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
     - seed 1, 20,000 random divisions, 14,906 of them with a quotient below
       2^17
     - 1,175,519
     - 0
   * - ``make unit-div_port``
     - seed 1, 20,000 random divisions, 2,109 requests withdrawn, 329
       divisions with the divider free (183 with a quotient below 2^8), 800
       divisions in 14,404 cycles
     - 586,118
     - 0
   * - ``make unit-pred``
     - seed 1, 148 jobs (100 of them random), 19 aborted, 7,701 partials
       compared, 63,392 predicate words with 19,834 linear pieces, 36
       pattern jobs with 1,521 recovery pieces, 1,033 recovery intervals and
       180 words with two class changes
     - 970,301
     - 0
   * - ``make unit-pred``
     - seeds 1 to 8, 31 to 44 pattern jobs and 1,009 to 1,055 recovery
       intervals per seed
     - 949,867 to 1,016,767 per seed
     - 0
   * - ``unit-pred`` binary
     - seeds 1 to 30, 1,500 jobs each, 32,662 to 40,650 linear pieces per
       seed
     - 2,730,943 to 3,263,918 per seed
     - 0
