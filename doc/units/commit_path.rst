Commit path
===========

The commit path hands candidates to the lanes and brings their results back
in block order. ``mcs_dispatch`` gives every candidate a sequence number and
a lane, and queues one dispatch-order entry per candidate. Each lane slice
writes its interval records and block summaries into its own
``mcs_result_queue``. ``mcs_reorder`` walks the dispatch-order queue and
streams only the head block out of its lane queue as a commit stream, which
``mcs_merge`` and ``mcs_agg`` take together. The merge joins intervals across
blocks and writes them to the result ring, and the aggregator folds the block
summaries into the aggregate area.

Dispatcher
----------

A candidate is taken into a one-entry hold stage, where the block's first
bucket is found, and leaves it either straight into the dispatch-order queue
or, with a lane, into the offer stage. The offer stage presents the block on
the lane, integrity and payload ports of that lane in the same cycle and
clears each port's valid as its handshake completes. The next lane block
cannot leave the hold stage until all three ports have taken the current one.
In the A phase of a join job a block with windows is also offered on the
lane's window port, and the next block waits for that port as well (see the
join chapter, Window commands).

.. list-table::
   :header-rows: 1

   * - Candidate
     - Dispatch-order entry
     - Lane
   * - ``status`` other than ``StatusNone``
     - pushed from the hold stage with lane 0
     - none
   * - ``StatusNone``
     - pushed when the block enters the offer stage
     - chosen as below, one credit taken
   * - any, while ``abort_i`` is high
     - pushed from the hold stage with lane 0
     - none

A candidate is taken under ``abort_i`` only in the A phase of a join job,
where the join walk hands over the candidates it holds as ``ABORTED``.

Sequence numbers count dispatch-order entries from zero at ``job_start_i``
and wrap at 128. The dispatch-order queue is an ``mcs_fifo`` of
``Cfg.blocks_in_flight`` entries. The reorder unit removes an entry only when
it loads the block's status event, so the queue occupancy is the number of
blocks between dispatch and commit and can never exceed 64.

Lane choice
~~~~~~~~~~~

Each lane has ``Cfg.lane_blocks`` credits, four in the product, and a count
of outstanding payload bytes, the sum of the payload lengths of the blocks it
holds. The count is wide enough for four payloads of 65,536 bytes (19 bits),
and a ring of four lengths per lane keeps the length of each block held. Eight
lanes of four blocks stay within the 64 blocks in flight. A credit and that
block's
length are returned on ``credit_valid_i``, which always names the lane's
oldest block because a lane commits its blocks in dispatch order. The return
is registered and applied one cycle after it arrives. Every cycle the lanes
with a credit are compared on outstanding bytes and then on
``queue_level_i``, with the lower lane index winning a tie, and the winner is
registered. A block leaves the hold stage on the registered choice, which is
therefore computed from the state two cycles before its offer appears. A
launch takes its credit at once but adds its bytes a cycle later, so the
choice is marked invalid for the two cycles after each launch. At most one
lane block launches every three cycles.

Buckets
~~~~~~~

The hold stage keeps the bucket cursor: a position (11 bits), a low bound and
a high bound (65 bits each). ``job_start_i`` loads position 0, low bound 0 and
high bound ``origin``, and registers the width and the bucket count. While
the held block is a lane block (``status`` is ``StatusNone``), the cursor
takes one step per cycle:

.. list-table::
   :header-rows: 1

   * - Step
     - Condition
     - New position
     - New low bound
     - New high bound
   * - forward
     - ``base_time`` at or above the high bound, position at most
       ``bucket_count``
     - position + 1
     - high bound
     - 2^64 when the new position is ``bucket_count + 1``, otherwise high
       bound + width, held at 2^64
   * - back
     - ``base_time`` below the low bound, position above 0
     - position - 1
     - 0 when the new position is 0, otherwise low bound - width
     - low bound

Both next values are formed every cycle from registers only. The forward
sum and the backward difference each take one ``mcs_carry_select`` adder of
65 bits, which adds 16-bit segments for both carry values in parallel and
passes the carries through multiplexers. The difference adds the negated
width, which a third such adder forms in the cycle after ``job_start_i``. A
low bound is always below 2^64, because the cursor only steps forward while
``base_time`` is at or above the high bound, so the difference is exact
whenever it is used, and the sum never passes 2^65.

The step conditions are not used by the launch directly. A register
(``settled``) is set in the cycle after one in which the held lane block
needs no step, and is cleared when a candidate is taken or the cursor moves.
A lane block launches only when it is settled, and leaves with:

.. list-table::
   :header-rows: 1

   * - Field
     - ``bucket_count`` above 0
     - ``bucket_count`` of 0
   * - ``bucket_pos``
     - the cursor position
     - 1
   * - ``bucket_edge``
     - the cursor's high bound
     - 2^64

With a bucket count of zero the cursor never moves. A block with a final
status does not move the cursor either.

The walk costs one cycle per position moved. A lane block that moves ``k``
positions can launch in its cycle ``k + 2`` in the hold stage at the
earliest. The lane choice is invalid for the two cycles after a launch, and a
candidate can enter the hold stage in the launch cycle of the block before
it, so in a steady stream a block that moves zero or one position costs no
cycle, and a block that moves ``k`` positions costs ``k - 1`` cycles over the
three-cycle launch interval. The walk over a job whose blocks increase in time takes about
``bucket_count`` cycles in total. A block whose time goes back makes the
cursor walk back at the same cost, so an archive whose blocks jump across the
whole bucket range costs up to 1,025 cycles per block.

Abort and idle
~~~~~~~~~~~~~~

Under ``abort_i`` no candidate is taken, a candidate already in the hold
stage still gets its dispatch-order entry, and a pending offer is withdrawn,
because the lane, the integrity checker and the read DMA discard their input
under abort. ``idle_o`` is high when the hold and offer stages are empty.
``cand_ready_o`` is also low in the ``job_start_i`` cycle.

Result queue
------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Storage
   * - records (``record_t``)
     - ``Cfg.result_queue_depth``, 128
     - ``mcs_fifo`` over ``mcs_ram_1r1w``
   * - summaries (``summary_t``)
     - 4
     - ``mcs_fifo`` in flops

``level_o`` is the record count and ``stall_o`` is high while the record
queue is full. ``flush_i`` empties both queues in one cycle.

Reorder
-------

``mcs_reorder`` has three states. In ``Fetch`` it looks at the head of the
dispatch-order queue. An entry with a final status loads its status event
(offset zero) and is removed at once, at one entry per cycle. Any other entry
loads ``CommitStart`` and moves to ``Stream``, which pops one record per cycle
from the entry's lane queue and loads it as ``CommitRecord``. The
``RecordBlockEnd`` record is popped without being sent and moves the unit to
``End``. There it waits for the lane's summary, and then in one cycle loads
``CommitEnd`` with the summary, loads the status event with the summary's
status and offset, pops the summary, removes the dispatch-order entry and
returns the lane's credit in the next cycle. A block of ``n`` records takes
``n + 3`` cycles when the commit stream and the status port are ready.

The commit stream and the status events each leave through one output
register, so neither valid depends on a ready. ``commit_ready_i`` reaches the
lane queue pops combinationally.

Policy abort
~~~~~~~~~~~~

A status of 0x10 or above, either a final status from the candidate pass or
a summary status, pulses ``policy_abort_o`` when the job's error policy is
abort. The unit then starts no further block until ``abort_i`` rises, so no
block after the flagged one can commit in the cycles before the error manager
answers. ``idle_o`` stays low while it waits, and the error manager must
answer every ``policy_abort_o`` with ``abort_i``.

Window commits
~~~~~~~~~~~~~~

In the B phase of a join (``job_i.join_job`` and ``job_i.join_phase_b``
set) the commit of a block can make the window list's overflow final, and
the window writer applies that commit only two cycles after the merge has
taken the ``CommitEnd``. Once it has loaded a ``CommitEnd`` in the B phase,
the unit therefore starts no further entry, final-status entries included,
until the window writer reports the commit, unless the writer reports room.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``window_commit_done_i``
     - in
     - the window writer applies a commit in this cycle
   * - ``window_overflow_i``
     - in
     - with ``window_commit_done_i``, the overflow is final after it
   * - ``window_room_i``
     - in
     - the writer has room for every window that can still reach the commit
       owed, so that commit cannot make the overflow final

With ``window_overflow_i`` low the unit goes on in the cycle of the report.
With it high the unit holds as for a policy abort until ``abort_i``, which
the error manager raises on the writer's ``join_overflow_o``. Every block
after the one whose commit made the overflow final therefore gets
``ABORTED``, whatever its status. While ``window_room_i`` is high the unit
goes on without the report, so a block costs no cycle until the join area is
nearly full (join chapter, section Window writer). With it low a block of the
B phase takes ``n + 5`` cycles instead of ``n + 3`` when the merge's output
queue is empty. At most one report is owed at a time, because the merge takes
no start of the next block before it pulses the commit. Under ``abort_i`` the
wait is ignored, and in a plain job and in the A phase the three inputs are
ignored, so those jobs run in the same cycles as before the join. An
assertion checks that no entry has started on room before a report that
makes the overflow final.

Abort
~~~~~

Under ``abort_i`` the lane queues are flushed and never read. A block in
``Stream`` or ``End`` ends with ``CommitEnd`` whose summary is zero with
status ``ABORTED``, and its status event is ``ABORTED``. Every remaining
dispatch-order entry then gets an ``ABORTED`` status event, one per cycle.
The dispatcher may still push entries for candidates it had taken, and
``idle_o`` includes an empty dispatch-order queue, so the error manager must
see both units idle in the same cycle before it ends the query phase.

``idle_o`` is high in ``Fetch`` with no dispatch-order entry, no loaded
commit or status, no pending policy abort or overflow hold, and no window
commit report outstanding.

Merge
-----

``mcs_merge`` holds the open interval (class, start and end time, first and
last block, a 32-bit sample count and the ``at_last`` flag of its last
record) and a copy of it taken at every ``CommitStart``. The class is hold,
or recovery when ``record_t.recovery`` is set, and only a pattern job has
recovery intervals.

.. list-table::
   :header-rows: 1

   * - Commit
     - Action
   * - ``CommitStart``
     - copy the open interval, note the block index, and close the open
       interval when its last block is not the block just before this one
   * - ``CommitRecord`` of kind ``RecordInterval``
     - join the open interval when the rule below holds, otherwise close the
       open interval and open the record as a new one
   * - ``CommitRecord`` of another kind
     - ignored
   * - ``CommitEnd`` with status ``OK``
     - commit
   * - ``CommitEnd`` with any other status
     - rewind, restore the open interval from the copy, close it, commit

A record joins when it has the class of the open interval, the open interval
ends at the last sample of its block (``at_last``), its last block is the
block before the current one, the record starts at the first sample of the
current block (``at_first``), and the open end time is at or after the
record's start time. The open interval only ever holds data of committed
blocks when a block starts, so both blocks of a join are known to end ``OK``
once the current block commits. A flagged or aborted block undoes its joins
through the copy.

Closed intervals go through a two-entry output queue with the job ID. In the
B phase of a join the queue leaves as ``result_record_t`` to the window
writer, and a commit or rewind is a pulse on ``res_commit_o`` or
``res_rewind_o``. In every other job the queue leaves as ``pattern_item_t``
to ``mcs_pattern``, which places the write DMA's pulses. There an interval
carries its class, every ``CommitStart`` sends an ``ItemStart`` ahead of the
interval it closes, and a commit or rewind is an ``ItemCommit`` or
``ItemRewind`` item (duration patterns chapter, section Merge). An item that
finds the queue empty there is passed straight to ``mcs_pattern`` when it is
ready, and is queued otherwise.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``res_valid_o``, ``res_o``, ``res_ready_i``
     - out, out, in
     - closed intervals in the B phase, ``res_valid_o`` low otherwise
   * - ``res_commit_o``, ``res_rewind_o``
     - out
     - commit and rewind in the B phase, low otherwise
   * - ``item_valid_o``, ``item_o``, ``item_ready_i``
     - out, out, in
     - closed intervals and markers outside the B phase, ``item_valid_o``
       low in it

A commit or rewind is given only when the queue is empty, so it covers every
record taken before it, and a pulse never falls in a cycle in which a record
is taken. While it is pending the merge takes no commit, and after a rewind
it writes the restored interval, waits for the receiver to take it and then
commits. A start that closes an interval outside the B phase pushes its
``ItemStart`` first and the closed interval, held in the copy, in the next
cycle.

``finish_i`` is held until the merge is between blocks. The open interval is
then closed and written, the commit follows once it is taken, and
``finish_done_o`` rises when the queue has drained behind it and stays high
until ``job_start_i``, which clears all state.

Aggregator
----------

``mcs_agg`` folds the summary of every ``CommitEnd`` with status ``OK`` into
the job's aggregates, merges the bucket partials of those blocks into the
bucket table, and writes the aggregate area and the bucket array on
``finish_i``. The partial ring is ``mcs_bucket_ring`` and the bucket table
with its read-modify-write pipeline is ``mcs_bucket_table``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``job_i``
     - in
     - ``value_int``, ``bucket_count`` and ``aggregate_addr``, stable from
       ``job_start_i``
   * - ``job_start_i``
     - in
     - clears every pointer, stage, written bit and aggregate
   * - ``commit_valid_i``, ``commit_i``, ``commit_ready_o``
     - in, in, out
     - commit stream, a beat is taken when valid and ready are both high
   * - ``finish_i``
     - in
     - one-cycle pulse after the query phase
   * - ``finish_done_o``
     - out
     - high from the last write-out beat taken until ``job_start_i``
   * - ``wr_valid_o``, ``wr_cmd_o``, ``wr_ready_i``
     - out, out, in
     - write client 3, full-strobe 32-byte beats

``commit_ready_o`` is low only while the partial ring holds 1,024 partials
and the offered beat is a ``CommitRecord`` of kind ``RecordBucket``. It
depends on a registered full flag and on ``commit_i``, but not on
``commit_valid_i``. Every other beat is taken at once, so a block's
``CommitEnd`` is always taken even when its own partials fill the ring. In a
stream that keeps to at most ``bucket_count`` partials per block the ring
never holds back a partial, because the drain frees one entry per cycle from
the cycle after each ``CommitEnd`` and the next block's first partial comes
two cycles later at the earliest. The ring is full only when one block's
1,024 partials are all uncommitted.

Aggregates
~~~~~~~~~~

A ``CommitEnd`` with status ``OK`` and a nonzero count is registered and
folded in the next cycle, and a binary32 job's block sum is replaced by zero
as it is registered. The count and time in range are added (time in range
modulo 2^64), the minimum and maximum are replaced only on a strictly lower
or higher ``value_key``, the first sample is taken from the first such block
and the last sample from every one. In integer jobs the block sum is added
into an 81-bit accumulator, which cannot overflow over 65,536 blocks, and a
block's own overflow flag is kept. The overflow bit of the area is that flag
or an accumulator outside the signed 64-bit range, so it reflects the exact
job sum. The wide sums use ``mcs_carry_select``.

Partial ring
~~~~~~~~~~~~

The ring holds ``Cfg.max_buckets`` (1,024) ``bucket_partial_t`` entries in
``mcs_ram_1r1w``, and the bucket table has the same depth. Its write pointer,
commit mark and read pointer are 11 bits wide, one bit more than the index, so
a full ring differs from an empty one.

.. list-table::
   :header-rows: 1

   * - Event
     - Ring
   * - ``CommitRecord`` of kind ``RecordBucket`` taken
     - ``record_partial`` of the record is written at the write pointer,
       which advances
   * - ``CommitEnd`` with status ``OK`` taken
     - the mark takes the write pointer
   * - ``CommitEnd`` with any other status taken
     - the write pointer takes the mark, which drops the partials of the
       block
   * - read pointer differs from the mark
     - the entry at the read pointer is read and the read pointer advances,
       one entry per cycle
   * - ``job_start_i``
     - all three pointers and the read stages return to 0

The occupancy (write pointer minus read pointer) never exceeds 1,024, and the
read pointer never passes the mark, so only partials of blocks that committed
``OK`` leave the ring. A partial leaves the ring into a register two cycles
after its read: the RAM answers in the next cycle, and its data is registered
before it enters the table pipeline. The drain never stalls.

Bucket table pipeline
~~~~~~~~~~~~~~~~~~~~~

The table holds one entry per bucket in ``mcs_ram_1r1w``: a 33-bit count,
time in range (64 bits), minimum and maximum (32 bits each). A vector of
1,024 written bits, one flop each, marks the entries that hold data of the
current job. The pipeline takes one partial per cycle and has three stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - read
     - the partial from the ring register reads its table entry and its
       written bit, and its bucket is compared with the buckets in the fold
       and write stages
   * - fold
     - the old entry is the fold stage's previous result when the read stage
       matched the fold stage, otherwise the entry written in the previous
       cycle when it matched the write stage, otherwise the RAM's data when
       the written bit was set, and otherwise empty; the partial is folded
       into it
   * - write
     - the entry is written to the table and its written bit is set

When the old entry is empty the new entry is the partial itself. Otherwise
the counts and the times in range are added (time in range modulo 2^64), and
the partial's minimum or maximum replaces the old one only when its
``value_key`` is strictly lower or higher, so the earliest committed sample
keeps a tie. The value type for ``value_key`` is registered at
``job_start_i``. The count and time adders use 8-bit segments and the key
compares are made on 8-bit segments side by side, because they follow the
RAM's row select in the same cycle. When both stages match, the fold stage wins because it holds
the younger result. The forwarding makes updates of one bucket in
consecutive cycles exact.

A partial is therefore in the table and its written bit is set at the end of
the fifth cycle after the ``CommitEnd`` that commits it, when nothing is
ahead of it in the ring: the mark moves, the ring is read, the partial is
registered, then read, fold and write take one cycle each. A read that
follows a write of the same bucket by one or two cycles is served by the
forwarding, and any later read sees the RAM and the written bit.

Write-out
~~~~~~~~~

``finish_i`` is held until no fold of a summary is pending, no commit is
offered, the ring is empty up to the mark, no read of the ring is in flight
and all three pipeline stages are empty. The unit then loads the area
address, forms the next beat address in a second cycle and from then on
keeps the address of the following beat ready, so a taken beat only selects
it. From the next cycle the table is read in bucket order, one bucket per
cycle, into a four-entry output queue, and a read is issued only while the
queued and outstanding entries number fewer than four. An entry whose
written bit is clear enters the queue as zero. The beats are:

.. list-table::
   :header-rows: 1

   * - Beat
     - Address
     - Contents
   * - 0
     - ``aggregate_addr``
     - area bytes 0x00 to 0x1F
   * - 1
     - ``aggregate_addr + 32``
     - area bytes 0x20 to 0x3F
   * - ``2 + b`` for ``b`` from 0 to ``bucket_count - 1``
     - ``aggregate_addr + 64 + 32 * b``
     - bucket ``b``: count (8 bytes), time in range (8 bytes), minimum
       (4 bytes), maximum (4 bytes), zero (8 bytes)

Bucket beats are offered one per cycle while the queue holds an entry.
``finish_done_o`` rises in the cycle after the last beat is taken and stays
high until ``job_start_i``. The aggregator does not wait for the B
responses, because the front end waits for the write DMA to be idle before
it writes the completion entry.

Job start and abort
~~~~~~~~~~~~~~~~~~~

``job_start_i`` returns the ring pointers, the pipeline stages, the output
queue, the write-out state and the aggregates to their reset values and
clears all 1,024 written bits in one cycle. The RAM contents are left as
they are, because an entry is read only when its written bit is set. The
aggregator has no abort input. Under an abort the reorder unit ends a
streaming block with a ``CommitEnd`` of status ``ABORTED``, which rewinds
the ring like a flag, so the table and the aggregates hold exactly the
blocks that committed ``OK``. Partials committed before the abort still
drain and are written out.

Commit proof
~~~~~~~~~~~~

The wrapper ``fv_bucket`` in ``formal`` builds the aggregator with
``max_buckets`` of 8, so the ring and the table have eight entries, and
proves with PDR, without a depth bound, that partials of a block that is not
committed never reach the table and that each committed partial reaches it
once. The commit stream is free within these rules:

* blocks are framed by ``CommitStart`` and ``CommitEnd``, and the status at
  ``CommitEnd`` is ``OK`` or any other code, so aborts are included,
* a bucket record's bucket is below ``bucket_count``, which is at most 8,
* ``finish_i`` comes once, between blocks, and no beat follows it,
* a new job starts only while ``finish_done_o`` is high.

The number of partials in a block is not limited, so the stream also fills
the ring and meets the hold-back of ``commit_ready_o``, which legal streams
never reach. One partial, chosen by the solver, carries a one in the low bit
of its time in range and every other partial a zero. The ring and the table
only move partials, so this watched partial stands for any partial. Ghost
state records whether its block committed or was rewound and counts its
arrivals at the table.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked at
   * - the watched partial enters the table only after its block committed,
       so never when the block ended flagged or aborted
     - ring output
   * - it enters at most once, at most 10 cycles after the cycle in which
       its ``CommitEnd`` is taken, and before ``finish_done_o`` rises
     - ring output
   * - every partial that enters the table is written two cycles later, and
       the watched one to its own bucket, with no other write
     - table write port

Ten cycles is the three-cycle path of the drain plus seven partials ahead in
a ring of eight. A cover run reaches each case: a rewound watched partial
at ``finish_done_o``, a committed one written before it, the ten-cycle bound
exactly, a held-back bucket record, and a second job after a committed
partial. The RAMs and data-only flops start at zero in the proof, so stale
entries are reached only through the second job.

A simulation cannot choose a partial freely, so the concurrent assertions at
the end of ``mcs_agg`` check the two properties on counts. The number of
partials of blocks that ended ``OK`` and a sum over their contents are taken
from the commit stream with a decode of their own, and the same count and
sum are kept of the partials that leave the ring. A partial may leave the
ring only while fewer have left than were committed, and whenever the ring
is drained both counts and both sums must be equal. The table checks that it
writes only for a partial that entered it two cycles before.

Verification
------------

The unit testbench in ``dv/unit/reorder`` (``make unit-reorder``) contains
the dispatcher, eight real result queues, the reorder unit, the merge, the
pattern unit and the aggregator, connected as in ``mcs_top``. Outside the B
phase of a join the merge's items pass the pattern unit, and about a third of
the plain jobs are pattern jobs whose interval records carry a class. Their
episodes are compared with class intervals and episodes that the harness
forms from the specification, with ``T`` and ``U`` drawn from 0, small
values, powers of two and values near all ones. Seeds 1 to 8 give 60 to
1,139 episodes each, of which 0 to 5 join a hold across a block edge, so
joined episodes are exercised mainly by the top-level tests. The C++ harness offers candidates in
block order, plays the eight lanes and their integrity and payload ports with
random readiness, and pushes each accepted block's records, block end and
summary into its lane queue in random order across lanes and at random times.
A block's bucket partials are pushed as ``RecordBucket`` records among its
intervals, with strictly increasing buckets, and its summary follows its last
partial, before or after its block end. Some jobs give one block partials in
half or more of the buckets, which holds the drain back so that the short
blocks after it drain back to back, and confine the other blocks to a window
of one to three buckets, so that one bucket is updated in consecutive cycles.
Some of those blocks touch all 1,024 buckets and fill the partial ring.
It also plays the error manager, which answers ``policy_abort_o`` with
``abort_i`` one to three cycles later, and the write DMA, which keeps a
speculative and a committed list of result records. Each run covers 60 jobs
with random sizes, rates, bucket settings, host aborts and error policies.
Every 15th job, from the second on, is a fill job: more candidates than the
lanes have credits, most with payloads of 65,536 bytes, all ports ready, and
lanes that push nothing until every lane has held four blocks for 50 cycles.
The harness checks that no offer appears while every lane holds four blocks,
and fails the run when the lanes never all fill. With seed 1 the four fill
jobs give 68,031 cycles in which every lane holds four blocks. About a third
of the other jobs are A phases of a join, with a random window range on every
candidate and random readiness on the window ports, and some are B phases.
Every A-phase block launched with windows must get one window command on its
lane with the address and count of its range, and no other block may get
one. Under abort the harness hands over up to three more candidates as
``ABORTED``, as the join walk does. In B phases the harness plays the window
writer, which reports room up to a chosen commit and then none, and reports
each commit of the merge one cycle after the pulse while it reported room, as
the writer does, and 1 to 6 cycles after it otherwise. Two jobs in every 15
are B phases without buckets, and in most of them the writer reports a final
overflow from the commit of a chosen block, up to three commits after its
room ran out, which a final-status block often follows. In every other job
the harness sends stray reports and room, which the reorder unit must ignore.
With seed 1 the B phases owe 343 reports, 293 entries start on room, and four
overflow stops abort 60 blocks. The join settings are drawn from a generator
of their own, so a plain job sees the same draws as before. Every expected
value comes from the harness's own model of the specification.

.. list-table::
   :header-rows: 1

   * - Check
     - Reference
   * - sequence number, bucket position and edge, address and length of
       every offer
     - sequence position, and the position and edge of ``base_time`` from
       128-bit division, in jobs with bucket counts of 0, 1, 2 to 60 and
       1,024, widths down to 1, times that go back, and edges held at 2^64
   * - lane choice
     - outstanding bytes and queue levels two cycles before the offer
   * - commit stream order and content, records only for the head block
     - the blocks' own records and summaries in block order
   * - one status per taken candidate, in block order, with code and offset
     - final status, summary status, or ``ABORTED`` once the abort is seen
   * - no block after a flagged one under the abort policy, one policy pulse
     - status stream
   * - in the B phase without room, no block started and no later status
       between a ``CommitEnd`` and the window writer's report, ``idle_o`` low
       meanwhile, and every block after a final overflow ``ABORTED``
     - the stand-in writer's reports
   * - credits per lane in order, never above four blocks, no offer while
       every lane holds four
     - blocks accepted by each lane
   * - committed result records, no record taken with a pulse
     - join rule of the specification over the blocks that ended ``OK``
   * - aggregate area beats and bucket beats
     - fold over the summaries and the bucket partials of the blocks that
       ended ``OK``, in block order

The proofs in ``formal`` (``make formal``) run SymbiYosys on small wrappers
with two lanes, a dispatch-order queue of four entries and result queues of
four records. The wrappers number candidates and dispatch-order entries
modulo 8, which is more than can be outstanding, and check their properties
with immediate assertions. Data-only flops start at zero in the proofs.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Properties
     - Method
   * - ``fv_dispatch``
     - every candidate leaves as one dispatch-order entry in order with its
       sequence number, the offer is on one lane of all four ports and
       carries its sequence number, each port takes every offer once, the
       window port only in the A phase and once for every block launched
       with windows, at most ``Cfg.lane_blocks`` (four) blocks per lane
     - unbounded (PDR)
   * - ``fv_reorder``
     - one status per entry in queue order, none lost when idle, commit
       stream framed by start and end, lane queues not read under abort, and
       in a B phase no start, end or later status while a window commit
       report is owed, with the writer's room report held low
     - unbounded (PDR)
   * - ``fv_reorder``
     - credits only for blocks a lane holds, and a head block whose records
       and summary are queued leaves the dispatch-order queue within seven
       cycles in which the commit stream and the status port are ready,
       outside the B phase
     - bounded, 20 cycles from reset (BMC)
   * - ``fv_bucket``
     - a partial of a block that is not committed never enters the bucket
       table, and a committed one is written to it once, with a ring and a
       table of eight entries
     - unbounded (PDR)

The same properties run in simulation as concurrent assertions in the RTL.
Under line coverage (``make cov-unit-reorder``, seed 1) the testbench reaches
every line of the five units, the partial ring and the bucket table except
the default branches of the state machines and of the commit kind decode,
which no legal encoding reaches. The reorder unit's abort of a streaming
block is reached only six times in that run.
The aggregator's commit proof is described with the aggregator. The proofs
do not cover the merge, and the bucket walk runs with a bucket count of zero.

The bucket path has these concurrent assertions, which run in simulation:

.. list-table::
   :header-rows: 1

   * - Module
     - Properties
   * - ``mcs_dispatch``
     - position at most ``bucket_count + 1``, low bound at most the high
       bound and below 2^64, high bound 2^64 at position
       ``bucket_count + 1``, low bound 0 at position 0, one step at a time,
       no walk without buckets, a launched block inside its position's
       bounds, offered position and edge in range
   * - ``mcs_bucket_ring``
     - occupancy at most 1,024, read pointer <= mark <= write pointer
       modulo the ring, no push into a full ring, one event per cycle, write
       pointer equal to the mark after every ``CommitEnd``, mark kept by a
       rewind, no drain at the mark, every drain delivered two cycles later
   * - ``mcs_bucket_table``
     - no partial during the write-out, a partial holds samples, each stage
       follows the one before, written bit set after a write, a forwarded
       entry is the one of the matching stage and the fold stage wins, no
       count overflow, no write without a partial two cycles before, output
       queue room for every read, write-out beats held while not taken
   * - ``mcs_agg``
     - partial buckets below ``bucket_count`` and increasing within a block,
       ring and pipeline empty once the write-out starts, ``commit_ready_o``
       low only for a bucket record at a full ring, no partial into the table
       beyond those of blocks that ended ``OK``, and counts and content sums
       equal whenever the ring is drained

Each unit was also synthesized on its own at the slow corner with the unit
layout constraints (30 percent of the cycle for input and output delay). The
slack is the synthesis estimate of the layout, which buffers high-fanout nets
as layout will, before any repair. The aggregator was synthesized again with
the time buckets (``pnr-synth-UNIT`` on the working tree), the dispatcher
with the window port, the reorder unit with the window commit report, and
the merge before them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack (ps)
   * - ``mcs_dispatch``
     - 23,054
     - 9
   * - ``mcs_reorder``
     - 3,975
     - 282
   * - ``mcs_merge``
     - 3,656
     - 292
   * - ``mcs_agg``
     - 15,232, of which 48 are 128 x 64 register file macros
     - 96

Synthesis trades spare time for area, and reports that a build for speed
would leave about 866 ps (dispatcher) and 915 ps (aggregator) to spare, so
these slacks are small by choice of the tool. The dispatcher's worst path
runs from the high bound through the forward sum back into the high bound,
and the aggregator's through the write-out address incrementer. The fold
stage, from the table RAM's row select to the written entry, has 569 ps to
spare in the plain path report. That report, without the buffering of the
estimate, shows a worst slack of -123 ps for the dispatcher, on the window
address adder, and -30 ps for the aggregator, on the write-out address
incrementer.

With the window port the dispatcher has 8,405 pins, which need a die of at
least 202 um. Laid out on a die of 204 um (``pnr-signoff-mcs_dispatch``), it
routes without violations with a worst setup slack of 170 ps at the slow
corner and 933 ps at the fast corner, and a worst hold slack of 56 ps and
14 ps. The routed netlist is equal to the RTL.

The reorder unit's worst path runs from a lane's summary valid through the
head lane's select to the summary pops. Laid out on its die of 192 um
(``pnr-mcs_reorder``), it routes without violations with a worst setup slack
of 714 ps at the slow corner and 892 ps at the fast corner, and a worst hold
slack of 70 ps and 21 ps. The routed netlist is equal to the RTL and leaves
reset with known control outputs.
