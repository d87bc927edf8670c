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

The quarantine entries may be written in any order, so the testbench compares
them as a set. The quarantine counts assume that software consumes nothing
while the job runs.

Read faults are described by ``Faults``. An address in ``bad_beats`` fails on
every read. An address in ``reread_bad_beats`` reads correctly in the
directory pass and fails from the candidate pass on, which is the only way to
reach ``HEADER_READ_ERROR``. ``reread_memory``, when set, is the memory seen
from the candidate pass on and reaches ``HEADER_CHANGED``. The testbench's
memory model must apply the same faults to the same reads.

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

Most blocks start exactly where the previous block's last sample ends, so
matching runs join across blocks. Others start inside that sample's step or
after a short gap.

With ``xor_groups`` set, a block that may hold XOR groups draws the samples
of its literal groups with a 30% chance of repeating the previous value, and
writes each group as an XOR group when that is shorter than the literal
group. The option draws random numbers only when it is set, so the seed of
an archive without it gives the same blocks and faults as in release 1.0.
``Archive::xor_blocks`` flags the blocks that hold an XOR group.

``fuzz_corpus_spec`` gives the archive of the structural fuzz corpus: integer
blocks of about 256 payload bytes, or with XOR groups binary32 blocks of the
same size, half of which may hold XOR groups, with 2% special values.
``make_archive`` with seed 1 gives 9,906 blocks with an XOR group out of
20,000.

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

A block that holds an XOR group takes one of the XOR kinds with probability
one half. Blocks without one draw no extra random number, so integer
archives and archives without XOR groups get the faults of release 1.0.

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
as from the reference for every XOR fault. It ends with
``model-selftest: N checks, M failed`` and exits non-zero on any failure.
