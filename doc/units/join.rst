As-of join
==========

A join job keeps the samples of its own tag, A, at which a second tag, B, as
last recorded, also met a predicate of its own. The engine runs it as two
jobs back to back through the same pipeline. The B phase is an ordinary job
on tag B whose merged intervals, widened by the as-of rule, become a window
list in the join area. The A phase is an ordinary job on tag A in which every
lane cuts its elements at window edges, so a run is never expanded and every
aggregate stays exact. The behaviour seen by software is given in the
interface specification, section As-of join.

Overview
--------

Three units serve only the join. Every other unit runs each phase as it runs
a plain job, reading its job fields from ``job``.

.. list-table::
   :header-rows: 1

   * - Module
     - Phase
     - Function
   * - ``mcs_window_writer``
     - B
     - takes the merge's closed intervals instead of the result port, widens
       the end of an interval that ends at its block's last sample, clips a
       window that starts before the previous window's end, and writes the
       list through write client 5 with a speculative overflow flag
   * - ``mcs_join_walk``
     - A
     - reads the window list once on read client 3 and walks it beside the
       candidates, giving each its window range or ``PRUNED``
   * - ``mcs_window_split``
     - A
     - one per lane slice, ahead of the ramp splitter, cuts elements at
       window edges, marks each part in or out and checks the block's
       windows

In a plain job and in the B phase the walk and the splitter pass every
candidate and element unchanged with no added cycle, and the window writer
takes no part in a plain job. A job without the join flag therefore never
waits on the window path.

The window path adds two read streams in the A phase, the list read by the
walk and the per-block window reads into each lane's window queue. Their
commands wait in queues of their own, apart from payload commands, and each
reserves its own buffer space at issue.

Phases
------

The front end fetches and validates the job descriptor and then the B
descriptor, both on read client 0, and applies the ``RR_SIZE`` check before
either phase starts. A failure ends the job there, as for a plain job.

.. list-table::
   :header-rows: 1

   * - Step
     - Front end action
     - Next step when
   * - B phase
     - pulses ``job_start`` with the B phase's fields, keeps ``job_active``
       high
     - ``query_done``
   * - B finish
     - pulses ``finish`` so the merge closes its open interval into the
       window writer, while the aggregator answers without writing, and
       waits for ``finish_done``
     - every ``finish_done`` is high
   * - window drain
     - waits for the B response of the last window write, then latches the
       B phase's code and the list length
     - the window client is idle
   * - A phase
     - pulses ``job_start`` with tag A's fields, ``window_total`` and
       ``abort_at_start``
     - ``query_done``
   * - A finish and completion
     - as for a plain job
     - the completion entry's B response

``job_active`` stays high from the B phase's ``job_start`` to the A phase's
``query_done``, so a host abort that arrives between the phases is taken. It
sets ``abort_at_start`` for the A phase, as does a B phase that ended with
``ABORTED``, ``POLICY_ABORTED``, ``WRITE_ERROR`` or ``JOIN_OVERFLOW``. The
front end reads ``write_error`` only after the window drain, so a failed
window write is always seen before the A phase starts. With
``abort_at_start`` set, the error manager raises ``abort`` in the A phase's
first cycle, the scanner sends ``ABORTED`` for every A block from index 0,
and the completion entry carries the B phase's code, or ``ABORTED`` for a
host abort between the phases.

Job fields
~~~~~~~~~~

Both phases take their ``job_t`` from the front end. In the B phase the
fields that the two descriptors share hold tag B's values, the bucket count
is zero, and ``job_id``, ``sq_index`` and ``abort_on_error`` are the job's.

.. list-table::
   :header-rows: 1

   * - Field
     - B phase
     - A phase
   * - ``join_job``
     - set
     - set
   * - ``join_phase_b``
     - set
     - clear
   * - ``abort_at_start``
     - clear
     - set when the A phase must not run
   * - ``join_base``, ``join_size``
     - join area, where the window writer writes
     - join area, against which the walk's and the lanes' window reads are
       checked
   * - ``asof_limit``
     - the as-of limit, used by the window writer
     - unused
   * - ``window_total``
     - zero
     - length of the window list written in the B phase

Every field of the join is zero in a plain job. Merge, aggregate and bucket
state clear at each ``job_start``. The counts of the completion entry do not
all restart. The block counts and the result record counts restart at the A
phase's ``job_start``, because they are tag A's. The quarantine entry count
and the payload and header byte counts run across both phases, and the count
of flagged B blocks is taken when the B phase ends.

Block and element fields
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Set by
     - Meaning
   * - ``block_t.next_trusted``
     - candidate pass
     - the next block's base bounds the hold of this block's last sample,
       because the next block passed every directory-pass check and its entry
       was re-read cleanly with this one, or this is the last block, whose
       bound is the end of time
   * - ``block_t.first_window``
     - join walk
     - index of the first window that ends after the block's base
   * - ``block_t.window_count``
     - join walk
     - number of windows from ``first_window`` that start before the next
       bound, or every window to the list's end when the block has no next
       bound
   * - ``elem_t.in_window``
     - window splitter
     - bit 0 for the element's first sample and bit 1 for the second sample
       of a literal pair, each set when a window holds that sample's
       timestamp. Both bits are equal for every other element. The lane sets
       both bits, so a plain job and the B phase see every sample as inside

The window range of a block that the walk passes through unchanged, in a
plain job or in the B phase, is zero. The dispatcher turns a nonzero range
into one window command, ``join_base + 16 * first_window`` and
``window_count``, for the read DMA.

As-of widening
--------------

The interval builder of each lane slice (``mcs_result_build``) applies the
as-of rule in the B phase. Only the interval that is still open at a block
end, the record with ``at_last`` set, changes, and only its end. Its end
before widening is ``last_end``, the end of the block's last sample.

.. list-table::
   :header-rows: 1

   * - ``next_trusted``
     - ``next_valid``
     - End of the ``at_last`` interval
   * - 0
     - any
     - ``last_end``
   * - 1
     - 1
     - ``min(sat(last_end + asof_limit), next_base)``
   * - 1
     - 0
     - ``sat(last_end + asof_limit)``

``sat`` holds a sum above 2^64 - 1 at 2^64 - 1, so a limit of all ones needs
no case of its own. The result may lie before ``last_end`` when the next
base does, and it may even lie before the interval's start. The merge then
does not join the interval to the next block, and the window writer drops it
as empty.

The builder learns the bounds of a block from the lane slice, which pulses
``block_take_i`` with ``block_i`` when its lane takes a block. A queue of
``Cfg.lane_blocks`` entries keeps ``next_trusted`` and the cap
(``next_base``, or 2^64 - 1 without a next block) of every block the lane
holds, oldest first. An entry leaves as the block's ``RecordBlockEnd`` record
is loaded, so the ``at_last`` interval ahead of it always reads its own
block's entry. The dispatcher gives a lane at most ``Cfg.lane_blocks`` blocks
until they commit, so the queue never fills, and an assertion checks it.

The hold end follows the open interval's end through two registers, which
load in every cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - hold sum
     - 65-bit sum of the open end and the limit, held at 2^64 - 1
   * - hold end
     - the lower of the hold sum and the cap at the head of the queue
   * - age
     - cycles since the open end last moved, up to two

A block end that closes an open interval in the B phase waits in the
interval stage until the age is two, so both registers hold values of the
current end. The wait is at most two cycles per block, and only where the
block's last word reached the stage less than two cycles earlier. The head
of the queue moves only at a block end, before the next block's interval
opens, so the age needs no restart for it. In a plain job, and whenever
``job_i.join_phase_b`` is clear, no block end waits, the queue stays empty
and the record keeps ``last_end``, so a plain job runs in the same cycles as
without the join.

The limit and ``join_phase_b`` are read from copies of the job's fields,
which load while the interval stage is empty. That stage is empty in the
cycle after a job start, where no block comes, so the copies are current
before the first block or word of the job arrives.

The testbench ``unit-result_build`` drives span words of random pieces and
block ends, with block takes up to four blocks ahead, random backpressure on
both sides, aborts and saturating times and limits. It compares every record
with intervals built from the pieces and widened by the rule above, in plain
jobs and B phases.

Window writer
-------------

``mcs_window_writer`` takes the merge's closed intervals in the B phase and
writes each as a window through write client 5. It keeps a speculative and
a committed place in the join area and follows the merge's commit and rewind
pulses as the result ring does. It never waits for join area space.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``, ``job_start_i``
     - in
     - ``join_phase_b``, ``join_base`` and ``join_size`` are read, all
       state clears at ``job_start_i``
   * - ``res_valid_i``, ``res_i``, ``res_ready_o``
     - in, in, out
     - closed intervals from the merge, of which ``start_time`` and
       ``end_time`` are read
   * - ``res_commit_i``, ``res_rewind_i``
     - in
     - commit or rewind of every window taken in earlier cycles
   * - ``wr_valid_o``, ``wr_cmd_o``, ``wr_ready_i``
     - out, out, in
     - window writes to write client 5
   * - ``ack_valid_i``
     - in
     - acknowledgement of a window write
   * - ``windows_written_o``
     - out
     - committed windows, final once the B phase has ended
   * - ``join_overflow_o``
     - out
     - final overflow, held until the next ``job_start_i``
   * - ``commit_done_o``
     - out
     - a commit is applied in this cycle, to the reorder unit
   * - ``commit_overflow_o``
     - out
     - with ``commit_done_o``, the overflow is final after that commit
   * - ``room_o``
     - out
     - at least eight windows are free at the speculative place
   * - ``idle_o``
     - out
     - no window write held or waiting for its acknowledgement

Windows and pulses are taken only while ``job_i.join_phase_b`` is set, and
``res_ready_o`` is low in every other job. A taken window and each pulse are
registered, and the placing stage acts on them in the next cycle. Placed
windows wait for client 5 in a queue of two writes. A window is taken only
when that queue will still have room after the window now being placed, so
the placing stage never waits and a pulse keeps its place behind the windows
taken before it. With client 5 always free the merge can hand over one
window per cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Speculative and committed copy
   * - line
     - 32-byte line of the next window, from ``join_base``
   * - upper
     - next window in the upper half of the line
   * - count
     - windows placed since ``job_start``
   * - room
     - windows still free, ``join_size / 16`` at ``job_start`` and at most
       2^32 - 1
   * - last end
     - end of the last window placed, zero at ``job_start``
   * - overflow
     - a window passed the area's end

A window taken in the B phase is treated in this order:

#. Its start moves to the last end when it lies before it.
#. It is dropped when its start is then at or after its end.
#. With no room left, it is not written and the speculative overflow flag
   is set.
#. Otherwise it is written at the speculative place, and the place, count,
   room and last end advance.

The three compares (start against last end, start against end, last end
against end) run side by side in the placing stage. A rewind copies the
committed place back,
which restores the last end and clears the speculative overflow flag. A
commit copies the speculative place forward and, when its overflow flag is
set, sets the final overflow. After a final overflow the room stays at zero,
so no further window is written, and windows are still taken and dropped.
A window of a flagged or aborted block therefore never counts toward an
overflow, and the commit that the merge sends after its last window at the
end of the phase makes an overflow of that window final.

``commit_done_o`` is high in the cycle in which the placing stage applies a
commit, one cycle after the merge's ``res_commit_o``. Every window taken
before the pulse has then been placed or dropped. ``commit_overflow_o`` is
the final overflow as it stands after that commit, the OR of the committed
and the speculative flag. Both come from registers. The reorder unit waits
for this report after a block of the B phase (commit path chapter, section
Reorder), so a final overflow stops the B phase before the next block gets a
status.

``room_o`` is registered from the speculative room, so it lags the placing
stage by one cycle. Between the cycle in which the reorder unit samples it
and the commit that the unit would wait for, at most four windows are
placed: two from the merge's output queue, one from the writer's input
register and one that the ending block's last record closes. A rewind first
returns the room to the committed place, which holds at least as much, and
then places one restored interval. With eight windows free none of these
can spill, so the reorder unit need not wait while ``room_o`` is high, and
the B phase loses no cycle until the join area is nearly full.

Each window is one write of the beat that holds it, with the window in both
halves of the data and the strobes of its own half set (bytes 0 to 15 for
an even index, 16 to 31 for an odd one). A rewound window is written anyway
and overwritten later by the window placed there. The write DMA checks
every window write against the join area and issues none outside it.

The writer counts writes handed to the write DMA less acknowledgements.
``idle_o`` is high when the count is zero, the queue is empty and no window
or pulse waits for the placing stage. The front end waits for it before it
reads ``windows_written_o`` and starts the A phase.

The testbench ``unit-window_writer`` keeps its own model of the rules above
and checks every write's address, strobes and window, the committed count,
the overflow flag and idle against it. It also checks that ``commit_done_o``
is high exactly in the cycle in which its model applies a commit, with
``commit_overflow_o`` equal to the model's final overflow after it, and that
``room_o`` follows the model's room one cycle behind the placing stage. At
the end of each job it checks that memory holds the committed windows at
their places. The streams step back in time, hold empty windows and near-full
or saturated areas, and rewind and commit blocks under random backpressure
and responses after 1 to 40 cycles. Directed cases cover the clip, the drop,
a rewound last end, a rewound overflow, a final overflow, an empty area, an
area beyond 2^32 windows and a plain job.

Window walk
-----------

``mcs_join_walk`` stands between the scanner's candidate output and the
dispatcher. In the A phase it reads the window list once, in order, on read
client 3 and gives every candidate its window range. A candidate without a
window leaves as ``PRUNED``, so its payload is never read. The walk is in
this mode when ``job_start_i`` finds ``join_job`` set and ``join_phase_b``
and ``abort_at_start`` clear. In every other job the candidate ports are
wired straight through, in the same cycle, the walk reads nothing and
``idle_o`` stays high.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``, ``job_start_i``, ``abort_i``
     - in
     - ``join_job``, ``join_phase_b``, ``abort_at_start``, ``join_base`` and
       ``window_total`` are read
   * - ``cand_valid_i``, ``cand_i``, ``cand_ready_o``
     - in, in, out
     - candidates from ``mcs_dir_scan`` in block order
   * - ``cand_valid_o``, ``cand_o``, ``cand_ready_i``
     - out, out, in
     - candidates to ``mcs_dispatch`` in block order, with ``first_window``
       and ``window_count`` set in the A phase
   * - ``list_cmd_valid_o``, ``list_cmd_o``, ``list_cmd_ready_i``
     - out, out, in
     - list reads on read client 3
   * - ``list_data_valid_i``, ``list_data_i``
     - in
     - list data in command order, no ready
   * - ``window_error_o``
     - out
     - the walk stopped at a bad window, held until ``job_start_i``
   * - ``stopped_o``
     - out
     - the walk holds the candidate it stopped at, and every candidate
       before it has left
   * - ``idle_o``
     - out
     - no candidate held, none in the output register and no list read
       outstanding

List reads
~~~~~~~~~~

The list is read from ``join_base`` in commands that end at the next 1 KiB
boundary or at the list's last beat, so a command has at most 32 beats, and
at most two commands are in flight. Beats enter a buffer of 64 beats (2 KiB,
an ``mcs_fifo`` on register-file macros), and the error mark of each beat is
kept beside it in a 64-entry flop FIFO. A command is issued only when the
buffer's level plus the beats already reserved leaves room for all of its
beats, so list data, which has no ready, always finds room. After a beat with
an error mark arrives, no further command is issued until the next restart,
because the walk can never pass that beat. The high half of the next address
takes the carry of the low half one cycle later, and no command is issued in
that cycle.

Walk
~~~~

The walk holds one candidate and examines one window or one candidate per
cycle. The head window is the lower or upper half of the buffer's head beat.

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - position
     - index of the head window
   * - last end
     - end of the last window popped, which may reach into the next block
   * - floor
     - the last candidate's next bound, or its base when it has none
   * - first, count
     - the range found so far for the held candidate

.. list-table::
   :header-rows: 1

   * - State
     - Action in one cycle
   * - idle
     - takes a candidate, to emit when it has a final status, otherwise to
       check
   * - check
     - restarts the list when the base lies below the floor. Otherwise, when
       the last end lies after the base, takes the last window popped as the
       first window and moves on to count with a count of one, or to emit
       with every window to the list's end when the candidate has no next
       bound, and else to first
   * - first
     - pops the head window when it ends at or before the base, otherwise
       takes the head as the first window and moves on to count, or to emit
       with every window to the list's end when the candidate has no next
       bound
   * - count
     - pops and counts the head window when it starts before the next bound,
       otherwise moves on to emit
   * - emit
     - loads the output register and takes the next candidate in the same
       cycle
   * - stopped
     - holds the candidate until the abort

First and count move on to emit at the list's end and wait while the buffer
is empty. A candidate therefore takes four cycles, or three when it
starts on the last window popped, and one more for every window it pops. A
final-status candidate takes one cycle and leaves the cursors alone. The
output block carries ``first_window`` and ``window_count`` and gets
``PRUNED`` when the count is zero. Every other field leaves as it came. Each
step compares both halves of the buffer's head beat with the held
candidate's base or next bound side by side, and the half bit only picks the
result, so a step is one 64-bit compare and a select.

The check relies on the list being sorted and disjoint. Every window popped
before the last one ends at or before the floor, so only the last can reach
into the next candidate's span, and it is the window that straddles the edge
between two blocks. A candidate whose base lies below the floor would need
windows already popped. That happens only when time steps back across an
``ORDER`` block or when a block's span reaches into the next one, and the
walk then flushes the buffer, counts the beats still in flight as beats to
drop, and reads the list again from window 0. A command still on offer stays
there, and its beats are dropped as well.

A restart also clears the record of a bad beat together with the marks in
the buffer, and the list is read again under the rules above, so commands
are issued again up to the first beat that returns an error in the new
pass. The walk therefore stops only at a bad window that it reaches in the
current pass, and a restart never waits for a read that is not issued,
whether or not a bad beat had arrived by read-ahead. A beat at a faulty
address fails every read, so the walk stops at the first candidate that the
windows below the first bad window do not settle, for any read-ahead and any
number of restarts. A beat that fails only when it is read a second time is
bad only in a pass that reads it again.

A candidate without a next bound gets every window from its first to the
end of the list, a count of ``window_total - first_window`` taken from the
windows left in the list. The walk pops none of them, because the
candidate's first window settles it and its lane uses only the windows up
to the end of its last sample (see `Block end and flush`_). The head stays
at the candidate's first window, and the candidate's base becomes the floor,
so a later candidate continues from there without a reread.

Read errors and abort
~~~~~~~~~~~~~~~~~~~~~

A window whose beat carries an error mark is never popped. First or count
stop at it, the walk enters the stopped state with its candidate, and
``window_error_o`` rises. This is the first candidate that the windows below
the first bad window do not settle, and the candidates before it have
already been passed. ``stopped_o`` rises once the output register is empty.
The error manager raises the abort from ``stopped_o`` and an idle dispatcher
and reorder unit. ``idle_o`` stays low while the walk holds a candidate,
stopped or not, so the query phase cannot end before the stopped candidate
has left as ``ABORTED`` and has its status.

Under ``abort_i`` the walk takes no candidate and issues no read, and drops
a command that was not taken. A held candidate moves to emit and leaves as
``ABORTED``, and the output shows ``ABORTED`` for any block it holds, so
every candidate the walk took reaches the dispatcher exactly once. The
scanner sends ``ABORTED`` events for the candidates the walk did not take.
List data still in flight is dropped, and ``idle_o`` waits for it.

The walk's assertions check that a held command or candidate stays stable,
that a command stays inside 1 KiB, that the reserved and stored beats never
exceed the buffer, that no data arrives unasked, that the marks stay level
with the beats, that no bad window is popped, that every range lies inside
the list, that the join area is 32-byte aligned and that nothing is read
outside the A phase.

Verification
~~~~~~~~~~~~

The testbench ``unit-join_walk`` runs 300 jobs per seed, about three
quarters of them A phases and the others plain jobs, B phases and jobs with
``abort_at_start``. Its C++ model takes every range from the list itself, as
the first window that ends after the base and the windows from there that
start before the next bound, and stops at the first candidate that the
windows below the first bad window do not settle. The harness builds lists
with long runs of windows per block, windows across block edges, empty
blocks and lists of up to 4,000 windows, and candidate streams with steps
back, overlapping spans, candidates without a next bound and final-status
entries. It plays the read port with random command readiness, latencies of
2 to 220 cycles and gaps between beats, and bad beats in a quarter of the A
phases. It plays the error manager, which raises the abort 1 to 20 cycles
after ``stopped_o``, and a host abort in a fifth of the other A phases. It
checks every block's range and status, that the walk stops at the model's
candidate and takes nothing after it, that ``stopped_o`` comes only with
``window_error_o`` once every candidate before the stop has left, that
``idle_o`` is low whenever a candidate is held, that every candidate taken
leaves once and as ``ABORTED`` under abort, every list command's alignment
and bounds, and, outside the A phase, the same-cycle pass-through, no read
and ``idle_o``.

Four directed A phases run first, on a list of 200 windows with a bad beat
at beat 40. In the first three, the read-ahead delivers the bad beat before
the third candidate is offered, and that candidate starts below the floor.
It is settled below the bad beat in the first case, needs the bad window
itself in the second, and overlaps the span of the candidate before it in
the third. The walk must restart, read the list again and stop where the
model says. In the fourth, two candidates without a next bound alternate
with two that have one. None of them needs a window past beat 25, so the
walk must not stop, must give the two their ranges to the list's end and
must ask for no more beats than the list holds.

With seed 1 the run holds 219 A phases, 56 of them stopped on a bad beat and
20 aborted by the host, 10,191 pruned candidates, 1,586 ranges that share a
window with the one before, 608 candidates whose base lies below the floor,
470 candidates without a next bound ahead of the last, and 29 restarts after
a bad beat had arrived. Seeds 1 to 8 pass.

The walk was synthesized and laid out on its own at both corners with the
unit layout constraints (``pnr-signoff-mcs_join_walk``). Its 3,362 pins need
a die of 88 um, a little more than the default floorplan gives. The routed
netlist is equal to the RTL (``pnr-eq``) and leaves reset with known control
outputs (``pnr-gate``).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells after synthesis
     - 8,761, of which 2,198 are registers, and four 128 x 64 register-file
       macros for the buffer
   * - synthesis estimate of the setup slack
     - 9 ps, on the path from the half-select register through a window
       compare to a storage register of the buffer
   * - worst setup slack after routing
     - 398 ps at the slow corner, 919 ps at the fast corner
   * - worst hold slack after routing
     - 36 ps at the slow corner, 18 ps at the fast corner
   * - route violations, unrouted nets
     - 0, 0

Window commands
---------------

In the A phase the dispatcher offers every block it launches with a nonzero
``window_count`` on a fourth port of the block's lane, beside the lane,
integrity and payload ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``win_valid_o``, ``win_o``, ``win_ready_i``
     - out, out, in
     - per lane, one ``window_cmd_t`` with ``addr`` equal to
       ``join_base + 16 * first_window`` and ``count`` equal to
       ``window_count``

The address is formed when the block leaves the hold stage, from the join
base registered at ``job_start_i`` in a carry-select adder of 16-bit
segments like those of the bucket bounds, and is held in the offer stage
with the block, so the commands of a lane follow its block order. The next block waits until all four ports have taken the current
one. The lane also gets ``first_window`` and ``window_count`` in its
``block_t``. In a plain job and in the B phase the port stays idle whatever
the range fields hold.

In both phases of a join, candidates enter a queue of eight entries ahead
of the hold stage. While every lane is full, the scanner's output then
keeps draining and its header reads run ahead, so that when credits return,
the blocks that the walk pruned leave at once and the next lane block is
already at hand. The queue leaves out the fields that launch sets
(``seq``, ``bucket_pos`` and ``bucket_edge``), which keeps it in flops, and
``idle_o`` stays low while it holds a candidate. In a plain job the queue is
bypassed and the dispatcher runs in the same cycles as before the join.

Under ``abort_i`` the dispatcher takes no candidate in a plain job or the B
phase. In the A phase it still takes the candidates that the walk hands over
as ``ABORTED`` and pushes each as a final entry, so each gets its one status
from the reorder unit. A candidate already in the queue also gets its final
entry under abort, in either phase.

Window fetch
------------

In the A phase the read DMA fetches the windows of every launched block into
the block's lane. Each lane has an ``mcs_rd_window`` beside its payload
splitter. It queues the dispatcher's window commands, three behind the one
being split (``Cfg.lane_blocks - 1``), so the window port takes a command for
every block the lane holds and never keeps the dispatcher's offer waiting.
The read covers whole beats, from the beat that holds the first window to
the beat that holds the last, which is ``(count + odd + 1) / 2`` beats, where
``odd`` is bit 4 of ``addr``. The first and last beats may hold a window of
another block, and the lane picks the block's windows by ``first_window``
and ``window_count``.

.. list-table::
   :header-rows: 1

   * - Port of ``mcs_rd_dma``
     - Direction
     - Description
   * - ``cmd_valid_i[3]``, ``cmd_i[3]``, ``cmd_ready_o[3]``
     - in, in, out
     - list reads of the window walk on read client 3
   * - ``data_valid_o[3]``, ``data_o[3]``
     - out
     - list data in command order, no ready
   * - ``win_valid_i``, ``win_i``, ``win_ready_o``
     - in, in, out
     - per lane, one ``window_cmd_t`` per block in block order
   * - ``win_line_free_i``
     - in
     - per lane, one pulse per window queue line consumed
   * - ``win_skip_valid_i``, ``win_skip_i``
     - in
     - per lane, a window-only skip from the window queue, a
       ``payload_skip_t`` that names a window read by its position
   * - ``win_mem_wait_o``
     - out
     - per lane, the oldest window beat not yet granted waits for an
       issued read

Bursts
~~~~~~

A window burst ends at the next 512-byte boundary or at the read's last
beat. It therefore has at most 16 beats, never crosses a 1 KiB boundary and
never exceeds the window queue. Every burst after the first starts on a
512-byte boundary, so the address advances as in the payload splitter, with
no carry chain across the whole address.

Each lane keeps a credit of window queue lines apart from its payload
credit. It starts at ``Cfg.window_fifo_lines`` at ``job_start``, loses a
burst's beats when the burst is granted and gains one per
``win_line_free_i`` pulse. A window burst is eligible only when the credit
covers all of its beats, so a window beat always finds room in the queue.
The two credits must stay apart. A block can hold more windows than the
window queue and more payload than the input FIFO, and the window splitter
consumes windows as the payload's elements pass, so a lane may need payload
before it frees window lines or windows before it frees input lines. With
one reservation for both, either order deadlocks the lane.

The issue arbiter grants header clients first, then window bursts together
with the payload bursts of lanes about to run dry, then every requester,
round-robin within each class. Window bursts are short and the lane cannot
cut its elements without them, so they never wait behind payload bursts. A
lane's window reads are limited by its 16 lines of credit, so they never
hold back its payload either. The window requesters follow the lanes in the
arbiter, and in a plain job and in the B phase they never request, so those
jobs are issued and drained in the same cycles as without the join.

Join area
~~~~~~~~~

The join area's end is registered at ``job_start`` in the same way as the
job window's, once exact and once rounded up to a whole beat. A window
command is checked on entry by whole windows, and is inside when ``addr`` is
at or above ``join_base`` and ``addr + 16 * count`` is at or below the exact
end. A list read is inside when it starts at or above ``join_base`` and ends
at or below the rounded end. The area holds a whole number of windows, so
when that number is odd, the final beat of the list and of a block that ends
on the last window reads 16 bytes past the area.

A window command outside the area is never read. Its bursts take window
credit and a place in the lane's order, and their beats leave with
``read_error`` set, zero data and ``filler`` clear, so the lane finds
``JOIN_WINDOWS``. A list read outside the area is answered with error beats,
as are header reads of clients 1 and 2 outside the job window. Under
``abort`` list reads are answered with error beats, and window commands are
dropped as payload commands are.

Drain
~~~~~

Every lane has a destination queue of eight entries for its window bursts
beside the one for its payload bursts. Window beats leave on ``drain`` with
``window`` set and ``lane`` the block's lane, with ``first`` on the first
beat of the block's window read and ``last`` on its last beat.
``read_error`` is set from the first beat that returned an error to the end
of that burst, as for payload. A lane's window beats and payload beats may
alternate from cycle to cycle, and each keeps its own order.

Skips
~~~~~

The window commands of a lane are numbered modulo 16 from ``job_start``, as
its payloads are. The dispatcher sends a window command with every payload
command of the A phase, so a block's window read and payload have the same
position. A second ``mcs_rd_skip`` keeps the skipped bits of the window
reads. It advances when the reader grants the last beat of a window read,
and takes a skip whose position lies within five of its oldest window read
not yet granted. A taken skip turns the read's beats into fillers as for
payload. Beats not yet granted leave as fillers without waiting for memory,
bursts not yet issued are granted with their credit but without a read, and
a slot whose read is still in flight is released and freed when its last
beat arrives.

The window skip unit takes two skips per lane in one cycle, the lane's
payload skip and a window-only skip from its window queue
(``win_skip_valid_i``), and sets the bit of each. A window-only skip leaves the payload skips alone.

A payload skip names the lane's decoding block. A block's end element leaves
only once the block has used its windows, so the decoding block's window
read is the oldest window read not yet drained, or it has drained already.
The skip therefore completes the read with fillers, or it is ignored. A
window-only skip names the block whose end element has just used its last
window, whose read is the oldest not yet granted, or is fully granted and
the skip is ignored. Either way the window queue drops the block's remaining
beats up to ``last``, which frees their lines, so no window credit is lost.

Memory waits and counts
~~~~~~~~~~~~~~~~~~~~~~~

``win_mem_wait_o`` follows the rule of ``mem_wait_o`` on the lane's window
destination. It is high when the oldest window beat not yet granted belongs
to a read that is not skipped, whose AR handshake is done and whose beat has
not arrived. The decode watchdog counts a cycle in which the lane is starved
for windows and ``win_mem_wait_o`` is high toward the block that the
splitter names, and a cycle starved for payload with ``mem_wait_o`` high
toward the decoding block. Keeping the two apart means that a window read in
flight for a later block never counts while the decoding block waits for
payload that has no slot yet. The splitter can still wait for the windows of
a block after the lane has taken the next one, so the two waits can belong to
different blocks in the same cycle, and each counts for its own block (see
`Window wait timeout`_).

Neither list reads nor window reads count toward ``payload_bytes_o`` or
``header_bytes_o``. Both counts restart at every ``job_start``, and the front
end adds the B phase's counts to the A phase's.

Verification
~~~~~~~~~~~~

The read DMA testbench (``unit-rd_dma``) runs join jobs, each a read of the B
descriptor outside the ring, a short B phase and an A phase in which every
payload has its window read on the same lane, beside list reads and header
reads. Window ranges start at even and odd
windows, cross 1 KiB boundaries, hold up to 200 windows and now and then lie
partly below or above the join area, which holds an odd number of windows.
List reads reach the area's last beat. Memory returns errors inside window
bursts, the window queue frees its lines at 100, 30 or 3 percent per cycle,
and half of the jobs skip blocks at random, with payload skips and with
window-only skips of a lane's oldest window reads. The harness models the
expected window beats, their flags and errors, the 512-byte bursts, the
skips and the byte counts of each phase, and checks that no read leaves the
regions, that a window burst fits the queue and that the window queue never
overflows.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - window backpressure
     - a window queue that frees no line holds 16 window beats while the
       lane's 4 KiB payload drains, and an input FIFO that frees no line
       holds 128 payload beats while 50 window beats drain
   * - window skip
     - a window read held after 3 beats raises ``win_mem_wait_o`` of its
       lane only, a skip completes it with 17 fillers, the next read drains
       and the held slot stays busy until memory answers. A burst that waits
       for credit leaves as fillers without a read
   * - window-only skip
     - a window read of 40 beats held after 3 beats is completed with 37
       fillers by a window-only skip, with no later window burst read, while
       the block's 94-beat payload drains in full
   * - window violations
     - window reads below, across and past the area's end and list reads
       outside it issue no read and return error beats, while reads of the
       area's last window are issued
   * - join throughput
     - 4 KiB payloads on all lanes, each with a read of eight windows, fixed
       200-cycle latency, payload rate against 27.8 bytes per cycle

With seed 1 the join jobs drain 7,248 window beats from 251 odd first
windows, 151 reads across 1 KiB and 38 reads outside the area, with 49
errors inside a burst and 2,961 fillers, and send 285 window-only skips, of
which 131 are taken. The join throughput run drains 29.2 to 29.8 payload
bytes per cycle on seeds 1 to 8, against 31.7 without windows, and seeds 1
to 8 pass.

Window splitter
---------------

Every lane slice has one ``mcs_window_split`` between the decode lane's
element skid buffer and the predicate lane, fed by its own window queue
(``mcs_window_queue``). The skid buffer carries each element together with
the lane's ``elem_last_o``. In the A phase it cuts runs, repeat strings and
linear segments at window edges and marks every part in or out, so a run is
never expanded. The predicate lane ANDs each sample's mark into the sum of
products. The splitter's cut assembly is in ``mcs_window_part``.

The ramp splitter keeps ``in_window`` in the element of every word. In the A
phase, stage C of ``mcs_pred_eval`` ANDs each sample's bit into its match,
and the piece walk ANDs the element's bit into the match of every piece it
cuts, so intervals, aggregates and bucket partials see only the samples
inside the windows. In every other job both ignore the bits.

In a plain job and in the B phase the splitter is a wire in both directions
and sets ``in_window`` to ``2'b11``, the window queue takes no range and no
beat arrives, so these jobs run in the same cycles as before the join.

.. list-table:: Lane slice ports added for the join
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``win_beat_valid_i``, ``win_beat_i``
     - in
     - this lane's window beats (``drain_beat_t`` with ``window`` set), never
       refused
   * - ``win_line_free_o``
     - out
     - one pulse for every line taken from the window queue
   * - ``win_starved_o``, ``win_wait_pos_o``
     - out
     - the splitter holds an element and the next window of its block has
       not arrived, and the position of that block, which may be older than
       the lane's decoding block
   * - ``win_skip_valid_o``, ``win_skip_o``
     - out
     - window-only skip of a block's window read once the block has used its
       last window

.. list-table:: ``mcs_window_split`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``flush_i``
     - in
     - abort or ``job_start``, empties the splitter
   * - ``join_i``
     - in
     - the job is the A phase of a join
   * - ``value_edge_i``, ``value_edge_valid_i``
     - in
     - the job's value edges, for the crossing mark of a cut linear part
   * - ``elem_valid_i``, ``elem_i``, ``elem_ready_o``
     - in, in, out
     - elements from the decode lane, ready from registers in the A phase
   * - ``elem_last_i``
     - in
     - timestamp of the element's last sample,
       ``time_start + (count - 1) * step``, valid with the element (0 for
       the end element)
   * - ``win_valid_i``, ``win_i``, ``win_ready_o``
     - in, in, out
     - checked windows from the window queue, one per cycle, into the
       splitter's window head
   * - ``win_drop_o``
     - out
     - with ``win_ready_o``, the window taken is the first after the block's
       last one used, and the queue drops it with the rest of the block's
       windows
   * - ``win_wait_o``
     - out
     - the walker holds an element, the window head is empty and the
       block's next window is not offered, low once the block has timed out
   * - ``win_wait_pos_o``
     - out
     - position of the walker's block, counted as the window queue counts
       reads
   * - ``timeout_i``, ``timeout_number_i``
     - in
     - the lane's watchdog pulse and the position it names
   * - ``cut_skip_valid_o``, ``cut_skip_o``
     - out
     - window-only skip of the read of a block that timed out in the
       splitter
   * - ``elem_valid_o``, ``elem_o``, ``elem_ready_i``
     - out, out, in
     - elements and parts to the ramp splitter, combinational from ``elem_i``
       on the pass-through

Window queue
~~~~~~~~~~~~

The queue holds ``Cfg.window_fifo_lines`` lines (16) of window data in flops,
4,096 bits, with the read error, filler, first and last flags of each beat in
a FIFO beside it. When the lane takes a block in the A phase, the block's
``first_window`` parity and ``window_count`` enter a range FIFO of
``2 * Cfg.lane_blocks`` entries, and the slice offers a block to the lane only
while that FIFO has room. The read DMA reserves the lines at issue, so a beat
always finds room, and an assertion checks it.

One window per cycle moves from the head line into a token register. The
low window of a block's first line is skipped when ``first_window`` is odd,
and a line is freed after its high window or after the block's last window.
A block with no windows gives a single token marked as having none. The
range FIFO also holds the block's base timestamp, and each token is marked
``after_base`` when its window starts at or after the base.

When the splitter takes a window with ``win_drop_o``, that window and the
rest of the block's windows are dropped. The splitter raises it on the first
window after the last one the block uses. A window taken in this way that is
the block's last is simply taken, and nothing more is dropped. Otherwise the
window emitted in the same cycle goes with the rest, and the block's lines then leave one per cycle as they arrive,
each freed, up to the line marked ``last``. In the next cycle the queue sends
a window-only skip (``skip_valid_o``, ``skip_o``) to the read DMA with the
position of the block's window read, so the beats not yet read come back as
fillers without waiting for memory. The queue numbers window reads as the
read DMA does, by counting blocks with windows from the flush, and it shows
the position of the block whose next window the splitter would wait for on
``wait_pos_o``. The splitter numbers its walker's block in the same way, and
the lane slice asserts that both name the same block in every wait. Every
block of the A phase has a window range, so the lane's block numbers and the
window positions agree, and an assertion of the lane slice checks it.

Each window is checked against its own block. It must end after it starts
and start at or after the previous window's end. A failed window, or a window
in a beat with ``read_error``, marks its token bad and is handed on as an
empty window at the previous end, so the windows the splitter sees never go
back in time. A filler beat stands in for the windows of a block that timed
out, whose end element carries ``WATCHDOG``. Its windows are emptied in the
same way but not marked.

Pass-through
~~~~~~~~~~~~

When the splitter holds nothing, an element arriving in the A phase is
compared with the window in view. It leaves in the same cycle when that
window ends after its first sample and its last sample lies before the
window's next edge (the start when the first sample is outside, otherwise
the end). The decision uses four compares of ``time_start`` and
``elem_last_i`` with the window's start and end, and no arithmetic. A
literal pair leaves in the same cycle when its second sample, which is
``elem_last_i``, lies before the window's end, with a mark for each sample.
An element that needs no window and arrives after the block's windows are
used up leaves at once, marked out. Every other element, and every end
element, takes the slow path. If ``elem_ready_i`` is low, a passing element
waits in the output register.

Walker
~~~~~~

The slow path takes an element and its last timestamp through a skid buffer
and an element register into the walker, which handles one element at a
time. The splitter forms no product. The two stages of 16 x 16 partial
products that formed the last sample on this path before ``elem_last_i``
existed are removed. A window whose start was cut, or that lies before the
first sample, is kept behind. In each cycle the walker does one of the
following.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - the window in view ends at or before the position
     - pops it
   * - a run or linear segment reaches the next edge
     - issues a cut at that edge, and pops the window when the edge is its end
   * - a literal pair whose second sample is at or past the window's end
     - sends the first sample as an element of its own and keeps the second
       as a new element
   * - nothing more to cut
     - sends the element, or issues the close of its cuts
   * - an end element
     - pops the block's windows up to the first that starts at or after the
       end of the block's last sample, drops the rest, then sends the end
   * - the next window has not arrived
     - waits, with ``win_wait_o`` high

The position is the element's first sample, and after a cut the edge just
cut. The next edge is the window's start while that lies above the position,
or at it after a cut at an end, so a window that starts where the last one
ended still gives its own cut. The first part's mark is taken once the
windows ending at or before the first sample are popped. An element with
cuts enters the plan queue with its first cut, and the close follows its
last.

The window in view is held in a window head register inside the splitter,
which takes the queue's next window in the cycle the walker pops the one in
view, so windows still move at one per cycle. The walker does not compare a
window with its position or last sample in the cycle it decides. The
position, the last sample and the end of the block's samples move to their
next values in one place, and the compares of the window's start and end
with them are formed from the next window and those next values and
registered. The decision, ``win_ready_o`` and the division requests then
start from flops, and neither ``win_i`` nor the queue's token register reaches
``win_ready_o``. The assertion ``compares_current`` checks that the
registered compares equal those of the registers in every cycle.

.. list-table:: Registered compares of the walker
   :header-rows: 1

   * - Register
     - Compare
   * - ``start_below_pos_q``, ``start_at_pos_q``
     - window start below, and at, the position
   * - ``end_upto_pos_q``
     - window end at or below the position
   * - ``start_upto_last_q``, ``end_upto_last_q``
     - window start, and end, at or below the last sample
   * - ``stop_q``
     - window start at or above the end of the block's last sample

Cut rule
~~~~~~~~

A cut at edge ``E`` of an element with first sample ``t0`` requests
``(E - t0 - 1) / step`` from a ``mcs_cross_div`` of its own, with 64-bit
dividend and divisor and a 16-bit quotient. The edge lies in
``(t0, t_last]``, so the quotient ``q`` is below 2^16. The part after the
cut starts at sample ``k = q + 2`` (the first sample is 1), at
``E + step - 1 - r`` for remainder ``r``. For a linear segment the part
before the cut ends at ``first + q * slope`` and the part after it starts one
slope higher, from two 16 x 16 products summed a stage later. The window bit
of the sample at the cut is its own compare with the window of the cut's
edge.

The assembly takes one cut per cycle in order. A cut whose ``k`` rises above
that of the open part closes the part and opens the next. A cut at the same
``k`` is dropped and only brings the window bit of the later edge, so no part
is empty and no bit depends on how many cuts were dropped. The close sends
the last part. Each part carries its own count, first timestamp, both end
values of a linear part, a crossing mark from the value edges (set when an
edge lies above the lower end and at or below the upper end) and both
``in_window`` bits. The other fields, ``bucket_pos`` and ``bucket_edge``
among them, are copied from the element.

Every cut and close takes a credit from issue until the assembly takes it
from the cut FIFO, so the FIFO never overflows while the divider cannot
stall.

Block end and flush
~~~~~~~~~~~~~~~~~~~

A block's window use ends at its end element. The last timestamp and step
of every sample element that the splitter takes, on either path, are copied
into a small register. When the end element moves into the element register
it takes ``t_last + step`` from that copy, one bit wider than a timestamp, so
the walker gets the end of the block's last sample. The end element then
pops windows up to and including the first that starts at or after that
end, or up to the block's last window when none does. A block that gave no
sample uses the base in place of the end, through the token's
``after_base`` mark. The compare with the end is one of the registered
compares, so the end decides on a window in the cycle it comes into view.

When the block has windows after the last one used, the end takes the next
window from the queue with ``win_drop_o``, in the same cycle if the queue
offers it and otherwise as soon as it arrives, and the queue drops that
window and the rest. Until then the window head stays empty and
``win_wait_o`` stays low, because the wait is on the earlier block's read.
Only the windows used are checked, so the block's status
depends on its data alone. When any window used was bad, the end element
leaves with ``JOIN_WINDOWS`` and offset 0 in place of the lane's status and
offset. A bad window is handed on as an empty window at
the last end, so the use can go on past it, which changes nothing because
the block is flagged already. A block that the lane timed out ends with
``WATCHDOG`` as sent by the lane, after the windows it uses, fillers
included.

No element is taken while an end element moves from the skid buffer into the
element register, so the copy that the end takes is always of its own
block. The assertions ``drop_at_end`` and ``use_ends_after_samples`` check
that only an end decides to drop windows, and never at one that starts
before the end of the block's last sample, and ``drop_only_after_stop`` that
no other window is taken with ``win_drop_o``. The assertion
``last_from_lane`` checks in simulation that ``elem_last_i`` equals
``time_start + (count - 1) * step`` for every sample element taken in the A
phase. It is kept from synthesis, so the netlist does not depend on it. The queue's ``drop_skips_own_read`` checks that each
drop sends its skip with the block's position.

``flush_i`` empties the queues, the walker, the window head, a pending drop,
the divisions in flight and the output register in one cycle, and the
window queue drops its lines and ranges. The walker's steps are not gated by
the flush, whose clear of every valid bit takes priority, so the flush stays
off the registered compares. While it is high no element is offered.

.. list-table:: Splitter figures
   :header-rows: 1

   * - Item
     - Value
   * - element through the slow path without a cut, output ready
     - 5 cycles
   * - cut issued to cut FIFO
     - 12 cycles
   * - plan queue
     - 16 entries of 387 bits, as two flop FIFOs of 193 and 194 bits
   * - cut FIFO and credits
     - 16 entries of 179 bits, in flops
   * - throughput
     - one walker step per cycle: one element, window popped or cut issued,
       and one part or dropped cut

Window wait timeout
~~~~~~~~~~~~~~~~~~~

Each lane's watchdog keeps two counts (see the error manager's section
Decode watchdog), one for the decoding block and one for an older block that
waits in the splitter, and sends the timeouts of both on the lane's one
``timeout`` port. The lane takes a pulse that names its decoding block while
that block's end element is still in the lane. The splitter takes a pulse
that names its walker's block, whatever the lane does with it, so a block
that the lane times out while the walker works on it stops using windows
from then on.

The walker's block is counted in ``block_pos_q``, which moves on when an end
element leaves the walker, unless its block had no windows. The pulse is
registered on entry, and in the cycle it is applied the walker stands still,
so the end of the named block cannot leave in that cycle and a timeout is
never applied to the next block. A block without windows never waits for
memory, and a head that holds its token blocks the timeout.

Once a block has timed out (``expired_q``), its sample elements leave marked
out of every window, on the pass-through or the slow path, with no cut, and
an element already cut is closed. No window of the block is checked any
more, and ``win_wait_o`` stays low for it. The end element stops at the
first window that it finds in the head, or arrives in it, and drops the rest
as after its last window used, and it leaves at once when the block's
windows are all in the splitter. It leaves with ``JOIN_WINDOWS`` and offset 0
when a window used before the timeout was bad, keeps a fault that the lane
sent with it (``WATCHDOG`` included), and otherwise leaves with
``WATCHDOG`` and the lane's offset, which is the decode position the block
reached. The block's status therefore travels in its own end element, and
the reorder unit sees exactly one status for it and rolls back the records
that its earlier parts gave.

In the cycle after the timeout the splitter sends a window-only skip with
the block's position, unless its windows are all in the splitter. The lane
slice merges it with the window queue's skip, holding it a cycle when both
come together, so the read DMA completes the read with fillers and frees its
slots as their beats arrive, as for a payload skip. The window queue then
drops the block's lines as usual.

.. list-table:: Timeout assertions of the splitter and the slice
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``walker_still_at_cut``
     - the walker takes no step in the cycle a timeout is applied
   * - ``cut_once_per_block``, ``expired_until_end``
     - a block times out once, and stays timed out until its end leaves
   * - ``expired_block_flagged``, ``expired_samples_out``
     - the end of a timed-out block never leaves ``OK``, and its samples
       leave marked out
   * - ``no_wait_after_timeout``
     - a timed-out block never waits again
   * - ``wait_names_walker_block``
     - the splitter and the window queue name the same block in a wait
   * - ``held_skip_alone``
     - a held skip never meets a new one

Splitter verification
~~~~~~~~~~~~~~~~~~~~~

``make unit-window_split`` drives the window queue and the splitter together
from a C++ harness that plays the decode lane and the read DMA. Its
reference is written from the cut rule alone. A run or segment ends a part
before every sample for which a window edge lies after the sample before it
and at or before the sample itself, and each part takes its bit from the
window test of its first sample. A literal pair splits when its second
sample lies at or past the end of the first window that ends after its
first sample. Every part of every block is compared field by field, the end
values and crossing mark of a linear part and both ``in_window`` bits
included. The reference cuts by the windows as the queue hands them on, so
in a block with a bad window, a read error or filler beats each such window
counts as an empty window at the end of the window before it. The end
element of a flagged block must carry ``JOIN_WINDOWS`` and offset 0, and
every other field of the lane's end element. The windows after a block's
last one used reach no part, so their content is not checked, only that
they are dropped.

The harness's model of window use follows the queue's checks and the use
rule. It walks a block's windows in order, sees a bad or filler window as an
empty window at the last end, flags the block for a bad window among those
used, and ends the use at the first window that starts at or after the end
of the block's last sample, or at or after the block's base when it has no
sample. It checks the number of windows taken for every block, that the
window after the last one used carries the drop exactly when windows follow
the last one used, that each drop of a window other than the block's last is
followed by a skip that names the block's window read, and that the
queue names the block whose windows the splitter waits for in every cycle
of a wait. On a skip the harness turns the block's beats not yet sent into
fillers, except for up to two that are taken as in flight, and at the end
of every join job it checks that every window line came back.

Blocks draw their windows in seven styles: none, a few long windows, many
windows shorter than one step, edges on samples and one past them, windows
far apart and around the block, many windows after the last sample, and a
mix. One block in eight gets an empty window, a window that goes back in
time or a bad beat, and one in twelve ends its window read with fillers.
In one job in four the window beats arrive slowly, so that ends often stop
before the next window of their block has arrived and take it later with
the drop, and every seed must see such a drop. Every seed must also see
cut elements and split pairs in flagged or timed-out blocks, and elements
whose parts a fault changes.
One block in ten has no samples, and its windows lie around its base.
The elements are runs of up to 65,535 samples, repeat strings, single and
paired literals and linear segments, with steps that change now and then
and times near 2^64 in a quarter of the jobs. One job in eight is a plain
job. The harness idles the input and holds the output at random, starts new
jobs in the middle and keeps the line credit. It drives ``elem_last_i`` from
its own product of count and step, and 0 for an end element.

Two rate checks run beside the compare. With the splitter empty, the
block's windows delivered 16 cycles before and the last end element 16
cycles gone, every element that needs no
pop and crosses no edge must leave in the cycle it arrives, in flagged and
timed-out blocks by the windows as handed on. Thirty streams
with the output always ready must finish within 24 cycles of the walker's
step count from the reference, one step for each window popped, edge
crossed and element, two for each window used at an end, and one for each
line dropped after the last window used.

Five directed blocks check the use rule on its edges. A run that ends at 150
uses windows up to [150, 160), so a bad beat on the windows after it
changes nothing, while a bad beat on the last window used flags the block.
Blocks without samples and a base of 500 use their first two windows when
the first straddles the base, and only the first when it starts at the
base.

Five more directed blocks check the reference itself against parts worked
out by hand, in count, first timestamp, bits and end values. They are a run
cut by an empty window and the window after it, a literal pair split by a
window that goes back, a run after a read error on the first line, a run
whose window that goes back lies after its last sample and is used at the
end, and a linear segment whose windows are fillers from the second line.

The testbench also holds the lane's ``mcs_watchdog``, fed with the
splitter's window wait and position and with a payload wait and block starts
that the harness plays for the lane, which takes a block as its range goes
in. Memory can hold one beat of a block's window read for a number of
cycles, and a window-only skip from a timeout turns the read's remaining
beats into fillers at once. The harness counts each block's unbroken wait by
the rule of the interface specification, from the wait it drove and the
block it awaits, and checks in every cycle that the splitter and the window
queue name that block, that the watchdog's count of the decoding block and
of the one earlier waiting block equal the model's, that no second earlier
block waits, and that every timeout pulse comes in the cycle the model
gives, with the block's number. When a block times out in the splitter, its
elements not yet out must still cover their samples in order with their own
fields, and its end must carry ``JOIN_WINDOWS`` and offset 0 when a bad
window was used before the timeout, the lane's fault when it sent one, and
otherwise ``WATCHDOG`` with the lane's offset. The skip must name a block
that timed out. One random join job in five sets ``WATCHDOG`` to 20 to 169
cycles and holds a beat in one block in three for up to twice the limit.

.. list-table:: Directed watchdog cases, limit 200
   :header-rows: 1

   * - Case
     - Checks
   * - window read held past the limit
     - a 40-sample run waits for its second window line for 600 cycles
       after the lane has taken the next block, and times out once as an
       earlier block, while the next block keeps its own parts
   * - wait handed over at the next block
     - the lane takes the next block 60 cycles into the wait, and the count
       goes on under the earlier block's number
   * - window read held just below the limit
     - the same hold of 200 cycles gives a wait of 194 and no timeout
   * - payload wait beside a window wait
     - the decoding block waits 140 cycles for payload while the earlier
       block waits for its windows, both counts rise together, and only the
       earlier block times out
   * - both blocks past the limit
     - the decoding block's payload wait of 360 cycles also times out, so
       two pulses come, each once
   * - fault kept at a timeout
     - the lane's ``ZERO_COUNT`` stays on the timed-out block
   * - bad window used before the timeout
     - a read error on the first window line gives ``JOIN_WINDOWS``
   * - drop of a held line without a watchdog
     - the line after the last window used is held for 50 cycles, so the
       end's drop waits for it

.. list-table::
   :header-rows: 1

   * - Result, seeds 1 to 8
     - Value
   * - checks, failed checks
     - 385,741 to 477,989, 0 failed
   * - elements and parts
     - 12,829 to 13,379 elements, 25,576 to 27,776 parts
   * - cut elements, of them with a dropped cut
     - 1,759 to 1,897, of them 929 to 1,029
   * - literal pairs split
     - 67 to 94
   * - flagged blocks, blocks with filler windows
     - 43 to 64, 30 to 54
   * - parts of flagged or timed-out blocks
     - 2,331 to 3,686
   * - elements of those blocks whose parts a fault changes
     - 130 to 315
   * - cut elements and pairs split in those blocks
     - 180 to 254 and 4 to 13
   * - ends with windows after the last sample
     - 151 to 191
   * - ends that dropped windows, of them on a window that arrived later
     - 123 to 152, of them 2 to 12
   * - skips
     - 121 to 136
   * - blocks without samples
     - 35 to 53
   * - cycles of a wait, checked for the block named
     - 13,943 to 27,836
   * - elements checked to pass in the cycle they arrive
     - 213 to 383
   * - job starts, of them with cuts in flight
     - 182 to 191, of them 8 to 18
   * - streams, cycles over the walker's count
     - at most 18
   * - watchdog timeouts, of them of an earlier block
     - 11 to 36, of them 9 to 31
   * - timeouts taken by the splitter, each with its skip
     - 10 to 35
   * - waits handed over at a block start
     - 18 to 31
   * - cycles in which both blocks wait
     - 308 to 310
   * - watchdog counts checked
     - 79,564 to 104,586
   * - parts of timed-out blocks checked for their samples
     - 93 to 517

Each seed was run as ``make unit-window_split SEED=N`` on ``d3d26fe``.

``formal/window_split.sby`` checks the splitter at 6-bit times and 3-bit
counts, with plan and cut FIFOs of two entries, against two windows fixed
after reset and elements in time order with random backpressure and
flushes. The harness keeps the elements taken and not yet sent and asserts
that no part is empty, that each part starts where the one before it
stopped and that the parts of an element add up to its count, that each
part's bit equals the window test of its first sample, that no window edge
lies inside a part of a run or segment, that a literal pair carries the
test of each sample, and that every division fits its quotient. The check
is bounded at 12 cycles, in which the first part of a cut element reaches
the output. A proof by ``abc pdr`` did not converge in runs of up to ten
minutes, and each further cycle of the bounded check costs two to three
times the one before. The divider at these widths is proven by k-induction.
The harness also asserts that no window is dropped, since it offers no end
element, and gives ``elem_last_i`` from its own product of count and step.
On the sources of commit 6f8cd48 the bounded check, the cover task and the
divider proof of ``formal/window_split.sby`` pass, the bounded check in
3 min 14 s of processor time. The cover task reaches the last part of a cut
run at step 12.
The tiling rules are also concurrent assertions of ``mcs_window_part``
(``parts_tile_element``, ``parts_continue``, ``part_time_exact``,
``no_empty_part``, ``cuts_never_fall``) and of ``mcs_window_split``
(``edge_reached_ahead``, ``end_waits_for_windows``), which run in every
simulation, and the testbench compares every part's window bits with its
reference.

The splitter before the last timestamp came from the lane (commit 259d7e3)
failed the unit's budget of 30 % of the clock at each port, by 378.67 ps
at WC on its pass-through from ``elem_i`` to ``elem_valid_o``, whose
compares held the product of count and step, and by 195.41 ps from
``win_i`` to ``win_ready_o``.

``make pnr-mcs_window_split PNR_REVISION=6f8cd48`` first synthesizes the
splitter alone at the slow corner, which gives 61,934 cells, of which
15,828 are registers, and its estimate of the layout meets the clock with
12 ps to spare, the latest path in the radix-4 stages of
``mcs_cross_div``. The estimate of the path from ``elem_i`` to
``elem_valid_o`` has 85.6 ps of slack against its budget. ``win_i`` now
reaches only the window head and the next-state compares, and no longer
``win_ready_o``.

The same run places and routes 99,655 cells on a die 155.9 um square with
0 router DRC, the routed netlist is equivalent to the source, and the
gate-level reset test passes with 120 checks. Every setup and hold check passes at both corners.

.. list-table::
   :header-rows: 1

   * - Corner
     - Worst setup slack
     - Worst setup path
     - Worst hold slack
   * - WC
     - +40.75 ps
     - ``elem_i`` to ``elem_valid_o``
     - +44.37 ps
   * - BC
     - +574.73 ps
     - ``elem_i`` to ``elem_valid_o``
     - +15.88 ps

At WC the worst path between registers is in the radix-4 stages of the
crossing divider, with 116.15 ps of slack. The divider's head step forms its
trial with three divisors from the partial and one and two divisors in
carry-save form, so it is one adder deep like the other two trials.
