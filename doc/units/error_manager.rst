Error manager
=============

``mcs_err_mgr`` turns block status events into status array writes and
quarantine log entries, counts the outcomes of every job for its completion
entry, decides aborts and the completion code, and tells the front end when
the query phase is over. It also holds one ``mcs_watchdog`` per lane. The
quarantine log pointers and write queue are in ``mcs_qlog``.

.. list-table::
   :header-rows: 1

   * - Port group
     - Function
   * - ``scan_status_*``, ``commit_status_*``
     - status events from the scanner and the reorder unit, valid and ready
   * - ``status_*``
     - strobed status array writes on write client 1
   * - ``qlog_*``
     - quarantine entries on write client 2, their acknowledgements, the
       visible tail and the drop count
   * - ``blocks_*_o``, ``qlog_written_o``
     - per-job counts for the completion entry
   * - ``host_abort_i``, ``policy_abort_i``, ``write_error_i``,
       ``join_overflow_i``, ``window_error_i``, ``abort_o``, ``query_code_o``
     - abort decision and completion code
   * - ``scan_done_i``, ``*_idle_i``, ``query_done_o``, ``finish_i``,
       ``finish_done_o``
     - end of the query phase and of the job, ``walk_idle_i`` from the join
       walk
   * - ``walk_stopped_i``
     - the join walk holds the candidate it stopped at after a window list
       read error, and every candidate before it has left the walk
   * - ``lane_busy_i``, ``lane_starved_i``, ``lane_mem_wait_i``
     - per lane: a block is held, the decoding block needs a payload beat the
       lane does not hold, and the read DMA waits for that beat on an issued
       read
   * - ``lane_window_wait_i``, ``lane_window_number_i``
     - per lane: the window splitter waits for a window on an issued read,
       and the number modulo 16 of the block whose window it awaits
   * - ``lane_block_start_i``, ``lane_block_number_i``
     - per lane: a block becomes the decoding block, and its number modulo 16
   * - ``lane_timeout_o``, ``lane_timeout_number_o``
     - per lane: timeout pulse and the number of the block it counted for

Status path
-----------

Each source feeds a two-entry ``mcs_fifo``, so ``scan_status_ready_o`` and
``commit_status_ready_o`` depend only on the queue levels. One event per
cycle is taken from the queue heads, alternating between the two sources
when both have one, starting with the scanner after reset. The event is registered, then its byte address
``status_addr + index`` is computed and registered with it. The per-job
counts follow one cycle later.

The gather stage holds one 32-byte line with its strobes. An event whose
byte falls in the held line sets that byte and its strobe. An event for
another line moves the held line to the output register and opens a new
line. The held line is also moved out when no event has been taken for four
cycles, and when ``finish_i`` has arrived and no event is waiting. Because
every block has exactly one event, no byte is strobed twice, and a line can
go out in several writes that strobe disjoint bytes.

A status write carries the 32-byte aligned line address, the status byte in
lane ``address[4:0]`` and one strobe per byte set. The stage stalls only
while the output register is full and not accepted, or while a flagged event
waits for room in the quarantine queue.

.. list-table::
   :header-rows: 1

   * - Count
     - Status counted
   * - ``blocks_ok_o``
     - ``OK``
   * - ``blocks_pruned_o``
     - ``PRUNED``
   * - ``blocks_flagged_o``
     - 0x10 and above
   * - ``blocks_aborted_o``
     - ``ABORTED``

The counts and ``qlog_written_o`` are cleared by ``job_start_i`` and hold
their values after the job until the next one, so each phase of a join job
has counts of its own. ``JOIN_WINDOWS`` (0x29) is counted and logged like any
other flag.

Quarantine log
--------------

A flagged event leaves the gather stage together with a request to
``mcs_qlog``, which decides at once. The log is full when the phase of the
issue pointer differs from that of ``QL_HEAD`` and the indices are equal,
which is the specification's occupancy equal to ``QL_SIZE`` for every head
that software is allowed to write. When the log is full or ``QL_SIZE`` is 0
the entry is dropped. ``qlog_drop_event_o`` pulses in the next cycle, and
``qlog_drops_o`` includes the drop one cycle after the pulse. ``qlog_written_o``
follows an entry with the same delay. Otherwise the entry goes into a two-entry queue
and the issue pointer advances. The log never holds the status path back.

An entry is written at ``QL_BASE + 16 * index`` as a 32-byte beat at the
aligned address, with the 16 bytes and their strobes in the half selected by
address bit 4. The payload offset is written as zero for codes below
``PAYLOAD_READ_ERROR``. Bit 0 of byte 0x03 is ``job_i.join_phase_b``, taken
when the entry is queued. ``qlog_tail_o`` (``QL_TAIL``) advances by one for
each ``qlog_ack_valid_i`` pulse. Both pointers wrap from index
``QL_SIZE - 1`` to 0 and flip their phase. They and the drop count are kept
across jobs and clear only in reset.

Abort decision and completion code
----------------------------------

``abort_o`` rises on any of these and stays high until the next
``job_start_i``:

- ``host_abort_i``, in the ``job_start_i`` cycle or while ``job_active_i``
  is high before ``query_done_o``;
- ``policy_abort_i`` while the job is in its query phase;
- ``write_error_i`` while the job is in its query phase;
- ``job_i.abort_at_start`` in the ``job_start_i`` cycle, for an A phase that
  must not run;
- ``join_overflow_i`` while a B phase is in its query phase;
- the stop after a window list read error, described below.

A flagged status event in a job with the abort policy does not raise
``abort_o``, because the scanner and the reorder unit stop the job at the
right block themselves. It only decides the completion code. In the same way
the reorder unit holds the B phase after the block whose commit made the
overflow final, so ``join_overflow_i`` may reach the error manager a few
cycles after that commit.

.. list-table::
   :header-rows: 1

   * - ``query_code_o``
     - Condition
   * - ``WRITE_ERROR``
     - ``write_error_i`` was seen after ``job_start_i``, at any point up to
       the completion entry
   * - ``POLICY_ABORTED``
     - otherwise, when any cause was ``policy_abort_i`` or a flagged event
       under the abort policy
   * - ``JOIN_OVERFLOW``
     - otherwise, when ``join_overflow_i`` came in a B phase before any host
       abort
   * - ``WINDOW_READ_ERROR``
     - otherwise, when ``window_error_i`` came in an A phase before any host
       abort
   * - ``ABORTED``
     - otherwise, when a host abort was taken
   * - ``OK``
     - in every other case

A policy cause decides over a host abort in any order. A join cause in the
same cycle as a host abort is taken first. ``abort_at_start`` itself sets no
cause, so such a phase ends ``OK`` or ``WRITE_ERROR`` and the front end
chooses the job's code.

``window_error_i`` is a level from the join walk, which has stopped at a
candidate and passes the candidate it holds on as ``ABORTED`` once the abort
comes. The abort waits until ``walk_stopped_i``, ``dispatch_idle_i`` and
``reorder_idle_i`` have all been high for two cycles in a row, so every
candidate before the stop has committed. ``abort_o`` rises one cycle later,
and the scanner gives ``ABORTED`` to the candidates it never passed on.
``walk_idle_i`` stays low while the walk holds the stopped candidate, so
``query_done_o`` can only follow once that candidate's ``ABORTED`` status
has been written.
``window_error_i`` in a B phase or a plain job, and ``join_overflow_i``
outside a B phase, are ignored.

A write error on the aggregate area, which is written after ``query_done_o``, still
gives ``WRITE_ERROR`` because the front end samples the code only once
``finish_done`` and ``write_idle`` are both high.

End of the query phase
----------------------

``query_done_o`` pulses once per job, after two consecutive cycles in which
``job_active_i`` is high, ``scan_done_i``, ``dispatch_idle_i``,
``reorder_idle_i``, ``read_idle_i`` and ``walk_idle_i`` are all high, and both event queues,
the gather stage, the output register and the quarantine queue are empty.
The ``job_start_i`` cycle is never counted, so a done or idle level left
over from the previous job cannot end the new one.

``finish_i`` arms the finish. ``finish_done_o`` rises as soon as the status
path and the quarantine queue are empty, which flushes any line still held,
and stays high until the next ``job_start_i``.

Decode watchdog
---------------

Each ``mcs_watchdog`` measures how long a block of its lane has waited for
memory without a break. It keeps two counts, because in the A phase of a
join the window splitter can wait for the windows of a block that the lane
has already finished decoding, while the lane waits for the payload of its
next block.

The decode count belongs to the decoding block. A cycle counts when
``lane_busy_i``, ``lane_starved_i`` and ``lane_mem_wait_i`` are all high, or
when ``lane_window_wait_i`` is high and ``lane_window_number_i`` names the
decoding block. The count returns to zero in any other cycle. Decode work, a
full result queue, a read that has no slot yet and beats that wait for the
drain are never counted, and every beat that reaches the lane restarts the
count, so the waits for the many reads of a long block never add up. The
count clears at ``lane_block_start_i`` as well, when the watchdog also keeps
the block's number, and at ``job_start_i``.

The early count belongs to the block that ``lane_window_number_i`` names when
that is not the decoding block. It grows in each cycle of that block's window
wait, returns to zero in any other cycle, and starts again at one when the
wait names another block. At a block start the old block stops being the
decoding block, so a window wait that names it in that cycle moves to the
early count with the count and stop that the block had reached, and its
unbroken wait goes on. A stop stays with the early count's number through
breaks in the wait, so a block is timed out at most once.

When a count is at or above ``WATCHDOG``, ``lane_timeout_o`` pulses with its
block's number on ``lane_timeout_number_o``, and that count stops. When both
counts time out in one cycle, the decoding block's pulse leaves first and
the other a cycle later. A ``WATCHDOG`` lowered below a running count
therefore times the block out at once, and a ``WATCHDOG`` of 0 disables the
timeout. The lane inputs, ``job_start_i`` and the limit are registered before
they reach the counters, so the watchdog acts one cycle after them, and a new
``WATCHDOG`` value applies two cycles after it is written. This keeps late
signals off the 32-bit increments and compares. A pulse due in the cycle of
``job_start_i`` is dropped, because its block belongs to the job before.

The lane takes a pulse that names its decoding block while the block's end
element has not left it, and ignores any other, so a pulse that comes after
its block has ended never reaches the next one. The window splitter takes a
pulse that names the block it works on, whose end element has not left it
(the join document, section Window wait timeout). A pulse that names a block
that has left both is dropped.

A timeout keeps a fault already found in the block, and a bad window that
the window splitter has already checked is such a fault, so the block ends
``JOIN_WINDOWS``. A timeout that comes before the splitter has checked the
bad window ends the block ``WATCHDOG``, as the interface specification states
in its section Window checks.

Verification
------------

The unit testbench in ``dv/unit/front`` runs the error manager together with
the front end. It sends status events on both streams in random order and
timing, with backpressure on every write port, and checks that every status
byte is written exactly once with its value, that quarantine entries land at
consecutive log slots with the right content, that drops are counted, and
that ``query_done`` comes only after every status write and quarantine
entry has been accepted. A model of the counting rule above checks every
lane timeout and its block number cycle by cycle, with busy, starved and
memory-wait spells and numbered block starts driven at random, with the
window wait inputs low (the window splitter's testbench drives them and
checks both counts, as the join document states in its section Splitter
verification), while
``WATCHDOG`` is written to 0, 1, 2, 7, 40, 5,000, 3, 0 and 12 with the lanes
counting. The step from 5,000 to 3 times out the lanes whose count is above
the new limit at once. A directed case then sets ``WATCHDOG`` to 60 and gives
one lane 40 waits of 59 cycles, each ended by one of the four kinds of cycle
that is not a wait (a beat in hand, a read without a slot, both, or the lane
not busy) in turn, followed by 180 cycles of waiting for a slot. The waits add up to 2,360 cycles and must not
time out. A single wait of 60 cycles on that lane, and an unbroken wait from
the block start on the other lane, must each time out once with their block
numbers, and the next block must time out on its own wait. In a directed
case after each of four resets, the scanner and the reorder unit offer four
flagged blocks each on every cycle, and the quarantine entries must come
from the scanner first and then from the two sources in turn.

In join jobs the testbench checks that B quarantine entries carry the tag
bit, that an A phase with ``abort_at_start`` raises ``abort_o`` in the cycle
after ``job_start_i`` and writes ``ABORTED`` for every block exactly once,
that the stop after ``window_error_i`` comes only after two cycles of a
stopped walk with an idle dispatcher and reorder unit, and that
``query_done`` waits for an idle walk and, after a stop, for the abort. The
testbench's walk follows the rule of the join walk. It keeps ``walk_idle_i``
low from the stop until a few cycles after the abort, while it passes on the
stopped candidate, and raises ``walk_stopped_i`` only while it holds that
candidate. Assertions in the unit check that such an A phase sees only
``ABORTED`` events and ends with every block counted ``ABORTED``.

Timing
------

The unit was synthesized alone at the slow corner with
``syn/constraints.sdc`` (``make pnr-synth-mcs_err_mgr``) and is estimated to
meet 2,778 ps with 185 ps to spare before layout, at 7,851 cells of which
2,050 are registers. The latest path runs from the read index of the
quarantine queue to ``qlog_cmd_o``.
