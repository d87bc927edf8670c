Write DMA
=========

``mcs_wr_dma`` issues every AXI4 write of the engine as one 32-byte beat with
``AWID`` 0, ``AWLEN`` 0, ``AWSIZE`` 5, INCR and byte strobes. It serves the
result port and write clients 1 to 5, checks every write against the
structure it belongs to, keeps the result ring pointers and returns one
acknowledgement per write to the client that sent it.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mcs_wr_dma``
     - client registers and structure checks, arbiter, AW and W queues,
       response tracking, acknowledgements and ``write_error``
   * - ``mcs_wr_ring``
     - result ring pointers, free space, record queue, counters and the
       visible tail

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``res_valid_i``, ``res_i``, ``res_ready_o``
     - in, in, out
     - result records from the merge
   * - ``res_commit_i``, ``res_rewind_i``
     - in
     - commit or rewind of every record taken in earlier cycles
   * - ``wr_valid_i``, ``wr_cmd_i``, ``wr_ready_o``
     - in, in, out
     - clients 1 status, 2 quarantine, 3 aggregate, 4 completion, 5 window
   * - ``ack_valid_o``, ``ack_error_o``
     - out
     - one pulse per write, index 0 for the result port
   * - ``aw_*``, ``w_*``, ``b_*``
     - out, out, in
     - AXI4 write channels
   * - ``result_tail_o``
     - out
     - ``RR_TAIL``
   * - ``records_written_o``, ``records_dropped_o``
     - out
     - committed and dropped records of the current job
   * - ``write_error_o``
     - out
     - sticky from an error acknowledgement on clients 0 to 3 and 5 until
       ``job_start_i``
   * - ``idle_o``
     - out
     - nothing queued or outstanding and ``RR_TAIL`` caught up

Structures
----------

A client command is taken into a one-entry register per client, where its
check is made. The lowest and the highest strobed byte of the beat must lie
inside the client's structure. A beat without strobes is checked as a whole
line. Result records are checked by index, since a record at index ``i`` lies
inside the ring when ``i`` is below ``RR_SIZE``.

.. list-table::
   :header-rows: 1

   * - Client
     - Structure
   * - 0 result
     - ``result_base`` to ``result_base + 32 * result_size``
   * - 1 status
     - ``status_addr`` to ``status_addr + block_count``
   * - 2 quarantine
     - ``qlog_base`` to ``qlog_base + 16 * qlog_size``
   * - 3 aggregate
     - ``aggregate_addr`` to ``aggregate_addr + 64 + 32 * bucket_count``
   * - 4 completion
     - ``cq_base`` to ``cq_base + 4096``
   * - 5 window
     - ``join_base`` to ``join_base + join_size``

The bounds are recomputed into registers every cycle from ``cfg_i`` and
``job_i``, which are stable while a job runs. Every size but the join area's
fits in 32 bits, so the lower half of an end is a 32-bit sum and the upper
half is the base's upper half or that plus one, chosen by the lower carry. An
assertion at elaboration checks that the sizes fit. The join area may be
larger, and its end is a full 65-bit sum formed over two cycles, the lower
half with its carry first. It is therefore valid from the second cycle after
``job_start``, long before the first window write.

Issue and responses
-------------------

A round-robin arbiter over the six sources grants one write per cycle. A
source is eligible when the tracking queue has room and, for a write that
passed its check, when both the AW and the W queue have room. The two queues
hold two entries each and are emptied independently, so AW and W may be
accepted in any order and ``aw_ready_i`` and ``w_ready_i`` never reach the
arbiter. With no other source active the result port is granted in every
cycle.

Every grant pushes the client number into a tracking queue of
``Cfg.write_outstanding`` entries, which bounds the writes outstanding. A
write that failed its check is never issued, but it is pushed too, with a
mark. When the mark reaches the head it is popped without a B response and
acknowledged with an error, so every client sees its acknowledgements in the
order of its commands. A B response pops a head without the mark, and
``b_ready_o`` is high only then. An acknowledgement carries an error for the
mark or for SLVERR and DECERR, and such an error on any client but the
completion client sets ``write_error_o``.

Result ring
-----------

``mcs_wr_ring`` holds the speculative and the committed tail as 25-bit ring
pointers and places each record at ``result_base + 32 * index`` of the
speculative tail, which then advances and wraps at ``result_size`` with a
phase flip. ``res_commit_i`` moves the committed tail to the speculative tail
and adds the records since the last commit or rewind to
``records_written_o``. ``res_rewind_i`` moves the speculative tail back.
Pointers are kept across jobs and cleared only by reset. The counters clear
at ``job_start_i``.

The free space against ``result_head`` is computed from registered pointers
and is one cycle old. A record is taken when two places are free, or one
place when no record was taken in the previous cycle, so the ring is never
overfilled. In the cycle after a rewind the estimate is stale and no record
is taken. A record is taken into a two-entry queue in front of the arbiter,
which lets the port take one record per cycle.

When the ring is full, a record waits, except while ``abort_i`` is high,
when it is taken, dropped and counted in ``records_dropped_o``.

In the B phase of a join (``job_i.join_phase_b``) the merge's intervals go
to the window writer, and the ring ignores ``res_valid_i``, ``res_commit_i``
and ``res_rewind_i``. Its pointers and counters stay as they were, and
``res_ready_o`` must not be used by the merge in that phase.

Visible tail
------------

``result_tail_o`` moves to a committed tail only once every result write
taken before that commit has its acknowledgement. Result writes and their
acknowledgements are counted, and a commit records the write count at that
moment and its tail. Two such entries are kept. A newer commit that comes
while both are in use replaces the younger entry, which only delays the
visible tail until the newer commit's writes have their responses. A write
that failed its check counts as acknowledged.

Verification
------------

A second test in ``dv/unit/rd_dma`` drives the write DMA from a C++ harness
with random AW and W backpressure, B responses in order after 1 to 40 cycles,
and SLVERR or DECERR on chosen writes. Its AXI slave, the port access helpers
and the error hash come from the bus models that the read DMA's harness
also uses (``axi_model.h``). A tag in each beat identifies its
source. The harness keeps its own ring pointers and a software consumer that
advances ``RR_HEAD`` up to ``RR_TAIL``. Client commands start in the second
cycle after ``job_start``, when the join area's end is valid.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - random jobs
     - AW and W fields, every issued write inside its structure, write order
       and address per source, no result write over unconsumed records,
       acknowledgement order and error per source, ``write_error_o``, at most
       256 writes outstanding, ``RR_TAIL`` moving only to commits whose writes
       have responses, record counters, idle
   * - result rate
     - 4,000 records in 4,000 cycles with free AW and W channels
   * - abort
     - a full ring under abort drops and counts records instead of waiting
   * - phase B
     - window client writes in join areas across the lower half of the
       address and beyond 2^32 bytes, with records, commits and rewinds on
       the result port that leave the ring, its counters and ``RR_TAIL``
       untouched
   * - reset
     - reset in mid-traffic clears the ring pointers, then traffic resumes
