Reference model
===============

The reference model is a C++ library in ``dv/model`` that predicts, from a
memory image and a job, every result the interface specification defines for
that job. It was written from the specification alone and shares no code with
the RTL. The top-level testbench and the unit testbenches link it through
``MODEL_SRCS`` (set in ``dv/model/model.mk``) and include ``mcs_model.h``, its
only public header. Everything lives in namespace ``mcs``.

The model is deliberately plain. Every candidate payload is decoded byte by
byte, and the predicate is evaluated on every sample. Zone maps are used only
to decide ``PRUNED``, never to shortcut a result.

Job reference
-------------

``run_reference`` takes the memory image, the job, the ring settings at job
start and the injected read faults. It validates the descriptor, checks the
result ring size, then runs the directory pass, the abort policy, the
candidate pass, the payload fetch and decode of each candidate in block
order, and folds every block that ends ``OK`` into the intervals and
aggregates as it commits. ``run_reference_aborted`` does the same for a host
abort whose first aborted candidate is ``abort_from``.

.. list-table::
   :header-rows: 1

   * - Field of ``Expected``
     - Content
   * - ``completion_code``
     - completion code of the job
   * - ``status``, ``offset``
     - status byte of every block and the payload offset of detection, empty
       when no block status is written
   * - ``intervals``
     - result records in the order they become visible
   * - ``aggregates``, ``aggregates_written``
     - the 64-byte aggregate fields, and whether the aggregate area is
       written at all
   * - ``buckets``
     - one ``Bucket`` per bucket of the descriptor, empty when the aggregate
       area is not written
   * - ``qlog``
     - one quarantine entry per flagged block, in block order
   * - ``qlog_written``, ``qlog_dropped``
     - split of ``qlog`` by the free log space at job start
   * - ``blocks_ok`` to ``blocks_aborted``
     - completion entry counts
   * - ``payload_bytes``, ``payload_bytes_max``
     - payload bytes the engine must fetch, and the most it may fetch when an
       abort lets it read ahead of the failing block
   * - ``unspecified_blocks``
     - blocks whose outcome depends on a point the specification leaves open
   * - ``join``, ``b_status``, ``b_offset``, ``b_blocks_ok`` to ``b_blocks_aborted``
     - a join job's flag and the status, offset and counts of every block of
       tag B, empty when the B phase never started
   * - ``windows``, ``windows_written``
     - the window list in the join area when the job ends
   * - ``b_phase_ended``, ``overflow_block``
     - the B phase ended the job before the A phase, and the writing block
       of the first window past the join area's end, 0xFFFFFFFF when the end
       of the B phase writes it
   * - ``a_payload_bytes``, ``b_payload_bytes``
     - the payload bytes of each tag, which ``payload_bytes`` adds up
   * - ``window_pruned``
     - A candidates ``PRUNED`` because their decoding span holds no window
   * - ``bound_pruned``, ``b_bound_pruned``
     - candidates of tag A and tag B that the candidate pass ``PRUNED`` with a
       next bound from a block above ``k + 1``
   * - ``b_unspecified_blocks``
     - B blocks whose outcome the specification leaves open

The quarantine entries may be written in any order, so the testbench compares
them as a set. The quarantine counts assume that software consumes nothing
while the job runs.

Read faults are described by ``Faults``. An address in ``bad_beats`` fails on
every read. An address in ``reread_bad_beats`` reads correctly in the
directory pass and fails from the candidate pass on, which is the only way to
reach ``HEADER_READ_ERROR``. ``reread_memory``, when set, is the memory seen
from the candidate pass on and reaches ``HEADER_CHANGED``. The testbench's
memory model must apply the same faults to the same reads.

The directory pass records for every block the nearest header-valid block
above it. The zone map of the directory pass takes a next bound only from
block ``k + 1``, as the specification states. The candidate pass of block
``k`` then reads its own entry and the entry of that nearest header-valid
block, however far above ``k`` it lies and whether or not it lies above the
abort policy's limit. When that entry returns no read error and matches its
header CRC, and its base is above block ``k``'s, it gives the next bound for
decoding, which the zone map is evaluated with again. A predicate that is
false with a bound from block ``k + 1`` gives ``HEADER_CHANGED``, and one
that is false with a bound from a block further up gives ``PRUNED`` without
a fetch. Such a block counts as a candidate for a host abort, so it is
``ABORTED`` when the abort comes before its candidate pass.

A payload read error is predicted from the first failing beat of the payload.
The error also covers every later beat of its 1 KiB burst, but that never
changes the prediction because bytes are examined in order.

Time buckets
------------

Buckets are filled in the same pass as the aggregates. Every matching sample
of a block that ends ``OK`` is added to the bucket of its own timestamp, in
block order and then in time order, so a sample counts its whole step in its
own bucket and ties on the minimum or maximum key keep the earliest sample.
Samples of flagged, aborted and pruned blocks never reach this pass, so the
aborted reading (``run_reference_aborted``) and the abort policy give the
buckets of the committed prefix without any extra step.

``bucket_index`` gives the bucket of a timestamp as the quotient
``(t - origin) / width``, or ``kNoBucket`` for a timestamp before the origin
or a quotient at or above the bucket count. The quotient is exact in 64 bits
because ``t - origin`` cannot wrap. ``bucket_bounds`` works out the bounds of
bucket ``b`` in 128-bit arithmetic as the specification states them, with the
last timestamp clipped at 2^64 - 1 and no bounds at all for a bucket that
starts beyond it. Every quotient is checked against these bounds, and a
disagreement stops the model.

``bucket_bytes`` turns the buckets into the array that follows the 64
aggregate bytes, 32 bytes per bucket. A bucket without a sample is all zero.
Time in range is summed modulo 2^64, which only matters when time steps back
across an ``ORDER`` block into a bucket that already holds a long step.
The block fields of ``Bucket`` record which blocks contributed, for printing
a mismatch, and are not part of the entry.

The top-level testbench compares the array byte for byte with
``check_aggregate_area``. Tests that place the aggregate area with
``prepare_area`` fill the whole 1,024-entry slot with 0xA5 first, so an entry
the engine never writes differs from the model's zero entry, and a write past
the last entry is found as well.

As-of join
----------

A job with the join flag runs ``run_reference`` in two phases. The B
descriptor is read from the image at the job's B descriptor address, after
the job descriptor has passed, and is checked by ``join_descriptor_valid``. A
read fault on any of its eight beats gives ``READ_ERROR``. ``join_b_job``
turns it into a job of its own under the job's ID and error policy, and the
B phase runs that job through the same directory pass, candidate pass and
decode as any job, without result records, aggregates or buckets. The A
phase then runs the job itself.

The windows are worked out from B's samples, not from what the engine wrote.
``asof_blocks`` takes every B block that ended ``OK`` with its decoded
samples and the end of its last sample's hold. ``asof_hold_end`` gives that
end as the specification states it: the sample's end plus the limit, held at
2^64 - 1, cut at the next block's base when that base is trusted, and the
sample's own end when the next block exists but its base is not trusted. The
base of block ``k + 1`` is trusted when the block passed every directory-pass
check (``PRUNED`` included) and its entry, re-read by block ``k``'s candidate
pass, came back without a read error and with a matching header CRC. When
the re-read entry changed but still passes its CRC, its new base is used, as
for the next bound.

``join_windows`` forms B's intervals over these samples as result records
are formed, with the hold end in place of the last sample's end, and joins
them across adjacent ``OK`` blocks by the same rule. ``clip_windows`` then
applies the window writer's rule in block order: a window that starts before
the end of the window before it starts at that end, and is dropped when
nothing remains. A window clipped to start at the end of the one before it
stays a window of its own. Where ``OK`` blocks overlap in time, the list is
therefore the union of the intervals of all samples that hold, each interval
counted only from the end of the intervals before it in block order, which
is B's predicate as the specification defines it there. The model never
picks a latest sample.

Each window also records its writing block, found as the merge would find
it. It is the block of the window's last sample when a later sample of that
block matches. Otherwise it is the first later B block that went through the
lanes and is not the next block, does not end ``OK`` or holds a matching
sample, whatever its own status. Candidates that failed the candidate pass
are passed over, and without such a block the window is written at the end
of the B phase. Flagged and aborted B blocks are taken from the B phase's
own run, so a flagged block after the window's block is its writing block
even though its samples never reach the list.

The list is cut at ``size / 16`` windows. When it is longer, the overflow is
final at the writing block of the first window past the end, or at the end
of the B phase, and the B phase is run again with every B candidate after
that block ``ABORTED``, candidates that fail the candidate pass included.
A host abort in the B phase (``run_reference_aborted_b``) or a policy abort
of tag B ends the phase the same way. The list then holds the windows of the
committed blocks, the one still open included as long as it fits, and every
A block gets ``ABORTED``. An abort between the phases is
``run_reference_aborted_b`` with the B block count.

In the A phase, ``WindowList`` stands for the walk over the list. A candidate
that passed its candidate pass and whose decoding span holds no window gets
``PRUNED`` and fetches nothing. A sample matches only when A's predicate
holds and ``in_windows`` finds a window that holds its timestamp, so
intervals, aggregates and buckets are the usual ones over fewer samples. A
decoded block takes the windows of its range in order, up to and including
the first that starts at or after the end of the last sample its payload
gives before its first fault (its base when it gives none), and checks them
for an error beat, an empty window and a window that starts before the end
of the previous one. Any of these gives ``JOIN_WINDOWS`` at offset 0 in
place of the payload's status, and the payload still counts as fetched.
Windows after the last one used are never looked at. A bad beat in the
walk's read makes the first window in it bad. A candidate with a next bound
is settled by a good window that starts at or after that bound, and one
without by a good window that ends after its base. The first unsettled
candidate and every block after it are ``ABORTED``, nothing is fetched past
it, and the job ends with ``WINDOW_READ_ERROR``. A block held past the decode
watchdog (``watchdog_blocks``) ends ``WATCHDOG``, unless a window of its
range is bad. Whether the engine checked that window before the timeout is a
matter of timing, so the model then predicts ``JOIN_WINDOWS`` and lists the
block as unspecified.

The completion code follows the specification's order: ``POLICY_ABORTED``
first, then ``JOIN_OVERFLOW``, ``WINDOW_READ_ERROR`` and ``ABORTED``. An
overflow made final at a writing block's commit comes before a host abort
whose first aborted candidate lies above that block, and a run with such an
abort never decodes a writing block above it. An overflow at the
end of the B phase loses to a host abort in the B phase
(``run_reference_aborted_b`` with a block below B's block count) and wins
over one between the phases. The quarantine entries of tag B carry
``tag_b`` and come before those of tag A, and both tags share the free log
space. ``directory_bytes`` counts B's directory, and A's when the A phase
runs.

``asof_match`` works B's predicate out from the samples alone: it holds at a
time when a sample whose hold covers it satisfies it. That is the
specification's definition wherever no later block's matches lie before the
end of an earlier block's intervals, and the model does not use it for
results. The self-test compares it
with the window list on generated pairs that never step back in time, and
on a pair whose ``OK`` blocks overlap next to a bad magic, where both must
agree for every A sample.

Archives
--------

``make_archive`` builds a directory and packed payloads from an
``ArchiveSpec`` and a seed. Every block is valid by construction: the header
summary is worked out from the segments, bases increase, payloads are packed
after the directory and both CRCs are sealed. ``Archive::store`` writes the
image to a ``Memory`` and ``Archive::describe`` fills the descriptor fields
that follow from it.

.. list-table::
   :header-rows: 1

   * - ``ArchiveSpec`` field
     - Effect
   * - ``mean_payload_bytes``
     - payload size, drawn between half and one and a half times the mean
   * - ``mean_run_bytes``
     - run length and delta width, a larger value gives longer runs and wider
       deltas
   * - ``literal_probability``, ``max_literal_group``
     - share of literal groups and their largest sample count
   * - ``step_change_probability``, ``quality_change_probability``
     - share of step and quality changes
   * - ``special_value_probability``
     - NaNs of both signs, infinities and both zeros in binary32 archives
   * - ``long_gap_probability``
     - a gap of 2^20 to 2^40 ns before a block
   * - ``padding_probability``
     - non-minimal varints
   * - ``large_block_probability``
     - a block of exactly 65,535 samples or exactly 65,536 payload bytes
   * - ``xor_groups``, ``xor_block_probability``
     - XOR groups in binary32 archives, in the given share of blocks (off by
       default)
   * - ``linear_segments``, ``linear_block_probability``
     - swinging-door coding in integer archives, in the given share of blocks
       (off by default)
   * - ``linear_deviation``
     - largest difference between a coded sample and the generated signal,
       2 by default
   * - ``linear_probability``
     - share of signal stretches generated as ramps in those blocks, 0.5 by
       default

Most blocks start exactly where the previous block's last sample ends, so
matching runs join across blocks. Others start inside that sample's step or
after a short gap.

With ``xor_groups`` set, a block that may hold XOR groups draws the samples
of its literal groups with a 30% chance of repeating the previous value, and
writes each group as an XOR group when that is shorter than the literal
group. The option draws random numbers only when it is set, so the seed of
an archive without it gives the same blocks and faults as in release 1.0.
``Archive::xor_blocks`` flags the blocks that hold an XOR group.

With ``linear_segments`` set, a block that may hold linear segments draws
ramps besides runs and literal groups. A ramp is a line of random integer
slope from the current value, at least two samples long and about
``8 * mean_run_bytes`` samples on average, and in half of the ramps every
sample is moved by a random amount of at most ``linear_deviation``. A line
that would leave the 32-bit range is turned back, or made flat when that
does not help either. Blocks of exactly 65,536 payload bytes draw no ramps.
Every stretch of samples in such a block, ramps, runs and literal groups
alike, is coded by ``swinging_door_segments`` from the current value, so the
block's samples are those of the coded segments and differ from the
generated signal by at most the deviation. The option is ignored in binary32
archives and draws random numbers only when it is set, so archives without
it are byte for byte those made before linear segments existed.
``Archive::linear_blocks`` flags the blocks that hold a linear segment.

``make_archive_pair`` builds the two archives of a join job from a
``PairSpec``. Archive A is ``make_archive`` of ``a``. Archive B is
``make_archive`` of ``b`` with its own tag, value type, steps and memory
window, and its first base is A's first base moved by ``b_shift``. Before a
share ``b_gap_probability`` of B's blocks every later block is moved on by a
gap of ``b_gap_min`` to ``b_gap_max`` ns, so the archive stays in time order.
With ``b_cut_to_a`` set, B's blocks stop at the first one whose base passes
the end of A's last sample plus ``b_tail``. The fuzzer works on either
archive of a pair unchanged.

``fuzz_corpus_spec`` gives the archive of the structural fuzz corpus. Its
integer half has blocks of about 256 payload bytes, half of which may hold
linear segments. Its binary32 half has blocks of the same size, half of
which may hold XOR groups, with 2% special values. ``make_archive`` with
seed 1 gives 9,906 blocks with an XOR group out of 20,000 binary32 blocks,
and 9,987 blocks with a linear segment out of 20,000 integer blocks.

XOR groups
----------

An XOR group is a ``Segment`` of kind ``Xor``. It holds either target values,
which the encoder codes from the value before the group, or explicit codes
(``XorCode``: kind, ``lead``, ``len`` and meaningful bits) that are written
exactly as given, so a test can build any bit stream, a faulty one included.
A reuse code writes ``len`` meaningful bits of its own and ignores ``lead``.
The count field is ``count``, which ``xor_segment`` and
``xor_code_segment`` set to the number of values or codes, and ``pad_bits``
is ORed into the pad bits, bit 0 into the first.

``choose_xor_codes`` picks one code per value. A zero pattern gives a repeat
code. A pattern whose set bits lie inside the current window gives a reuse
code, unless a new window cut to the pattern (``lead`` its leading zeros,
``len`` up to its lowest set bit) is shorter, which is the case when its
``len`` is more than 10 below that of the current window. Every other pattern
gives that new window. Ties go to the reuse code.

The decoder reads a group bit by bit, applying the read error and length
rules to the byte of every bit before it is examined. ``DecodeResult``
lists the elements that emitted samples in ``elements``, each with its kind
(``Run`` or ``Sample``), offset, first sample and count. A repeat string is
one ``Run`` element, cut at the group's last code, before another kind of
code and at every 32-byte beat of the payload. Every other code is one
``Sample`` element. Within an XOR group these are the elements the decode
lane sends, and a fault drops the samples of the element it is found in.

Linear segments
---------------

A linear segment is a ``Segment`` of kind ``Linear`` with the fields
``slope`` and ``count``, built by ``linear_segment``. The encoder writes the
slope as a zigzag varint with the limits of a value delta and the count with
those of a run's count, and ``varint_padding`` pads both. ``holds_linear``
tells whether a segment list holds one.

The decoder reads the slope and the count, applies the count checks, and
then works out the first sample ``v + s`` and the last sample ``v + n * s``
in 64-bit signed arithmetic, with ``v`` the current value taken as a signed
32-bit number. Both are compared with the header's minimum and maximum taken
as signed numbers, and ``VALUE_RANGE`` is reported at the tag when either
lies outside, so a line that leaves the 32-bit range is caught even where its
wrapped values would pass. The quality and time checks follow as for a run.
Only then are the samples emitted one by one, each with its own value, and
the current value becomes the last sample. The segment is one element of
kind ``Linear`` at the offset of its tag. Tag 0x06 in a binary32 block gives
``UNKNOWN_SEGMENT`` at the tag before any byte after it is read.

The reference run scans the decoded samples exactly as it scans runs and
literal groups, so every cut, interval, aggregate and bucket of a linear
segment comes from a full decode and never from the closed forms that the
engine uses. ``expand_segments`` and ``summarize_block`` give the same
samples from the segment list without decoding.

Swinging-door encoder
~~~~~~~~~~~~~~~~~~~~~

``swinging_door_segments`` codes a signal from a given current value as
linear segments, runs and literal groups, without an end marker. Every line
starts at the current value, because a linear segment's samples are
``v + k * s``. For a line of ``k`` samples the slopes that keep sample ``j``
within the deviation ``d`` of signal value ``x_j`` form the integer interval
from ``ceil((x_j - d - v) / j)`` to ``floor((x_j + d - v) / j)``, with
``x_j - d`` and ``x_j + d`` first clipped to the 32-bit range. The door is
the intersection of these intervals over ``j`` from 1 to ``k``. The encoder
grows the line one sample at a time until the door closes or the line
reaches 65,535 samples, and takes from the last open door the slope nearest
to ``(x_k - v) / k``, so the line ends as close to the signal as it can.

The line is written when its bytes are fewer than those of the same samples
coded exactly, on their own, as runs of two or more equal values and literal
groups for the rest. The current value then becomes the line's last value,
which can differ from the signal by up to the deviation. Otherwise the
samples from the current position up to the next change of value are set
aside for exact coding, and the search starts again after them. Samples set
aside between two lines are coded together. Ties go to the exact code, so a
constant signal gives a run, and a signal that no line fits is coded exactly
as before.

Fuzzer
------

``fuzz_archive`` injects one fault into each of a given fraction of the
blocks and repacks the archive, so the neighbours of a damaged block stay
valid. With ``recompute_crc`` set both CRCs of a faulted block are sealed
again, so only the structural checks can find the fault. Otherwise they are
sealed over the block as it was before the fault.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fault
   * - ``bit_flip``
     - one payload bit inverted
   * - ``truncation``
     - payload and its length cut short
   * - ``bad_count``
     - one run or literal count set to zero, lowered, raised or above 65,535
   * - ``time_reversal``
     - base moved so that the samples reach the next block, or behind the
       previous block
   * - ``xor_control``
     - first or second bit of one code inverted
   * - ``xor_window``
     - one ``lead`` or ``len`` bit of a new-window code inverted, or the
       window set so that ``lead + len`` is above 32
   * - ``xor_count``
     - the group's count set to zero, lowered, raised or above 65,535
   * - ``xor_pad``
     - one pad bit set
   * - ``xor_truncation``
     - payload cut inside the group's bit stream
   * - ``linear_slope``
     - one slope changed by 1 to 4 or by up to 2^31 - 1, either way
   * - ``linear_count``
     - one linear count set to zero, lowered or raised by 1 to 16
   * - ``linear_tag``
     - one linear tag set to an unknown tag, the XOR tag, a run or a literal
       group
   * - ``linear_range``
     - one slope set so that the last sample lies just outside the header's
       range, above or below

A block that holds an XOR group takes one of the XOR kinds with probability
one half, and so does a block that holds a linear segment with the linear
kinds. The slope, count and range faults re-encode the segment list, so the
rest of the payload keeps its meaning. When no 32-bit slope takes the last
sample outside the range, ``linear_range`` falls back to ``linear_slope``.
The detail of every linear fault names the segment and the offset of its
tag. Blocks without an XOR group or a linear segment draw no extra random
number, so archives without them get the faults of release 1.0.

The expected status of a fuzzed block comes from ``run_reference``, never
from the fuzzer. A bit flip with recomputed CRCs often leaves a valid block,
and the reference then predicts ``OK``. Each ``FuzzCase`` also carries the
decoder's reading of its block alone (``status``, ``offset``), with the next
block's base as the bound and no read error, for printing. It ignores the
directory pass, so it differs from the reference where a stale header CRC
or a moved base flags the block first.

Readings of the specification
-----------------------------

Where the specification leaves a point open, the model takes the reading
below and says so at that place in the source.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading
   * - window that ends exactly at 2^64
     - valid
   * - used term in descriptor validation
     - a term set in the use mask of a product below the product count
   * - NaN policy on integer jobs
     - ignored
   * - term range with low above high
     - false in the zone map, because it is disjoint from every range
   * - read error on a beat after the end marker
     - ``TRAILING_BYTES``, because those bytes are never examined
   * - offset of ``BAD_VARINT``
     - the element offset
   * - following entry that changed but passes its header CRC
     - its new base gives the next bound
   * - re-read entry that is no longer a candidate even without a bound, with
       a bound from above block ``k + 1``
     - ``PRUNED``, the block listed as unspecified
   * - end time of a joined interval
     - that of its last sample, even when the earlier part ended later
   * - two ``OK`` blocks that overlap in time
     - results in block order, both blocks listed as unspecified
   * - flag under the abort policy with no candidate above it
     - ``POLICY_ABORTED``
   * - host abort and policy abort in one job
     - ``POLICY_ABORTED``, the aborted blocks listed as unspecified
   * - aggregate area of a job that ends in ``CONFIG_ERROR``
     - not written
   * - bucket fields of a descriptor whose bucket count is zero
     - ignored, and no bucket entry is expected
   * - "scaled-integer block" in the XOR group rule
     - a block of a job whose value type is signed 32-bit integer
   * - payload length at a beat boundary inside a repeat string
     - the string ends at the boundary and is checked, and the next element
       gets ``TRUNCATED`` at its own offset, the payload length
   * - repeat string before a code of another kind or a read-error beat
     - the string's checks come before any fault of the next code
   * - current value ``v`` of a linear segment
     - the 32-bit current value taken as a signed number
   * - header range of a linear segment's exact end values
     - minimum and maximum taken as signed 32-bit numbers, as the job's value
       order for integers gives them
   * - tag 0x06 in a binary32 block
     - ``UNKNOWN_SEGMENT`` at the tag, no later byte examined, as for any
       other unknown tag
   * - payload of a block that gets ``JOIN_WINDOWS``
     - fetched and counted, since the block is decoded
   * - payload fetched past the candidate a list read error stops at
     - none
   * - reads of the window list when the A phase never runs
     - none
   * - trusted base from a re-read entry that changed but passes its CRC
     - the re-read base

Self-test
---------

``make model-selftest`` builds the library with the self-test in
``$(BUILD)/model`` and runs it. It checks worked cases with their expected
values written out: the CRC-32C check value, float keys and their order,
varints and zigzag, one payload per decoder status with its offset, interval
joins and the gap rule, a run split by a time term, NaN policies, every
directory and candidate pass status, the abort policy, host abort,
quarantine space and descriptor validation. The bucket cases cover a step
that does not divide the width, samples before the origin and past the last
bucket, a time term inside buckets, a bucket count of zero, edges clipped at
2^64 - 1, widths of 1 and 2^64 - 1, ties of both zeros, NaNs under both
policies and infinities, a flagged block, the abort policy and a host abort,
time stepping back across an ``ORDER`` block before a CRC-flagged block
that reaches a bucket already filled, and a time in range that wraps modulo
2^64. It then round-trips generated
archives through the encoder and the decoder, including blocks at both size
limits, and checks that stale CRCs catch every fuzzed block.

The XOR cases hold hand-written bytes and offsets: the example of the
interface specification (0x05, 0x01, 0x33, 0x10), a group of every code
kind, windows of ``lead`` 0 and ``len`` 32 and of ``lead`` 31 and ``len`` 1,
the chooser at and past its cost tie, repeat strings of 1, 31, 32, 33, 1,000
and 65,535 codes with their beat splits, and every XOR fault with its
status and offset. The faults are a reuse code before the first window,
``lead + len`` above 32 with the following bits cut off, pad bits after a
``VALUE_RANGE`` or ``TIME_ORDER`` of the last code, zero and excess counts,
the XOR tag in an integer block, codes cut by the length and strings cut
inside and at the end of a beat, and read errors met by a string and by a
code across a beat boundary. Random binary32 groups with NaNs, both zeros,
infinities and subnormals are encoded and decoded again, and a fuzzed XOR
archive must give the same status and offset from the fuzzer's prediction
as from the reference for every XOR fault.

The linear cases start with the example of the interface specification
(0x06, 0x32, 0x04, 0x06, 0x3B, 0x03 and the end marker), its samples,
elements, intervals, a count of 4 and a sum of 235 under the value term
[40, 80]. Directed payloads cover the slope extremes, a line of 65,535
samples, a zero slope, padded varints, end values beyond the 32-bit range
in both directions, the first and the last sample outside the header range,
and every decoder status a linear segment can give, each with its offset.
Four hundred random segment lists are decoded and expanded against a walk in
64-bit integers. For 300 random blocks of lines and one value term, the
count and sum of the reference equal the closed form, in which each matching
stretch of ``n`` samples from ``a`` to ``b`` adds ``n * (a + b) / 2``. The
swinging-door encoder must keep 600 random signals within their deviation,
give every ramp signal a linear segment and code the whole set in fewer
bytes than literal groups. Archives of six specifications without the option
must keep the image CRCs they had before linear segments, fuzzed or not. At
least a quarter of the corpus's integer blocks must hold a linear segment,
and in a fuzzed corpus with recomputed CRCs every linear fault must get the
decoder's predicted status and offset from the reference. A range fault must
give ``VALUE_RANGE`` at its tag, a zero count ``ZERO_COUNT``, a count past
the header's ``COUNT_OVERFLOW``, and an unknown or XOR tag
``UNKNOWN_SEGMENT``. The cases of the design review of linear segments close
the list.

The join cases are worked by hand from the definition. The B descriptor's
fields round-trip and each of its rules gives ``DESCRIPTOR_ERROR``, as do a
zero and a misaligned address, while a read error on it gives
``READ_ERROR`` and the ring size check comes after both validations. The
cases of the design review follow: the literal pair at 8 and 12 across the
gap between windows [0, 10) and [12, 20), the run at 0, 10 and 20 against
[3, 7), a last sample at 995 with step 10 against a trusted base of 1000
under four limits, and the linear segment of 10 to 50 cut at 102 from both sides, with
its count, sum, minimum and maximum. The limit cases cover 0, finite and
none on a last block, before a trusted base and before an unreadable header,
and a hold that saturates at 2^64 - 1. A pruned, a CRC-flagged and a
bad-magic B block sit between two matching blocks, and B blocks that meet
join their windows. A B archive that steps back across an ``ORDER`` block has
one window dropped and one clipped. The phase cases cover list read errors
on two beats of the list and one past it, a lane's read error, a moved and an empty window in the
lanes' view, an overflow found at a commit, at the end of the B phase and
cleared by a flagged block, the abort policy on tag B, and host aborts in
both phases and between them.

The cases of the review of the join follow. For the writing block they cover
a window open at block 0's last sample that block 1's later match writes,
under the skip policy and with block 1 flagged under the abort policy, a
window inside each block written by the next block's record, a block
without a record that passes the window on, and a candidate that fails the
candidate pass, passed over below the writing block and ``ABORTED`` above
it together with a block without a record. For the window use they cover
read errors on the last window a block uses and on the one after it, a walk
error past the windows used, a bad first window, and a payload fault that
moves the last window used. For the abort order they cover an overflow at
the end of the B phase against a host abort in the B phase and between the
phases, and an overflow at a commit against a later abort. For the as-of
value they cover a last sample held for its own step before a block flagged
``LAYOUT``, and two ``OK`` blocks that overlap next to a bad magic, checked
against ``asof_match`` at every nanosecond. Forty generated pairs then check
the window list against ``asof_match`` for every A sample.

The self-test ends with ``model-selftest: N checks, M failed`` and
exits non-zero on any failure.

Duration patterns
-----------------

A pattern job is an ordinary job for ``run_reference`` up to the point where
its results are formed. The pattern flag (descriptor flag bit 4) is bit 1 of
``Job::reserved_flags``, which ``is_pattern`` tests and ``set_pattern`` sets
together with the extension address in the field at 0x48 (``join_addr``).
``descriptor_valid`` applies the job descriptor's own pattern rules through
``pattern_fields_valid``: no join flag, and an extension address that is
nonzero and 64-byte aligned.

``pattern_setup`` then reads the extension, after the job descriptor has
passed and before the ring size check. The 32 bytes at a
64-byte aligned address are one beat, so a read fault at that address gives
``READ_ERROR``. ``pattern_extension_valid`` checks the recovery mask against
the product count and the 15 zero bytes, and a failure gives
``DESCRIPTOR_ERROR``. Neither writes a block status or the aggregate area.

.. list-table::
   :header-rows: 1

   * - ``PatternExtension`` field
     - Bytes
   * - ``min_hold``
     - 0x00, ``T``
   * - ``max_wait``
     - 0x08, ``U``, all ones for no limit
   * - ``recovery_mask``
     - 0x10
   * - ``zero``
     - 0x11 to 0x1F

``PatternSetup`` holds the extension and two jobs of its own, ``hold_job``
and ``recovery_job``, each with the products of one class moved down to the
lowest indices. ``sample_class`` evaluates ``H`` first, so a sample that
satisfies both is a hold sample. The directory pass, the zone map and the
candidate pass run on the job itself, so a block is pruned only when neither
class can hold on it. ``Results`` runs on ``hold_job``, which gives the
aggregates and buckets of the hold samples without any other change. These
equal the results of an ordinary job with the products of ``H`` except under
the abort policy, where a flagged block on which only ``R`` can hold stops
the pattern job but would be pruned in the ordinary one.

Episodes
~~~~~~~~

The episodes are worked out from the samples, never from the intervals that
``Results`` forms. After the candidates have run, the samples of every block
that ended ``OK`` are collected in block order as ``OkBlock`` entries.
Flagged, aborted and pruned blocks are left out, so their samples are absent
and a gap in block order splits any interval. ``pattern_episodes`` walks the
collected samples one by one. A none sample closes the open interval. A hold
or recovery sample extends the open interval of its class within a block,
and across a block edge only when the block is the next index after the
previous ``OK`` block and the open interval's end is at or after the sample's
timestamp. Otherwise the open interval is closed and a new one starts. An
interval extended at a block's first sample is marked as joined.

Each closed interval goes to the matcher in the order of closing, which is
block order and then time order. A hold interval with ``e - s >= T`` becomes
the waiting hold and replaces any earlier one, and a shorter hold interval
clears it. A recovery interval clears the waiting hold and completes an
episode when its start is at or below ``e + U``, computed in 128 bits and
held at 2^64 - 1. The open interval is closed at the end of the job and can
still complete an episode, and a hold still waiting then is dropped. Under
an abort the collected blocks are the committed prefix, so this gives the
rule of the specification without a step of its own. A hold interval that
does not end after its start stops the model, because the specification
rules it out.

``finish_pattern`` sets ``Expected::pattern``, empties ``intervals`` and
fills ``episodes`` in ring order. ``write_episode`` gives the 32-byte record
with the job ID and flags. The block fields of ``Episode`` name the blocks
of the hold's first and last sample and of the recovery's first sample, for
printing a mismatch, and are not part of the record.

Pattern archives
~~~~~~~~~~~~~~~~

``make_pattern_archive`` builds an archive from a ``PatternArchiveSpec``, a
list of blocks given piece by piece, so that a test chooses every class and
time. Each piece is written with the existing segment writers. A nonzero
``step`` that differs from the step in force writes a step change first, and
every block starts at step 1 and value 0 as the decoder does.

.. list-table::
   :header-rows: 1

   * - Piece
     - Segment
   * - ``level_piece(value, count)``
     - a run of ``count`` samples of ``value``
   * - ``pair_piece(first, second)``
     - a literal group of two samples, often of two classes
   * - ``ramp_piece(slope, count)``
     - a linear segment from the value before it, integer blocks only
   * - ``repeat_piece(value, count)``
     - an XOR group of ``count`` codes of ``value``, which is a repeat
       string when the value before it is ``value``, binary32 blocks only

A block starts at the end of the previous block's last sample plus ``gap``,
so 0 abuts it, a positive gap leaves time between them and a negative one
starts inside that sample's step. A nonzero ``base`` replaces this and may
step back in time, which together with an ``ORDER`` block reaches the end of
the time range. Headers are summarized from the segments and both CRCs are
sealed, so every block is valid.

``random_pattern_spec`` draws such a list from a ``PatternRandomSpec``. Each
stretch takes 1 to ``max_stretch`` samples of one class from the class's
value list and is written as a level, a pair with a value of another class,
a ramp towards the stretch's value (integer) or an XOR group (binary32). Step
changes, gaps of up to three times ``max_step`` and starts inside the last
step are drawn as well. With ``max_block_samples`` of 1 each block holds one stretch, so
blocks of none samples occur and get ``PRUNED``.

Pattern self-test
~~~~~~~~~~~~~~~~~

``make model-selftest`` builds the model sources once as objects and links
them with both ``selftest.cpp`` and ``pattern_selftest.cpp``, then runs the
two programs in turn. The pattern self-test ends with
``pattern-selftest: N checks, M failed`` and exits non-zero on any failure.

Its hand-worked cases use the integer job of the specification's examples
(``H`` from 410 up, ``R`` up to 379, step 10) and expected episodes written
from the definition. They cover the extension and record layouts, every
descriptor rule, a read error on the extension and the order of the checks,
and the examples of the specification with their aggregates and buckets.
``T`` and ``U`` are each met exactly and missed by 1 ns, and ``T`` of 0, ``U``
of 0 and ``U`` without a limit appear. Holds join across two and three blocks
and across a block that starts inside the last step, and are split by gaps of
100 ns and 1 ns and by a flagged middle block. A class change at a block
edge, a CRC-flagged block that holds the recovery, a pruned block of none
samples, the abort policy and host aborts before and after the recovery
block follow. The matching cases are a short hold that cancels a waiting
hold, a second long hold that replaces it, a second recovery that never
counts, ``H`` and ``R`` overlapping under both masks with literal pairs of
two classes, lines that cross both edges of the none band up and down, and
XOR strings in a binary32 block. A hold of 99 samples ending at 2^64 - 1
cancels an earlier hold with ``T`` of 100 and 200. With ``T`` of 99 it waits
and a recovery after an ``ORDER`` step-back completes it with ``r`` below
``e``, under ``U`` of 0 and under a ``U`` that saturates.

The random part compares the model with ``plain_episodes``, a second
reading written for the test. It takes classed samples and block outcomes,
forms runs of one class from the kept samples pair by pair, and gives every
long hold run whose next run of another class than none is a recovery run
that starts by the deadline, compared in 128 bits without saturation. Three
thousand seeds feed both with sample lists made directly under three product
layouts, with flagged blocks, steps back across them and ends near 2^64 - 1,
and with ``T`` and ``U`` drawn at, above and below the lengths and waits that
occur. Six hundred seeds run whole jobs on random pattern archives, integer
and binary32, with payload read errors, the abort policy and host aborts.
For each, the block statuses, the episodes and the hold sample count are
compared with the plain reading, which classifies values itself, and outside
the abort policy the aggregate area and buckets must equal those of an
ordinary job whose products are those of ``H``.
