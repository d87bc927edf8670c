Mineral-CSE interface specification
====================================

Mineral-CSE answers range queries over compressed historian blocks held in
host memory. Software places job descriptors in a submission ring and writes a
doorbell. For each job the engine reads the block directory, prunes blocks with
their zone maps, fetches and checks the remaining payloads, decodes them, and
writes match intervals, one status byte per block, an aggregate area and a
completion entry back to memory. A damaged block is reported and skipped. It
contributes nothing to the results. A join job first evaluates a second tag
and then keeps only the samples of its own tag at which the second tag, as last
recorded, also matched (`As-of join`_). A pattern job splits its predicate
into a hold part and a recovery part and reports every hold that lasted long
enough and was followed by a recovery in time (`Duration patterns`_).

All multi-byte fields in memory are little-endian. Offsets are in bytes.
Timestamps are unsigned 64-bit nanosecond counts.

Ports
-----

The block has one clock and one active-low asynchronous reset. The request and
response structs of both buses are type parameters of ``mcs_top`` with the
defaults of ``mcs_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - clock, 360 MHz in the reference flow
   * - ``rst_ni``
     - in
     - asynchronous reset, active low, released through an internal synchronizer
   * - ``s_axil_req_i``, ``s_axil_rsp_o``
     - in, out
     - AXI4-Lite slave, 12-bit address, 32-bit data
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - AXI4 master, 64-bit address, 256-bit data, 4-bit ID
   * - ``irq_o``
     - out
     - level interrupt, active high

AXI4 master
~~~~~~~~~~~

Every read is an INCR burst of 32-byte beats (``ARSIZE`` = 5) at a 32-byte
aligned address. A burst never crosses a 1 KiB boundary and carries at most 32
beats. At most 16 reads are outstanding and ``ARID`` is the number of the read
slot (0 to 15). Read data may return in any order across IDs and interleaved
beat by beat. ``ARCACHE`` and ``ARPROT`` are zero.

Every write is a single 32-byte beat (``AWLEN`` = 0, ``AWSIZE`` = 5, ``AWID`` =
0) with byte strobes. At most 256 writes are outstanding. Because one ID is
used, B responses arrive in AW order. The engine never issues a write outside
the structure it belongs to.

An ``RRESP`` of SLVERR or DECERR on a beat is a read error for that beat. A
``BRESP`` of SLVERR or DECERR is a write error.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Registers are 32 bits wide at word-aligned offsets. Write strobes are ignored
and every write updates the whole register. An access to an unmapped offset
completes with OKAY, reads return zero and writes are ignored. The slave takes
one read and one write at a time. A write whose AW and W arrive in different
cycles is held until both have arrived.

Reset
-----

While ``rst_ni`` is low, and for two clock cycles after it rises, every ready
and valid output on both buses and ``irq_o`` is low, so no port accepts a
transfer. Reset clears every register to its reset value, discards every job,
and clears all ring pointers. Read data of a burst issued before reset cannot
be matched afterwards, so the AXI4 interconnect and memory must be reset
together with the block. The first access after the synchronizer releases is
accepted normally.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4553434D
     - block identifier
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - interface version 1.0
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``: jobs are started only while set
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - bit 0 ``BUSY``, bit 1 ``MEM_TIMEOUT``, bit 2 ``CQ_WRITE_ERROR``, bit 3 ``HALTED``
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - bit 0 ``COMPLETION``, bit 1 ``FATAL``, bit 2 ``QLOG_DROP``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - bits 2:0, one enable per ``IRQ_STATUS`` bit
   * - 0x018
     - ``IRQ_COALESCE``
     - RW
     - 0
     - bits 7:0 ``COUNT``, bits 31:8 ``TIMEOUT`` in cycles
   * - 0x01C
     - ``WATCHDOG``
     - RW
     - 0x00100000
     - decode limit in cycles, see the decode watchdog below, 0 disables both
       the decode watchdog and the read timeout
   * - 0x020, 0x024
     - ``SQ_BASE_LO``, ``SQ_BASE_HI``
     - RW
     - 0
     - submission ring address, bits 7:0 read as zero
   * - 0x028
     - ``SQ_TAIL``
     - RW
     - 0
     - bits 6:0, submission doorbell
   * - 0x02C
     - ``SQ_HEAD``
     - RO
     - 0
     - bits 6:0, next descriptor the engine will fetch
   * - 0x030, 0x034
     - ``CQ_BASE_LO``, ``CQ_BASE_HI``
     - RW
     - 0
     - completion ring address, bits 5:0 read as zero
   * - 0x038
     - ``CQ_HEAD``
     - RW
     - 0
     - bits 6:0, completion entries consumed by software
   * - 0x03C
     - ``CQ_TAIL``
     - RO
     - 0
     - bits 6:0, completion entries written
   * - 0x040, 0x044
     - ``RR_BASE_LO``, ``RR_BASE_HI``
     - RW
     - 0
     - result ring address, bits 4:0 read as zero
   * - 0x048
     - ``RR_SIZE``
     - RW
     - 0
     - bits 23:0, result ring size in records
   * - 0x04C
     - ``RR_HEAD``
     - RW
     - 0
     - bit 24 wrap phase, bits 23:0 index, records consumed by software
   * - 0x050
     - ``RR_TAIL``
     - RO
     - 0
     - bit 24 wrap phase, bits 23:0 index, records visible to software
   * - 0x058, 0x05C
     - ``QL_BASE_LO``, ``QL_BASE_HI``
     - RW
     - 0
     - quarantine log address, bits 3:0 read as zero
   * - 0x060
     - ``QL_SIZE``
     - RW
     - 0
     - bits 23:0, quarantine log size in entries, 0 disables the log
   * - 0x064
     - ``QL_HEAD``
     - RW
     - 0
     - bit 24 wrap phase, bits 23:0 index, entries consumed by software
   * - 0x068
     - ``QL_TAIL``
     - RO
     - 0
     - bit 24 wrap phase, bits 23:0 index, entries visible to software
   * - 0x06C
     - ``QL_DROPS``
     - RW
     - 0
     - entries dropped because the log was full, a write clears it
   * - 0x070
     - ``ABORT``
     - WO
     - 0
     - bit 31 must be set, bits 5:0 submission ring index of the job to abort,
       reads as zero
   * - 0x074
     - ``JOBS_DONE``
     - RO
     - 0
     - completion entries written since reset, wraps at 2^32

``STATUS.BUSY`` is set from the moment a descriptor fetch starts until the
completion entry of that job has its B response. ``BUSY`` falls in the cycle
in which ``CQ_TAIL`` advances for the job's completion entry, or in which
``CQ_WRITE_ERROR`` sets. ``HALTED`` is set whenever
``MEM_TIMEOUT`` or ``CQ_WRITE_ERROR`` is set. Both fatal bits are cleared only
by reset. While ``HALTED`` is set no new job starts.

Writes to ``SQ_BASE``, ``CQ_BASE``, ``RR_BASE``, ``RR_SIZE``, ``QL_BASE`` and
``QL_SIZE`` are ignored while ``BUSY`` is set. ``CTRL``, the head pointers,
``SQ_TAIL``, ``IRQ_*``, ``WATCHDOG`` and ``ABORT`` may be written at any time.

Rings
~~~~~

The submission and completion rings hold 64 entries each. Their pointers are 7
bits wide: bits 5:0 index the ring and bit 6 is a wrap phase, so a ring is
empty when head equals tail and full when they differ in bit 6 only. Submission
entry ``i`` is at ``SQ_BASE + 256 * i`` and completion entry ``i`` at
``CQ_BASE + 64 * i``.

The result ring and the quarantine log use 25-bit pointers with the phase in
bit 24 and an index below the ring size in bits 23:0. Advancing from index
``SIZE - 1`` goes to index 0 and flips the phase. Occupancy is
``tail_index - head_index`` when the phases are equal and
``SIZE - head_index + tail_index`` when they differ. Result record ``i`` is at
``RR_BASE + 32 * i`` and quarantine entry ``i`` at ``QL_BASE + 16 * i``.
Software must write head values that lie between the current head and the
current tail. Other values leave the ring content undefined, but the engine
still writes only inside the ring.

Doorbells and races
~~~~~~~~~~~~~~~~~~~

A write to ``SQ_TAIL`` makes the descriptors between ``SQ_HEAD`` and the new
tail available. A tail more than 64 entries ahead of ``SQ_HEAD`` is ignored.
The engine compares head and tail every cycle, so a doorbell written in the
same cycle as the engine reads the pointers is seen one cycle later and no job
is lost. ``SQ_HEAD`` advances when the descriptor has been read.

When a W1C write to ``IRQ_STATUS`` and a hardware set of the same bit fall in
one cycle, the bit is set afterwards. When a write to ``QL_DROPS`` and a drop
fall in one cycle, the counter reads 1 afterwards.

Interrupt
~~~~~~~~~

``irq_o`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is nonzero. ``FATAL`` sets
when either fatal status bit sets. ``QLOG_DROP`` sets on every dropped
quarantine entry. ``COMPLETION`` is coalesced: the engine counts completion
entries written since ``COMPLETION`` was last set, and sets it at a completion that
brings the count to ``COUNT`` or above (a ``COUNT`` of 0 or 1 sets it on every completion), or when
``TIMEOUT`` is nonzero and ``TIMEOUT`` cycles have passed since the oldest of
the counted completions. Setting the bit clears the count and the timer.

Abort
~~~~~

A write to ``ABORT`` with bit 31 set names a submission ring index. When the
running job came from that index and is in its query phase (from the end of
descriptor validation until its last block has a status), it is aborted.
Otherwise the write is ignored. An abort written in the cycle in which the
query phase ends is ignored, so it can never reach the next job.

An abort takes effect between block commits, so the committed blocks always
form a prefix of the job's candidates in block order. An abort that takes
effect before the first directory read is issued leaves the directory
unread, and the completion entry's header byte count is then 0. An abort that arrives
after every block has its status, but before the query phase ends, still
completes the job with ``ABORTED`` and no block ``ABORTED``. The engine then stops
reading, waits until every read in flight has returned, writes ``ABORTED`` for
every block that has no status yet, writes the aggregate area and the bucket
array for the committed blocks, and completes the job with code ``ABORTED``.
A policy abort and a write error end the job the same way, so the aggregates
and buckets never include a block that did not end ``OK``. Result records that cannot
be written during an abort because the result ring is full are dropped and
counted in the completion entry.

Decode watchdog
~~~~~~~~~~~~~~~

Each lane decodes one block at a time. A wait cycle of the decoding block is
a cycle in which the lane has no input to decode and the next beat of the
block's payload belongs to a read that has been issued on AR but has not
returned that beat. Decode work, a full result queue, a read not yet issued
for want of a slot, and beats that have returned but wait for the read DMA's
output are not wait cycles. The block's wait count starts at zero when it
becomes its lane's decoding block, grows by one in every wait cycle and
returns to zero in every other cycle, so it is the length of the block's
current unbroken wait and never the sum of the waits for its reads. When the
wait count is at or above ``WATCHDOG``, the block ends with ``WATCHDOG`` at
once, unless a fault has already been found in it, in which case it keeps that
fault's code and offset. It gets its status byte and a quarantine entry,
contributes no match, and the lane goes on with its next block. The offset of
``WATCHDOG`` is the decode position, which is at most the offset of the first
payload byte that had not arrived. Beats of the block that
arrive later are discarded, and each read slot that the block holds is freed
when its last beat arrives. Under the abort policy the job then ends with
``POLICY_ABORTED`` as for any other flag. A read that is still outstanding
``4 * WATCHDOG`` cycles after its AR handshake sets ``MEM_TIMEOUT`` and halts
the engine instead, so a late payload below that limit is contained by the decode
watchdog alone. A new ``WATCHDOG`` value applies at once, to blocks that are
already decoding and to reads already in flight.

In the A phase of a join job a block's elements pass through the lane's
window path after decoding, so a block can wait for its windows after its
lane has taken the next block. A cycle in which elements or windows of a
block wait in that path for a read of the block's windows that has been
issued on AR but has not returned the awaited beat is a wait cycle of that
block, whether or not it is still the lane's decoding block. Its wait count
follows the same rule, so a lane can count a window wait of an earlier block
and a payload wait of its decoding block at once. A block that reaches the
limit in a window wait ends with ``WATCHDOG`` as above, with its status byte
and quarantine entry, unless it already holds a fault. When its lane had
already decoded its whole payload without a fault, its offset is 0, as for a
fault of its windows. Otherwise the offset is the decode position it had
reached, which is at most its payload length.

An unbroken wait begins no earlier than the AR handshake of the read it waits
for and ends when the awaited beat reaches the lane. A nonzero ``WATCHDOG``
must therefore be larger than the longest time that the memory takes from the
AR handshake of a read to its last beat, including the time that read spends
behind the other 15 reads, or a healthy block can time out. The number of
reads in a block does not matter. With the 200-cycle memory of the testbench
the smallest such value is 712 cycles (200 cycles of latency and 512 beats of
the other reads).

Job descriptor
--------------

A descriptor is 256 bytes at a 256-byte aligned address.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - job ID, echoed in the completion entry and in result records
   * - 0x02
     - 1
     - flags: bit 0 value type (0 binary32, 1 signed 32-bit integer), bit 1 NaN
       policy (0 a NaN fails every value term, 1 NaNs are ordered by their key),
       bit 2 error policy (0 skip, 1 abort), bit 3 join, bit 4 pattern,
       bits 7:5 zero
   * - 0x03
     - 1
     - version, must be 1
   * - 0x04
     - 4
     - tag ID
   * - 0x08
     - 8
     - window base, 32-byte aligned
   * - 0x10
     - 8
     - window size in bytes
   * - 0x18
     - 8
     - directory address, 64-byte aligned
   * - 0x20
     - 4
     - block count, 1 to 65,536
   * - 0x24
     - 2
     - bucket count, 0 to 1,024
   * - 0x26
     - 1
     - term count, 0 to 8
   * - 0x27
     - 1
     - product count, 1 to 8
   * - 0x28
     - 8
     - bucket origin
   * - 0x30
     - 8
     - bucket width, nonzero when the bucket count is nonzero
   * - 0x38
     - 8
     - status array address
   * - 0x40
     - 8
     - aggregate area address, 32-byte aligned
   * - 0x48
     - 8
     - B descriptor address of a join job, 256-byte aligned, pattern
       extension address of a pattern job, 64-byte aligned, otherwise
       reserved, zero
   * - 0x50
     - 16
     - products 0 to 7, two bytes each: byte 0 term use mask, byte 1 negate mask
   * - 0x60
     - 160
     - terms 0 to 7, 20 bytes each: byte 0 kind (0 value, 1 time, 2 quality),
       bytes 1 to 3 zero, bytes 4 to 11 low bound, bytes 12 to 19 high bound

A descriptor is invalid, and the job completes at once with
``DESCRIPTOR_ERROR`` and writes no block status, when any of these holds:

- the version is not 1, or a reserved flag bit is set;
- the block count is 0 or above 65,536;
- the bucket count is above 1,024, or it is nonzero and the width is zero;
- the term count is above 8, or the product count is 0 or above 8;
- a used term (one in the use mask of a product below the product count) has
  a kind above 2, or a used quality term has a bound above 255;
- a product of index below the product count uses or negates a term of index
  not below the term count;
- the window base is not 32-byte aligned, the window size is zero, or base plus
  size is above 2^64;
- the directory address is not 64-byte aligned, or the directory
  (``64 * block count`` bytes) is not inside the window;
- the aggregate area address is not 32-byte aligned, or the area
  (``64 + 32 * bucket count`` bytes) passes 2^64;
- the join flag is set and the B descriptor address is zero or not 256-byte
  aligned, or the B descriptor is invalid (see `B descriptor`_);
- the pattern flag and the join flag are both set;
- the pattern flag is set and the extension address is zero or not 64-byte
  aligned, or the pattern extension is invalid (see `Pattern extension`_).

Reserved bytes and bits that this list does not name are ignored.

A job whose descriptor passes, but that starts while ``RR_SIZE`` is below
32,769, completes at once with ``CONFIG_ERROR`` and writes no block status.
A descriptor read that returns a read error completes the job with
``READ_ERROR`` and writes no block status. Both rules apply to the B
descriptor of a join job and to the extension of a pattern job as well.

Predicate
---------

A term is a closed range on one quantity of a sample. A value term matches
when ``low <= value <= high`` in the job's value order. For binary32 the order
is that of the key below, applied to the low 32 bits of both bounds, and for
integers it is signed comparison of the low 32 bits. A time term matches when
``low <= timestamp <= high``, unsigned. A quality term matches when
``low <= quality <= high``.

The key of a binary32 pattern ``x`` first replaces negative zero
(0x80000000) with positive zero. A pattern with the sign bit set is then
inverted, and a pattern without it has the sign bit set. Unsigned comparison of
keys is the IEEE 754 total order with both zeros equal: negative NaNs first,
then negative infinity, the finite values, positive infinity and positive
NaNs. Under NaN policy 0 a NaN sample fails every value term before
negation. Under policy 1 it is compared by its key like any other value.
Integer jobs ignore the NaN policy. A term whose low bound is above its high
bound matches nothing.

Each product ``p`` below the product count is the AND, over every term ``t``
set in its use mask, of term ``t`` XORed with bit ``t`` of its negate mask. A
product with an empty use mask is true. The predicate is the OR of the
products.

A sample matches when the predicate is true for its value, timestamp and
quality.

Directory
---------

The directory is an array of 64-byte entries, one per block, at the directory
address. Block ``k`` is described by entry ``k``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 4
     - magic, 0x4253434D
   * - 0x04
     - 4
     - tag ID
   * - 0x08
     - 8
     - base timestamp, that of the block's first sample
   * - 0x10
     - 4
     - sample count, 1 to 65,535
   * - 0x14
     - 1
     - value type, 0 binary32, 1 signed 32-bit integer
   * - 0x15
     - 1
     - lowest quality code in the block
   * - 0x16
     - 1
     - highest quality code in the block
   * - 0x17
     - 1
     - reserved
   * - 0x18
     - 4
     - minimum value
   * - 0x1C
     - 4
     - maximum value
   * - 0x20
     - 8
     - payload offset from the window base
   * - 0x28
     - 4
     - payload length in bytes, 1 to 65,536
   * - 0x2C
     - 4
     - block CRC
   * - 0x30
     - 4
     - header CRC
   * - 0x34
     - 12
     - reserved

Both CRCs are CRC-32C (Castagnoli polynomial 0x1EDC6F41, reflected, initial
value and final XOR 0xFFFFFFFF). The header CRC covers the 64 entry bytes with
bytes 0x2C to 0x33 taken as zero. The block CRC covers the same 64 bytes
followed by exactly payload-length payload bytes.

Payloads are 32-byte aligned and packed in directory order: each payload
starts at the end of the previous one rounded up to 32 bytes. The padding is
not covered by any CRC.

Directory pass
~~~~~~~~~~~~~~

The engine reads the whole directory before it reads any payload. Each entry
is checked in this order, and the first failing check gives the block its
status:

.. list-table::
   :header-rows: 1

   * - Status
     - Check
   * - ``DIR_READ_ERROR``
     - either beat of the entry returned a read error
   * - ``BAD_MAGIC``
     - magic is not 0x4253434D
   * - ``HEADER_CRC``
     - the header CRC does not match
   * - ``WRONG_TAG``
     - tag ID differs from the descriptor's
   * - ``BAD_VALUE_TYPE``
     - value type differs from the descriptor's
   * - ``BOUNDS``
     - sample count outside 1 to 65,535, payload length outside 1 to 65,536,
       lowest quality above highest, or minimum above maximum in the job's
       value order (the key order for binary32, NaNs included)
   * - ``WINDOW``
     - the payload's end, offset plus length rounded up to a multiple of 32,
       is above the window size
   * - ``ORDER``
     - base timestamp not above that of the last earlier header-valid block
   * - ``LAYOUT``
     - payload offset not as the packing rule requires, see below

A block is header-valid when its entry passed every check above ``ORDER``.
Only header-valid entries serve as neighbours:

- the ``ORDER`` check of block ``k`` compares with the nearest header-valid
  block below ``k``, and passes when there is none;
- the ``LAYOUT`` check requires an offset that is a multiple of 32. When
  block ``k - 1`` is header-valid, it also requires the offset of block ``k``
  to equal the offset of block ``k - 1`` plus its length rounded up to 32.
  Otherwise it requires an offset not below the end, rounded up to 32, of the
  nearest header-valid block below ``k`` (0 when there is none);
- the next bound of block ``k`` is the base timestamp of the nearest
  header-valid block above ``k`` when that block has a base above that of
  block ``k``. When no header-valid block follows, or the nearest one has a
  base not above that of block ``k`` (it then fails ``ORDER``), block ``k``
  has no next bound.

The time span of block ``k`` runs from its base to its next bound minus one,
or to 2^64 - 1 when it has no next bound. Entries that are not header-valid
are skipped, so a bad or unreadable header between two blocks never leaves
the earlier one unbounded. For example, when block 10 has base 0, block 11
has a bad magic and block 12 has base 500, the next bound of block 10 is 500,
and a sample of block 10 at or after 500 gives it ``TIME_ORDER``.

A block that passes every check is a candidate unless its zone map rules it
out. The zone map evaluates the predicate in three-valued logic (false,
unknown, true) over the block's value range [minimum, maximum], its quality
range [lowest, highest] and its time span. A term is false when its range and
the block's range are disjoint. It is true when the block's range lies inside
the term's range, except that a value term under NaN policy 0 is only unknown
when the block's value range reaches a NaN key (minimum key below that of
negative infinity, or maximum key above that of positive infinity).
Otherwise it is unknown. A term that matches nothing is false. Negation swaps
true and false. A product is false
when any used term is false, true when all are true, and unknown otherwise.
The predicate is true when any product is true, false when all are false, and
unknown otherwise. A block whose predicate is false gets ``PRUNED``.

Under the abort policy, a job whose directory pass flags any block (any status
other than ``PRUNED``) processes only the candidates below the lowest flagged
block. Every candidate above it gets ``ABORTED``, also one that the candidate
pass would have pruned, and the job completes with ``POLICY_ABORTED``.

Candidate pass
~~~~~~~~~~~~~~

The engine reads the entry of every candidate again, together with the entry
of the nearest header-valid block above it, which gives its next bound. That
entry is read even when it lies far above the candidate or above the abort
policy's limit, so a candidate whose following entry is not header-valid
costs one more entry read. A candidate gets
``HEADER_READ_ERROR`` when either beat of its entry returns a read error, and
``HEADER_CHANGED`` when the re-read entry fails its header CRC or any
directory-pass check, or is no longer a candidate. The ``ORDER`` and
``LAYOUT`` checks of this pass compare only with entry ``k - 1`` when it was
the entry re-read just before and passed its own checks, because the engine
keeps no earlier headers. Host
memory must not change while a job runs, so this code only reports a host
that broke that rule. When the entry that gives the next bound
returns a read error or fails its header CRC, the candidate has no next bound
for decoding. The engine then fetches the payload, rounded up to 32 bytes.

The directory pass evaluates the zone map of block ``k`` with a next bound
only when block ``k + 1`` gives it. The candidate pass evaluates it again
with the bound that its re-read gives. When the predicate is then false, the
candidate gets ``PRUNED``, with no payload fetched, if a block above
``k + 1`` gave the bound. It gets ``HEADER_CHANGED`` if block ``k + 1`` gave
the bound or the candidate has no bound, because the directory pass saw the
same bound. A re-read entry that fails a check gives ``HEADER_CHANGED``
first. A predicate that is false with a bound from above block ``k + 1``
gives ``PRUNED`` even when a change of host memory has made it false without
a bound as well. In a memory that does not change, this gives every block
the status that the time span above defines, except above the abort policy's
limit. A block that the candidate pass
had not evaluated when a host abort came gets ``ABORTED`` instead.

Payload
-------

A payload is a sequence of segments. Each starts with a tag byte. The decoder
starts every block with value 0, timestamp equal to the base timestamp, step 1
and quality equal to the header's lowest quality.

.. list-table::
   :header-rows: 1

   * - Tag
     - Segment
     - Bytes after the tag
   * - 0x01
     - run
     - value delta (zigzag varint), count (varint)
   * - 0x02
     - literal group
     - count (varint), then count value deltas (zigzag varint each)
   * - 0x03
     - step change
     - new step (varint)
   * - 0x04
     - quality change
     - new quality code (one byte)
   * - 0x05
     - XOR group
     - count (varint), then a bit stream of count codes padded with zero bits
       to a byte boundary
   * - 0x06
     - linear segment
     - slope (zigzag varint), count (varint)
   * - 0x0F
     - end marker
     - none

A varint is little-endian base 128: each byte carries 7 bits, low group first,
and bit 7 is set on every byte but the last. A zigzag varint codes the 32-bit
wrapping difference ``d`` as ``(d << 1) ^ (d >> 31)`` with an arithmetic
shift. Non-minimal encodings are allowed. The limits are:

.. list-table::
   :header-rows: 1

   * - Varint
     - Longest
     - Last byte when longest
   * - value delta or slope
     - 5 bytes
     - at most 0x0F
   * - count
     - 3 bytes
     - at most 0x7F
   * - step
     - 10 bytes
     - at most 0x01

A run adds its delta to the current value and emits ``count`` samples of that
value at the current timestamp, the timestamp plus one step, and so on. The
timestamp then advances by ``count * step``. Each delta of a literal group is
added to the current value and emits one sample at the current timestamp,
after which the timestamp advances by one step. A step change sets the step,
and a quality change sets the quality of the samples that follow. Every sample
lasts one step, the step in force when it was decoded.

Linear segments
~~~~~~~~~~~~~~~

A linear segment codes samples that lie on a straight line of integer slope.
It is legal only in blocks whose value type is signed 32-bit integer. Its slope
``s`` is a signed 32-bit number coded like a value delta, and its count ``n``
has the limits of a run's count. With current value ``v`` and current
timestamp ``t``, sample ``k`` (``k`` from 1 to ``n``) has the value
``v + k * s`` at timestamp ``t + (k - 1) * step``. The values are exact
integers in signed arithmetic, without the 32-bit wrap of value deltas, with
``v`` and the header's minimum and maximum read as signed 32-bit numbers. After
the segment the current value is ``v + n * s`` and the timestamp has advanced
by ``n * step``. A zero slope is legal and gives the same samples as a run
with a zero delta. The segment is one element at the offset of its tag.

For example, a block with base timestamp ``T`` and step 1 that starts with
the bytes 0x06, 0x32, 0x04, 0x06, 0x3B, 0x03 holds a rising segment of slope
25 and count 4, then a falling segment of slope -30 and count 3. Its samples
are 25, 50, 75 and 100 at ``T`` to ``T + 3``, and 70, 40 and 10 at ``T + 4``
to ``T + 6``. With a single value term [40, 80] the matching samples are 50,
75, 70 and 40, which give the intervals ``T + 1`` to ``T + 3`` and ``T + 4``
to ``T + 6``, a matching sample count of 4 and a sum of 235.

XOR groups
~~~~~~~~~~

An XOR group codes binary32 samples as bit patterns that are XORed into the
current value. It is legal only in blocks whose value type is binary32. Its
count has the limits of a literal group's count. The count is followed by a
bit stream of exactly ``count`` codes and then by zero bits up to the next byte
boundary. Bit ``i`` of the stream is bit ``i mod 8`` of byte ``i / 8`` after
the count, so each byte is read from its low bit. A field of ``n`` bits that
starts at stream bit ``p`` has the value of bit ``p + j`` in its bit ``j``.
A code is one of three kinds, told apart by its first one or two bits:

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields in stream order
     - Bits
   * - repeat
     - 0
     - 1
   * - reuse
     - 1, 0, ``len`` meaningful bits
     - 2 + ``len``
   * - new window
     - 1, 1, ``lead`` (5 bits), ``len - 1`` (5 bits), ``len`` meaningful bits
     - 12 + ``len``

The window is the pair (``lead``, ``len``), with ``lead`` from 0 to 31 and
``len`` from 1 to 32. A group starts without a window, and each new-window
code sets it for the codes that follow in the same group. The pattern of a
reuse or new-window code is its meaningful bits shifted left by
``32 - lead - len``, and the pattern of a repeat code is zero. Each code
XORs its pattern into the current value and emits one sample of the result
at the current timestamp, after which the timestamp advances by one step.

For example, a group that takes the value from 0x41200000 to 0x41280000 has
the pattern 0x00080000, which a new-window code with ``lead`` 12 and ``len``
1 gives. Its 13 bits, read from bit 0, are 1, 1, 0, 0, 1, 1, 0, 0, 0, 0, 0,
0, 1, and the group is the bytes 0x05, 0x01, 0x33, 0x10.

Elements of an XOR group are the following. The tag and count form the first.
Each reuse or new-window code is an element of one sample. Consecutive repeat
codes form one element, a run of the current value with one sample per code.
Such a string ends before a code of another kind, after the group's last code,
and before a repeat code whose first bit lies in a later 32-byte beat of the
payload than the string's first bit, so no string spans two beats. An
element's offset is that of the byte that holds its first bit.

Structural checks
~~~~~~~~~~~~~~~~~

The decoder reads the payload one element at a time. An element is a segment,
except that each value delta of a literal group is an element of its own
(the group's tag and count form the first element), and that an XOR group
forms the elements given above. An element's offset is that of its first
byte.

The bytes of an element are examined in order. Before a byte is examined:

1. when it lies at or after the first payload byte of a beat that returned a
   read error, the block gets ``PAYLOAD_READ_ERROR`` with the offset of that
   beat;
2. when it lies at or after the payload length, the block gets ``TRUNCATED``
   with the element's offset.

Within an XOR group the bits of a code are examined in stream order, and
the two rules above apply to the byte that holds each bit before that bit is
examined. A repeat string is read code by code. When its next code would lie
at or after the payload length within the same beat, the block gets
``TRUNCATED`` with the string's offset, and the string's own checks do not
apply. When the payload length falls on a beat boundary, the string ends there
first and is checked, and the next code is an element of its own, which gives
``TRUNCATED`` at the payload length.

A tag byte other than those above, the tag 0x05 in a block of signed
32-bit integers, and the tag 0x06 in a binary32 block give
``UNKNOWN_SEGMENT``. A varint byte that breaks its limit (a byte with bit 7 set in the last allowed position, or
a last allowed byte above its maximum) gives ``BAD_VARINT`` at once, and no
later byte of the element is examined. ``BAD_XOR`` is found in the same way,
at the element's offset and with no later bit examined: a reuse code in a
group that has no window yet gives it once its second bit is read, and a
new-window code whose ``lead + len`` is above 32 gives it once its ``len``
field is read. Once all bytes of an element are read, these checks apply in
order:

.. list-table::
   :header-rows: 1

   * - Status
     - Check
   * - ``ZERO_COUNT``
     - run, literal, XOR or linear count is zero
   * - ``COUNT_OVERFLOW``
     - count above 65,535, or samples so far plus count above the header's
       sample count
   * - ``ZERO_STEP``
     - step change to zero
   * - ``VALUE_RANGE``
     - an emitted value outside [minimum, maximum] in the job's value order.
       For a linear segment the first and the last sample are compared as
       exact integers, which covers every sample because the samples are
       monotonic
   * - ``QUALITY_RANGE``
     - an emitted sample's quality outside [lowest, highest]
   * - ``TIME_ORDER``
     - for the element's samples at ``t`` to ``t_last``: ``t_last + step``
       above 2^64 - 1, or ``t_last`` at or above the next bound
   * - ``SAMPLE_COUNT``
     - end marker reached with fewer samples than the header's count
   * - ``TRAILING_BYTES``
     - bytes follow the end marker, reported at the offset after the marker

After the checks of an XOR group's last element, its pad bits are examined
in order, and a pad bit of one gives ``BAD_XOR`` at the offset of the byte
that holds it. The pad bits share a byte with the last code's last bit, so
the read error and length rules never apply to them.

A payload that ends without an end marker gives ``TRUNCATED`` at the offset
equal to the payload length. The first fault found ends decoding. When no
fault is found, a block CRC mismatch gives ``CRC_MISMATCH`` at the offset
equal to the payload length.

Block status
------------

Every block of a job that passed descriptor validation ends with exactly one
status (in a join job, every block of both tags), written once as one byte at ``status address + block index``. The
status array is written with byte strobes, so neighbouring bytes are never
disturbed.

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Written by
   * - 0x01
     - ``OK``
     - decoded without fault
   * - 0x02
     - ``PRUNED``
     - directory pass, or the A phase of a join job for a candidate without
       a window, see `Phases`_
   * - 0x03
     - ``ABORTED``
     - abort
   * - 0x10
     - ``DIR_READ_ERROR``
     - directory pass
   * - 0x11
     - ``BAD_MAGIC``
     - directory pass
   * - 0x12
     - ``HEADER_CRC``
     - directory pass
   * - 0x13
     - ``WRONG_TAG``
     - directory pass
   * - 0x14
     - ``BAD_VALUE_TYPE``
     - directory pass
   * - 0x15
     - ``BOUNDS``
     - directory pass
   * - 0x16
     - ``ORDER``
     - directory pass
   * - 0x17
     - ``WINDOW``
     - directory pass
   * - 0x18
     - ``LAYOUT``
     - directory pass
   * - 0x20
     - ``HEADER_READ_ERROR``
     - candidate pass
   * - 0x21
     - ``HEADER_CHANGED``
     - candidate pass
   * - 0x28
     - ``PAYLOAD_READ_ERROR``
     - payload fetch
   * - 0x29
     - ``JOIN_WINDOWS``
     - window check in the A phase of a join job, see `Window checks`_
   * - 0x30
     - ``UNKNOWN_SEGMENT``
     - decoder
   * - 0x31
     - ``TRUNCATED``
     - decoder
   * - 0x32
     - ``BAD_VARINT``
     - decoder
   * - 0x33
     - ``ZERO_COUNT``
     - decoder
   * - 0x34
     - ``COUNT_OVERFLOW``
     - decoder
   * - 0x35
     - ``ZERO_STEP``
     - decoder
   * - 0x36
     - ``VALUE_RANGE``
     - decoder
   * - 0x37
     - ``QUALITY_RANGE``
     - decoder
   * - 0x38
     - ``TIME_ORDER``
     - decoder
   * - 0x39
     - ``SAMPLE_COUNT``
     - decoder
   * - 0x3A
     - ``TRAILING_BYTES``
     - decoder
   * - 0x3B
     - ``BAD_XOR``
     - decoder, a reuse code before the group's first window, ``lead + len``
       above 32, or a pad bit of one
   * - 0x40
     - ``CRC_MISMATCH``
     - integrity checker
   * - 0x48
     - ``WATCHDOG``
     - error manager, the block stayed in its lane past the decode limit

Every status from 0x10 up flags the block. A flagged block contributes no
interval and no aggregate. Each flagged block also gets a quarantine log entry.
The order in which status bytes are written is free.

Under the skip policy the job goes on after a flagged block. Under the abort
policy the results are exactly those of the candidates below the first flagged
block in block order, counting flags of the directory pass. Candidates above
it get ``ABORTED``. Blocks that are not candidates keep their directory-pass
status.

Results
-------

Intervals
~~~~~~~~~

An interval is a maximal sequence of matching samples that follow each other
in time order. It runs from its first sample's timestamp to its last sample's
timestamp plus that sample's step. Within a block, matching samples in
sequence always join. Two intervals in different blocks join when all of these
hold:

- the blocks are ``k`` and ``k + 1`` and both end with ``OK``;
- the first interval ends at the last sample of block ``k``;
- the second interval starts at the first sample of block ``k + 1``;
- the end time of the first interval is at or after the start time of the
  second.

A joined interval ends where its last part ends.

Intervals are written to the result ring in block order, and within a block
in time order, one 32-byte record each. A pattern job writes episode records
instead (see `Episodes`_). Block order is time order, except
that a block flagged ``ORDER`` still serves as the neighbour of the next one,
so time can step back across it, and that the last sample of a block can last
past the base of the next one.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - start time
   * - 0x08
     - 8
     - end time
   * - 0x10
     - 4
     - index of the block holding the first sample
   * - 0x14
     - 4
     - index of the block holding the last sample
   * - 0x18
     - 4
     - sample count
   * - 0x1C
     - 2
     - job ID
   * - 0x1E
     - 2
     - zero

The ring must hold a block's worst case plus the interval held open across
blocks, so a job needs ``RR_SIZE`` of at least 32,769. When the ring is full
the engine waits for software to advance ``RR_HEAD``, except during an abort.
``RR_TAIL`` moves only over records whose B responses have arrived,
including the responses of rewritten ring slots. Records
of a block that ends flagged are written into free ring space but never become
visible. The engine may write free ring space beyond ``RR_TAIL`` at any time.

Aggregate area
~~~~~~~~~~~~~~

At the end of every job that started (it passed descriptor validation and the
``RR_SIZE`` check), the engine writes
the aggregate area over the matching samples of every block that ended
``OK`` (in a pattern job, its hold samples):

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - matching sample count
   * - 0x08
     - 8
     - time in range, the sum of the steps of the matching samples modulo 2^64
   * - 0x10
     - 4
     - minimum value in the job's value order
   * - 0x14
     - 4
     - maximum value in the job's value order
   * - 0x18
     - 8
     - timestamp of the first matching sample
   * - 0x20
     - 4
     - value of the first matching sample
   * - 0x24
     - 4
     - value of the last matching sample
   * - 0x28
     - 8
     - timestamp of the last matching sample
   * - 0x30
     - 8
     - sum of the matching values as signed integers, zero for binary32 jobs
   * - 0x38
     - 4
     - bit 0 sum overflow, bit 1 at least one sample matched
   * - 0x3C
     - 4
     - zero
   * - 0x40
     - 32 per bucket
     - bucket array, ``bucket count`` entries

The first and last matching samples, and the earliest of several samples
that share the minimum or maximum key, are taken in block order and then in
time order within a block. Without a match every field but the flags is
zero. The sum overflow bit is set when the exact sum leaves the signed 64-bit
range. With the specification's limits of 65,536 blocks and 65,535 samples per
block the bit cannot be set. Samples of a linear segment count one by one like
any others, so a matching stretch of ``n`` consecutive samples of one segment
from value ``a`` to value ``b`` adds ``n * (a + b) / 2`` to the sum, which is
always an integer.

Bucket ``b`` covers the timestamps from ``origin + b * width`` to
``origin + (b + 1) * width - 1``. Both bounds are exact integers, so a bucket
whose end would pass 2^64 - 1 ends at 2^64 - 1 and the buckets after it are
empty. A matching sample belongs to the bucket of its own timestamp, and its
step counts in that bucket even when the next sample lies in a later one. A
matching sample before the origin, or at or after
``origin + bucket_count * width``, counts in the aggregates above and in no
bucket.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - matching sample count of the bucket
   * - 0x08
     - 8
     - time in range, the sum of the steps of the bucket's matching samples
       modulo 2^64
   * - 0x10
     - 4
     - minimum value in the job's value order
   * - 0x14
     - 4
     - maximum value in the job's value order
   * - 0x18
     - 8
     - zero

Like the aggregates above, a bucket covers only blocks that ended ``OK``. The
minimum and maximum follow the same value order and tie rule. A bucket without
a matching sample of such a block is written as zero in every field, whatever
an earlier job or a flagged block left behind. Bucket entries are written for
buckets 0 to ``bucket_count - 1`` only.

Quarantine log
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - job ID
   * - 0x02
     - 1
     - status code
   * - 0x03
     - 1
     - bit 0 set for a block of tag B in a join job, bits 7:1 zero
   * - 0x04
     - 4
     - block index
   * - 0x08
     - 4
     - byte offset of detection in the payload, zero for directory and
       candidate-pass codes
   * - 0x0C
     - 4
     - zero

When the log is full or disabled, the entry is dropped, ``QL_DROPS`` counts it
and ``QLOG_DROP`` sets. Entries are written in the order in which blocks get
their status, which is free, so which entries survive a full log is free as
well. The log never stalls the engine. ``QL_TAIL`` moves
only over entries whose B responses have arrived.

Completion entry
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - job ID
   * - 0x02
     - 1
     - completion code
   * - 0x03
     - 1
     - bit 0 phase, 1 on the first pass through the ring and inverted on each
       wrap, bit 1 join, a copy of the job descriptor's join flag (zero when
       the job descriptor read failed), bits 7:2 zero
   * - 0x04
     - 2
     - submission ring index
   * - 0x06
     - 2
     - zero
   * - 0x08
     - 4
     - block count
   * - 0x0C
     - 4
     - blocks ``OK``
   * - 0x10
     - 4
     - blocks ``PRUNED``
   * - 0x14
     - 4
     - blocks flagged
   * - 0x18
     - 4
     - blocks ``ABORTED``
   * - 0x1C
     - 4
     - result records written, episode records in a pattern job
   * - 0x20
     - 4
     - result records dropped during abort, episode records in a pattern job
   * - 0x24
     - 4
     - quarantine entries written
   * - 0x28
     - 8
     - payload bytes read
   * - 0x30
     - 8
     - directory and candidate-pass header bytes read
   * - 0x38
     - 4
     - windows written, zero in a job without the join flag
   * - 0x3C
     - 4
     - blocks of tag B flagged, zero in a job without the join flag

.. list-table::
   :header-rows: 1

   * - Code
     - Completion
   * - 0x00
     - ``OK``
   * - 0x01
     - ``DESCRIPTOR_ERROR``
   * - 0x02
     - ``CONFIG_ERROR``
   * - 0x03
     - ``ABORTED``, by a host abort
   * - 0x04
     - ``POLICY_ABORTED``, by the abort policy
   * - 0x05
     - ``WRITE_ERROR``
   * - 0x06
     - ``READ_ERROR``, on the descriptor
   * - 0x07
     - ``JOIN_OVERFLOW``, the window list did not fit in the join area
   * - 0x08
     - ``WINDOW_READ_ERROR``, the A phase stopped at a bad window of the list

The completion entry is written after every other write of the job has its B
response and once ``RR_TAIL`` and ``QL_TAIL`` cover every record and entry of
the job, and ``CQ_TAIL`` advances after the entry's own B response. When the
completion ring is full the engine waits for software to advance ``CQ_HEAD``.
Jobs run one at a time in submission order.

A write error on any job write ends the job as an abort would, with code
``WRITE_ERROR``. Otherwise a job in which a block was flagged under the
abort policy completes with ``POLICY_ABORTED``, even when a host abort arrived
as well. The join codes come next, as given in `Join completion`_. A write error on a completion entry sets
``CQ_WRITE_ERROR`` and halts the engine until reset, and neither ``CQ_TAIL``,
``JOBS_DONE`` nor ``COMPLETION`` advances for that entry. A job that ends
with ``READ_ERROR`` reports zero in every field that the failed descriptor
read should have given. A job that ends with ``DESCRIPTOR_ERROR`` or
``CONFIG_ERROR`` reports the block count as the descriptor gives it and zero
in every count. A result record whose write gets an error response is counted
as written like any other, and the job's ``WRITE_ERROR`` tells software not to
trust the job's results. A read outstanding
for more than ``4 * WATCHDOG`` cycles after its AR handshake sets ``MEM_TIMEOUT`` and halts the engine
until reset, because AXI gives a master no way to cancel a read. The running
job then never completes.

As-of join
----------

A join job answers when its own tag, A, met its predicate while a second tag,
B, as last recorded, met a predicate of its own (for example a discharge
temperature above its limit while the load was below half). The job sets the
join flag and points at a B descriptor. It runs in two phases through the same
pipeline. The B phase evaluates tag B and writes the times at which B's
predicate held as a list of windows into a join area in host memory. The A
phase then evaluates tag A and keeps only the samples that lie inside a
window. The join is decided per A sample, so every aggregate stays exact.

In this section a window is a time interval of that list, not the memory
window of a descriptor.

B descriptor
~~~~~~~~~~~~

The B descriptor is 256 bytes at a 256-byte aligned address. A field that
it shares with the job descriptor has the same meaning and the same rules,
applied to tag B.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 2
     - zero
   * - 0x02
     - 1
     - flags: bit 0 value type (0 binary32, 1 signed 32-bit integer), bit 1 NaN
       policy, bits 7:2 zero
   * - 0x03
     - 1
     - version, must be 1
   * - 0x04
     - 4
     - tag ID of B
   * - 0x08
     - 8
     - window base of B, 32-byte aligned
   * - 0x10
     - 8
     - window size of B in bytes
   * - 0x18
     - 8
     - directory address of B, 64-byte aligned
   * - 0x20
     - 4
     - block count of B, 1 to 65,536
   * - 0x24
     - 2
     - zero
   * - 0x26
     - 1
     - term count of B, 0 to 8
   * - 0x27
     - 1
     - product count of B, 1 to 8
   * - 0x28
     - 8
     - join area base, 32-byte aligned
   * - 0x30
     - 8
     - join area size in bytes
   * - 0x38
     - 8
     - status array address of B
   * - 0x40
     - 8
     - as-of limit in nanoseconds, all ones for none
   * - 0x48
     - 8
     - zero
   * - 0x50
     - 16
     - products of B, as in the job descriptor
   * - 0x60
     - 160
     - terms of B, as in the job descriptor

The B descriptor is invalid when one of its fields breaks a rule that the
job descriptor's list gives for the same field, or when any of these holds:

- bytes 0x00, 0x01, 0x24, 0x25 or 0x48 to 0x4F are not zero, or a flag bit
  from 2 to 7 is set;
- the join area base is not 32-byte aligned, the size is zero or not a
  multiple of 16, or base plus size is above 2^64.

The engine reads and validates the job descriptor, then reads the B
descriptor as one 8-beat read and validates it, before it reads anything
else. When the job descriptor fails, or its B descriptor address is zero or
not 256-byte aligned, the B descriptor is not read. A failed validation of
either descriptor completes the job with ``DESCRIPTOR_ERROR``, a read error on
the B descriptor completes it with ``READ_ERROR``, and neither writes a block
status for either tag. Such a completion entry carries the job ID and block
count of the job descriptor and zero in every count. The ``RR_SIZE`` check
follows both validations.

The error policy of the job descriptor applies in both phases. The result
ring, the buckets and the aggregate area belong to tag A alone.

As-of value
~~~~~~~~~~~

B's predicate holds at time ``t`` when a sample of tag B that holds at ``t``
satisfies it. Only samples of blocks that end ``OK`` hold. A sample holds
from its timestamp for one step. The samples of a block follow each other
without gaps, so only the last sample of a block needs a rule of its own. The
last sample of block ``k`` holds from its timestamp ``t`` until the earlier
of:

- ``t + step + limit``, held at 2^64 - 1, where ``limit`` is the as-of limit;
- the base timestamp of block ``k + 1``, when that base is trusted.

The base of block ``k + 1`` is trusted when block ``k + 1`` passed every
directory-pass check and its entry, re-read with block ``k`` in the candidate
pass, returned no read error and matched its header CRC. A trusted base then
lies above every sample of block ``k`` when that block ends ``OK``, but it may
come before ``t + step``,
and it still ends the hold there, because block ``k + 1``'s first sample is
B's latest from that base on. When block ``k`` is the last block, there is no
such base and the limit alone applies. When block ``k + 1`` exists but its
base is not trusted, the last sample holds for its own step, with no limit
added, even where that step reaches into the span of a later block. A limit
of all ones means no limit, which the saturation gives without a special
case.

Where no sample holds, B is absent and B's predicate is false. This is the
case before B's first sample, past the hold of a block's last sample, and in
the span of a B block that did not end ``OK`` (pruned blocks included)
wherever no sample of another block holds.

In a B archive whose blocks follow each other in time, at most one sample
holds at any time, and that sample is B's latest at or before ``t``. Samples
of two blocks that end ``OK`` can hold at the same time only where the blocks
overlap. This happens next to a block whose base is not trusted, when an
earlier block's samples hold into a later block's span, and when time steps
back across a block flagged ``ORDER``. Each of B's intervals, widened as
`Windows`_ states, then counts only from the end of the intervals of the
blocks before it in block order, which is what the window list gives. Where
a later block's intervals start inside or after those of the earlier block,
as they do where a last sample holds into the next block's span, B's
predicate holds wherever any of the samples that hold satisfies it. A later
block's matches that lie before the end of an earlier block's intervals, as
after an ``ORDER`` step-back, do not count.

For example, when block 7's last sample lies at 995 with step 10 and matches,
and block 8 has a trusted base of 1000 and a first sample that fails, the
window ends at 1000 whatever the limit. When block 8 is header-valid but
flagged ``LAYOUT`` instead, its base is not trusted, so the window ends at
1005 and A samples at 1000 to 1004 lie inside it.

Windows
~~~~~~~

The B phase forms B's intervals as any job does (see `Intervals`_). An
interval that ends at the last sample of its block takes the end of that
sample's hold instead. The join rule for blocks ``k`` and ``k + 1`` is then
applied to these ends, so an interval that ends at the last sample of block
``k`` joins one that starts at the first sample of block ``k + 1`` when both
blocks end ``OK`` and the hold reaches that sample. Every interval after joining is one window, which starts at
its first sample's timestamp and ends, exclusive, where the interval ends. A
window end is at most 2^64 - 1.

Time steps back only across a block flagged ``ORDER``. A block can reach
into a later block's span only when it has no next bound although a
header-valid block follows it, which happens when the nearest header-valid
block above it fails ``ORDER`` or when the entry that gives its next bound
returns a read error or fails its header CRC in the candidate pass. A block
whose following entry is bad is bounded by the next header-valid base, but
its next base is not trusted, so its last sample holds for its own step and
can still pass that base (a last sample at 1090 with step 10 and a bound of
1095 gives a window that ends at 1100, and a window of the next block that
starts at 1095 starts at 1100 instead).
Only in these two cases can a window start before the end of the window
written before it. The engine then moves the window's start to that end, and
drops the window when nothing remains. The list is therefore sorted by time,
its windows never overlap and none is empty. The windows hold exactly the
times at which B's predicate holds (see `As-of value`_), including those at
which samples of two blocks hold. Outside these two cases no two windows
abut either, because abutting intervals join.

A window is one 16-byte record.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - start time
   * - 0x08
     - 8
     - end time, exclusive

The list is a linear array from the join area base, window ``i`` at
``join base + 16 * i``, so the area holds at most ``size / 16`` windows.
Window writes use byte strobes and never leave the join area. During the B
phase the engine may write any part of the area, so the bytes after the final
list are undefined when the job ends. The join area must not overlap any
other structure that the job reads or writes.

In the A phase the engine reads the list and the windows of each block in
whole 32-byte beats from the join area base. When ``size / 16`` is odd, the
beat that holds the last window also holds the 16 bytes after the area. No
read passes the base plus the size rounded up to a multiple of 32, and the
host must keep those bytes readable.

Overflow
~~~~~~~~

The engine writes a window only once its interval can no longer grow, which
can be as late as the next B block. Let block ``k`` hold the window's last
sample. The window is written while block ``k`` is decoded when a later
sample of block ``k`` matches. Otherwise it is written while the first later
B block that is decoded and meets one of these conditions is decoded:

- it is not block ``k + 1``;
- it does not end ``OK``;
- one of its samples matches.

A block that got its status in the directory pass or the candidate pass is
not decoded and is passed over. When no such block follows, the window is
written at the end of the B phase. The block during whose decoding a window
is written is its writing block.

The windows are counted in the order in which they are written, and a window
that the clip drops does not count. A window of a block that ends flagged or
``ABORTED`` never counts, but a window of earlier blocks whose writing block
ends flagged or ``ABORTED`` does. When a window does not fit in the area, it
is not written, and the overflow becomes final when its writing block gets
its status, or at the end of the B phase when it has none. The engine then
ends the B phase as an abort would. Every B candidate after the writing block
gets ``ABORTED``, a candidate that failed the candidate pass included, the
job completes with ``JOIN_OVERFLOW`` and the A phase never runs. The list
holds ``size / 16`` windows, but never more than 2^32 - 1, the largest count
that the completion entry reports, so an area of 2^36 bytes or more holds
2^32 - 1 windows. The engine never waits for join area space, because nothing
frees it.

For example, with room for one window, B block 0 may hold two intervals, the
second ending at its last sample, and block 1 may follow at block 0's hold
end with a first sample that fails and a later one that matches. The first
window is written while block 0 is decoded. The second is written while block
1 is decoded, when block 1's matching sample closes it, so the overflow
becomes final when block 1 gets its status. Under the abort policy a block 1
flagged ``CRC_MISMATCH`` is its writing block all the same, and the job
completes with ``POLICY_ABORTED`` (see `Join completion`_).

Phases
~~~~~~

The B phase is an ordinary job on tag B under the B descriptor. It runs B's
directory pass, candidate pass and decoding, writes a status byte for every B
block into B's status array and a quarantine entry for every flagged B block,
with bit 0 of byte 0x03 set. It writes the window list in place of result
records and contributes nothing to the aggregates or buckets.

The A phase starts once every B block has its status and every write of the
B phase, status bytes, quarantine entries and windows alike, has its B
response, so the list in memory is complete. The A phase is an ordinary job
on tag A under the job descriptor, except in these points:

- A candidate that passed the candidate pass but whose decoding span holds no
  part of any window gets ``PRUNED``, and its payload is not read. Its decoding
  span runs from its base timestamp to just before its next bound for
  decoding (see `Candidate pass`_), or to 2^64 - 1 when it has none. A candidate that failed
  the candidate pass keeps that status. An empty list prunes every candidate.
- A sample matches when A's predicate holds for it and some window holds its
  timestamp (``start <= t < end``). Intervals, aggregates and buckets are
  formed over these samples as in any job. A matching sample keeps its whole
  step in its interval and in the time in range, even where the step passes
  the end of the window that holds it, and matching samples that follow each
  other join across a gap between windows.
- A block's windows are checked as it is decoded (see `Window checks`_).

For example, an integer block whose linear segment has the values 10 to 50
at timestamps 100 to 104 with step 1, a value term [0, 100] and a single
window [102, 200) has the matching samples 30, 40 and 50. They give one
interval from 102 to 105, a matching sample count of 3 and a sum of 120.

The aggregate area, the buckets and the completion entry follow the A phase
as in any job. When the A phase never runs, every A block gets ``ABORTED``,
no result record is written, and the aggregate area and buckets are written
as for a job without a match. The completion entry is written once every
write of both phases has its B response.

Window checks
~~~~~~~~~~~~~

The windows of an A block are those from the first that ends after its base
timestamp up to the last that starts before its next bound for decoding, or
to the end of the list when it has none. A decoded block uses its windows in
order up to and including the first that starts at or after the end of its
last sample, or all of them when none does. Its last sample is the last that
its payload gives before the first fault, and when it gives none the block's
base timestamp takes the place of that end. The block reads the windows it
uses again, and gets ``JOIN_WINDOWS`` at offset 0 when any of these holds:

- a window it uses ends at or before its start;
- a window it uses starts before the end of the window before it among
  those it uses;
- a beat that holds a window it uses returns a read error.

The windows of its range after those it uses are not checked, and the engine
may leave them unread. Which windows are checked, and so the block's status,
therefore depends on the data alone. A window fault counts as found at offset
0, ahead of every fault of the payload, so ``JOIN_WINDOWS`` takes the place
of any status that the payload gives, ``CRC_MISMATCH`` included. A cycle in
which the block's elements or windows wait for an issued read of its windows
is a wait cycle of that block, also after its lane has taken its next block
(see `Decode watchdog`_). A timeout keeps
``JOIN_WINDOWS`` only when the window fault was found first, as for any
fault. The engine checks the windows in list order as the block decodes, so
a timeout that comes before it has checked a bad window gives ``WATCHDOG``.
A list that the engine wrote itself always passes, so the check finds memory
faults and host writes into the join area.

Window list read errors
~~~~~~~~~~~~~~~~~~~~~~~

In the A phase the engine reads the list in order to find each candidate's
windows. A window that lies in a beat that returned a read error is bad. A
candidate is settled by the windows below the first bad window when any of
these holds:

- it failed the candidate pass;
- it has a next bound for decoding, and one of those windows starts at or
  after that bound;
- it has no next bound for decoding, and one of those windows ends after its
  base timestamp.

The candidates before the first unsettled candidate in block order are
processed as usual, and a settled candidate whose range reaches bad windows
is checked as `Window checks`_ states. Once they all have their status, the
A phase ends as an abort would, the unsettled candidate and every block
without a status get ``ABORTED``, and the job completes with
``WINDOW_READ_ERROR``. Where the job stops therefore depends on the data
alone. When every candidate is settled, the A phase does not stop and the
read error sets no code.

Abort and reset
~~~~~~~~~~~~~~~

The query phase of a join job runs from the end of both validations until
the last A block has its status, and a host abort that names the job's
submission ring index applies anywhere in it. In the B phase it ends the B
phase as described in `Abort`_, and the A phase never runs. Between the
phases (every B block has its status, the A phase has not started) it
keeps the A phase from running. In the A phase it acts as in any job. A
policy abort, a write error or a join overflow in the B phase ends the job
in the same way. A write error on a window write is always known before the
A phase starts, because the A phase waits for every window's B response.

A reset in either phase discards the join job like any other. Both status
arrays, the quarantine log, the join area and the result ring may then hold
any part of what the job had written.

Join completion
~~~~~~~~~~~~~~~

The block counts of the completion entry (0x08 to 0x18) and the result
record counts are those of tag A. The quarantine entry count covers both
tags, and so do the payload and header byte counts, which exclude every read
of the window list and the B descriptor. Windows written (0x38) is the length
of the list in the join area when the job ends, zero when the B phase did not
start. Blocks of tag B flagged (0x3C) counts B blocks that ended with a
status from 0x10 up.

The completion code is the first of these that applies:

.. list-table::
   :header-rows: 1

   * - Code
     - Condition
   * - ``WRITE_ERROR``
     - a write of either phase returned a write error
   * - ``POLICY_ABORTED``
     - a block of either tag was flagged under the abort policy
   * - ``JOIN_OVERFLOW``
     - the overflow became final before any host abort took effect
   * - ``WINDOW_READ_ERROR``
     - the A phase stopped at a bad window before any host abort took effect
   * - ``ABORTED``
     - a host abort took effect
   * - ``OK``
     - none of the above

An overflow found at the end of the B phase comes after a host abort that
took effect in the B phase, and before one that took effect between the
phases. A host abort that takes effect in the B phase ends the decoding head
block with ``ABORTED``, so that block's windows never count toward an
overflow.

Duration patterns
-----------------

A pattern job answers when a tag held a condition for at least a time ``T``
and then reached a second condition within a time ``U`` (for example a
reactor temperature above 410 degrees for at least ten minutes and back
below 380 within half an hour). The job sets the pattern flag and divides
its products into a hold predicate ``H`` and a recovery predicate ``R``. It
writes one episode record for every hold interval of at least ``T`` that is
followed by a recovery interval starting within ``U`` of its end, with no
hold interval between them. The directory pass,
the candidate pass, decoding, block statuses and the quarantine log are
those of an ordinary job.

Pattern extension
~~~~~~~~~~~~~~~~~

A pattern job cannot be a join job, so descriptor field 0x48 holds the
address of a 32-byte pattern extension, 64-byte aligned.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - ``T``, shortest hold in nanoseconds
   * - 0x08
     - 8
     - ``U``, longest wait for the recovery in nanoseconds, all ones for no
       limit
   * - 0x10
     - 1
     - recovery product mask, bit ``p`` for product ``p``
   * - 0x11
     - 15
     - zero

The extension is invalid when any of these holds:

- no bit of the recovery mask below the product count is set;
- every bit of the recovery mask below the product count is set;
- a bit of the recovery mask at or above the product count is set;
- a byte from 0x11 to 0x1F is not zero.

The engine reads and validates the job descriptor, then reads the extension
as one 32-byte read and validates it, before it reads anything else. When
the job descriptor fails, the extension is not read. A failed validation
completes the job with ``DESCRIPTOR_ERROR`` and a read error on the extension
completes it with ``READ_ERROR``. Neither writes a block status, and the
completion entry carries the job ID and block count of the job descriptor
and zero in every count. The ``RR_SIZE`` check follows both validations.
The payload and header byte counts of the completion entry leave out the
read of the extension.

Classes
~~~~~~~

``R`` is the OR of the products below the product count whose mask bit is
set, and ``H`` is the OR of the other products below the product count. Each
sample gets exactly one class:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - hold
     - ``H`` is true
   * - recovery
     - ``R`` is true and ``H`` is false
   * - none
     - both are false

``H`` takes precedence, so a sample for which both hold is a hold sample.

A hold interval is formed from the hold samples exactly as an interval is
formed from the matching samples of an ordinary job (see `Intervals`_), and
a recovery interval from the recovery samples. Within a block, samples of
one class in sequence always join, and a sample of another class ends the
interval. Two intervals of the same class in different blocks join only when
all the conditions of `Intervals`_ hold: the blocks are ``k`` and ``k + 1``
and both end ``OK``, the first interval ends at the last sample of block
``k``, the second starts at the first sample of block ``k + 1``, and the end
of the first is at or after the start of the second. A gap in time and a gap
in block order, such as a flagged or pruned block, therefore split the
interval.

Episodes
~~~~~~~~

Hold and recovery intervals are taken in the order in which an ordinary job
writes its intervals, block order and then time order within a block. A hold
interval ``[s, e)`` is long when ``e - s >= T``. The difference cannot wrap,
because ``e`` is above ``s``, so a short hold near 2^64 - 1 never passes.
The deadline of a long hold is ``e + U``, held at 2^64 - 1, so ``U`` of all
ones means no limit. The intervals are matched as follows:

- a long hold interval becomes the waiting hold and replaces any hold that
  was waiting;
- a hold interval that is not long cancels the waiting hold and does not
  wait itself;
- a recovery interval that starts at ``r`` ends the wait. It completes an
  episode with the waiting hold when ``r`` is at or below the deadline, and
  the waiting hold is dropped otherwise;
- a recovery interval with no waiting hold changes nothing;
- a hold that is still waiting when the job ends gives no episode.

An episode is therefore a long hold interval followed by a recovery
interval that starts by its deadline, with no hold interval of any length
between them, and only the first recovery interval after a hold can
complete it. A recovery interval can start before the end of the hold it
follows in two cases: the hold's last sample lasts past the base of the next
block (block 7 holds from 905 to its last sample at 995 with step 10, so
``e`` is 1005, and block 8 starts at its base 1000 with a recovery sample),
and time steps back across a block flagged ``ORDER``. The rules above apply
unchanged, and the episode then has ``r`` below ``e``. With ``T`` of 100 and
``U`` of 0, the first case gives the episode (905, 1005, 1000).

Each episode is one 32-byte result record, written in the order of the
recovery intervals that complete them. A pattern job writes no interval
records.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x00
     - 8
     - ``s``, start time of the hold interval
   * - 0x08
     - 8
     - ``e``, end time of the hold interval
   * - 0x10
     - 8
     - ``r``, start time of the recovery interval
   * - 0x18
     - 4
     - hold sample count
   * - 0x1C
     - 2
     - job ID
   * - 0x1E
     - 2
     - flags: bit 0 set in every episode record, bit 1 set when the hold
       interval was joined across a block edge, bits 15:2 zero

Bit 0 tells an episode record from an interval record, whose bytes 0x1E and
0x1F are zero.

Aggregates and zone maps
~~~~~~~~~~~~~~~~~~~~~~~~

The aggregate area and the buckets of a pattern job are taken over the hold
samples of the blocks that ended ``OK``. They equal those of an ordinary job
whose predicate is ``H`` only where both jobs give every block the same
status. Under the abort policy they can differ, because a block on which only
``R`` can hold is a candidate of the pattern job and can stop it with a flag,
where the ordinary job would prune that block. Recovery samples count nowhere
but in the episodes.

The zone map is evaluated on the job's whole predicate, the OR of every
product below the product count, as in an ordinary job. A block is therefore
pruned only when neither ``H`` nor ``R`` can hold on it, and a pruned block's
span holds neither class.

Flagged blocks and aborts
~~~~~~~~~~~~~~~~~~~~~~~~~

The samples of a block that does not end ``OK`` are absent, as in every job.
They split hold and recovery intervals and are never recovery samples. A
hold that waits before such a block keeps waiting across it, and the first
recovery interval of a later block completes it when it starts by the
deadline. Records that the block's own samples would have given never become
visible, including an episode that a recovery inside the block would have
completed.

At the end of every job the open interval is closed as the last interval of
the job, and it can complete an episode. A job that ends in an abort (host
abort, abort policy or write error) has the episodes of the blocks that
ended ``OK`` alone, as though its samples ended with the last of them. A
hold that is waiting at that point gives no episode. Episode records that
cannot be written during an abort are dropped and counted as any result
record is.

The query phase of a pattern job starts when the extension has passed its
checks. A host abort written before then, while the extension is read or
checked, is ignored as any abort outside the query phase is.

Examples
~~~~~~~~

The examples use an integer job with one value term per product. Product 0
matches values from 410 up and product 1 values up to 379, the recovery
mask is 0x02, so ``H`` is product 0 and ``R`` product 1. The step is 10.

A block with base 1000 holds a run of 30 samples of 420 (1000 to 1290), a
run of 2 samples of 400 (1300 and 1310) and a run of 5 samples of 370 (1320
to 1360). It gives the hold interval [1000, 1300) of 30 samples, so
``e - s`` is 300, and a recovery interval that starts at 1320.

.. list-table::
   :header-rows: 1

   * - ``T``
     - ``U``
     - Result
   * - 300
     - 20
     - one episode, ``s`` 1000, ``e`` 1300, ``r`` 1320, 30 samples, flags
       0x0001
   * - 301
     - 20
     - none, the hold is 1 ns short
   * - 300
     - 19
     - none, the recovery starts 1 ns after the deadline
   * - 300
     - 0
     - none. Without the two samples of 400 the recovery starts at 1300 and
       ``U`` of 0 gives the episode 1000, 1300, 1300

Block 7 ends with six hold samples from 940 to 990, so its hold interval
ends at 1000 at its last sample. Block 8 has base 1100 and starts with six
hold samples from 1100 to 1150 followed by recovery samples. With ``T`` of
100 and ``U`` of 0 the two holds of 60 do not join, because 1000 lies before 1100, and no
episode is written. With a base of 1000 for block 8 they join into
[940, 1060) of 12 samples, and the recovery at 1060 completes the episode
940, 1060, 1060 with flags 0x0003.

With ``T`` of 200, a hold of 99 samples of step 1 from 2^64 - 100 ends at
2^64 - 1. Its ``e - s`` of 99 is below ``T``, so it cancels any waiting hold
and completes no episode, although ``s + T`` held at 2^64 - 1 would equal
``e``.

When block 4 ends with a long hold, block 5 fails its CRC and block 6 starts
with recovery samples by the deadline, the recovery in block 6 completes the
episode, whatever block 5 held.
