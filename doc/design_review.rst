Design review
=============

The plan was reviewed twice before design work by reviewers who had no part
in it and worked only from the requirements and the plan. They worked concrete
cases through it and reported only faults that they could show. The table
keeps each failing case, its severity, the fix or the reason for none, and the
test or run that covers it. Test names are those of the verification plan.
The time bucket design and the decode watchdog, which changed the
architecture after the first release, were reviewed the same way from the
requirements and the design documents before their RTL was written. XOR
groups were reviewed twice: the plan of the feature before its specification
was written (rows X-1 to X-5), and the specification with the decode lane's
bit-stream mode by a reviewer who worked from the requirements and the
documents alone (rows XR-1 to XR-5). Linear segments were reviewed the same
two ways: the plan of the feature (rows L-1 to L-4) and then the
specification and microarchitecture by a reviewer who worked from the
requirements and the documents alone (rows LR-1 to LR-7). The as-of join was
reviewed the same two ways (rows J-1 to J-7 and JR-1 to JR-7). The plan of
duration patterns was reviewed before their specification was written (rows
P-1 to P-4).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Buckets above a single high-water mark read back data of an earlier
       job, and buckets written by a flagged block reappear once a later block
       raises the mark.
     - critical
     - Committed written bits of 1,024 flops, cleared at job start, and a
       ring of head-block partials merged only on commit, which takes the
       place of the speculative vector. A bucket whose bit is clear is written
       as zero.
     - ``bucket_stale_jobs``, ``bucket_flagged_head``, ``bucket_random_dense``,
       ``unit-agg``
   * - DR-02
     - A head block with thousands of intervals fills a small result ring
       with speculative records that cannot become visible before commit, and
       the engine hangs.
     - critical
     - The ring must hold 32,769 records, and a smaller ring completes the
       job at once with ``CONFIG_ERROR``.
     - ``result_ring_exact``, ``config_error``, ``make model``
   * - DR-03
     - A host abort after the head block extended the open interval wrote
       that extension and kept its partial aggregates.
     - critical
     - Abort performs the flagged-head rollback before it closes the open
       interval.
     - ``host_abort``, ``bucket_abort_streaming``, ``make model``
   * - DR-04
     - Under the abort policy a bad-magic block in the middle never reached
       the commit path, so later blocks were decoded and reported.
     - critical
     - The directory pass records the lowest flagged index, and the candidate
       walk stops there.
     - ``abort_policy``
   * - DR-05
     - A read error or a rejected block ``k + 1`` gave block ``k`` an empty
       time span, and the candidate pass read past the directory's end for
       the last block.
     - critical
     - Header-valid bitmap, neighbours only from header-valid entries, no
       next bound otherwise, and no following-header read for the last block.
     - ``directory_read_error``, ``directory_codes``, ``last_block_window_end``
   * - DR-06
     - The interval open after the last commit was never written, and it
       leaked into the next job.
     - critical
     - The merge closes its interval at the end of every job, the completion
       waits for its B response, and merge state clears at job start.
     - ``back_to_back_edge_match``
   * - DR-07
     - Starting a block's CRC with its header while the lane's CRC state still
       served the previous block corrupted the previous block's CRC.
     - critical
     - The header CRC state is computed in the candidate pass, carried with
       the block and loaded at its first payload beat.
     - ``flipped_bytes``, ``crc_mismatch``, ``unit-crc32c``, ``unit-integrity``
   * - DR-08
     - Result queues too small made non-head lanes stall, so with dense
       matches the lanes ran one at a time.
     - critical
     - 128 records per lane, 64 blocks in flight, and a lane choice that
       counts queue occupancy.
     - ``throughput`` reports record density and stall cycles
   * - DR-09
     - Eight lanes at one 4-byte run per cycle equal the port peak, so step,
       quality and literal-header segments alone break the target.
     - critical
     - A segment that emits no sample retires with the segment after it.
     - ``unit-lane`` measures bytes per cycle, ``throughput``
   * - DR-10
     - Tag decode, chained varint lengths and a wide window shift in one
       cycle come to about 3.2 ns.
     - major
     - Segment and varint lengths are predecoded for every byte position one
       stage ahead, so the loop is pointer plus length at pointer.
     - ``make synth`` reports the lane's worst path
   * - DR-11
     - Reading headers ``k`` and ``k + 1`` per candidate read the directory
       twice, and payloads under about 1.7 KiB need more than 16 slots.
     - major
     - Runs of consecutive candidate headers in one read of up to 1 KiB, and
       a target budgeted for payloads averaging 4 KiB.
     - ``throughput`` counts header bytes and peak slot occupancy
   * - DR-12
     - A large step near the end of a block wrapped the running timestamp
       past 2^64 and slipped past the time checks.
     - minor
     - A timestamp or interval end past 2^64 - 1 is a ``TIME_ORDER`` fault.
     - ``timestamp_overflow``
   * - DR-13
     - Flushing a lane frees no read slot, so an abort could wait forever on
       a read that never returns.
     - minor
     - A slot outstanding past the watchdog limit sets ``MEM_TIMEOUT`` and
       raises the interrupt.
     - ``dropped_read``
   * - DR-14
     - An abort written as one job completed applied to the next one.
     - minor
     - The abort names the submission ring index of its job and is ignored
       outside that job's query phase.
     - ``abort_at_completion``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - One flipped bit turns a header maximum from 900 into 388 with magic,
       tag, bounds, order and layout intact. The zone map prunes the block,
       the payload is never read, and its matches vanish without an error.
       A damaged base timestamp of block ``k + 1`` can likewise shorten the
       span of a healthy block ``k``.
     - critical
     - A header CRC in the directory entry, checked in the directory pass
       before pruning. A header that fails it is flagged ``HEADER_CRC`` and
       never serves as a neighbour.
     - ``directory_codes``
   * - R2-2
     - Block 1 of three packed 4 KiB payloads has a bad magic. Block 2 is
       checked against block 0, expects offset 4,096, finds 8,192 and gets
       ``LAYOUT``, so every isolated bad header costs a second block.
     - major
     - The exact packed offset is required only when block ``k - 1`` is
       header-valid. Otherwise the offset must be aligned and not below the
       end of the nearest earlier header-valid payload.
     - ``directory_codes``, ``unit-dir_scan``
   * - R2-3
     - SLVERR on one beat of a 1 KiB directory read flagged that header and
       every later header of the burst.
     - major
     - Header reads carry each beat's own response. Only payload bursts mark
       the bad beat and every later beat.
     - ``directory_read_error``, ``unit-rd_dma``
   * - R2-4
     - A host abort during the directory pass wrote ``ABORTED`` from a
       candidate bitmap that still held a previous job's bits above the
       scanned index, and left other blocks without a status.
     - critical
     - An abort during the directory pass writes ``ABORTED`` for every block
       from the first unclassified index and for the candidates below it.
     - ``host_abort_reads_in_flight``, ``unit-dir_scan``
   * - R2-5
     - A wrongly encoded base timestamp with a valid CRC lets time step back
       across an ``ORDER``-flagged block. A later flagged block then keeps
       samples in a bucket that a committed block marked, because only the
       first bucket of the head block was saved.
     - major
     - Ordering across an ``ORDER`` flag is specified as block order. The head
       block's partials are held in a ring of their own and merged only on
       commit, and the dispatcher's bucket walk moves both ways.
     - ``bucket_order_step_back``, ``unit-agg``, ``unit-reorder``
   * - R2-6
     - Two adjacent blocks separated by a day-long recording gap had their
       intervals joined, so one interval spanned the outage.
     - major
     - Intervals join only when the open interval's end time is at or after
       the next block's first timestamp.
     - ``recording_gap``

Review of time buckets and the decode watchdog
----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-1
     - A block that starts past the last bucket got a finite edge from the
       dispatcher, and the lane's cursor walked on until its 11-bit position
       wrapped, so samples past the last bucket were counted again in
       buckets 0 to 1,023 and the block pushed more partials than the ring
       holds.
     - critical
     - A step into position ``bucket_count + 1`` sets the high bound to
       2^64, the cursor never passes that position, and a bucket count of
       zero skips the walk. Assertions check both rules.
     - ``bucket_outside``, ``bucket_counts``, ``unit-pred``, ``unit-reorder``
   * - B-2
     - A head block that pushes 1,024 partials fills the ring with its own
       uncommitted partials, ``commit_ready`` stays low, its ``CommitEnd`` is
       never taken and the job hangs, even under a host abort.
     - critical
     - ``commit_ready`` is low only when the ring is full and the offered
       beat is a bucket record.
     - ``bucket_no_deadlock``, ``bucket_ring_exact``, ``unit-agg``
   * - B-3
     - A matching run that crosses 1,023 edges needed 1,023 divisions, about
       73,000 cycles with the divider free.
     - minor
     - After the first cut the lane divides the width by the step once and
       finds every further cut by addition, so a run costs at most two
       divisions for buckets.
     - ``bucket_span_all``, ``unit-pred``
   * - B-4
     - The write-out on finish waited for the ring but not for the
       read-modify-write pipeline, so the last partial of bucket 0 could be
       missed by an early read.
     - minor
     - The write-out waits until the ring and all three pipeline stages are
       empty.
     - ``unit-agg``
   * - B-5
     - Three partials of one bucket in a row, with both bypass stages
       matching, lose the middle one when the older stage wins.
     - minor
     - The younger (fold) stage wins.
     - ``unit-agg``, ``unit-reorder``
   * - B-6
     - An archive whose blocks jump back and forth across the bucket range
       after ``ORDER`` flags costs about 1,000 walk cycles per candidate.
     - minor
     - Accepted and stated, because only a damaged archive does it.
     - none, stated in the microarchitecture document
   * - B-7
     - An aggregate area near the top of the address space with 1,024
       buckets runs past 2^64, and the outcome was not specified.
     - minor
     - Such a descriptor completes with ``DESCRIPTOR_ERROR``.
     - ``descriptor_errors``
   * - B-8
     - The sum of steps of 65,536 blocks can pass 2^64, and the outcome was
       not specified.
     - minor
     - Time in range is specified modulo 2^64, for the aggregates and the
       buckets.
     - none, arithmetic rule
   * - B-9
     - The commit path chapter still described the forward-only walk with a
       bucket index and an edge held at 2^64 - 1.
     - minor
     - The chapter describes the two-way walk and positions.
     - ``unit-reorder``
   * - W-1
     - A timeout pulse raised one or two cycles late ended the next, healthy
       block of the lane.
     - major
     - The pulse carries the block number it counted for, the lane ignores
       any other, and the counter stops after a timeout.
     - ``unit-lane``, ``unit-front``
   * - W-2
     - The count included decode work, divider waits and drain sharing, so
       healthy blocks of 10,000 to 70,000 cycles of work ended ``WATCHDOG``.
     - major
     - Only cycles in which the starved lane waits for a beat of an issued
       read are counted.
     - ``watchdog_held_block``, ``unit-front``
   * - W-3
     - Four held payloads occupy all 16 slots, and blocks of other lanes
       whose reads could not be issued timed out.
     - major
     - The same counting rule. A read without a slot is not counted.
     - ``unit-front``
   * - W-4
     - The integrity checker queued two blocks per lane against three lane
       credits, so a block held by memory stopped the dispatcher for every
       lane until its timeout.
     - major
     - Three queue entries per lane in the integrity checker.
     - ``watchdog_held_block``, ``unit-integrity``
   * - W-5
     - A block with a fault found early and a tail held by memory could end
       ``WATCHDOG`` and lose its fault code.
     - minor
     - A fault already found keeps its code and offset at a timeout.
     - ``unit-lane``
   * - W-6
     - A skip in the cycle after the last beat was granted, but before it
       left the drain, could add a second ``last``.
     - minor
     - A skip is ignored once the payload's last beat has been granted, and
       an assertion allows one ``last`` per payload.
     - ``unit-rd_dma``
   * - W-7
     - A ``WATCHDOG`` value lowered below the running count never matched
       an equality compare.
     - minor
     - The count is compared at or above the limit.
     - ``unit-front``
   * - W-8
     - The offset of ``WATCHDOG`` depended on memory timing and could not be
       checked.
     - minor
     - Specified as the decode position, at most the offset of the first
       byte that had not arrived.
     - ``unit-lane``
   * - W-9
     - Unit chapters described the old counter, and the read timeout counted
       from the grant, before the AR handshake.
     - minor
     - Chapters updated, and the read timeout counts from the AR handshake.
     - ``watchdog_read_timeout``, ``dropped_read``, ``unit-rd_dma``
   * - W-10
     - A healthy 64 KiB block whose 64 reads competed for the read slots
       with seven lanes of four blocks ended ``WATCHDOG``, because its waits
       added up to the limit although no read took more than 1,222 cycles
       against a limit of 8,192.
     - major
     - The wait count restarts in every cycle in which the block is not
       waiting, so the limit applies to the longest single wait.
     - ``random_four_blocks`` (seed 4), ``unit-front``

Review of XOR groups
--------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X-1
     - An encoder that codes every float group as XOR wherever it is shorter
       turns two-sample literal groups into one-code-per-cycle groups of about
       22 bits, and eight lanes fall toward 22 bytes per cycle on the
       throughput archive.
     - major
     - The throughput archive keeps runs and literal groups only, as the
       target's conditions describe. XOR content has its own figure in
       samples per cycle.
     - ``throughput`` (seeds 1 to 8, prints its segment mix and checks that
       it holds no XOR group), ``xor_rate``
   * - X-2
     - A 96-bit zero count, a compare with the samples left, a length select
       and a 96-bit shift in one cycle come to about 3.1 ns.
     - major
     - The zero count looks at the window's low 32 bits only, ``2 + len`` is
       registered with the window, a registered flag says whether fewer than
       32 codes are left, and refill bytes are placed at the occupancy before
       the shift.
     - ``make pnr-synth-mcs_lane`` and ``make pnr-mcs_lane`` (physical
       design, decode lane)
   * - X-3
     - A group of 65,535 repeat codes or a block of 65,535 three-bit reuse
       codes keeps a lane busy for thousands of cycles, and a watchdog that
       counts busy cycles flags a legal block.
     - major
     - The watchdog keeps counting only cycles in which the lane is starved
       for an issued read, in bit mode as in byte mode.
     - ``xor_watchdog_slow``
   * - X-4
     - The bit window's refill runs ahead into the next line, the line that
       holds the group's last code is released, and the end marker is
       overwritten by a new burst before byte mode resumes.
     - major
     - The bit window reads ahead through a pointer of its own, and the byte
       window and line release follow the consumed bit position rounded down
       to a byte.
     - ``xor_beat_end``, ``unit-lane`` (beat-end mix with a full input FIFO)
   * - X-5
     - A repeat string from byte 100 to 300 that crosses a bad beat is checked
       only when it closes, so the model and the lane disagree between
       ``TIME_ORDER`` and ``PAYLOAD_READ_ERROR``.
     - minor
     - A repeat string also ends at every beat boundary of the payload.
     - ``xor_faults``, ``xor_faults_abort``, ``unit-lane``
   * - XR-1
     - A read error in the middle of a long group, or a zero or oversized XOR
       count found in the check pipeline after the group was handed over,
       leaves the bit decoder waiting for bytes that the discard may not
       release, so the block never ends and the job hangs.
     - major
     - A recorded fault and every block start return the bit decoder to
       idle, and the release rule of bit mode holds only while a group
       decodes without fault. The normal discard then drops the lines.
     - ``unit-lane`` (directed cases, each followed by a clean block in the
       same lane), ``xor_faults``
   * - XR-2
     - The rate plan compared the lanes with their own input limit, but the
       read port limits first. Codes averaging 32 bits or more with no
       repeats cap eight lanes below 7.0 samples per cycle, and each group
       costs a few cycles to enter and leave.
     - major
     - The rate figure is measured on a stated archive. The test prints its
       code length distribution and repeat fraction, and the verification
       plan gives the port bound and the cost of a group.
     - ``xor_rate``
   * - XR-3
     - A pad bit of one found in the same cycle as the last code took that
       code's place, so ``BAD_XOR`` hid a ``VALUE_RANGE`` that the
       specification reports first (payload ``05 01 07 90 0F`` with minimum
       and maximum 1.0).
     - minor
     - The pad fault travels as its own element behind the last code, after
       that code's checks.
     - ``unit-lane`` (directed case), ``xor_faults``
   * - XR-4
     - The specification did not say when a repeat string cut by the payload
       length is complete, so two readings gave ``TRUNCATED`` at the string's
       offset or at the payload length.
     - minor
     - A string cut inside a beat gives ``TRUNCATED`` at its own offset
       without its checks. At a beat boundary the string ends first, and the
       next code gives ``TRUNCATED`` at the payload length. The lane limits
       its zero count by the payload length.
     - ``model-selftest``, ``unit-lane`` (strings cut inside a beat and at its
       end), ``xor_faults``
   * - XR-5
     - The byte-mode tables had no XOR tag, so the specification's own
       example decoded as ``UNKNOWN_SEGMENT``, and repeat strings checked as
       literal values would miss a timestamp that passes 2^64 only through
       count times step.
     - minor
     - The predecode knows the XOR tag and its header length, an XOR header
       ends its parse group, and repeat strings take the run path of the
       check pipeline.
     - ``xor_mixed``, ``xor_repeat_strings``, ``unit-lane``

Review of linear segments
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - Predicate [900, 1000] or [1100, 1200] has edges 900, 1001, 1100 and
       1201. A segment from 550 with slope 300 and count 2 has samples 850
       and 1150, and three edges cut before sample 2. The two empty pieces
       between them evaluate as matching and end at 850, which enters the
       job and bucket minimum although 850 does not match.
     - major
     - The splitter keeps only cuts whose index rises and never emits a
       piece of zero samples.
     - ``linear_bands``, ``unit-ramp_split``, ``make formal``
       (``ramp_split``)
   * - L-2
     - A crossing divider of about 11 cycles on every element adds four or
       more cycles between element and record. Four registered cycles in the
       lane slice, measured on the throughput archive at three credits, cost
       0.07 to 0.13 GB/s and put two seeds below 10.0 GB/s.
     - major
     - The lane marks crossing elements, divisions issue as such an element
       enters the splitter, and an element that crosses nothing passes at
       once when the queue is empty. Each lane gets a fourth credit.
     - ``throughput`` (eight seeds), ``credit-compare``,
       ``linear_throughput``, ``unit-ramp_split`` (zero added latency)
   * - L-3
     - At 4 bytes per segment and one crossing in sixteen, each lane needs 17
       piece cycles per 64 bytes, 92 % occupancy against about 88 % for the
       1.0 lanes.
     - major
     - The splitter's word carries two pieces, so a segment with one
       crossing costs one cycle, and the aggregate lane takes two linear
       pieces per word.
     - ``linear_throughput`` (pieces per cycle, lane busy fractions),
       ``unit-ramp_split`` (``max(1, c)`` cycles), ``unit-agg_lane``
   * - L-4
     - Forming ``a + b`` (1.1 ns) and the 16 x 34 multiply (over 1.5 ns) in
       one aggregate stage leaves no room for the flops in 2,778 ps.
     - minor
     - The splitter forms ``a + b`` and carries it with the piece.
     - ``make synth`` and ``make pnr`` (``mcs_agg_lane``)
   * - LR-1
     - With ``WATCHDOG`` at 712, a non-head lane whose result queue is full
       holds a crossing element and the block end of block B1 in the
       splitter queue. The timeout of its next block emptied the queue, B1
       never got a block end, and the reorder stage waited forever.
     - critical
     - Only abort and ``job_start`` empty the splitter. A timeout leaves as
       the in-order ``WATCHDOG`` end element, as before.
     - ``linear_watchdog``
   * - LR-2
     - Stages after the splitter assumed that the second piece of a word holds
       one sample. Value 0, slope 1, count 8 at ``T`` to ``T + 7`` under the
       term [3, 100] gives the word {1, 2} and {3 to 8}, whose interval ended
       at ``T + 3`` with a sum of 3 instead of ``T + 8`` and 33.
     - major
     - The second piece gets its own count and span in the evaluation,
       span and aggregate stages.
     - ``unit-pred``, ``unit-agg_lane``, ``linear_crossings``
   * - LR-3
     - The splitter cannot see time or bucket edges. Origin 0, width 4,
       value 0, slope 1, count 8 at 0 to 7 under [1, 4] or [5, 8] gives the
       word {1 to 4} and {5 to 8}, and both pieces went to bucket 0.
     - major
     - The piece walk splits a two-piece word when a piece holds a time or
       bucket edge, a bucket edge falls between the pieces, or the second
       piece starts at or above a time term's high bound.
     - ``unit-pred``, ``linear_cut_coincide``
   * - LR-4
     - Edges taken in ascending order give falling cut indices on a falling
       segment. Value 110, slope -10, count 10 under [40, 80] kept only the
       cut at ``k = 8`` and lost five matching samples.
     - major
     - A falling segment takes its edges in descending order.
     - ``unit-ramp_split``, ``linear_crossings``
   * - LR-5
     - The linear rate condition allows a segment to cross both edges of the
       value range, which costs two cycles, about 6 % more lane work at a
       margin of 0.3 %.
     - major
     - The measurement's archive has every crossing segment cross exactly
       one edge, counted as the crossing mark counts, and prints the count of
       segments with two crossings. Dense crossings have their own run
       without a target.
     - ``linear_throughput``, ``linear_dense``
   * - LR-6
     - The splitter queue's latency was not budgeted. Once a crossing enters,
       the elements behind it wait for the divider, and a queue of 16 full
       elements (5,632 bits) would map to a RAM macro.
     - major
     - The crossing divider retires two quotient bits per stage, the queue
       is at least as deep as its latency and stays in flops, and no
       division issues without a reserved result slot. Issuing divisions
       from the decode lane was not adopted, because the fourth credit
       absorbs the latency and the decode lane keeps its loops. The linear
       rate run measures the effect.
     - ``linear_throughput``, ``unit-ramp_split``
   * - LR-7
     - The unit chapters still described three blocks per lane and had no
       linear segments, and the predecode had no rule for tag 0x06 in a
       binary32 block.
     - minor
     - The chapters were brought to four credits and linear segments, and
       tag 0x06 in a binary32 block is a one-byte unknown segment.
     - ``linear_faults``, ``unit-lane``

Review of the as-of join
------------------------

The as-of join was reviewed from the requirements, the plan and the
project's interface and microarchitecture documents, each time by a reviewer
who had no part in its design. The plan of the feature was reviewed first
(rows J-1 to J-7), and its budgets were recomputed without a fault, at about
9.6 GB/s against the target of 9.0 GB/s and 10 to 11 of the 16 read slots.
The specification, the model and the units as built were reviewed next (rows
JR-1 to JR-7).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J-1
     - Windows [0, 10) and [12, 20) against a literal pair at 8 and 12. Only
       windows that end at or before 8 were popped, so 12 was compared with
       [0, 10) and marked out. A run at 0, 10 and 20 against [3, 7) lost its
       second cut, and a bit that toggled at each kept cut marked the part
       from 10 as inside.
     - major
     - A pair whose second sample lies at or past the current window's end
       leaves as two elements, and each part takes its bit from its own
       first timestamp once the windows before it are popped.
     - ``join_literal_gap``, ``unit-window_split``
   * - J-2
     - B block 7's last sample at 995 with step 10 matches, block 8 has a
       trusted base of 1000 and its sample at 1000 fails. The window of the
       last sample ran to 1005 and block 8's window was clipped behind it,
       so A at 1000 lay inside although B's latest sample there fails.
     - major
     - With a trusted next base the hold ends at the earlier of the sample's
       end plus the limit and that base, even before the sample's own end.
       The clip is left for ``ORDER`` step-backs and untrusted neighbours.
     - ``join_next_base``
   * - J-3
     - The walk's forward-only cursors lost windows or hung on a damaged A
       directory. After an ``ORDER`` step-back a candidate's base lies below
       an earlier one's, whose windows had left the read-once buffer, and a
       candidate without a next bound after a bad header ran the count
       cursor to the list's end, 8,000 windows past those of the candidates
       after it.
     - critical
     - A candidate without a next bound gets every window to the list's end
       without moving the count cursor, and a candidate whose base steps
       back restarts the list read from window 0.
     - ``join_a_bad_header``, ``join_a_step_back``, ``unit-join_walk``
   * - J-4
     - A candidate held in the walk at an abort ended with no status, and a
       block that the walk pruned could get a second status from the
       abort's bitmap walk.
     - major
     - The walk sends ``PRUNED`` as final-status dispatch entries, passes
       the candidates it holds on as ``ABORTED`` under an abort, and takes
       part in the job's idle condition.
     - ``join_abort_walk``, ``unit-join_walk``
   * - J-5
     - A read error on the window list gave two statuses or an outcome that
       could not be predicted. Taken as a B-phase abort, it gave blocks
       already committed ``OK`` a second status, and taken as an abort at
       once, where it landed depended on how far the walk had read ahead.
     - major
     - The walk stops at the first candidate that the windows below the bad
       window do not settle, the candidates before it commit, and the job
       ends as an abort with ``WINDOW_READ_ERROR``.
     - ``join_list_read_error``, ``unit-join_walk``
   * - J-6
     - Samples 10 to 50 at 100 to 104 with a window edge at 102. The second
       linear part started at ``first + k * slope``, 40, instead of 30.
     - minor
     - The part from sample ``k`` starts at ``first + (k - 1) * slope``, and
       the part before it ends at ``first + (k - 2) * slope``.
     - ``join_linear_parts``, ``unit-window_split``
   * - J-7
     - With room for four windows, a flagged head block's windows made a
       fifth and the job ended with an overflow, while the model, which
       drops that block, ran the A phase.
     - minor
     - A window past the area's end sets a speculative overflow flag, which
       a rewind clears and a commit makes final.
     - ``join_overflow_speculative``, ``join_overflow``
   * - JR-1
     - The overflow is found one block later than the interface said. The
       merge holds an interval open until a later record or block start
       closes it, so a window that ends at its block's last sample is
       written while the next block streams, or at the end of the B phase.
       With room for one window, B block 0 holding two intervals, the second
       open at its last sample, and block 1 next to it matching only after
       its first sample, the overflow is found at block 1's commit.
     - major
     - The specification names the writing block, the one whose record or
       start closes the window, flagged or not, because a flagged head
       block's rewind closes the restored interval. The overflow becomes
       final when that block gets its status, or at the end of the B phase,
       and the model follows.
     - ``join_overflow_open_window``, ``model-selftest``
   * - JR-2
     - A final overflow raced the next commit. The reorder unit could commit
       block ``k + 1``, for example a final-status ``HEADER_CHANGED`` entry,
       before the abort landed.
     - major
     - In the B phase the reorder unit starts no block after a commit until
       the window writer has processed that commit and reported its overflow
       bit, and a final overflow holds the reorder unit as the abort policy
       does. The specification states that every B candidate after the
       writing block gets ``ABORTED``.
     - ``join_overflow_next_final``
   * - JR-3
     - The stop after a window list read error raced ``query_done`` when the
       last candidate's windows lay in a bad last beat. The stopped walk
       reported idle, so the query phase could end before the abort and
       the last candidate got no status.
     - major
     - The walk reports its stop on a signal of its own, and its idle stays
       low while it is stopped and not yet aborted.
     - ``join_list_error_last_beat``
   * - JR-4
     - A candidate without a next bound, after a bad header, fetched and
       checked every window to the list's end, which costs tens of
       thousands of cycles on a large list, and a fault far past its last
       sample decided its status.
     - major
     - A block's window use ends at its end element. The splitter pops and
       checks windows only up to and including the first that starts at or
       after the end of the block's last sample (its base when it gave no
       sample), or all of them when none does, and pops that one with a
       drop. The window queue then discards the block's remaining lines and
       sends a window-only skip, so the read DMA issues no further window
       read for the block. The walk gives a candidate without a next bound
       a count of ``window_total - first_window`` without popping past its
       first window, so that window settles it and no reread follows.
     - ``join_wide_range``, ``join_list_read_error``, ``model-selftest``,
       ``unit-window_split``, ``unit-join_walk``, ``unit-rd_dma``
   * - JR-5
     - The completion code of a host abort between the phases that meets an
       overflow found at the B phase's finish was not specified, and the
       front end chapter and the interface disagreed.
     - minor
     - An overflow of the B phase, found while it streams or at its finish,
       ranks above a host abort written after the B phase's
       ``query_done``, and a host abort that takes effect before that
       ``query_done`` gives ``ABORTED``, as the RTL does. The interface
       states the order once, in its join completion section.
     - ``join_abort_between_overflow``, ``model-selftest``
   * - JR-6
     - The as-of definition made B absent inside the span of a block that
       did not end ``OK``, yet a last sample whose next base is not trusted
       holds for its own step into that span. With block 7's last sample at
       995 with step 10 matching and block 8 header-valid at 1000 but
       flagged ``LAYOUT``, the window ends at 1005 and A at 1000 to 1004
       lies inside it. Where ``OK`` B blocks overlap, the definition did not
       say which sample decides.
     - minor
     - B is absent where no sample of an ``OK`` block holds, and a sample's
       own step always holds. Where ``OK`` blocks overlap, each interval
       counts from the end of the intervals before it in block order, which
       is what the clip of the window list gives and equals any holding
       sample next to an untrusted base.
     - ``join_b_untrusted_overlap``, ``model-selftest``
   * - JR-7
     - The decode watchdog can blame the next block for a window wait of the
       previous one.
     - minor
     - The window skip does not end that wait by itself, because an earlier
       block's elements can still wait in the splitter for the windows they
       need after the lane has taken the next block. The window queue shows
       the position of the block whose window the splitter waits for, and
       the lane slice counts the wait toward the watchdog only when that
       position is the lane's decoding block. A window read of the earlier
       block that never returns is left to the fatal read timeout.
     - ``unit-window_split``, which checks the block named by every wait,
       and ``join_watchdog_window``, ``join_watchdog_window_short`` and
       ``join_watchdog_window_policy``, which hold a lane's window read of
       the block it decodes past and just below the limit.

The reviewer of the plan also noted that a lane's window reads and payload
reads must be issued from separate queues, each with its own reservation,
because one queue deadlocks in either order. The read DMA keeps the two
apart, which ``unit-rd_dma`` (window backpressure) and ``join_four_blocks``
cover.

Duration patterns
-----------------

The plan of duration patterns was reviewed from the requirements and the
whole plan by a reviewer who had no part in its design. The reviewer worked
cases through the pattern path and the commit path around it, and found the
rollback copy, the ring size for a head block's episodes, the result path
rate at the pattern target and the adder depth of the pattern unit sound.
Two findings, P-1 and P-2, were already met by the merge of release 1.3,
which commits a restored interval and the interval closed at the end of a
job on its own and joins across blocks only where the times meet, so the
fix for them was to carry that behaviour into the pattern path and state it.
P-3 was a fault of release 1.3 in the bucket rollback as well. Every test
named below runs in ``make test``, except ``unit-pattern`` and the protocol
model, which run in their own targets.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P-1
     - Block 4 commits a long hold and then opens a recovery interval that
       is still open when it commits. Block 5 fails its CRC, so the merge
       restores and closes the recovery, and the pattern unit writes the
       episode at the speculative tail. Block 6 fails too, and its rewind
       erases the episode, which no copy holds any more.
     - major
     - The merge's own commits, after a restored close, at the end of the
       job and under an abort, travel as markers through the pattern unit,
       and the write DMA commits on them, so the episode is committed
       before block 6 starts.
     - ``pattern_two_flagged_heads`` and ``two_flagged_heads`` (behind an
       episode and behind an interval that the first rewind closed), the
       commit protocol model under ``make model`` with two flagged head
       blocks in a row
   * - P-2
     - Block 7 holds for its last 6 minutes up to 08:00, block 8 starts at
       09:00 and holds for its first 6 minutes, and ``T`` is 10 minutes. A
       join on block index alone gives one hold of 72 minutes and an
       episode that did not happen.
     - major
     - Intervals of one class join across a block edge only under the whole
       rule of the specification: next block index, both blocks ``OK``, the
       open interval at its block's last sample, the new one at its block's
       first, and the open end at or after the new start.
     - ``pattern_time_gap``, with ``T`` just above each part and with the
       blocks touching in time
   * - P-3
     - Block 10 has base 0 and samples up to 1,000, block 11 has a bad
       magic, and block 12 has base 500 and fails its CRC. When block 10
       is bounded only by the end of time, it commits buckets 0 to 9,
       block 12 writes 5 to 14 speculatively, and its rollback restores
       bucket 5 alone, so buckets 6 to 9 keep samples of a flagged block. A
       pattern job sees a recovery before the end of its hold.
     - major
     - A block whose next header is bad is bounded by the base of the next
       header-valid block, which the candidate pass reads, and by the end
       of time only when no header-valid block follows. Block 10 then ends
       ``TIME_ORDER``, and a block that ends ``OK`` reaches into the span of
       a later header-valid block only across an ``ORDER`` step-back.
     - ``next_base_buckets`` and ``next_base_intervals`` (plain jobs) and
       ``pattern_next_base`` (a pattern job with buckets), against the model
   * - P-4
     - ``T`` is 200 and a hold runs from 2^64 - 100 to 2^64 - 1. A
       saturating ``s + T`` equals ``e``, so the short hold passes as long.
     - minor
     - The pattern unit compares ``e - s`` with ``T``, which cannot wrap
       because ``e`` is above ``s``.
     - ``pattern_end_of_time``, a hold of ``T - 1`` and one of ``T`` that
       end at 2^64 - 1, each followed across a block flagged ``ORDER`` by a
       recovery, and ``unit-pattern``

The specification and the design chapter of duration patterns were then
reviewed before any RTL by a second reviewer who had no part in either, from
the requirements, the plan, the specification and the chapters of the units
that the feature changes. It worked cases through them and recomputed the
rate, the adder depth of the pattern unit and the ring size, and found those
sound. Its findings were fixed in the documents before the RTL was written,
and every test named below runs in ``make test`` or in its unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - With ``H`` from 410 up, ``R`` up to 379 and a hold open from 1000 to
       1300, a literal pair of 370 at 1300 and 420 at 1310 closes the hold
       with its first piece and the recovery with its second in one word,
       but the interval builder sends one record per word, so one of them
       and the episode (1000, 1300, 1300) are lost. A linear segment cut
       where ``H`` and ``R`` share an edge does the same.
     - major
     - A word that closes two intervals takes two cycles in the builder,
       which holds its input ready low for the second record. The one-close
       assertion holds only for jobs without the pattern flag.
     - ``pattern_class_pairs`` (pairs of both orders behind an open
       interval of the other class, and shared-edge linear segments, under
       backpressure), ``unit-pred``
   * - PR-2
     - Block 7 holds from 905 to its last sample at 995 with step 10, so
       the hold ends at 1005, and block 8 has base 1000 and starts with a
       recovery. The statement that ``r`` is at or after ``e`` wherever
       block order is time order is false, and so is the claim that commit
       order is time order for every ``OK`` block.
     - minor
     - The specification states both cases in which ``r`` lies below ``e``
       and that the rules apply unchanged, and the statements were removed.
     - ``pattern_recovery_before_end``, the episode (905, 1005, 1000) with
       ``T`` of 100 and ``U`` of 0
   * - PR-3
     - The summary of the specification gave an episode for a hold whose
       next recovery starts within ``U``, but a short hold between them
       cancels it (hold [0, 200), hold [300, 310), recovery at 320, ``T`` of
       100).
     - minor
     - The summary now requires no hold interval between the hold and its
       recovery.
     - ``pattern_cancelling_hold``
   * - PR-4
     - A host abort written while the pattern extension is read fell in the
       query phase by one reading of the specification and outside it by
       the design, which completes the job ``OK``.
     - minor
     - The query phase of a pattern job starts when the extension has
       passed its checks, and an abort before then is ignored.
     - ``pattern_abort_at_start``, ``ABORT`` written in every cycle from the
       last descriptor beat to the start of the job
   * - PR-5
     - The pattern unit's stages advanced only when its output register was
       empty or its record was taken, so a commit or rewind pulse in the
       register either cost a cycle or, if cleared only on advance, repeated
       and hung the unit.
     - minor
     - The stages also advance when the register holds a pulse, which
       leaves in the cycle it is shown.
     - ``unit-pattern``, back-to-back markers and episodes with the write
       DMA always ready, one item out per cycle
