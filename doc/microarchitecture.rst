Mineral-CSE microarchitecture
=============================

The engine is one clock domain. ``mcs_top`` instantiates one module per unit
and connects them by name. The lane slice (``mcs_lane_slice``: decoder,
window splitter, predicate lane, span stage, interval builder, aggregate lane,
partial arbiter and result queue) is replicated ``Cfg.lanes`` times, and
nothing else is. Widths and record layouts are in ``mcs_pkg``.

.. code-block:: text

     AXI4-Lite ──► front end ──────────────────────────────────────────────────► completion, irq
                      │ job, phase                                ▲ query done
                      ▼                                           │
   AXI4 R ◄──► read DMA ◄── directory scanner ──► join walk ──► dispatcher ──► reorder ──► merge ──► pattern ──► write DMA ──► AXI4 W
                  │  ▲            │ statuses                      │ blocks   ▲   │           │               agg ──┘ ▲
                  │  └ payload, windows ◄─────────────────────────┘          │   └─► error manager ─────────────────┘
                  │               │                                          │               └─► window writer ──► write DMA
                  ▼               ▼                                          │
              integrity ──► lane x N ──► window split ──► predicate ──► build/agg lane ──► result queue

Conventions
-----------

Every stream between units uses a valid and ready pair. A transfer happens in
a cycle where both are high. Valid never depends on ready in the same cycle,
and the payload is held stable while valid waits for ready. A stream named
without a ready (``rd_data``, ``drain``, lane beats, verdicts, credits) must be
taken in the cycle it is presented, because its space was reserved earlier.

``job_start`` is a one-cycle pulse from the front end. ``job`` is valid from
that cycle until the next ``job_start`` and never changes in between. Every
unit clears its per-job state on ``job_start``. ``abort`` is a level from the
error manager that rises when an abort is decided and stays high until the
next ``job_start``.

Units and their boundaries
--------------------------

Job front end
~~~~~~~~~~~~~

``mcs_front_end`` holds the registers (``mcs_regs``), job sequencing
(``mcs_job_ctrl``), the descriptor fetch (``mcs_sq_fetch``), the completion
writer (``mcs_cq_write``) and the interrupt (``mcs_irq``). It fetches a
descriptor as one 8-beat read on read client 0, validates it and pulses
``job_start``. ``job_active`` is high from ``job_start`` until
``query_done``. ``host_abort`` pulses when an ``ABORT`` write names the
running job while ``job_active`` is high. After ``query_done`` it pulses
``finish``, waits for every unit's ``finish_done`` and for ``write_idle``,
then writes the completion entry on write client 4, waits for its
acknowledgement, advances ``CQ_TAIL`` and updates the interrupt. A job that
fails validation, or a descriptor read error, goes straight to the completion
entry without ``job_start``. A join job reads and validates its B descriptor
on the same client before the first ``job_start``, and runs as two jobs
back to back, one per phase (see `As-of join`_). A pattern job reads and
validates its 32-byte extension in the same way, as a one-beat read, and
runs as one job whose query phase starts at its ``job_start``.

Read DMA
~~~~~~~~

``mcs_rd_dma`` issues every read. It owns 16 slots of 1 KiB in a reassembly
buffer (``mcs_rd_reasm``). ``ARID`` is the slot number. A read is issued only
when a slot is free, and for payloads only when the lane's input FIFO has
room for the whole burst reserved.

Header clients (0 descriptor, 1 directory, 2 candidate, 3 window list) send ``rd_cmd_t``
commands of 1 to 32 beats that never cross a 1 KiB boundary. Their data comes
back on ``rd_data`` in command order per client, one beat per cycle at most,
with ``last`` on the final beat of each command. ``error`` is the beat's own
``RRESP`` and is not carried to later beats. A command outside its region
(the job window for clients 1 and 2, the submission ring or the B
descriptor of a validated join job for client 0, the join area for client 3)
is not issued and returns all its beats with ``error`` set.

The dispatcher sends one ``payload_cmd_t`` per block on the lane's payload
port. The read DMA fetches ``ceil(length / 32)`` beats from ``addr`` in bursts
split at 1 KiB boundaries. It keeps a credit of free input FIFO lines per lane
(``Cfg.lane_fifo_lines`` at ``job_start``), takes a burst's beats from it at
issue and adds one for every ``line_free`` pulse from the lane. Completed
slots drain in issue order per lane, one beat per cycle in total, on the
``drain`` stream with ``first`` on the payload's first beat and ``last`` on its
final beat. ``read_error`` is set on a beat that returned an error and on
every later beat of the same burst. A payload outside the job window is not
issued. The scanner's ``WINDOW`` check keeps every payload inside the job
window, so no payload command can fail that check, and an assertion says so.

Beats of different lanes may alternate on the drain from one cycle to the
next, and each lane's beats keep their order. A burst drains while it arrives,
so a slot does not wait for its last beat. A lane whose block timed out sends
a payload skip, and the read DMA then completes that payload with filler
beats. ``mem_wait`` tells the watchdog, per lane, that the lane's oldest
undrained beat waits for memory on an issued read (see `Decode watchdog`_).

In the A phase of a join job the dispatcher also sends each block's window
range, and the read DMA fetches those windows into the lane's window queue
(see `Window fetch`_). Window beats share the drain with payload beats and
carry ``window``.

On ``abort`` the read DMA issues nothing more, drops queued payload commands
and drops the data of payload reads still in flight. Header reads in flight
still deliver their beats, because the scanner waits for them. Commands of clients 1 and 2 are
still accepted under ``abort`` and answered with error beats without a read,
so a scanner with a command pending can finish. ``idle`` is high when no slot is
outstanding and nothing is queued or draining. A slot outstanding for more
than ``4 * WATCHDOG`` cycles raises ``mem_timeout``.

Directory scanner
~~~~~~~~~~~~~~~~~

``mcs_dir_scan`` runs both passes and owns the header-valid and candidate
bitmaps (``mcs_ram_1rw``, 256 words of 256 bits each). The directory pass
reads the directory in 1 KiB commands on read client 1 with up to 16 in
flight, checks each entry with ``mcs_hdr_check`` and its header CRC with
``mcs_crc32c``, evaluates the zone map with ``mcs_zone_eval`` one header per
two cycles, and sends a ``status_event_t`` for every block that is not a
candidate. It records the lowest flagged block index. The candidate pass
(``mcs_cand_walk``) walks the bitmaps, reads runs of consecutive candidate
entries plus the following header-valid entry in commands of at most 1 KiB on
read client 2, checks them again, and sends each candidate to the dispatcher
as a ``block_t``. ``header_state`` is the CRC-32C register after the 64
masked header bytes, before the final inversion. A candidate that failed the
candidate pass carries its final status in ``status``. The dispatcher leaves
``seq``, ``start_bucket`` and ``bucket_edge`` to be filled in.

Under ``abort`` during the directory pass the scanner sends ``ABORTED`` for
every block from the first unclassified index to the block count and for
every candidate already classified. Under ``abort`` during the candidate pass,
or when the walk reaches the lowest flagged index under the abort policy, it
sends ``ABORTED`` for every candidate it has not passed on. ``done`` is high
once both passes are over, every status event is accepted and no read of its
own is outstanding.

Dispatcher
~~~~~~~~~~

``mcs_dispatch`` takes candidates in block order and gives each the next
sequence number modulo 128. A candidate with a final status gets only a
dispatch-order entry. Any other candidate is given to a lane with a free
credit (``Cfg.lane_blocks``, four per lane, returned by the reorder unit when
the block commits),
choosing the fewest outstanding payload bytes and then the emptiest result
queue. It is then offered on three ports at once, the lane's block port, the
integrity checker's block port for that lane (same ``lane_block`` data) and
the read DMA's payload port, and its dispatch-order entry is queued. The
dispatch-order queue holds ``Cfg.blocks_in_flight`` entries, and an entry
leaves it only when the reorder unit has loaded its status, so the queue bounds
the blocks in flight. Each block leaves with the bucket position of its
``base_time`` (see `Time buckets`_). Under ``abort`` it accepts no more
candidates, finishes the entries it has, and ``idle`` rises once nothing is
pending.

Integrity checker
~~~~~~~~~~~~~~~~~

``mcs_integrity`` keeps one CRC-32C state per lane. It loads a block's
``header_state`` at the block's first payload beat, so a lane's second block
never disturbs the CRC of its first. It passes each drain beat to its lane
with the number of payload bytes in the beat (32, or fewer on the last beat),
and after the last beat it sends the lane one verdict (``verdict_ok`` high when
the CRC matches). Verdicts arrive in block order per lane.

Decode lane
~~~~~~~~~~~

``mcs_lane`` accepts up to ``Cfg.lane_blocks`` blocks, four, one decoding and
three filling, so a
lane whose short block waits for earlier blocks to commit still has work. Its
input FIFO of ``Cfg.lane_fifo_lines`` lines of 32 bytes sits behind
``mcs_ram_1r1w``. Each line the lane consumes gives one ``line_free`` pulse.
It emits ``elem_t`` elements in time order: ``ElemRun`` carries ``count``
samples of ``value0`` from ``time_start`` at ``step``. ``ElemSamples``
carries one or two literal samples, ``value0`` at ``time_start`` and
``value1`` one step later. Every block ends with exactly one ``ElemEnd`` that
carries its status (``OK`` or the flag code) and offset. Sample elements of a
flagged block may precede its end element, and are discarded downstream.
The end element waits for the block's verdict. After a fault the lane discards
the rest of the block's beats up to ``last``. ``timeout`` ends the current
block at once with ``WATCHDOG`` and sends a payload skip. ``abort`` discards
everything, including beats still arriving. ``busy`` is high while the lane
holds a block, ``block_start`` pulses in the cycle in which a block
becomes the decoding block, and ``starved`` is high while the decoding block
needs a beat that the input FIFO does not hold. Every element carries its block's
``bucket_pos`` and ``bucket_edge``. Beside each element the lane gives
``elem_last``, the timestamp of its last sample, ``time_start + (count - 1) *
step``, or 0 with an end element. The lane sees ``abort`` and ``job_start`` one cycle late. It takes
no block, beat or verdict in the cycle after ``job_start``, which the
directory pass guarantees, and it takes and drops blocks offered under
``abort``. The offset of a ``WATCHDOG`` status is the parse position.

Predicate lane and divider
~~~~~~~~~~~~~~~~~~~~~~~~~~

``mcs_pred_lane`` evaluates the predicate for each element and sends
``pred_out_t`` words in time order: either up to two pieces, each a stretch of
samples that all match or all fail, or a ``block_end`` carrying the end
element's status and offset. A run that a time-term edge splits strictly
inside becomes several pieces. The edge index
``ceil((edge - time_start) / step)`` comes from the shared ``mcs_div64``,
which serves the lanes round-robin. The edges of a term ``[low, high]`` are
``low`` and ``high + 1``. Term bounds are converted to keys once per job with
``mcs_float_key``. The lane also keeps the bucket cursor, cuts matching
pieces at bucket edges and tags every piece with its bucket position (see
`Time buckets`_).

Linear segments
~~~~~~~~~~~~~~~

A linear segment leaves the decode lane as one ``ElemLinear`` element with
``value0`` the first sample, ``value1`` the last sample, ``slope``, ``count``,
``time_start`` and ``step``. The lane parses it on the run path and forms
``count * slope`` in a pipelined multiply ahead of the current-value register,
so that loop stays one add. Its range-check stage also compares both ends
with the job's value edges and sets ``crossing`` when an edge ``B`` lies in
``(first, last]`` or ``(last, first]``. A segment that faults sends no
``ElemLinear`` element, because its fault ends the block.

At ``job_start`` the predicate lane's setup stage forms the value edges of an
integer job. Each value term whose range is not empty gives its low bound and
its high bound plus one, both taken from the low 32 bits of the descriptor
field, sign-extended to 33 bits, so that a high bound of 2^31 - 1 gives an
edge that no sample reaches. The distinct edges are sorted ascending, at most
16, and the decode lane takes them from the setup stage. A binary32 job has no
value edges.

``mcs_ramp_split`` is the first stage of the predicate lane. Every element
other than ``ElemLinear`` passes through it unchanged as a ``split_word_t``
with no piece. A linear element whose ``crossing`` is clear leaves as one word
with one piece, in the cycle it arrives when the splitter's queue is empty.
The splitter repeats the edge compares itself and uses the mark only to take
this bypass. The piece sum of the bypass and the edge compares are parallel
prefix trees, and the first edge of a crossing element is taken from the
compare mask without counting the edges below its first sample. A crossing
element issues one division per crossed edge into its own pipelined
``mcs_cross_div``, which accepts one division per cycle, and waits in an
in-order queue at least as deep as the divider's latency while later elements
enter behind it. A division is issued only against a reserved result slot. For
a rising segment each edge with ``first < B <= last``, taken in ascending
order, cuts before sample ``k`` with ``k - 1 = ceil((B - first) / s)``. For a
falling segment each edge with ``last < B <= first``, taken in descending
order, cuts before sample ``k`` with ``k - 1 = floor((first - B) / |s|) + 1``.
Cut indices then never fall. The dividend is below 2^33, the divisor below
2^32 and the quotient below 2^16. Two edges can fall between the same two
samples, so only cuts whose index rises above the previous cut are kept, and
no piece of zero samples is ever sent. Each piece carries its count, first and
last value, their sum ``a + b`` and its first timestamp, and a word carries up
to two pieces in sample order, so a segment that crosses ``c`` edges leaves in
at most ``max(1, c)`` cycles. Abort and ``job_start`` empty the queue and
clear every divider stage. A decode watchdog timeout does not, because the
block's end element must still reach the reorder stage behind the elements
queued ahead of it.

The evaluation stage tests the value terms of a piece once, at its first
value, because no value term changes inside a piece. Every stage after the
splitter treats the second piece of a word as a full piece with a count and a
span of its own. The piece walk treats a linear piece like a run piece. It
splits a two-piece word into two words when either piece holds a time-term
edge or a bucket edge, when a bucket edge falls between the two pieces, or
when the second piece starts at or above a time term's high bound. A
time-term edge or bucket edge inside a piece is found with the shared
divider, and the values on each side of that cut are formed with a multiply
by the slope, so each part carries its own first value, last value and
``a + b``. The aggregate lane takes up to two linear pieces per word. Each
adds count ``n``, the minimum and maximum of ``a`` and ``b``, first ``a``,
last ``b``, ``(n * (a + b)) / 2`` to the sum and ``n * step`` to the time in
range. ``n * (a + b)`` is even and below 2^48 in magnitude, and the product
is formed before the halving.

Interval builder and aggregate lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both take every ``pred_out_t`` word together. ``mcs_result_build`` joins
matching pieces into ``RecordInterval`` records with ``at_first`` (the interval
starts at the block's first sample) and ``at_last`` (it ends at the block's
last sample), and pushes a ``RecordBlockEnd`` after the block's last interval.
``mcs_agg_lane`` accumulates the block's ``summary_t`` over matching pieces and
pushes it at ``block_end`` with the status and offset. It also sums one
bucket partial per bucket that the block's matching pieces touch and pushes
each as a ``RecordBucket`` record into the record FIFO, ahead of the block's
``RecordBlockEnd``. Both units share their first pipeline stages.

Result queue
~~~~~~~~~~~~

``mcs_result_queue`` holds ``Cfg.result_queue_depth`` records in an
``mcs_fifo`` and the summaries in a four-entry ``mcs_fifo``. ``level`` is the
record count. ``stall`` is high while the record FIFO is full. It is flushed
on ``abort`` and on ``job_start``.

Lane slice
~~~~~~~~~~

``mcs_lane_slice`` connects the units of one lane, and ``mcs_top``
instantiates it once per lane as ``g_lane[i].u_slice``. The shared divider
stays in ``mcs_top``, so its request and response wires pass through the
slice's ports as they are. The decode lane, the bucket cursor, the interval
builder and the aggregate lane read the job fields they need from copies.
Each lane loads its copies under a condition local to that lane, so synthesis
cannot merge the copies across lanes and the timing of each lane stays
separate.

.. list-table::
   :header-rows: 1

   * - Ports
     - Unit
   * - ``timeout_i``, ``timeout_number_i``, ``block_*``, ``beat_*``,
       ``line_free_o``, ``verdict_*``, ``busy_o``, ``block_start_o``,
       ``block_number_o``, ``starved_o``, ``skip_*``
     - ``mcs_lane``
   * - ``timeout_i``, ``timeout_number_i``
     - ``mcs_window_split`` as well, for a block that waits for its windows
   * - ``win_beat_*``, ``win_line_free_o``, ``win_starved_o``,
       ``win_wait_pos_o``, ``win_skip_*``
     - ``mcs_window_queue`` and ``mcs_window_split``, with the queue's and
       the splitter's window-only skips merged onto ``win_skip_*``
   * - ``div_*``
     - ``mcs_pred_lane``
   * - ``head_rec_*``, ``head_sum_*``, ``level_o``
     - ``mcs_result_queue``

Each stream between two units of the slice passes through an ``mcs_skid``
buffer. Its ``in_ready`` is the inverse of the valid flop of its one spare
entry, so no ready crosses a unit boundary without a flop. A word passes
straight through while the spare is empty, and the spare catches it only in a
cycle where the receiver stalls. Every sender of the slice drives its valid
and payload from flops, so a valid also crosses at most one unit between
flops, and the buffer adds no latency. The decode lane keeps the oldest
element of its element queue in a head register for this, because the queue's
read multiplexer ahead of the splitter's pass-through did not meet the clock.
A push into an empty queue fills a free head directly, so an element still
leaves the lane in the cycle after its push. The spare and the
receiver's input stage together hold two words, so the slice still carries one
element per cycle.

.. list-table::
   :header-rows: 1

   * - Stream
     - From
     - To
     - Buffer
     - Added latency
   * - elements
     - ``mcs_lane``
     - ``mcs_pred_lane``
     - ``u_elem_skid``
     - none
   * - predicate words
     - ``mcs_pred_lane``
     - ``mcs_piece_span``
     - ``u_pred_skid``
     - none
   * - span words
     - ``mcs_piece_span``
     - ``mcs_result_build``
     - ``u_build_skid``
     - none
   * - span words
     - ``mcs_piece_span``
     - ``mcs_agg_lane``
     - ``u_agg_skid``
     - none
   * - records
     - ``mcs_result_build``
     - ``mcs_part_arbiter``
     - ``u_record_skid``
     - none
   * - partials
     - ``mcs_agg_lane``
     - ``mcs_part_arbiter``
     - ``u_part_skid``
     - none
   * - records and partials
     - ``mcs_part_arbiter``
     - ``mcs_result_queue``
     - no buffer
     - none
   * - summaries
     - ``mcs_agg_lane``
     - ``mcs_result_queue``
     - no buffer
     - none, but may wait for a partial as described below

The buffers pass words straight through because a lane's credit returns
only when its block commits, so latency in the slice lengthens the credit
round trip. A buffer that also registers its output adds a cycle per
boundary, four from element to record, and lowered the ``throughput`` test
on seeds 1 to 4 by 0.07 to 0.13 GB/s, to below 10.0 GB/s on two of them,
with the header bytes of both passes then counted in the figure. The
last two streams need no buffer because the result queue's ``rec_ready_o``
and ``sum_ready_o`` are compares of its FIFO levels. The arbiter is the only
logic between that level and the record and partial buffers.

The span word forks to the two span buffers. It is taken when both have
room, and each buffer is offered the word only while the other has room, so
both take it in the same cycle. Both conditions are flops, and a buffer's
ready falls only after it catches a word, so an offer to one branch is held
until it is taken.

The arbiter places a partial by the summary, which the aggregate lane loads
once its last partial of the block has left (see `Partials`_). That partial
may still wait in the spare of the partial buffer when the summary is
loaded, so the slice holds the summary back from the queue and the arbiter
until it has gone to the arbiter. A flag marks a partial in the spare as
ahead of the waiting summary, and a second flag marks one caught while a
summary waits, which belongs to the next block. When the summary enters the
queue, the second flag becomes the first.

``abort`` and ``job_start`` clear every spare and both flags. A word offered
to a buffer in such a cycle and taken by it is dropped.

Reorder
~~~~~~~

``mcs_reorder`` takes dispatch-order entries in sequence order. For an entry
with a final status it sends that status to the error manager and moves on.
For any other entry it sends ``CommitStart``, then every record of that lane's
queue up to the block end as ``CommitRecord``, then ``CommitEnd`` with the
block's summary, then the status event, and returns the lane's credit. Only
the head block streams. A flagged head under the abort policy raises
``policy_abort``, and so does a flagged final-status entry. After
``policy_abort`` the reorder unit commits nothing more and keeps ``idle`` low
until ``abort`` rises, so the error manager must answer every pulse with
``abort``. Under ``abort`` it ends a block that is streaming with a
``CommitEnd`` whose summary status is ``ABORTED``, then sends ``ABORTED`` for
every remaining dispatch-order entry. ``idle`` is high when no entry is
waiting or in progress.

Merge
~~~~~

``mcs_merge`` holds the last interval of the committed stream open and keeps a
copy of it taken at each ``CommitStart``. A ``CommitRecord`` joins the open
interval under the rules of the interface specification, or closes it and
opens a new one. A closed interval goes to the write DMA's result port
through ``mcs_pattern`` (see `Duration patterns`_). On a
``CommitEnd`` with status ``OK`` it pulses ``res_commit``. On any other status
it pulses ``res_rewind``, restores the open interval from its copy and closes
it, then pulses ``res_commit``. The closing write of the restored interval
waits for ring space like any other record, except during an abort, when the
write DMA drops it. On ``finish`` it closes the open interval,
commits, and raises ``finish_done`` once the write DMA has taken it. A commit
or rewind pulse applies to every record taken in earlier cycles, and never
falls in a cycle in which a record is taken.

Aggregator
~~~~~~~~~~

``mcs_agg`` folds the summary of every ``CommitEnd`` with status ``OK`` into
the job's aggregates, and merges the bucket partials of every such block into
the bucket table (see `Time buckets`_). On ``finish`` it writes the 64-byte
aggregate area and ``bucket_count`` bucket entries on write client 3, then
raises ``finish_done``.

Error manager
~~~~~~~~~~~~~

``mcs_err_mgr`` takes status events from the scanner and the reorder unit,
writes each as one status byte (gathering bytes of one 32-byte line into one
strobed write), writes a quarantine entry (``mcs_qlog``) for every flagged
block, and counts the outcomes for the completion entry. It decides aborts
(host abort, policy abort, write error) and raises ``abort``. It runs one
``mcs_watchdog`` per lane, which measures how long the lane's decoding
block has waited for memory without a break (see `Decode watchdog`_) and
pulses ``timeout`` when that wait reaches ``WATCHDOG``. ``query_done`` pulses once the scanner is
done, the dispatcher and reorder unit are idle in the same cycle, the read DMA is idle and every
status byte has been taken by the write DMA. ``query_code`` holds the job's
completion code from then on.

Write DMA
~~~~~~~~~

``mcs_wr_dma`` issues every write as a single beat with ``AWID`` 0. The
result port takes ``result_record_t`` records and places them at the
speculative tail of the result ring. It waits while the ring is full, except
under ``abort``, when it drops and counts the record. ``res_commit`` moves the
committed tail to the speculative tail. ``res_rewind`` moves the speculative
tail back. ``result_tail`` (``RR_TAIL``) follows the committed tail once every
B response up to it has arrived. Each ``res_commit`` places a marker carrying
the new committed tail in the queue of outstanding writes, and ``RR_TAIL``
takes the marker's value when the marker reaches the head of that queue. The
tail must not be derived from the ring position of the last acknowledged
write, because a rewind makes the engine write the same ring slots again, and
the B response of the older write would then expose a slot whose new data is
still in flight. Clients 1 to 4 (status, quarantine,
aggregate, completion) send complete ``wr_cmd_t`` beats. Every address is
checked against its structure, and a write outside it is not issued and is
acknowledged with an error. Each B response is returned to its client as one
``ack_valid`` pulse with ``ack_error``. A B error on clients 0 to 3 or 5 sets
``write_error`` until the next ``job_start``. Client 5 takes windows from the
window writer and places them at a speculative tail in the join area, with
the same commit and rewind as the result port. It never waits for space,
because nothing frees join area space, and the window writer drops a window
that would pass the area's end. ``idle`` is high when nothing is
queued or outstanding.

As-of join
~~~~~~~~~~

A join job runs as two jobs back to back through the same units, first on
tag B and then on tag A (interface specification, section As-of join). Three
units serve only the join, and in a plain job each passes its traffic
unchanged without an added cycle.

.. list-table::
   :header-rows: 1

   * - Unit
     - Place
     - Function
   * - ``mcs_window_writer``
     - between the merge and write client 5, B phase
     - widens each interval that ends at its block's last sample by the
       as-of rule, clips a window that starts before the previous window's
       end, and writes the list into the join area with a speculative
       overflow flag
   * - ``mcs_join_walk``
     - between the candidate walk and the dispatcher, A phase
     - reads the window list once on read client 3, gives every candidate
       its window range (``first_window``, ``window_count``) and sends a
       candidate without a window on as ``PRUNED``
   * - ``mcs_window_split``
     - in every lane slice, between ``mcs_lane`` and ``mcs_pred_lane``
     - cuts elements at window edges and sets ``in_window``, and checks the
       block's windows

The front end sequences the phases. It validates both descriptors, pulses
``job_start`` with the B phase's fields (``join_phase_b`` set) and, after
that phase's ``query_done`` and ``finish``, waits until every write of the
phase, the window list included, has its B response. It then pulses
``job_start`` again with tag A's fields and the list length in
``window_total``, or with ``abort_at_start`` set when the B phase ended in an
abort, in which case the scanner sends ``ABORTED`` for every A block. The completion entry follows the A phase. Merge, aggregate
and bucket state clear at each ``job_start``, and the aggregator takes no
part in the B phase. The phase fields and the units' per-phase behaviour are
described in the join chapter of the unit documents.

Window fetch
~~~~~~~~~~~~

The dispatch entry of an A block carries its window range, and the read DMA
fetches those windows (16 bytes each, two per beat) into the lane's window
queue of ``Cfg.window_fifo_lines`` lines, 16 lines or 32 windows, which sits
beside the input FIFO. A window burst never crosses a 1 KiB boundary and
never exceeds the queue (512 bytes). Window commands wait in a queue of their
own with their own credit of window queue lines, taken at issue and returned
one per line consumed, in the same way as for payload. The two reservations
must stay apart, because a payload read that waits for window space behind a
window read that waits for payload space, or the other way round, deadlocks
the lane. Window reads are checked against the join area. A lane never waits
on a central feeder, and the decode watchdog counts a cycle in which the
window splitter waits for an issued read of a block's windows toward that
block, whether or not the lane still decodes it.

The window splitter keeps the current window and pops every window that ends
at or before an element's first timestamp. A run, a repeat string or a
linear segment that passes a window edge ``E`` is cut before sample ``k``
with ``k - 1 = ceil((E - t0) / step)``, from its own pipelined divider that
accepts one division per cycle. Behind the divider sits an in-order queue,
so an element that crosses no edge leaves in the cycle it arrives while the
queue is empty. A literal pair whose second sample lies at or past the
current window's end leaves as two elements. Each part takes its in-window
bit from its own first timestamp, and the predicate lane's evaluation stage
ANDs ``in_window`` into the sum of products. A block's end element uses its
windows up to the first that starts at or after the end of its last sample
and drops the rest. The window queue discards their lines and sends a
window-only skip, so the read DMA issues no further read for them.

Join budgets
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Budget
   * - window traffic, list read plus per-block window reads
     - about 7 % of the A phase's read bytes, with at most one window per
       512 bytes of A payload
   * - read slots held by window reads
     - about 2 of the 16, because a short window read holds its slot for the
       whole memory latency
   * - window queue
     - 16 lines of 32 bytes per lane
   * - window splitter rate
     - one element or one part per cycle, no added latency with its queue
       empty
   * - jobs without the join flag
     - never wait on the window path, so every earlier figure holds

Duration patterns
~~~~~~~~~~~~~~~~~

A pattern job divides its products into a hold and a recovery predicate
and reports every hold of at least ``T`` followed by a recovery within ``U``
(interface specification, section Duration patterns). The pattern is matched
on merged intervals, so it costs one step per interval and nothing per
sample.

.. list-table::
   :header-rows: 1

   * - Unit
     - Place
     - Function
   * - ``mcs_pred_lane``
     - lane slice
     - forms the hold and the recovery sum and gives every element, part and
       literal sample a class (hold, recovery or none) in place of its match
       bit
   * - ``mcs_result_build``, ``mcs_agg_lane``
     - lane slice
     - build intervals of one class each and mark recovery records, and
       aggregate the hold samples
   * - ``mcs_merge``
     - commit path
     - joins only intervals of the same class, and sends block start, commit
       and rewind markers in order with its closed intervals
   * - ``mcs_pattern``
     - between the merge and the write DMA's result port
     - one register stage in other jobs. In a pattern job it holds at most
       one waiting hold, checks ``e - s`` against ``T`` and forms the
       deadline ``e + U``, writes an episode record when the next recovery
       interval starts in time, and turns the markers into the write DMA's
       commit and rewind

The result ring path is merge, pattern unit, write DMA. The merge sends its
intervals and markers on an item port to the pattern unit and, in the B
phase of a join, its records and pulses on a record port to the window
writer, so the pattern unit takes nothing in that phase. The write DMA
commits and rewinds its speculative tail on the markers as they leave the
pattern unit, so records and their commit stay in order. The front end's
``finish_done`` takes the pattern unit's in place of the merge's, so the
completion entry waits until the unit has passed the job's last record. A
job without the pattern flag passes the unit through its one register
stage. The pattern chapter of the unit documents gives the
design.

Time buckets
------------

Buckets are built in four places. The dispatcher finds the bucket position of
each block's ``base_time``. The predicate lane carries that position through
the block, cuts matching runs at bucket edges and tags every piece. The
aggregate lane sums one partial per bucket and block and queues it with the
block's records. The aggregator holds the partials of the head block apart
from the committed table and merges them only when the block commits ``OK``.

Positions
~~~~~~~~~

A bucket position is an 11-bit number. Position 0 lies before the origin,
position ``b + 1`` is bucket ``b``, and position ``bucket_count + 1`` lies at
or after the end of the last bucket. Each position has a low and a high
bound, and ``bucket_edge`` is the high bound, the first timestamp of the
next position. Bounds are 65 bits wide and are held at 2^64 once they reach
it, so the last reachable bucket's high bound may be 2^64 and no timestamp
ever passes it.

.. list-table::
   :header-rows: 1

   * - Position
     - Low bound
     - High bound
   * - 0
     - 0
     - ``origin``
   * - ``b + 1``
     - ``origin + b * width``
     - ``origin + (b + 1) * width``, at most 2^64
   * - ``bucket_count + 1``
     - ``origin + bucket_count * width``
     - 2^64

With a bucket count of zero every block gets position 1 and a high bound of
2^64, so no sample is ever in a bucket.

Dispatcher walk
~~~~~~~~~~~~~~~

The dispatcher's hold stage keeps a cursor of position, low and high bound,
loaded at ``job_start`` with position 0, low 0 and high ``origin``. While the
held block's ``base_time`` is at or above the high bound and the position is
below ``bucket_count + 1``, the cursor steps forward: the low bound takes the
high bound, and the high bound adds ``width`` (saturating at 2^64), or becomes
2^64 when the new position is ``bucket_count + 1``. With a bucket count of
zero the cursor does not walk, and every block leaves with position 1 and
2^64. While
``base_time`` is below the low bound and the position is above 0, it steps
back: the high bound takes the low bound and the low bound subtracts
``width``, or becomes 0 when the new position is 0. One step is taken per
cycle, so a block costs as many cycles as positions it moves, and the walk
never divides. A backward step never starts from a held bound, because the
cursor only reaches a position whose low bound is 2^64 when a timestamp is at
or above 2^64, which does not exist. Blocks normally come in increasing time,
so the walk over a job costs about ``bucket_count`` cycles in total. A block
whose time goes back, as after an ``ORDER``-flagged block, makes the cursor
walk back. An archive whose blocks jump back and forth across the whole
bucket range costs up to ``bucket_count`` cycles per candidate in the hold
stage, which starves the lanes. This is accepted, because only a damaged
archive does it. The block leaves with ``bucket_pos`` and ``bucket_edge`` (the
high bound), and the lane copies both into every element of the block.

Cuts in the predicate lane
~~~~~~~~~~~~~~~~~~~~~~~~~~

The predicate lane loads its cursor (position and high bound) from the first
element of each block and only moves it forward inside the block, because an
``OK`` block's samples increase in time. The cursor never moves past position
``bucket_count + 1``, whose high bound is always 2^64. A forward step adds
``width`` to the high bound (saturating at 2^64), or sets it to 2^64 when the
new position is ``bucket_count + 1``. Before a piece leaves, the cursor steps
forward, one edge per cycle, while the piece's first sample is at or above the
high bound. A matching piece whose last sample is at or above the high bound
is cut there like a run at a time-term edge. The first cut of a piece takes
the shared divider's ``ceil((edge - start) / step)``. When the rest of the
piece still reaches the next edge, the lane asks the divider once more for
``width / step`` (quotient ``q``, remainder ``r``) and from then on finds
each further cut by addition: with ``o`` the distance from the last edge to
the first sample at or after it (``0 <= o < step``), the next piece holds
``q + 1`` samples and ``o`` becomes ``o + step - r`` when ``r > o``, and
otherwise ``q`` samples with ``o`` becoming ``o - r``. A piece leaves with the
cursor's position and the walk goes on with the rest. A piece that does not
match is never cut at a bucket edge, and its position is not used. A literal
pair whose second sample lies at or above the high bound leaves as two words,
so each word's pieces share one position.

The cost per edge is one cycle for an edge that falls between samples, and
for edges inside a matching run at most two divisions per run and then one
cycle per edge. An element that crosses no edge keeps the lane at its full
rate. A flagged block's positions may be wrong once its time goes back, but
its partials never reach the table. Assertions check that the position never
exceeds ``bucket_count + 1`` and that the high bound is 2^64 there.

Partials
~~~~~~~~

The aggregate lane keeps one open partial: position, matching sample count,
time in range, and the minimum and maximum with their keys. A matching piece
at a position from 1 to ``bucket_count`` folds into the open partial when the
positions are equal. Otherwise the open partial, if it holds a sample, is
pushed as a ``RecordBucket`` record for bucket ``position - 1`` and the piece
opens a new one. A piece at position 0 or ``bucket_count + 1`` folds into the
block summary only. At ``block_end`` the open partial is pushed, then the
block's ``RecordBlockEnd`` follows it. Records and partials of a lane share the
record FIFO, so the reorder unit streams a head block's partials with its
intervals. A small arbiter in front of the FIFO keeps every partial of block
``k`` after the ``RecordBlockEnd`` of block ``k - 1`` and before that of block
``k``. Partials of one block have strictly increasing bucket numbers, and a
block pushes at most ``bucket_count`` of them.

A ``RecordBucket`` record keeps its bucket in ``bucket``, the count in
``count``, time in range in ``start_time`` and the maximum and minimum values
in the upper and lower halves of ``end_time`` (``bucket_record`` and
``record_partial`` in ``mcs_pkg``). The merge ignores it.

Aggregator
~~~~~~~~~~

The aggregator keeps two stores behind ``mcs_ram_1r1w``. The partial buffer
is a ring of 1,024 partials with a write pointer, a commit mark and a read
pointer. The bucket table holds one entry per bucket (count, time in range,
minimum and maximum), and a vector of 1,024 committed written bits, one flop
each, says which entries hold data of the current job.

.. list-table::
   :header-rows: 1

   * - Commit stream beat
     - Partial buffer
   * - ``CommitRecord`` of kind ``RecordBucket``
     - written at the write pointer, which advances; ``commit_ready`` is low
       while the ring is full and the offered beat is such a record
   * - ``CommitEnd`` with ``OK``
     - the mark takes the write pointer
   * - ``CommitEnd`` with any other status
     - the write pointer returns to the mark, which drops the block's partials
   * - ``job_start``
     - all three pointers return to 0 and every written bit clears

Partials between the read pointer and the mark belong to committed blocks.
They leave the ring one per cycle into a three-stage read-modify-write
pipeline: read the table entry and the written bit, fold the partial into the
old entry (taken as empty when its bit is clear), then write the entry and
set the bit. A partial whose bucket matches the fold or write stage takes that
stage's result instead of the RAM's, and when both match, the fold stage's
(the younger) wins, so back-to-back updates of one bucket are exact. Committed blocks fold in block order, so a new minimum or maximum
replaces the old one only when its key is strictly lower or higher, which
keeps the earliest sample on a tie.

The drain never waits for anything but the pipeline, so a head block that
fills the whole ring with speculative partials waits only until the committed
partials ahead of it have drained. A block pushes at most ``bucket_count``
partials, no more than the ring holds, and ``commit_ready`` stays high for
its other beats, so its ``CommitEnd`` is always taken and moves the mark. The committed partials and the mark
take the place of a speculative written bit per bucket: a partial of a
flagged block is dropped before it can reach the table, so a bucket that a
committed block marked never holds samples of a flagged block. On ``finish``
the aggregator waits until the ring and the three pipeline stages are empty,
writes the aggregate area, then
reads buckets 0 to ``bucket_count - 1`` in order and writes each as one beat,
zero when its written bit is clear. The completion entry follows only once
every one of these writes has its B response.

An abort ends a streaming head block with a ``CommitEnd`` of status
``ABORTED``, which drops its partials like a flag, so after a host abort, a
policy abort or a write error the table holds exactly the committed blocks.

Decode watchdog
---------------

The watchdog measures how long a decoding block waits for memory, not how long
it takes to decode. Three signals per lane feed the error manager's
``mcs_watchdog``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Meaning
   * - ``block_start``
     - lane
     - pulses with the lane's block number (modulo 16) in the cycle in which a
       block becomes the decoding block
   * - ``starved``
     - lane
     - the decoding block needs its next beat and the lane's input FIFO holds
       none
   * - ``mem_wait``
     - read DMA
     - the lane's oldest beat not yet drained belongs to a slot whose AR
       handshake is done and whose beat has not returned

In the A phase of a join job the lane slice also reports
``window_starved``, high while the window splitter holds an element and the
next window of its block has not arrived, with that block's number, and the
read DMA reports ``window_mem_wait``, high while the lane's oldest window
beat not yet granted waits for an issued read. The top passes the AND of the
two to the error manager beside the payload signals of the table. The
splitter's block can be older than the decoding block, because the lane
goes on decoding while elements wait for windows, so the watchdog keeps a
second count for an older block and sends its timeout on the same
``timeout`` port. A window read that never returns therefore times its block
out as a payload read would, wherever the block is, and a read in flight for
one stream never counts while a block waits for the other. The error
manager's document describes the two counts, and the join document how the
splitter ends a block that times out there. Outside the A phase both window
signals are low.

The counter counts the consecutive cycles in which ``busy``, ``starved`` and
``mem_wait`` are all high and returns to zero in any cycle in which one of
them is low. A beat that reaches the lane clears ``starved``, so the count
restarts whenever the block makes progress and measures one unbroken wait,
never the sum over the block's reads. The counter also clears at
``block_start`` and at ``job_start``, and stops after a timeout until the next
``block_start``. The lane signals and the limit are registered before the
counter, so the count lags the lane by one cycle. When the count is at or above
``WATCHDOG`` it pulses the lane's ``timeout`` with the block number it
counted for. While the lane is starved its FIFO is empty, so the oldest
undrained beat of the lane is the decoding block's own, and ``mem_wait``
refers to that block. A block whose read has no slot yet, or whose beats have
returned and wait for the drain, is not counted, so four held payloads that
occupy every slot make other lanes wait but never time them out.

On a ``timeout`` whose block number matches its decoding block, the lane ends
that block at once. Its end element carries ``WATCHDOG`` and the decode
position, or the fault already found in the block. The lane pulses
``skip_valid`` with the block's payload position, discards the block's beats
through ``last`` as after any other fault, and drops the block's verdict when
it comes. A ``timeout`` for any other block number is ignored. The lane
numbers the blocks it accepts modulo 16, and the read DMA numbers each lane's
payload commands the same way, because the dispatcher offers a block to the
lane and its payload command to the read DMA together.

The read DMA ignores a skip whose payload's last beat has been granted by its
drain arbiter in or before the skip's cycle. Otherwise it marks the payload
skipped. Its beats still drain in the lane's order, but every beat not yet
granted leaves as a filler beat (``filler`` set, data zero) without waiting
for memory, and the last filler carries ``last``. Bursts of the payload that
were not issued are never issued, and the lane FIFO credit taken for them is
used by their fillers as it would have been by their beats. Slots already
issued stay busy until their own last beat arrives, and their beats are
dropped on arrival. The integrity checker passes fillers like other beats,
and its verdict for a skipped block is dropped by the lane. Assertions check
that a payload drains exactly one beat with ``last``.

A lane therefore moves on as soon as the fillers of its skipped block have
passed, whether or not memory ever answers. The integrity checker keeps a
block queue of four entries per lane, one per lane credit, so a block held by
memory never keeps the dispatcher from offering blocks to other lanes. A read
that never returns still holds its slot, and a slot outstanding for more than
``4 * WATCHDOG`` cycles after its AR handshake raises ``mem_timeout``, which is
fatal.
