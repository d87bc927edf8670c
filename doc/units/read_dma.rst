Read DMA
========

``mcs_rd_dma`` issues every AXI4 read of the engine. It serves four header
clients and a payload port per lane, keeps 16 read slots of one burst each,
and reassembles read data that returns out of order and interleaved by ID in
a 16 KiB buffer. Header data leaves on one ``rd_data`` port per client and
payload data on the single ``drain`` stream, so neither output has a ready.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mcs_rd_dma``
     - header command registers and region checks, lane credits, issue
       arbiter, slot allocation, AR queue, byte counters
   * - ``mcs_rd_split``
     - per lane, a payload command queue of ``Cfg.lane_blocks - 1`` entries
       (three), the payload number and the split into bursts
   * - ``mcs_rd_reasm``
     - slot table, reassembly buffer, destination queues and heads, beat
       reader, output registers, memory waits, read timeout
   * - ``mcs_rd_window``
     - per lane, the window command queue and the split into window bursts
       for a join job's A phase
   * - ``mcs_rd_skip``
     - per lane, the skipped payload positions and the position of the oldest
       payload whose last beat has not been granted
   * - ``mcs_rd_arb``
     - round-robin arbiter, used for issue and for the reader

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cmd_valid_i``, ``cmd_i``, ``cmd_ready_o``
     - in, in, out
     - header commands, index 0 descriptor, 1 directory, 2 candidate, 3
       window list
   * - ``cmd_second_i``
     - in
     - the descriptor command is the B descriptor of a validated join job
       or the extension of a validated pattern job
   * - ``data_valid_o``, ``data_o``
     - out
     - header data in command order per client, at most one beat per cycle
   * - ``pay_valid_i``, ``pay_i``, ``pay_ready_o``
     - in, in, out
     - one ``payload_cmd_t`` per block and lane
   * - ``line_free_i``
     - in
     - one pulse per input FIFO line a lane has consumed
   * - ``skip_valid_i``, ``skip_i``
     - in
     - per lane, a payload skip with the payload's position, taken in the
       cycle it is presented
   * - ``mem_wait_o``
     - out
     - per lane, the oldest beat not yet granted waits for an issued read
   * - ``drain_valid_o``, ``drain_o``
     - out
     - payload beats, one per cycle over all lanes, in issue order per lane
   * - ``ar_*``, ``r_*``
     - out, in
     - AXI4 read channels; ``r_ready_o`` is high in every cycle after reset
   * - ``idle_o``
     - out
     - no slot outstanding and nothing queued or draining
   * - ``mem_timeout_o``
     - out
     - sticky until reset, a slot outstanding for more than
       ``4 * watchdog_limit`` cycles after its AR handshake
   * - ``payload_bytes_o``, ``header_bytes_o``
     - out
     - bytes read in the current job for payloads and for clients 1 and 2

Issue
-----

A header command is taken into a one-entry register per client, where its
region check is made. Client 0 must lie inside the submission ring (16 KiB
from ``sq_base``), except for a B descriptor or a pattern extension marked
by ``cmd_second_i``, which lies wherever its validated job descriptor
points. The extension is a one-beat command at a 64-byte aligned address,
so it never crosses a 1 KiB boundary. Clients 1 and 2
must lie inside the job window and client 3 inside the join area. A command
has 1 to 32 beats, is 32-byte aligned and never crosses a 1 KiB boundary,
which an assertion checks.

The window end is registered at ``job_start_i`` as four 16-bit chunk sums of
``window_base`` and ``window_size``, each with and without a carry in. The
carries select among them after the register, so the end is exact from the
cycle after ``job_start_i`` and no 64-bit sum follows the job register.

A payload command enters the lane's queue of ``Cfg.lane_blocks - 1`` entries.
With the payload being split, the splitter holds one command for each block
the lane can hold, so its payload port takes every command the dispatcher
offers within the lane's credits. A command it refused would hold the
dispatcher's single offer stage, and with it every other lane, until the
lane's first payload had drained far enough to free line credit for its last
burst. On a ``throughput`` archive of 100 blocks (seed 1, ``+blocks=100``) four
blocks per lane gave 8.04 GB/s with two entries and 8.44 GB/s with three,
counted with the header bytes of both passes. When
the splitter is
empty it takes the head, computes ``ceil(length / 32)`` beats and the first
burst, which ends at the next 1 KiB boundary or at the end of the payload,
and offers it in the following cycle. Later bursts start on 1 KiB boundaries
and carry up to 32 beats. The scanner's ``WINDOW`` check keeps every payload
inside the job window, so the splitter does not check the window, and an
assertion fails on a payload that leaves it.

The issue arbiter grants at most one requester per cycle, round-robin over the
three clients and the lanes. A requester is eligible when its destination
queue has room and, unless it is answered without a read, when a slot is free
and the AR queue has room. A lane is also eligible only when its credit covers
the whole burst. The credit of a lane starts at ``Cfg.lane_fifo_lines`` at
``job_start_i``, loses the burst's beats at grant and gains one per
``line_free_i`` pulse. The lowest free slot is taken and its number is the
``ARID``. The AR goes through a two-entry queue, so ``ar_ready_i`` never
reaches the arbiter.

Reassembly
----------

``r_ready_o`` stays high, and every R beat is registered before it is written.
The slot table holds, per slot, the burst length, the count of beats received,
and busy, done, AR handshake and released bits. A beat is written to the buffer at
``slot * 32 + count`` together with a one-bit error mark (``RRESP`` bit 1,
SLVERR or DECERR), and the slot is done when the count reaches the burst
length. The buffer is ``mcs_ram_1r1w`` of 512 words of 256 bits, and the error
marks are a second ``mcs_ram_1r1w`` of 512 bits.

Every grant also pushes an entry (slot, beats, first, last, and whether the
burst is read at all) into the queue of its destination. Each header client
has a queue of 16 entries and each lane one of 8, so issue order per
destination is kept whatever order the slots complete in.

Each destination moves the entry at the front of its queue into a head
register, which holds the entry, a cursor (the index of the next beat), a
final bit and a ready bit. The ready bit says that the cursor's beat is in
the buffer, or that the entry needs no read. It is computed one cycle ahead
from the slot's beat count, the beat being written in that cycle and the
reader's grant, so the reader starts from registers and a destination can
still be granted in every cycle. The reader grants one ready destination per
cycle, round-robin, and advances its cursor. After the last beat of a burst
the next entry is loaded in the same edge, and the finished burst's slot is
freed one cycle later. A burst therefore drains while it still arrives, and beats of
different lanes and clients can alternate from cycle to cycle, while each
destination keeps its own order. An entry that reaches an empty head register
takes one cycle more than one that follows a granted entry. A beat becomes
ready in the cycle after it is counted, and the buffer never reads a word in
the cycle it is written, which an assertion checks.

The returning beat's slot is decoded to one-hot when the R beat is captured,
and each slot keeps a flag that its next write is its last, so no adder or
wide multiplexer lies between the capture register and the slot table. The
slot table counts the beat in the cycle after capture, and the buffer and
error marks are written one cycle later still from a write register, so the
slot multiplexer that forms the address does not drive the write decoder. The
reader reads a beat two cycles after its count at the earliest, after the
write.

The read address is registered before it reaches the buffer and the error
marks, because the marks are held in registers and their read multiplexer
does not fit in the cycle of the grant. The buffer answers one cycle later,
and the beat is registered once more before it leaves, so data appears three
cycles after the grant. Header
beats carry their own error mark. Payload beats carry ``read_error`` from the
first marked beat of a burst to its last beat, kept per destination, with
``first`` on the first beat of the payload and ``last`` on its final beat.

Region violations
-----------------

A header command outside its region is not read. Its entry returns the
command's beats with ``error`` set and zero data, and passes through the same
destination queue as real bursts, so it keeps its place in the order.

Abort
-----

While ``abort_i`` is high, no payload burst is granted, the payload queues and
splitters are flushed, and new payload commands are accepted and dropped.
Reads already issued are received and read out of the buffer as usual, but
``drain_valid_o`` stays low from the cycle after ``abort_i`` rises, so their
slots are freed without any further beat reaching a lane. Header commands of clients 1 and 2 are still accepted and
answered with error beats without a read, so a scanner that has a command
pending can finish. Client 0 is served normally, because ``abort`` stays high
until the next ``job_start`` and the next descriptor is fetched in that time.

Payload skips
-------------

Each splitter numbers the payload commands of its lane modulo 16
(``PayloadPosWidth`` bits) from ``job_start_i``, and every burst and
destination queue entry carries the number as its position. ``mcs_rd_skip``
keeps, per lane, a skipped bit for each position and the position of the
oldest payload whose last beat has not been granted by the reader. It advances
that position when the reader grants a payload's last beat. A lane holds at
most ``Cfg.lane_blocks`` blocks, four in the product, so the window of
``Cfg.lane_blocks + 1`` positions from there on, five, holds every payload not
yet drained. A skip names the lane's decoding block, so a skip for a drained
payload lies at most four positions before the oldest undrained one, outside
the window. An elaboration check keeps the window and those four positions
within the 16. A skip for a position in the window sets the position's skipped
bit, and a skip for any other is ignored. The bit
clears when the payload's last beat is granted. A last beat granted in the
skip's own cycle clears the bit in the same edge, so that skip is ignored.

The skipped bits are registers, so a skip acts on grants from the cycle
after it is presented. The reader looks the head's position up in the
skipped bits when it grants, and turns a granted beat of a skipped payload
into a filler. The request for fillers of a head whose beat has not arrived
is a register of its own, set one cycle after the skipped bit, so the lookup
does not lie before the reader's arbiter.

.. list-table::
   :header-rows: 1

   * - Where the payload's beats are
     - What happens to them
   * - burst not yet granted at issue
     - granted without a slot or a read, but with its lane credit, and queued
       as an entry that needs no read
   * - entry in the destination queue or head, slot issued
     - every beat not yet granted leaves as a filler, and the head asks the
       reader for fillers without waiting for its slot
   * - granted by the reader before the skip took effect
     - leaves as read

A filler has ``filler`` set, zero data and no ``read_error``, and ``first``
and ``last`` as the real beat would have had. When the reader grants the final
filler of an entry whose slot was issued, it releases the slot instead of
freeing it. A released slot stays busy, takes its remaining beats into the
buffer without reading them, and is freed once its last beat has arrived, so
every slot is freed exactly once. Assertions check that fillers come only
from skipped payloads, that no buffer read is made for a skipped payload,
that a released slot is never read or freed by the reader, and that each
lane's payloads drain with exactly one ``first`` and one ``last``.

Memory waits
------------

``mem_wait_o`` is a register per lane. It is high when the lane's head entry
(or, while the head is empty, the entry at the front of its queue) needs a
read, is not skipped, its slot's AR handshake is done, and the beat at its
cursor has not yet been written. Beats that have arrived but wait for the
reader, and bursts not yet issued, do not count.

Read timeout
------------

Each slot counts the cycles from its AR handshake until its last beat
arrives. When a count exceeds ``4 * watchdog_limit`` (0 disables it),
``mem_timeout_o`` rises two cycles later and stays high until reset, because
the read cannot be cancelled. A slot released by a skip keeps counting.

The counts run while the limit is 0, but a slot is marked late only under a
nonzero limit. A new limit therefore applies at once to the reads in flight
by their age, and a limit written back after 0 times out only the reads
that are already older than four times that limit.

Join window reads
-----------------

In the A phase of a join job the unit also serves the window list on client
3 and fetches each block's windows through a window port per lane, with
their own queues and credit. Both are checked against the join area, and
window beats leave on ``drain`` with ``window`` set. The join chapter
describes them in its section Window fetch. In a plain job and in the B
phase neither requests, and every read is issued and drained in the same
cycles as without them. The byte counts restart at every ``job_start`` and
count neither list nor window reads.

Verification
------------

The unit testbench (``dv/unit/rd_dma``) drives the read DMA with a C++ harness.
Its AXI memory, shared with the write DMA's harness, returns each 8-byte word
as a hash of its address, accepts AR with random backpressure, delays every
burst by 1 to 200 cycles and interleaves R beats of all ready bursts at
random. It can hold chosen bursts after a number of beats until released, and
never answer a chosen burst. Chosen beat addresses return SLVERR or DECERR,
most of them inside a burst. The expected beats, errors and byte counts are
computed by the harness from the address hash and the rules above, and the
lanes are modelled with their 128-line FIFO.

The harness models skips from the rules alone. A skip of position ``p`` in
cycle ``t`` refers to the payload numbered from the count of the lane's
payloads whose last beat left the drain by cycle ``t + 2`` (granted before
cycle ``t``), when ``p`` lies within five positions of that count, unless
that payload's last beat is granted in cycle ``t`` itself. That payload's
beats leaving from cycle ``t + 4`` must be fillers, and every other beat must
be real. With AR always ready, no burst of the payload may be read from cycle
``t + 2``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - random jobs
     - data, order, ``last``, ``first`` and error marking of every beat per
       client and lane, header region violations at both ends, no read outside the
       regions, ``ARID`` never reused while outstanding, no 1 KiB crossing,
       lane FIFO never overrun, byte counters
   * - throughput
     - 4 KiB payloads on all lanes, fixed 200-cycle latency, drain rate
       against 27.8 bytes per cycle
   * - abort
     - abort with 16 reads in flight: no payload beat after abort, only the
       descriptor read issued, header reads answered with errors, idle
       reached, the next job runs clean
   * - reset
     - reset in mid-traffic with memory reset, then a full random job
   * - random skips
     - six jobs with at most four payloads per lane, and skips at random of
       the lane's oldest payload, of a later one it holds, or of one of the
       four drained before it: every beat real or filler as modelled, no read
       of a skipped burst, byte counters, idle
   * - skip in mid-burst
     - a payload held by memory after 10 beats: ``mem_wait_o`` of that lane
       only, then a skip gives 54 fillers, the lane's next payload drains, the
       held slots stay busy until memory answers, then idle
   * - skip of unissued bursts
     - a 16 KiB payload with credit for four bursts, all held: after the
       skip no further read is issued and all 512 beats are fillers
   * - skip of a drained payload
     - ignored, the next payloads of the lane read normally
   * - abort while fillers drain
     - abort after 150 fillers of a held payload: no beat after abort, not
       idle while the held reads are outstanding, idle once they return, the
       next job runs clean
   * - late beats
     - the beats of a skipped payload arrive after the lane's next payload
       has drained, and none of them leaves
   * - skip with four payloads held
     - after 14 drained payloads a lane holds four more (positions 14, 15, 0
       and 1) that memory holds: skips of the fourth and of the fifth
       position are taken, the fifth before its payload arrives, which then
       drains as fillers without a read; skips of the sixth position and of
       the payloads one and four before the oldest are ignored
   * - payloads of every block
     - a lane that frees no line is given four payloads of 8 KiB: the first
       waits for line credit in the splitter after 128 beats, and all four
       commands are taken
   * - limit rewritten
     - with a fixed 300-cycle latency and at least seven reads in flight, a
       limit of 0x100000 written to 0 and back, and a limit of 0 before the
       job written to 0x100000, raise no ``mem_timeout_o`` and the job
       completes. A dropped read 240 cycles old raises ``mem_timeout_o``
       within 10 cycles of the limit falling to 20, from 0x100000 and from 0.
   * - read timeout
     - a dropped read raises ``mem_timeout_o`` more than 1,200 and at most
       1,210 cycles after its AR handshake with a limit of 300, and only
       reset clears it

.. list-table::
   :header-rows: 1

   * - Throughput run
     - Drain rate, seeds 1 to 7
   * - memory returns the oldest ready burst first
     - 0.992 beats per cycle (31.7 bytes)
   * - memory interleaves beats of all ready bursts at random
     - 0.976 to 0.981 beats per cycle (31.2 to 31.4 bytes)

Both runs must reach 27.8 bytes per cycle. The rate counts from the first
payload command to the last drained beat, so it includes one memory latency.
