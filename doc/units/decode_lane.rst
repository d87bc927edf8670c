Decode lane
===========

``mcs_lane`` decodes the payload of one block at a time into sample elements
and checks every structural rule of the payload as it goes. It holds at most
``Cfg.lane_blocks`` blocks (four), the one being decoded and three filling.
The lane retires one run, one linear segment, or one or two literal samples
per cycle, and a segment that emits no sample retires in the same cycle as the
element after it. A linear segment leaves as one element that carries both
end values and the slope, and that is marked when one of the job's value
edges lies inside it. The codes of an
XOR group are read by a bit decoder of their own at one code, or one string
of up to 32 repeat codes, per cycle. Every element carries its block's
``bucket_pos`` and ``bucket_edge``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``, ``job_start_i``
     - in
     - job, only the value type is used, and the job start pulse
   * - ``value_edge_i``, ``value_edge_valid_i``
     - in
     - the job's value edges (16 signed 33-bit numbers) and which of them are
       valid, from the predicate lane's setup stage, stable while linear
       elements are decoded
   * - ``abort_i``
     - in
     - drop everything until the next job start
   * - ``timeout_i``, ``timeout_number_i``
     - in
     - end the decoding block with ``WATCHDOG`` when the number is its own
   * - ``block_valid_i``, ``block_i``, ``block_ready_o``
     - in, in, out
     - blocks in dispatch order
   * - ``beat_valid_i``, ``beat_i``
     - in
     - payload beats, never refused
   * - ``line_free_o``
     - out
     - one pulse for every line taken from the input FIFO
   * - ``verdict_valid_i``, ``verdict_ok_i``
     - in
     - one CRC verdict per block, never refused
   * - ``elem_valid_o``, ``elem_o``, ``elem_ready_i``
     - out, out, in
     - run, sample, linear and end elements
   * - ``elem_last_o``
     - out
     - timestamp of the element's last sample, ``time_start + (count - 1) *
       step``, and 0 with an end element, valid and held with ``elem_o``
   * - ``busy_o``
     - out
     - a block is held
   * - ``block_start_o``, ``block_number_o``
     - out
     - a block becomes the decoding block, and its number modulo 16
   * - ``starved_o``
     - out
     - the decoding block needs a beat that has not reached the lane
   * - ``skip_valid_o``, ``skip_o``
     - out
     - payload skip of a timed-out block, with its number as ``pos``

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mcs_lane``
     - block queue (``Cfg.lane_blocks`` entries, four), verdict queue (five
       entries), element queue (12 entries behind a head register) with its
       last timestamp queue, bucket
       queue (``Cfg.lane_blocks`` entries, four), block sequencing, block numbers, discard, end element, payload skip
   * - ``mcs_lane_window``
     - input FIFO, predecode, line FIFO (two entries), byte window
   * - ``mcs_lane_predecode``
     - element lengths for the 32 positions of one line
   * - ``mcs_lane_parse``
     - parse loop, structural faults found from lengths and limits
   * - ``mcs_lane_xor``
     - bit window, read-ahead, XOR codes and repeat strings, pad check, line
       release in bit-stream mode
   * - ``mcs_lane_extract``
     - field values of each retired element
   * - ``mcs_lane_range``
     - value and quality range checks, value edge compares, count times step
       sums, crossing mark
   * - ``mcs_lane_decode``
     - running state, count times slope, count and time checks, fault order,
       elements

Every queue is an ``mcs_fifo``. The input FIFO holds ``Cfg.lane_fifo_lines``
lines and is RAM-backed. The verdict queue has one entry more than the block
queue because a verdict can arrive before its block is taken.

The element queue holds elements without their bucket fields, which keeps it
below the size at which ``mcs_fifo`` moves to RAM. A RAM-backed element queue
answers a cycle later and cost about 7% of the lane's rate. Only an end
element has a status and offset, and it has no slope, so the queue keeps both
in one 32-bit field and rebuilds the element at its output. An entry is then
251 bits. The queue keeps its oldest element in a head register, and the 16
flop entries that it allocates for the 12 behind it hold 4,016 bits, below the 4,096 bits that synthesis keeps in flops. The last
timestamps therefore wait in a queue of their own beside it, under the same
push and pop, and the head register holds the oldest one beside its element.
The bucket queue
takes a block's ``bucket_pos`` and ``bucket_edge`` when the block starts, and
its head is attached to every element that leaves the lane. The entry leaves
with the block's end element. A block starts only when the bucket queue has
room, which limits the blocks with elements still queued to four.

Byte window and predecode
-------------------------

Lines leave the input FIFO in order into a pending register. A line is
predecoded once the first 16 bytes of its successor are known, or at once
when it is the last line of its block, in which case zeros stand in for the
successor. Nothing predecoded past the payload length decides a result, as
the parse loop describes. A linear segment is predecoded with
the shape of a run. From the job's value type, the tag 0x05 is predecoded as
an unknown tag of one byte in a job of scaled integers, and the tag 0x06 in a
binary32 job.

For each of the 32 byte positions of a line, predecode gives:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - tag kind
     - run, linear segment, literal group, step, quality, XOR group, end or
       unknown, if a tag is here
   * - tag length
     - bytes examined by the segment that a tag here starts, up to and
       including a byte that breaks a varint limit, which for an XOR group is
       the tag and its count
   * - tag bad
     - one of those bytes breaks a varint limit
   * - delta length, delta bad
     - the same for a literal value delta starting here
   * - pair length, pair bad
     - length of two consecutive deltas from here, and whether the second
       breaks its limit

The window is two predecoded lines, 64 bytes. The parse pointer always lies
in the first line, or at its end when that line is the last of the block. A
group never reaches past byte 52 of the window, so the second line must be
present unless the first line is the block's last. In that case the second
line is not part of the block. The window lines have no reset, and the second
one can hold power-up values, an older line or the next block's first line.

Parse loop
----------

The parse keeps the pointer, the byte offset of the window and the number of
literal values still owed by an open literal group. In one cycle it shifts
the predecoded positions and 21 window bytes by the pointer and forms a group
of up to three slots:

.. list-table::
   :header-rows: 1

   * - Slot
     - Contents
   * - a
     - a step change, quality change, literal group header or XOR group
       header, when the pointer is at one
   * - b
     - the element after slot a, or at the pointer: a run, a linear segment,
       an end marker, an unknown tag or a literal value
   * - c
     - a second literal value, when the group still owes one

An XOR group header in slot a ends the group, with slots b and c empty. The
loop-carried work is the pointer plus the length at the pointer, then
the length at that position. Two step or quality changes in a row therefore
take one cycle each. A literal group header is always followed in its group
by its first one or two values.

The count of a literal group header is registered as read, with a flag that
the header's own one or two values are still to be taken off. The next group
subtracts them together with its own, so no subtract follows the pointer in
the loop.

Each slot is checked in the order its bytes are examined. A slot whose bytes
reach the first byte of a beat with a read error gives
``PAYLOAD_READ_ERROR`` at that beat's offset. Otherwise
a slot that reaches the payload length gives ``TRUNCATED`` at its own offset,
then a broken varint gives ``BAD_VARINT`` and an unknown tag gives
``UNKNOWN_SEGMENT``. A faulted slot ends the group and stops the parse, as
does an end marker.

An element that starts at the payload length is found from the pointer, the
length and the slot before it alone, because the kind and lengths read there
lie past the payload. When the pointer is at the length, the group is slot b
alone, of unknown kind, with ``TRUNCATED`` at the pointer, or with
``PAYLOAD_READ_ERROR`` when that byte lies in a beat with a read error. When a
clean step change, quality change or literal group header in slot a ends at
the length, slot b is given the same fault at that offset. Both end the parse,
so the pointer loop still takes its next value from the slots as read, and
the override lies outside it. This covers a payload without an end marker
whatever the window holds behind it. An XOR group header that ends at the
length is passed to the bit decoder, whose data end at the block's last line,
so its first code gives ``TRUNCATED`` there.

When the pointer moves into the second line, the first line is dropped from
the window. The parse never drops a block's last line.

Check pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - align
     - the bytes of each slot are moved to the start of a field
   * - fields
     - varint values of step, quality, literal count, delta or slope, and run
       count
   * - state
     - step, quality and sample count, with ``ZERO_STEP``, ``ZERO_COUNT``,
       ``COUNT_OVERFLOW``, ``SAMPLE_COUNT`` and ``TRAILING_BYTES``, and count
       times slope as two carry-save rows
   * - partial
     - count times slope (48 bits), the running value's addend, and sample
       count times step as 16 products of four by sixteen bits
   * - limb
     - running value, exact first and last value of a linear segment, and
       four 32-bit limb products
   * - split
     - ``VALUE_RANGE`` and ``QUALITY_RANGE``, the edge compares, and the
       lower 48 bits of the product and the lower 32 bits of the next bound
       plus step, with their carries
   * - product
     - the upper bits of both sums, and the crossing mark
   * - time
     - lower half of the running timestamp, and the lower halves of the
       order compares
   * - order
     - upper half of the running timestamp, ``TIME_ORDER``
   * - resolve
     - first fault in element order, element to the element queue

Limbs 0 and 2 do not overlap, nor do limbs 1 and 3, so the 80-bit product is
the sum of two operands. It is added in two stages, and so is the next bound
plus step, because one 64-bit carry chain after the limb registers does not
meet the clock.

A literal group counts all its samples against the header's sample count
when the header is checked, and so does an XOR group. The sample count runs
over 22 bits, so counts up to the 21-bit varint range compare exactly.

An XOR code reaches the align stage as the 32 bits after its header with its
``lead`` and ``len``. The align stage places them, shifting left by
``32 - len`` and then right by ``lead``, and the limb stage XORs the pattern
into the running value where a literal delta is added. A repeat string
travels as a run with a zero pattern, so its ``TIME_ORDER`` check uses the
product of its count and the step.

A slot whose last sample ends at ``E = t_last + step`` breaks time order when
``E`` passes 2^64 - 1 or, with a next bound, when ``E`` is at or above the
next bound plus the step. The first of two literal values is instead checked
as ``t > ~step`` or ``t`` at or above the next bound, so the time stage forms
only one sum.

The running timestamp is carried from group to group in two 32-bit halves.
The time stage adds the lower half of the product to the lower half and
registers the carry, and the order stage adds the upper half of the product
and that carry to the upper half in the next cycle. The element's last
timestamp, the running timestamp plus the product less one step, is added
beside it in the same halves, with the complement of the step and a one in
place of a subtract. Each compare of the order
stage takes its lower half from the time stage, so no 64-bit sum is carried
from group to group. A halt can leave the two halves out of step, which does
not matter because the next block start loads both.

A stage only adds a fault to a slot that has none, so the checks of one
element keep the specified order. The resolve stage takes the fault of the
earliest slot, records the block's outcome and sends nothing more for the
block. Elements of earlier slots and groups are sent. When slot c faults,
slot b is sent alone with a count of one.

Linear segments
---------------

A linear segment takes the run path through the parse and the check pipeline,
at one segment per cycle. Its slope is read where a run reads its delta, and
its count where a run reads its count, with the same varint limits. The count
checks and the sample count are those of a run, so ``ZERO_COUNT`` and
``COUNT_OVERFLOW`` are found in the state stage at the segment's offset.

The running value is held in the limb stage, two stages after the state
stage, so that count times slope is complete before it. The state stage forms
the 16 rows of the product, each the slope sign-extended to 48 bits and
shifted by a count bit, and reduces them to two rows with three levels of
four-to-two carry-save adders. The partial stage adds the two rows with a
carry-select adder. The product fits 48 bits because the count is at most
65,535, and a larger count has already faulted. The partial stage also picks
the one addend of the running value: the delta, the sum of a literal pair's
two deltas, or the lower 32 bits of count times slope. The running value
loop is then a single 32-bit add, or an XOR for an XOR code, as before.

The limb stage forms the exact ends, the first value ``v + s`` in 33 bits and
the last value ``v + n * s`` in 49 bits with a carry-select adder. Each gets a
flag that its upper bits are a sign extension of bit 31. The split stage gives
``VALUE_RANGE`` when either end does not fit 32 bits or lies outside the
header's range, and ``QUALITY_RANGE`` after it. The samples are monotonic, so
the two ends cover every sample. ``TIME_ORDER`` uses count times step as for a
run. When the block has no fault the running value after the segment is the
lower 32 bits of the last value, which is exact.

The split stage also compares the ends with every valid value edge. The lower
end is the first value when the slope is positive or zero and the last value
otherwise. An edge ``B`` is hit when ``lower < B <= upper`` in signed 33-bit
order, so an edge at the first value of a rising segment or at the last value
of a falling segment is not hit, and a zero slope hits nothing. The 16 hits
are registered, and the product stage ORs them into ``crossing``. The edges
are read from the ports in the split stage without a register of their own,
in any order and with invalid entries anywhere. They must be stable from the
first linear element of the job on, which holds because a block's payload
reaches the lane long after the setup stage has formed them.

.. list-table::
   :header-rows: 1

   * - Field
     - Linear element
   * - ``kind``
     - ``ElemLinear``
   * - ``count``
     - ``n``, 1 to 65,535
   * - ``value0``
     - first sample, ``v + s``
   * - ``value1``
     - last sample, ``v + n * s``
   * - ``slope``
     - ``s``, two's complement
   * - ``crossing``
     - a valid edge lies above the lower end and at or below the upper end
   * - ``time_start``, ``step``, ``quality``
     - timestamp of the first sample, step and quality, as for a run
   * - ``status``, ``offset``
     - ``StatusNone`` and 0, as for a run

Every other element has ``slope`` and ``crossing`` at zero. A linear segment
that faults sends no element, and its fault leaves as the block's end element
at the offset of its tag.

Bit-stream mode
---------------

The parse takes an XOR group's tag and count as slot a and registers the
count, read from the same bytes as a literal count. In the next cycle
``mcs_lane_xor`` starts at the byte after the count, and the parse stands
still until the bit decoder hands back a byte pointer. The group's first
eight bytes go straight into the bit window in that cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - position
     - consumed bit position in the payload, 20 bits
   * - bit window, occupancy
     - 96 bits from the consumed position, and how many of them hold
       payload bits
   * - fetch, fetch count, read-ahead
     - up to eight bytes read from the byte window at the read-ahead pointer
   * - codes left, fewer-than-32 flag
     - codes the group still owes
   * - window
     - the group's ``lead``, ``len`` and ``2 + len``, and whether it has one
   * - string
     - count and offset of a repeat string that has not ended

In every cycle the bit window takes as many fetched bytes as fit, up to
eight, and places them at its occupancy before the shift. The fetch register
is then read again at the new read-ahead pointer from the two window lines as
they stand before that cycle's pop. The read-ahead never passes the end of
the block's last line, and never the end of the first line while the second
is missing.

A code is decoded when the bit window holds at least 44 bits, the longest
code, or when every byte up to the end of the block's last line has been
taken. Bits past that end read as zeros, and a code that reaches them is cut
by the length check. The loop that must meet the clock is the shift by the
code length:

.. list-table::
   :header-rows: 1

   * - Window bits 1:0
     - Code
     - Shift
   * - x0
     - repeat string
     - the number of low zero bits among the window's low 32 bits, with a one
       forced at the codes left when fewer than 32 are left, and at the next
       beat boundary when it lies within 32 bits
   * - 01
     - reuse
     - ``2 + len``, registered when the window is set
   * - 11
     - new window
     - ``12 + len``, from the code's own ``len`` field

The forced ones come from registers (the codes left, the flag and the lower
eight bits of the position), so no compare with the count sits in the loop.
A string whose 32 low bits are all zero, and whose bit 32 is zero too,
continues in the next cycle and accumulates its count. A string ends at a
one, at the group's last code or at a beat boundary, so it never spans two
beats and holds at most 256 codes. It is then sent once, as one run element.
Each reuse or new-window code is sent as one sample.

The bits of a code are checked as they are examined. A code that reaches the
first byte of a window line with a read error gives ``PAYLOAD_READ_ERROR`` at
that line's offset, one that reaches the payload length gives ``TRUNCATED``
at the element's offset, and a reuse code without a window or a new window
with ``lead + len`` above 32 then gives ``BAD_XOR``. A string ended by a one
counts that one as examined, so a string whose next code starts at or after
the payload length gives ``TRUNCATED`` at the string's offset and skips its
own checks. A fault stops the bit decoder.

After the last code, one cycle checks the pad bits up to the byte boundary,
which always lie in the window because it is refilled in whole bytes. A pad
bit of one is sent as a ``BAD_XOR`` element of its own behind the last code,
so the last code's range and time checks come first. Otherwise the parse
resumes at the byte after the pad, once that byte lies in the first window
line, or at the end of that line when it is the block's last.

While a group decodes, a window line is dropped only when the consumed
position, rounded down to a byte, has left it, and never when it is the
block's last line. Once an outcome is recorded, at a block start, and on
abort, job start, reset or a taken timeout, the bit decoder returns to idle
and the parse leaves bit-stream mode, and the discard drops the remaining
lines as in byte mode. The next group sets every register of the bit decoder
afresh.

A group costs its header cycle, the cycle in which it is handed over and the
pad cycle, plus one refill cycle when its first code leaves fewer than 44
bits of the first 64. A group of ``n`` codes without long strings therefore
takes about ``n + 3`` cycles.

Block sequencing
----------------

A block starts when it reaches the head of the block queue. The running state
is then set to value 0, timestamp ``base_time``, step 1 and quality
``quality_low``, and the block limits (sample count, value keys, quality
range, next bound, length) are copied from the queue.

Once the outcome is known, or at a timeout, the pipeline is emptied and the
lane drops window lines until it has dropped the block's last line. The end
element is sent when the verdict is present, and the verdict is taken with
it. A clean block ends with ``OK`` and offset 0, or with ``CRC_MISMATCH`` at
the payload length when the verdict is bad. The block leaves the queue once
its end element is sent, its last line is dropped and its verdict is taken.

The parse issues a group only when the element queue has room for every
group already in the pipeline plus this one, so the pipeline never stalls.
Between two blocks the parse stands still for about 15 cycles, mostly while
the end marker passes down the check pipeline.

Block numbers and starvation
----------------------------

The lane numbers its blocks modulo 16 in the order they start, which is the
order in which they were taken, from 0 after each job start.
``block_start_o`` pulses in the cycle in which a block becomes the decoding
block, with that block's number on ``block_number_o``. The read DMA numbers
the lane's payload commands the same way.

``starved_o`` is high while the decoding block needs a beat that the lane does
not hold. The lane counts the last lines held from the input FIFO to the
window, which are lines of the decoding block or of later blocks. The
decoding block's own last line has therefore arrived exactly when that count
is not zero. ``starved_o`` is high when it is zero, the block has not dropped
its last line, the input FIFO and the line FIFO are empty, and the window
cannot move on, that is while decoding it holds fewer than two lines, and
while discarding it holds none. A line in the pending register does not count,
because it cannot be predecoded before its successor arrives. The parse of a
block whose beats stop after line ``n`` therefore waits in line ``n - 1``.

In bit-stream mode the bit decoder can still work from the first line when
the second is missing, so ``starved_o`` is high only once it also cannot
decode its next code and holds no fetched byte. It waits in line ``n - 1``
as well, or at the first byte of line ``n`` when it has consumed line
``n - 1`` entirely. A group that decodes slowly while its beats are present
is never starved, so the decode watchdog never times it out.

Timeout and abort
-----------------

A ``timeout_i`` pulse is taken when ``timeout_number_i`` equals the decoding
block's number and the block's end element has not been sent. A pulse for any
other number, or one that comes later, changes nothing. A taken timeout ends
the block at once. While the block decodes, or while its end element waits
for the verdict, the end element carries ``WATCHDOG`` at the offset of the
first element not yet parsed, which in bit-stream mode is that of the open
repeat string or of the byte that holds the consumed position. A fault that the resolve stage has already
recorded keeps its code and offset instead, and a fault still in the check
pipeline is lost. In the next cycle ``skip_valid_o`` pulses with the block's
number. The lane then drops the block's remaining lines, which the read DMA
completes with filler beats, and takes and drops its verdict before it starts
the next block. An assertion checks that no filler beat is ever parsed.

``abort_i`` and ``job_start_i`` are registered, and the queues, window and
pipeline are emptied in the following cycle. From that cycle on until the next
job start, ``elem_valid_o`` and ``busy_o`` are low, and blocks offered are
taken and dropped. Beats and verdicts that arrive are dropped. In the cycle
after ``job_start_i`` the lane refuses blocks, and no beat or verdict may
arrive, which holds because the directory pass always separates a job start
from its first payload.

The value type is read from a copy that loads while the lane decodes no
block. The cycle after the flush finds the lane idle with its queues and
window empty, and the copy loads there, before any block or beat of the new
job is read.

Verification
------------

The unit testbench (``dv/unit/lane``) drives ``mcs_lane`` through a small
wrapper from a C++ harness. Expected samples, statuses and offsets come from
``mcs::decode_block`` of the reference model. The harness sends at most two
or three blocks ahead of the last end element, and up to four in the mix
``four blocks held``, in which the lane's four block slots fill, keeps the 128-line credit,
fills bytes past the payload with random values, marks read errors from a
chosen beat to the end of its 32-beat burst, and sends each verdict after the
block's last beat. It gives every block random bucket fields and checks them
on every element.

The last timestamp of every sample element must equal the model's time of
its last sample, and that of every end element must be 0.

A linear element is checked against the model's samples: its first and last
value, its slope as the first value less the value before it, and every
sample between them. The model must hold a linear element of the same samples.
The harness computes the crossing mark itself from the job's edges, which it
places on the ports in a random order with invalid entries of random values
between them. The edges of a job with integer mixes are drawn from its
blocks' samples, with 2^31 and -2^31 now and then.

The harness also plays the read DMA and the watchdog. A held block gets no
beat from a chosen beat ``h`` on. Once the lane has been starved for 16 to 39
cycles, long enough for the check pipeline to empty, the harness sends the
block's timeout. It expects the skip in the next cycle with the block's
number, and from then on drains the rest of the payload as zero filler beats,
unless the skip came in or after the cycle of the last beat. The model is run
with a read error at ``32 * (h - 2)``, whose fault the lane must reach and
keep, and at ``32 * (h - 1)``, whose fault the lane may or may not reach.
When neither gives a fault other than ``PAYLOAD_READ_ERROR``, the block must
end with ``WATCHDOG`` at an offset in line ``h - 2``. A block with XOR groups
may also end with the model's result for a read error at ``32 * h``, or with
``WATCHDOG`` at an offset in line ``h - 2`` or ``h - 1``, because the bit
decoder reads on to the end of the last line it holds. The harness checks
``starved_o`` only after the last beat of the most recently started block,
where it must be low, and checks every ``block_start_o`` number.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - directed
     - 20 payloads worked out by hand, one for each decoder status, the
       largest step and the largest and first illegal run count, compared
       with both the hand result and the model
   * - crc
     - ``CRC_MISMATCH`` at the payload length
   * - random mixes
     - 640 blocks in eight mixes: integer and binary32 values, every segment
       type, linear segments from the model's swinging-door encoder in about
       70 % of the integer blocks with its linear faults, non-minimal varints, blocks near 65,535 samples or 65,536 bytes,
       timestamps near 2^64, payload and header faults from the model's fuzzer
       and the harness, bad beats, bad verdicts, beat gaps, beats ahead of
       their block, delayed verdicts, element backpressure, timeouts at random
       points (``WATCHDOG`` or the exact result), timeouts for other block
       numbers, which must change nothing, and held payloads
   * - broken payloads
     - 400 short payloads of tags (0x06 among them) and varint bytes with
       tight header limits, most of them faulted, some with bad beats or bad
       verdicts
   * - linear, worked by hand
     - 35 payloads with their crossing marks under seven edges: the format's
       example, slopes of 1, -1, zero and the extremes, counts of 65,535 with
       slopes 1 and -32,768, ends exactly at the header's minimum and maximum
       and one past them, rising and falling, ends at 2^31, 2^32 and near
       2^47 and -2^47 whose lower 32 bits lie in range, edges at either end of
       a segment, every fault code at the segment's offset, and a segment
       across a beat boundary with and without a bad beat, compared with both
       the hand result and the model
   * - linear tag in binary32
     - tag 0x06 at offsets 0 and 3 of a binary32 payload gives
       ``UNKNOWN_SEGMENT``
   * - abort and reset
     - two aborts and two resets in mid-traffic: no element and no busy
       afterwards, block port ready at once, clean blocks after job start
   * - rate
     - six run-heavy blocks of about 12 KiB with 2 % step and 3 % quality
       changes, no backpressure. Bytes per cycle from the first block offered
       to the last end element must reach 4.0, and the cycles may exceed the
       run count only by the changes that follow another change and 20 per
       block
   * - linear rate
     - six blocks of about 12 KiB of linear segments of 1 to 16 samples with
       slopes of two varint bytes, 2 % step and 3 % quality changes, no
       backpressure, with the samples expanded by the harness and checked
       against the model. The cycles may exceed the segments only by the
       changes that follow another change and 20 per block
   * - literal rate
     - six blocks of literal groups of 1 to 63 values. The cycles may exceed
       the sum of half of each group, rounded up, only by 20 per block
   * - XOR, worked by hand
     - 12 binary32 payloads, each followed by a clean block: the format's
       example, a pad bit of one, a pad bit of one behind a value out of
       range, a reuse code without a window, a window past 32 bits, a cut
       code, XOR counts of zero and above the header's, a string to the end
       of a beat-long payload with and without a range fault, a string cut
       inside a beat, and a read error in the middle of a 900-code group
   * - XOR mixes
     - 380 binary32 blocks in seven mixes of XOR groups of up to 200 codes
       among the byte-coded segments: strings of up to 400 repeats, faults
       from the harness (bit flips, cuts, header limits, bad beats), windows
       past 32 bits, reuse codes without a window, pad bits of one, timeouts,
       held payloads, and groups that end in the last three bytes of a beat
       before a short segment, with ready at 30 % so that beats reach a full
       input FIFO
   * - XOR fuzzer
     - 200 binary32 blocks from the model's archive generator with XOR groups,
       half of them faulted by the model's fuzzer, including its XOR faults
   * - XOR rate
     - six blocks of XOR groups of 1 to 1,500 codes, 30 % repeat codes, no
       backpressure. The cycles may exceed the codes plus the 32-code parts
       of each repeat string only by 4 per group and 20 per block
   * - beat-end payloads after power-up
     - 48 payloads of exactly 32 bytes without an end marker, 16 each of a
       literal group of 30 values, ten runs and a quality change, and an XOR
       group and two runs. Each is the first block of a new lane instance,
       whose byte window is loaded with values drawn from the seed while
       reset is held, and must end with the model's ``TRUNCATED`` at 32

The simulator gives every seed and every instance the same initial values,
so the wrapper loads the window from its ``power_up_seed_i`` port instead,
which is 0 and leaves the window alone in the other tests.

Every element is compared sample by sample, every end element by status,
offset and sample count, and after each run the line credit must be whole
and the lane idle. Seed 1 leaves two timeout cases unreached: a timeout in the
very cycle in which the resolve stage records a fault, and a timeout while a
clean block's end element waits for its verdict.

.. list-table::
   :header-rows: 1

   * - Result, seeds 1 to 8
     - Value
   * - failed checks
     - 0
   * - rate, mean run 4.04 to 4.08 bytes
     - 4.129 to 4.179 bytes per cycle, target 4.0
   * - linear rate, 17,411 to 17,484 segments of 4.1 bytes
     - 0.992 to 0.993 segments per cycle, 4.088 to 4.101 bytes per cycle
   * - linear elements, crossing marks and linear faults drawn in the mixes
     - 10,082 to 16,843, 542 to 1,074 and 40 to 50 per seed
   * - literal rate, mean group 31 to 33 values
     - 1.952 to 1.957 values per cycle, 99 to 101 cycles over the ideal
   * - XOR rate, 14 to 35 groups, 6.0 to 6.9 bits per sample
     - 2.49 to 2.86 samples per cycle, 148 to 225 cycles over one code or
       32-code string part per cycle, within 4 per group and 20 per block
   * - XOR fuzzer mix
     - 187 to 199 blocks with XOR groups, 37 to 55 XOR faults
   * - beats sent into a full input FIFO in the beat-end mix
     - 1,379 to 2,011
   * - blocks ended by ``WATCHDOG``, faults kept at a timeout, payload skips
     - 80 to 104, 8 to 18, 90 to 112 per seed
   * - timeouts for other block numbers, all without effect
     - 869 to 1,551 per seed
   * - last timestamps checked on ``f15f2b0``, all equal to the model's
     - 94,229 to 159,804 per seed
   * - coverage of the lane by ``dv/coverage.py``, seed 1
     - lines 97.9 % (184 of 188 points), branches 99.7 % (301 of 302), every
       point of ``mcs_lane_xor`` and of the linear path covered

Each seed was run as ``make unit-lane SEED=N``, and the coverage with the
testbench built by ``make cov-unit-lane``.
Five mutants drawn on the bit decoder's lines (``dv/mutants/draw.py --units
lane --match`` with its identifiers, seed 2) were each killed by the unit
testbench (``dv/mutants/run.py --only M45,M46,M47,M48,M49``).

The same rate run with 40 blocks of about 2 KiB gave 4.04 bytes per cycle
for seed 1, which shows the cost of the gap between blocks. It is not part of
the test.

A slow-corner synthesis of the lane alone (``make pnr-synth-mcs_lane
PNR_REVISION=``, ASAP7 RVT SS, 2,778 ps, the project constraints) gives
70,006 cells, of which 15,398 are registers. The estimate of the layout meets
the clock with 93 ps to spare, on a path from the check pipeline's valid bits
through the credit to the bit decoder's position. The bit decoder's element
register follows with 101 ps, and no path of the linear logic (count times
slope, the exact ends, the range check or the edge compares) is among the
latest paths of the estimate, so each has more than 102 ps. The path report
with ideal clocks and wires by fan-out fails by 41 ps from the parse pointer
to the byte window's pop select, a fan-out of 156, and no other endpoint is
among its ten latest. Before linear segments that report had no failing path
and a worst slack of 69 ps. The parse only gained the linear tag in the slot
decode, and the same RTL synthesized with the previous parse fails instead
on the bit decoder by 33 ps, so this report moves by about 100 ps with small
changes of the netlist.
The timeout port reaches the bit decoder only at its register enables, and
the count of last lines held is updated only by the discard, which alone
drops a block's last line, so neither lies on the shift or the parse pointer.
These are estimates before placement. The element queue and the bucket queue
hold about 4,320 of the registers.

The last timestamp (``f15f2b0``) adds 3,724 cells and 1,198 registers. On
that commit ``make pnr-synth-mcs_lane PNR_REVISION=f15f2b0`` gives 72,080
cells, of which 17,108 are registers, against 68,356 and 15,910 on
``c974695`` before it. The estimate of the layout meets the clock with 61 ps
to spare (42 ps on ``c974695``), on the bit decoder's element register. The
path report fails by 37.4 ps on the path above from the parse pointer to the
byte window, where ``c974695`` passed with 64.7 ps on a path of the partial
stage. No register of the last timestamp is among the latest paths of either
report.
