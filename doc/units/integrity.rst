Integrity checker
=================

``mcs_integrity`` sits on the drain stream between the read DMA and the
lanes. It passes every payload beat to its lane with the number of payload
bytes in it, runs the block CRC of every lane, and gives each lane one verdict
per block. It never stalls the drain.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``drain_valid_i``, ``drain_i``
     - in
     - drain beats, one per cycle at most across all lanes
   * - ``block_valid_i``, ``block_i``, ``block_ready_o``
     - in, in, out
     - block information per lane, in dispatch order
   * - ``beat_valid_o``, ``beat_o``
     - out
     - beats to the lanes
   * - ``verdict_valid_o``, ``verdict_ok_o``
     - out
     - one verdict per block and lane, ``verdict_ok_o`` high when the CRC matches

Operation
---------

Each lane has a queue of block information with one entry for each of the
lane's credits, ``Cfg.lane_blocks`` (four), so a lane whose payload is held by
memory never
keeps the dispatcher from offering blocks to other lanes. An entry keeps the
low five bits of the payload length, ``header_state`` and ``block_crc``. The
entry at the head of a lane belongs to the block whose beats arrive next on
that lane. It is removed with the block's last beat.

A beat reaches its lane one cycle after it arrives. Its byte count is 32, or
on the last beat the payload length modulo 32, where 0 stands for 32. The
error flags, ``filler``, ``first`` and ``last`` are passed as received.
``beat_o`` carries the same beat on every lane and ``beat_valid_o`` selects
one. Filler beats of a skipped payload are treated like any other beat, and
their zero data enters the CRC. The verdict of a skipped block is therefore
meaningless, and the lane drops it.

All lanes share one CRC engine with one state per lane. A block's first beat
loads the state from ``header_state``, so the CRC covers the header and then
exactly payload-length bytes. The verdict compares the inverted final state
with ``block_crc``. The CRC engine takes the registered beat, so the verdict
appears six cycles after the last beat arrives, five cycles after the lane has
seen that beat, and verdicts of one lane keep block order.

While ``abort_i`` is high, and at ``job_start_i``, the block queues are
emptied and no beat or verdict is sent.

CRC engine
----------

``mcs_crc32c`` computes CRC-32C (polynomial 0x82F63B78 in reflected form) over
32 bytes per cycle. It keeps the raw register without the final inversion, and
the caller gives the seed. ``Contexts`` states are held, selected per beat,
and a ``tag_t`` value travels with each beat to the result. A result is given
for last beats only.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - align
     - a short last beat of b bytes is shifted up by 32 - b bytes
   * - data term
     - the 32 x 256 data matrix gives the beat's contribution from a zero state
   * - state loop
     - the state of the context, or the seed on a first beat, passes the 32 x 32 matrix for 32 bytes and is added to the data term
   * - last beat, two stages
     - the state before the last beat is advanced by b bytes in steps of 32, 16, 8, 4, 2 and 1, then added to the data term

Shifting a short beat to the top works because zero bytes ahead of the data
leave a zero state unchanged, so the data term of the shifted beat is that of
the b bytes alone. The state loop is the only feedback path, and a context can
take a beat in every cycle. The matrices are constants computed at
elaboration by bit-serial functions in the module. The result appears five
cycles after the last beat. A beat shorter than 32 bytes must be a last beat,
which an assertion checks.

Verification
------------

The unit testbench in ``dv/unit/integrity`` gives each of the eight lanes 60
blocks of random data and length, with up to four blocks of information
queued per lane, and drains their beats in random lane order with idle
cycles. A third of the blocks carry a wrong ``block_crc``. One block in five
is skipped from a random beat on and drains zero filler beats from there. Read
errors are set on random beats. Half of the idle cycles carry a window beat
with random lane, data and flags, which the checker must pass over. The
testbench checks every beat at its lane
(data, byte count, ``first``, ``last``, read error and filler) and every
verdict against a CRC-32C of the bytes as drained, computed with the
reference model's function. It also checks that a lane holding fewer than
four blocks of information always has room for the next. With seed 1
(``make unit-integrity``) it sees 103 skipped blocks, 15,733 filler beats
and 19,332 window beats, and a lane holds four blocks of information in
1,066,598 lane cycles.

The unit testbench in ``dv/unit/crc32c`` compares every result with a
bit-serial CRC-32C written in the testbench itself. It checks the standard
value 0xE3069283 for the ASCII string ``123456789``, every short last beat of
one to three beats, random lengths of 1 to 2,048 bytes back to back without
idle cycles, random seeds for state loading, four contexts interleaved with
idle cycles, and a reset in mid-message. A watchdog fails the test when
results stop.
