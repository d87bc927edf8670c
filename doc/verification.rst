Mineral-CSE verification
========================

The engine is verified by self-checking simulations of ``mcs_top`` driven from
a C++ harness. Every expected result comes from the transaction-level model in
``dv/model``, which is written from the interface specification alone. The
harness only compares. It never derives an expected value from the design.

Testbench
---------

``mcs_tb`` instantiates ``mcs_top`` and flattens both bus structs into plain
ports, so the harness can drive them without knowing the struct layout. The
lane count is set with the define ``MCS_TB_LANES`` (1 by default) on top of
``mcs_pkg::DefaultCfg``. The harness is built with the simulator's compiled
flow, with assertions enabled, and each test runs from a random initial state.
``make test`` builds its eight-lane harness with Verilator's coverage build
instead, from the same sources and options, because the simulator needs 3.4
times its processor time for the same run (see `Continuous integration`_).

.. list-table::
   :header-rows: 1

   * - Part
     - Role
   * - ``Bench``
     - clock, reset with a real falling edge at time zero, cycle watchdog, plusargs
   * - ``AxiMemory``
     - AXI4 slave over the model's sparse memory, with protocol checks
   * - ``LiteDriver``
     - AXI4-Lite master for register reads and writes
   * - ``WriteChecker``
     - allowed write regions per job and per-byte counts on status arrays
   * - ``Host``
     - ring set-up, descriptor submission, doorbells, ring consumption and the comparison with the model
   * - ``scenario``
     - archive builders, predicates and shared job flows used by the tests

Inputs are applied while the clock is low, handshakes are sampled before the
rising edge and the harness state advances after it. Valid signals from the
harness never depend on ready, and a presented beat is held until it is taken.

Memory model
~~~~~~~~~~~~

The memory is reset with the block: while ``rst_ni`` is low it drives no ready
or valid and forgets every transfer in flight. Each read burst is given a due
cycle of ``read_latency`` plus a random jitter. In every cycle one beat is chosen at random among all due bursts, so data
returns out of order across IDs and interleaved beat by beat. Read data is
taken from memory when the beat is sent. Writes are applied with their strobes
when both AW and W have arrived, and B responses return in AW order after a
random delay.

.. list-table::
   :header-rows: 1

   * - Option
     - Default
     - Meaning
   * - ``read_latency``
     - 200
     - cycles from AR to the first possible beat
   * - ``latency_jitter``
     - 32
     - extra random cycles per burst
   * - ``ar_ready``, ``r_valid``, ``aw_ready``, ``w_ready``, ``b_valid``
     - 1.0
     - probability per cycle, below 1.0 for backpressure or valid gaps
   * - ``write_latency_min``, ``write_latency_max``
     - 2, 8
     - cycles from a complete write to its B response
   * - ``read_errors``
     - empty
     - beat addresses answered with an error
   * - ``reread_errors``
     - empty
     - beat addresses that read correctly once and fail afterwards
   * - ``write_errors``
     - empty
     - beat addresses whose writes get an error response
   * - ``drop_read``
     - off
     - the first burst starting in a given range never returns

An error beat returns SLVERR when address bit 5 is clear and DECERR when it is
set, so both codes appear in every error test. The same fault sets are passed
to the model, which predicts every status from them.

Checks in every test
--------------------

These checks run in every cycle of every test, in addition to what each test
compares.

.. list-table::
   :header-rows: 1

   * - Check
     - Failure
   * - reset quiet
     - a ready, valid or ``irq_o`` output high during reset, from the first clock edge on, or in the two cycles after release
   * - read requests
     - ``ARSIZE`` not 5, ``ARBURST`` not INCR, ``ARCACHE`` or ``ARPROT`` nonzero, address not 32-byte aligned, more than 32 beats, a 1 KiB crossing, ``ARID`` reused while outstanding, more than 16 reads outstanding
   * - write requests
     - ``AWLEN`` not 0, ``AWSIZE`` not 5, ``AWID`` not 0, ``WLAST`` low, more than 256 writes outstanding
   * - stability
     - AR, AW or W dropped or changed while waiting for ready
   * - write regions
     - any strobed byte outside the result ring, quarantine log, completion ring, or the status array and aggregate area of a submitted job
   * - completion order
     - a completion entry written while a job write awaits its B response or a read is outstanding
   * - ring visibility
     - a record, quarantine entry or completion entry below its tail pointer whose write has no B response yet
   * - register bus
     - a read or write response without a request
   * - design assertions
     - any concurrent assertion of the design, which ends the test
   * - progress
     - no AXI handshake, register write or completion for 20,000 cycles (the limit is raised in long tests)

The reset check starts at the first clock edge because, in simulation, a flop
reset by the synchronized reset sees no falling edge when the synchronizer
starts low, and keeps its random start value until that edge.

Job tests set ``WATCHDOG`` to 8,192 cycles, well below the harness limit, so a
block held by memory ends with ``WATCHDOG`` and the remaining blocks are
still compared. Only cycles in which a lane waits for an issued read count
toward that limit, so healthy blocks never reach it.

Comparison with the model
-------------------------

For each job the host compares the completion entry field by field (job ID,
code, phase, submission index, block counts, records written and dropped,
quarantine entries and the reserved zeros). The payload and header byte counts
must equal the bytes the memory model served for that job inside its window
and inside its directory, and outside aborts the payload count must also equal
the model's. The model does not read the job descriptor, so a job whose
descriptor read gets an error response is expected by the host to complete
with ``READ_ERROR``, job ID, block count and join bit zero, every count zero
and no write of its own. Every status byte is compared and must have been written exactly
once. The result ring is read between ``RR_HEAD`` and ``RR_TAIL`` while the job
runs, and records are compared one by one. The 64-byte aggregate area and the
bucket array are compared byte for byte, and the bytes after the last bucket
entry, filled with a pattern before the job, must be unchanged. Quarantine entries are
compared in block order because the engine may write them in any order.

When a job is cut short by a host abort or a write error, the first block with
status ``ABORTED`` is taken as the abort point and the job is compared with
``mcs::run_reference_aborted`` from that block. An abort that lands in the
directory pass can also turn non-candidates into ``ABORTED``. That case is
checked by rule: every byte is the full run's status or ``ABORTED``, committed
candidates form a prefix, and the completion counts match the status bytes.

Tests
-----

A test is named on the command line as ``+test=NAME`` and uses the seed given
by ``+seed=N`` for its archives, traffic and initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``registers_reset``
     - reset value and access type of every register, SQ_TAIL doorbell limit, W1C, clear-on-write and write-only registers, unmapped offsets and aliasing, reset clearing written registers
   * - ``registers_busy``
     - ring registers ignored while BUSY, the others writable at any time
   * - ``registers_w1c_race``
     - a W1C of ``COMPLETION`` swept from 8 cycles before to 8 cycles after the completion entry's B response
   * - ``basic_job``
     - one job end to end, BUSY, SQ_HEAD, JOBS_DONE, the completion interrupt and its clearing
   * - ``segment_types``
     - runs, literal groups of 1 to 200 deltas with wrapping deltas, step changes up to 2^40, quality changes and longest legal varints, for both value types
   * - ``structural_codes``
     - every decoder status through one directed block each, between good blocks
   * - ``directory_codes``
     - every directory-pass status through directed entries
   * - ``crc_mismatch``
     - a wrong stored block CRC and a payload flip that decodes cleanly, neighbours unaffected
   * - ``flipped_bytes``
     - a flipped header byte in a candidate and a flipped payload byte in another
   * - ``float_specials``
     - NaNs of both signs, infinities, both zeros and subnormals under both NaN policies, negated terms
   * - ``time_edge_run``
     - time-term edges strictly inside runs whose step does not divide the gap, single-sample windows, a step of about 10^6
   * - ``interval_multi_block``
     - one interval spanning six blocks
   * - ``recording_gap``
     - no join across a one-nanosecond gap, joins for touching and overlapping blocks
   * - ``pruning_terms``
     - pruning on each term kind, plain and negated, with payload bytes counted on the bus
   * - ``timestamp_overflow``
     - a block ending exactly at 2^64 - 1 and one that passes it
   * - ``last_block_window_end``
     - payloads before the directory, the window ending at the directory's end, and a window one beat short
   * - ``back_to_back_edge_match``
     - a job ending on a match followed by a job starting on one, which must not join
   * - ``descriptor_errors``
     - each validation rule, near misses that must run, and a descriptor read error on the second beat, whose entry must carry a zero job ID, block count and join bit
   * - ``config_error``
     - ``RR_SIZE`` of 1, 32,768 and 32,769
   * - ``header_changed``
     - three directory entries changed between the passes (a bad header CRC, a wrong tag, a range that the predicate now rules out), each reported ``HEADER_CHANGED`` by the candidate pass
   * - ``payload_read_error``
     - read errors on a middle beat, a first beat and the beat after a 1 KiB boundary of payload bursts
   * - ``directory_read_error``
     - read errors inside directory bursts, candidate-pass read errors on an entry and on a following entry, and a bad magic next to candidates
   * - ``abort_policy``
     - the abort policy with a directory-pass flag, a decoder flag and no flag
   * - ``write_error_job``
     - a write error on the aggregate area and on a result record, and a clean job afterwards
   * - ``write_error_completion``
     - a write error on a completion entry, the fatal interrupt, the halt and reset
   * - ``dropped_read``
     - a payload read that never returns, ``MEM_TIMEOUT`` no earlier than ``4 * WATCHDOG`` cycles after the AR handshake, the halt and reset
   * - ``watchdog_held_block``
     - one candidate's payload held by memory past the decode limit and below the read timeout, ``WATCHDOG`` with its quarantine entry, every other block against the model, and a clean next job
   * - ``watchdog_abort_policy``
     - the held block under the abort policy, ``POLICY_ABORTED`` and the committed prefix
   * - ``watchdog_first_candidate``
     - the held block at the head of commit, under both policies
   * - ``watchdog_read_timeout``
     - a hold past ``4 * WATCHDOG``, ``MEM_TIMEOUT``, the fatal interrupt, and a job that never completes
   * - ``watchdog_reenable``
     - ``WATCHDOG`` written to its reset value, 0 and its reset value again while 7 to 13 reads of a plain job are in flight behind 300-cycle memory, then 0 before a job and the reset value while its reads are in flight. No ``MEM_TIMEOUT`` may follow, and the job and a second one are compared with the model. It runs on one lane as well
   * - ``watchdog_reenable_timeout``
     - a held payload read with ``WATCHDOG`` raised from 0 to 1,000 when the read is 100 cycles old, and lowered to 20 at 240 cycles from 0 and from the reset value. The fatal interrupt must come no earlier than ``4 * WATCHDOG`` cycles after the AR handshake, or the write when that is later, and at most 16 cycles after it
   * - ``descriptor_read_error_fields``
     - SLVERR and DECERR on each of the eight job descriptor beats, for plain, join and pattern jobs, each completing with ``READ_ERROR`` and zero job ID, block count and join bit, with a clean job after every beat. The same sweep on the B descriptor and both responses on the pattern extension, which must report the job descriptor's ID, block count and join flag
   * - ``host_abort``
     - ignored abort writes, and aborts at three depths into a job
   * - ``host_abort_reads_in_flight``
     - an abort with all 16 read slots outstanding and a read latency of about 1,500 cycles
   * - ``abort_at_completion``
     - an abort swept across the end of the query phase of the first of two queued jobs, from reset each time
   * - ``abort_result_ring_full``
     - software stops consuming, the head block fills a ring of 32,769 records with speculative records, then a host abort, with the dropped count and every ring slot checked against the model and bus counts
   * - ``result_ring_exact``
     - ``RR_SIZE`` of 32,769 with 65,531 records from two 65,536-byte payloads. The host reads nothing until the engine has written exactly 32,769 records and stopped, then consumes while the job runs
   * - ``result_ring_large``
     - ``RR_SIZE`` raised between jobs on an empty ring to 2^k plus 128 to 640 records for k from 16 to 23, then to 16,777,215. Each job writes 1,000 to 2,000 records and the host reads none until the completion, so the free space falls below 2^k. ``RR_TAIL`` is polled during the job and every ring slot is compared with the model, with the ring placed 256 KiB below a multiple of 16 GiB at ``RR_BASE_HI`` 0x5A5A5A5B. A bus watchdog of 10,000 cycles ends a wait for ring space
   * - ``qlog_full``
     - a four-entry quarantine log with eight flags, ``QL_DROPS``, ``QLOG_DROP`` and a disabled log
   * - ``qlog_drops_race``
     - a write to ``QL_DROPS`` swept from 10 cycles before to 6 cycles after a drop, from reset each time, with the drop marked by the ``QLOG_DROP`` interrupt
   * - ``completion_ring_full``
     - 66 jobs against an unread completion ring, the wait, and the phase after the wrap
   * - ``irq_coalesce``
     - ``COUNT`` of 3, 1 and 0, and ``TIMEOUT`` measured from the completion entry's B response
   * - ``reset_mid_traffic``
     - reset with reads and writes in flight, a register read and a doorbell waiting from the first cycle after release (seeds 1 to 3)
   * - ``powerup_truncated``
     - the first job after power-up over 32 binary32 blocks whose payloads are exactly one beat long and end without an end marker (a literal group of 30 deltas, ten runs and a quality change, or an XOR group and two runs, turned by the seed across the lanes' first blocks), each ``TRUNCATED`` at offset 32 with its quarantine entry and no match, aggregate or bucket, then the same job again, with ``WATCHDOG`` at its reset value (seeds 1 to 12, and 2 to 4 on one lane)
   * - ``powerup_cut_archive``
     - the first job after power-up over a random archive whose payloads are cut at a beat end ahead of the end marker, between two elements where there is such an end and otherwise inside an element, then the same job again, with ``WATCHDOG`` at its reset value (seeds 1 to 12, and 2 on one lane)
   * - ``random_jobs``
     - six random jobs per seed with random archives, predicates, policies and fuzzed blocks, under random latency and backpressure on every channel (seeds 1 to 8)
   * - ``fuzz_corpus``
     - structural detection on a fuzzed archive with CRCs recomputed
   * - ``throughput``
     - the throughput target (seeds 1 to 8)
   * - ``pruning_measure``
     - the pruning target
   * - ``bucket_edge_run``
     - a matching run straddling a bucket edge with a step that does not divide the gap
   * - ``bucket_span_all``
     - one run spanning all 1,024 buckets
   * - ``bucket_outside``
     - samples before the origin and at or after the last bucket's end
   * - ``bucket_order_step_back``
     - the second review's case R2-5: time steps back across an ``ORDER`` block, then a CRC-flagged block streams into a committed bucket, and a time in range that wraps at 2^64
   * - ``bucket_flagged_head``
     - a flagged head block that streamed into three buckets under the skip policy
   * - ``bucket_stale_jobs``
     - a job with many buckets, then one with fewer buckets and another origin, a pruned block between committed buckets, and a step spanning many buckets
   * - ``bucket_counts``, ``bucket_width_one``, ``bucket_width_huge``
     - bucket counts 0, 1 and 1,024, a width of 1 ns, and a width whose edge is held at 2^64
   * - ``bucket_abort_host``, ``bucket_abort_policy``, ``bucket_write_error``, ``bucket_abort_streaming``
     - buckets after a host abort, a policy abort, a write error and an abort while the head block streams
   * - ``bucket_float_specials``
     - NaNs under both policies, both zeros and infinities in buckets
   * - ``bucket_no_deadlock``
     - a head block touching all 1,024 buckets while the other lanes hold full result queues
   * - ``bucket_ring_exact``
     - bucket partials behind a result ring of exactly 32,769 records
   * - ``bucket_watchdog_partial``
     - a block that streamed into buckets and then ends ``WATCHDOG``
   * - ``bucket_random_dense``
     - back-to-back random bucket jobs over fuzzed archives (seeds 1 to 4)
   * - ``bucket_throughput``
     - the throughput archive with 1,024 buckets and an edge every few runs
   * - ``xor_mixed``
     - XOR groups between runs, literal groups, step and quality changes, the specification's worked example, a group of eight repeat codes ending on a byte boundary, a block ending in an XOR group, value, time and quality terms with buckets
   * - ``xor_repeat_strings``
     - repeat strings of 1, 31, 32, 33, 1,000 and 65,535 codes, strings split by beat boundaries, and strings that end at the count followed by 0 to 7 zero pad bits
   * - ``xor_windows``
     - windows with lead 0 and len 32, lead 31 and len 1, every lead with the widest len, chains of reuse codes, NaNs, both zeros, infinities and subnormals under both NaN policies
   * - ``xor_faults``, ``xor_faults_abort``
     - every XOR fault in its own block between good blocks, under the skip policy and, one job each, under the abort policy (list below)
   * - ``xor_beat_end``
     - 1,700 groups whose last byte is byte 30 or 31 of a beat, each followed by a short segment, 240 blocks with write backpressure, slow B responses and random read backpressure
   * - ``xor_watchdog_slow``
     - a 65,535-sample block of one-bit reuse codes and a block of 65,535 repeat codes under a ``WATCHDOG`` of 712 cycles, both ending ``OK``
   * - ``xor_abort``, ``xor_job_start``
     - host aborts at three depths into a job of long XOR groups, after the first payload reads and once 3 and 12 candidates have their status, and aborts with a second job queued whose first group opens with a reuse code
   * - ``xor_reset``
     - reset while the lanes decode XOR groups, three times, each followed by a clean job
   * - ``xor_random_jobs``
     - the random jobs with most archives binary32 and their literal groups coded as XOR groups where shorter (seeds 1 to 4)
   * - ``xor_rate``
     - the XOR decode rate (a measurement)
   * - ``linear_crossings``
     - rising and falling linear segments that meet each value edge at every phase of their samples, edges on a sample and between samples, a range of one value, the specification's example, a second piece of six samples (review case LR-2) and a falling segment with two cuts (LR-4)
   * - ``linear_bands``
     - two bands and a band with a hole, segments that pass two or more edges between neighbouring samples, and the segment from 550 with slope 300 whose only match is 1150 (L-1)
   * - ``linear_slopes``
     - slopes of 1, -1 and 0, blocks of one segment of 65,535 samples, slopes of -2^31 and 2^31 - 1 whose samples stay in range, and the longest legal varints
   * - ``linear_many_edges``
     - eight value terms whose 16 edges fall inside one segment or all between two of its samples, negated terms, nested ranges and repeated bounds
   * - ``linear_cut_coincide``
     - a value cut at the sample of a time edge and of a bucket edge, with the edges on the samples, between them and one sample apart, and a bucket edge between the two pieces of a word (LR-3)
   * - ``linear_sum_extreme``
     - 1,024 blocks of 65,535 samples at each end of the signed range, summed whole, and 128 of them at the top end cut by a value edge and a time edge
   * - ``linear_cut_limits``
     - value edges at and beside both ends of lines that span the signed range (slopes of 65,538, 65,535 and 32,768 over 65,534 or 65,535 samples), at and beside the ends of lines of slope 2^31 - 1 and 0x55555555 rising and falling, and on samples whose index is 0x5555, 0xAAAA, 0x7FFF or 0x8000. Then lines of every single-bit and all-ones slope, each as long as the range allows, against edges on and beside multiples of 2^15 and 2^30 from both ends of the range and against random edges. The test fails unless the ramp splitter's divider gets, by the cut rule, a quotient of 65,532 with a dividend of 0xFFFEFFF9, a quotient of 65,533, a divisor of 2^31 - 1 with remainders 0 and ``divisor - 1``, and each single-bit divisor with both of those remainders and every quotient bit (22 s of processor time on the simulator's build and 9.5 s on the coverage build)
   * - ``linear_aggregates``
     - minimum, maximum, first and last in cut pieces and across blocks, ties, and buckets
   * - ``linear_join``
     - intervals across segments, runs and blocks, five blocks of segments only, a one-nanosecond gap, overlapping blocks, and a block whose last sample leaves the range
   * - ``linear_mixed``
     - linear segments between runs, literal groups, step and quality changes, random mixes, and value, time and quality terms with buckets
   * - ``linear_faults``, ``linear_faults_abort``
     - every fault on a linear segment in its own block between good blocks, under the skip policy and, one job each, under the abort policy (list below)
   * - ``linear_abort``, ``linear_job_start``
     - host aborts at three depths into a job of segments that cross the value edges (seeds 1 and 2), and aborts with a second job queued whose first segments cross other edges
   * - ``linear_reset``
     - reset while the lanes hold crossing segments, three times, each followed by a clean job
   * - ``linear_watchdog``
     - two blocks of 5,000 crossing segments under a ``WATCHDOG`` of 712 cycles, both ending ``OK``, and held payloads behind blocks whose records fill their result queues and that end in crossing segments (LR-1)
   * - ``linear_random_jobs``
     - random jobs on archives of the model's swinging-door encoder and of crossing segments, with fuzzed blocks, read errors, policies, buckets and backpressure on every channel (seeds 1 to 4)
   * - ``credit_four_blocks``
     - short blocks behind a long head block under a read latency of 600 cycles and backpressure, so that every lane holds four blocks, with fuzzed blocks, read errors, a policy abort, a host abort and a reset
   * - ``random_four_blocks``
     - random archives of short blocks with one or two blocks of 16 KiB or more, one of them followed by at least 32 blocks, in rounds of random jobs, a host abort and a reset in random order and a last round of jobs, under read latencies of 300 to 900 cycles, backpressure on every channel and slow write responses, with fuzzed blocks, read errors and both policies (seeds 1, 2 and 4). The abort and the reset come once every lane holds four blocks. The test fails unless every lane held four blocks at some time and some lane held four in a tenth of the cycles or more. For each long block it prints its longest read from the AR handshake to a beat, which must stay below ``WATCHDOG`` for a healthy block (seed 4 holds two blocks whose waits add up past ``WATCHDOG``)
   * - ``next_base_buckets``
     - the review's archive: block 10 from time T with samples every 10 ns up to T + 1000, block 11 with a bad magic, block 12 at T + 500 failing its block CRC, so block 10 ends ``TIME_ORDER`` and block 12 ``CRC_MISMATCH``, with 100 ns buckets from T and from T - 2000, plain and with a value term (2.4 s of processor time on the simulator's build at 768bd86)
   * - ``next_base_intervals``
     - the same archive for intervals only, with block 10 ending at T + 490 so that it ends ``OK``, and with block 12 intact, whose intervals never join block 10's (6.9 s)
   * - ``next_base_join``
     - the same archive as tag B of a join, block 10 past and below block 12's base, under limits of 0, 7 and none and two B predicates, one of which matches block 10's last sample, whose hold ends at its own step because block 11 is not header-valid, against an A archive over the span (13.9 s)
   * - ``next_base_intact``
     - 600 intact blocks with single bad headers of each kind (bad magic, header CRC, wrong tag, a read error on either beat of an entry) at blocks 2, 47, 64, 130, 255, 257, 319, 511, 512 and the last, and a run of five from block 400: every other block ends ``OK``, with buckets and with a value range (42.1 s)
   * - ``next_base_pruned``
     - a block whose time term is false only under the base of the nearest header-valid block above a bad magic, a bad header CRC, a directory read error or two bad entries: it ends ``PRUNED`` with no byte of its payload read on the bus, and a wider term decodes it and reads its payload once (6.0 s)
   * - ``next_base_order``
     - a bad magic whose nearest header-valid block fails ``ORDER`` below and at the earlier block's base, so the earlier block has no bound, once with its samples past the base of the block after the ``ORDER`` block (5.2 s)
   * - ``next_base_abort_policy``
     - the abort policy with a bad magic after a candidate whose bound lies above the walk's limit: the candidate ends ``TIME_ORDER``, ``OK`` or ``PRUNED`` by that bound and the job ``POLICY_ABORTED`` (2.4 s)
   * - ``next_base_random``
     - three random archives of 120 to 240 blocks per seed with bad headers alone and in runs of two to four, the block after some runs moved back into the span of the block before them, candidate-pass read errors on bounding entries, fuzzed payloads, a bad last header, buckets, time and value terms and backpressure (seeds 1 and 2, 42.8 s and 43.1 s)
   * - ``job_fields_value_type``
     - six jobs behind one doorbell that alternate between a binary32 and an integer archive of 64 blocks, starting with the type the seed picks (seeds 1 and 2), with 1,024 buckets, range terms and NaN policies that change from one job of a type to the next, under write backpressure that stalls the lanes with many records. Seed 1 runs on one lane as well
   * - ``job_fields_abort``
     - a job aborted once 16 of its 64 blocks are ``OK``, with a job of the other value type queued behind it, for both orders of the types, under write backpressure. It runs on one lane as well
   * - ``job_fields_bucket_counts``
     - nine integer jobs behind one doorbell with 1,024, 3, 0, 3, 1,024, 0, 1,024, 3 and 1,024 buckets, the fourth job's three buckets spanning the whole archive and the others' covering the head of block 0
   * - ``job_fields_idle_lanes``
     - jobs of 64 blocks between jobs of one or two blocks of the other value type, which leave most lanes idle, first as one batch and then one job at a time from the other type
   * - ``job_fields_join_limits``
     - joins with limits of 0, 333 ns, none, 100 ns, 1,200 ns and 0 behind one doorbell, with two plain jobs among them, and A and B of different value types in four of the six joins. It runs on one lane as well
   * - ``linear_throughput``, ``linear_dense``
     - the linear throughput target and the dense crossing rate (measurements)
   * - ``join_basic``
     - one join job over a generated pair of archives whose spans overlap, an integer A and a binary32 B with gaps, a value term on each tag and a finite as-of limit, with ``BUSY``, ``SQ_HEAD``, ``JOBS_DONE`` and the interrupt
   * - ``join_edges_in_runs``
     - runs of step 7 against windows of step 5 across three blocks of each tag, so window edges fall between two samples of a run, with and without a value term on A
   * - ``join_edges_between_samples``
     - window edges on A's samples, windows that fit between two samples, and a window that ends exactly at a sample
   * - ``join_short_windows``
     - 300 windows of 1 ns in an area of exactly 300, against samples of step 1 and of step 3 at another phase
   * - ``join_literal_gap``
     - J-1: a literal pair at 8 and 12 that joins across the gap between windows [0, 10) and [12, 20), and a run at 0, 10 and 20 against [3, 7) that matches nowhere
   * - ``join_next_base``
     - J-2: B block 7's last sample at 995 with step 10 against block 8's trusted base of 1000 under three limits, then block 8's base untrusted by a bad header CRC and by a read error on block 7's re-read of it
   * - ``join_asof_limits``
     - limits of 0, 100 ns and none on B's last block, and of 10 ns, 30 ns and none before a trusted base at 1050
   * - ``join_b_flagged_neighbours``
     - a pruned, a CRC-flagged and a bad-magic B block between two matching blocks, and a B predicate that matches nowhere, whose empty list prunes every A candidate
   * - ``join_b_step_back``
     - B steps back across an ``ORDER`` block, so one window is dropped and one clipped, and a hold untrusted by a bad magic reaches into a later block's span
   * - ``join_a_bad_header``, ``join_a_step_back``
     - J-3: A's directory with a header CRC fault and with an ``ORDER`` step-back, windows on both sides, under both policies
   * - ``join_abort_walk``
     - J-4: a host abort while every read of the join area is held for 3,000 cycles, so the walk holds its candidates, then a clean join job
   * - ``join_list_read_error``
     - J-5: a read error on the first, two middle and the last beat of the list, and on a beat past its end. The last A block has no next bound and is settled by its first window, and the last beat lies past the windows it uses, so only the first three stop the A phase
   * - ``join_lane_window_error``
     - a beat that the walk reads correctly and a lane's second read does not, under both policies, and a host write into the join area that leaves a lane an empty window
   * - ``join_linear_parts``
     - J-6: samples 10 to 50 at 100 to 104 cut at 102 from both sides, and generated linear segments against short windows
   * - ``join_xor_strings``
     - repeat strings of 33 to 90 codes in binary32 A blocks cut by windows, with and without a value term
   * - ``join_overflow``
     - an area of eight windows for eleven, found at a commit, one of ten, found at the end of the B phase, and a job that fits
   * - ``join_overflow_speculative``
     - J-7: an area one window short only while a CRC-flagged B block streams, and one that is truly too small
   * - ``join_host_abort_b``, ``join_host_abort_a``
     - a host abort once the B phase has issued three payload reads, or the A phase two, each followed by a clean join job. In ``join_host_abort_a`` that abort comes before any A block has its status (on seed 1 every A block ends ``ABORTED``), so only the reads of the A phase on the read port place it in that phase. A second abort comes once three A blocks that end ``OK`` have their status and must land in the A phase. ``join_host_abort_b`` adds an abort between the phases, while write responses take 1,500 cycles and every B status byte has been written
   * - ``join_reset_b``, ``join_reset_a``
     - reset in each phase with reads and writes in flight, a register read and a doorbell from the first cycle after release, and a clean join job
   * - ``join_abort_policy_a``, ``join_abort_policy_b``
     - the abort policy with a decoder and a directory-pass flag in tag A, and in tag B
   * - ``join_buckets``
     - 64 and 1,024 buckets over A's span, with matches only inside windows
   * - ``join_then_plain``
     - plain and join jobs queued alternately behind two doorbells
   * - ``join_descriptor_errors``
     - every rule of the B descriptor, near misses that must run, a zero and a misaligned B descriptor address, the address without the join flag, a read error on the B descriptor, and ``RR_SIZE`` of 1 with a valid and an invalid B descriptor
   * - ``join_random``
     - three random join jobs per seed on generated pairs, faults in both tags, random predicates, limits, policies, buckets and small join areas, under random latency and backpressure on every channel (seeds 1 to 4)
   * - ``join_fuzz_b``
     - a join over a B archive with 30% of its blocks fuzzed, where every window must start at a matching sample of a B block that ended ``OK``
   * - ``join_four_blocks``
     - 48 A blocks inside one window behind a read latency of 700 cycles, until every lane holds four blocks
   * - ``join_random_four_blocks``
     - a random pair of 48 to 64 A blocks of about 300 bytes, one of them of 16 KiB or more with at least 32 blocks behind it, and twice as many B blocks, with 8% of A's and 15% of B's blocks fuzzed, every value of A, a wide quality band on B, a random limit and buckets, under a read latency of 200 cycles and backpressure on every channel (seeds 1 and 2). The pair is drawn again until the model gives flagged blocks in both tags, an ``OK`` long block and 32 decoded blocks behind it. The test fails unless every lane held four blocks at once in the A phase
   * - ``join_overflow_open_window``
     - JR-1: an area of one window, B block 0 with two intervals, the second open at its last sample, and block 1 next to it, whose first sample fails and a later one matches, under the skip policy and with block 1 flagged ``CRC_MISMATCH`` under the abort policy, where block 1 is the writing block in both
   * - ``join_overflow_next_final``
     - JR-2: the overflow final at B block 2, followed by a block that gets ``HEADER_CHANGED`` (its range changes between the passes) and a block without a record, both of which must get ``ABORTED``
   * - ``join_list_error_last_beat``
     - JR-3: 36 A blocks whose last has its only window alone in the list's last beat, which fails, answered at once and then held until 3,000 cycles after every earlier candidate committed; every block gets one status and exactly one is ``ABORTED``
   * - ``join_wide_range``
     - JR-4: an A block without a next bound before a header CRC fault and a list of 5,200 windows that runs past A's end, clean and with a read error near the list's end that no block uses, with the cycles of each job
   * - ``join_step_limits``
     - single A runs, and then single lines, whose last sample lies within one step of 2^64 - 1: two samples of step 2^63 - 1 from 0 and from 1, three of step 0x5555555555555555 and 65,535 of step 0x1000100010001. Windows from one B block have edges on, one before and one after the first and last samples and samples whose index is a bit pattern, and 24 random edges. The test fails unless the window splitter's divider gets, by the cut rule, a divisor of 2^63 - 1 with remainders 0 and ``step - 1``, a quotient of 65,533 with both remainders and a dividend of 0xFFFEFFFEFFFEFFFD, and at least 20 edges that no step divides (5.5 s and 2.0 s)
   * - ``join_step_patterns``
     - A runs, and then lines, of 65,535 samples with steps of 1, 3, 0xFFFF and 2^32 + 1, of two samples with every step from 2^61 down to 1, and of steps 0x2AAAAAAAAAAAAAAA, 0x0FFFFFFFFFFFFFFF and 0x0000FFFF0000FFFF, against windows placed as in ``join_step_limits``. The test fails unless every single-bit step gets cuts with remainders 0 and ``step - 1``, step 1 a quotient of 65,533 and every quotient bit is set in some cut (6.9 s and 2.4 s)
   * - ``join_abort_between_overflow``
     - JR-5: an overflow found at the end of the B phase and a host abort 40, 120 and 600 cycles after the last B status write, while write responses take 1,500 cycles, which must give ``JOIN_OVERFLOW``
   * - ``join_b_untrusted_overlap``
     - JR-6: a last sample at 995 with step 10 before a block flagged ``LAYOUT``, whose hold reaches 1005, two ``OK`` blocks that overlap next to a bad magic, and a last sample before an ``ORDER`` block under a limit of 50, which must hold for its own step only
   * - ``join_watchdog_window``
     - JR-7: the lane's read of one list beat inside a long A block's windows held by memory for 7,500 cycles under a ``WATCHDOG`` of 3,000, while the walk's read of that beat is answered at once, so the block ends ``WATCHDOG`` with its quarantine entry of tag A no earlier than ``WATCHDOG`` cycles after that read's AR handshake and before its beat is sent, then a clean plain job. The block's offset is taken from its entry, must not pass its payload, and is given to the model, against which every other block of both tags, the records, the aggregates and the completion entry are compared
   * - ``join_watchdog_window_short``
     - the same read held for 2,850 cycles, 150 below the limit, so the block ends ``OK`` after the beat is sent, with the whole job against the model
   * - ``join_watchdog_window_policy``
     - ``join_watchdog_window`` under the abort policy, ``POLICY_ABORTED`` and the committed prefix
   * - ``join_watchdog_b_payload``
     - a B block's payload held for 7,500 cycles under a ``WATCHDOG`` of 3,000, so the block ends ``WATCHDOG`` with a quarantine entry of tag B, no earlier than ``WATCHDOG`` cycles after its read's AR handshake and before its first beat is sent. The A phase runs on the windows of the other B blocks, the whole job is compared with the model, and a clean plain job follows
   * - ``join_watchdog_earlier``
     - seven long A blocks take lanes 0 to 6, so a short block of three runs and the 5.5 KiB block after it both go to lane 7. The lane's read of a list beat inside the short block's windows is held for 4,500 cycles from its AR handshake under a ``WATCHDOG`` of 3,000, after the short block's elements and end have left the lane. The short block must end ``WATCHDOG`` with its quarantine entry of tag A no earlier than ``WATCHDOG`` cycles after that handshake, before the beat is sent, and at most 400 cycles past the limit counted from the later of the handshake and the block's last payload beat. The next block's last payload read must come after the limit, which shows that it stood behind the short block on lane 7. The short block was decoded whole without a fault before the wait, so its offset must be 0. The offset is taken from the entry and given to the model, against which the whole job is compared. The job must complete within 6,000 cycles of the handshake, and a clean plain job follows
   * - ``join_watchdog_earlier_short``
     - the same read held for 2,850 cycles, so every block ends ``OK`` and the short block's status byte follows the held beat
   * - ``join_watchdog_earlier_policy``
     - ``join_watchdog_earlier`` under the abort policy, ``POLICY_ABORTED`` with blocks 0 to 6 ``OK`` and the next block ``ABORTED``
   * - ``join_throughput``, ``join_dense``
     - the join throughput target and a join with window edges in most A runs (measurements)

The XOR fault blocks hold a zero count, a count above the header's samples, a
count of 65,536, a count varint that breaks its limit, a new-window code whose
first bit is each bit of the last payload byte, a reuse code cut from each bit
of the byte before the last, a repeat string cut by the payload length, three
windows with ``lead + len`` of 33, a reuse code before the first window (first
in its group, after repeat codes, and first in a second group), pad bits of one
in three positions, a SLVERR beat in the middle of a group and in the middle of
a repeat string, a value above the header's maximum, and a repeat string that
reaches the next block's base. A scaled-integer job holds a block with tag
0x05. For every fault the test first checks that the model reports the status
and offset that the stimulus was built to give, then compares the design with
the model.

The linear fault blocks hold a slope varint of six bytes and one whose fifth
byte is 0x10, a count varint with bit 7 set in its third byte, a zero count, a
count above the header's samples and a count of 65,536, a first sample and a
last sample outside the header's range in each direction, three segments whose
exact last value leaves the 32-bit range while its wrapped value lies inside
the header's full range, samples above the highest and below the lowest
quality, a segment that reaches the next block's base and one whose last
sample plus its step passes 2^64 - 1, payloads cut after the tag, inside the
slope and before the count, a SLVERR and a DECERR beat that a segment runs
into, a slope changed after the CRC was sealed, and a header count above the
samples. A binary32 job holds a block with tag 0x06. As for XOR groups, the
model's status and offset are checked against those planned before the design
is compared with the model.

Segment values, cuts and pieces are worked out by the tests from each
segment's samples, which the model's decode must reproduce in every block
built without raw bytes. A cut is the first sample on the other side of an
edge, and only edges strictly inside a segment cut it. In ``linear_watchdog``
the held blocks may end ``OK`` or ``WATCHDOG``, because whether a held block
reaches the limit depends on when it becomes its lane's decoding block. The
model is run with the outcome the design chose for each held block, and every
other block, record and aggregate is compared. A hang of the reorder stage
fails the test on the harness watchdog.

The model decides each A sample of a join from B's decoded samples: a
matching sample of a B block that ended ``OK`` holds from its timestamp for
its step, a block's last sample until its hold end, and a block's samples
count only from the latest end that a matching sample of an earlier block
reached. The model stops with an error when its window list disagrees with
this at any A sample that meets A's predicate. The join tests build most of
their archives by hand, so that each window and each hold is known before the
run. Before the design is compared, each test
checks that the model gives the windows, statuses and counts that its
stimulus was built for. A join job is compared like any job, and also by
its B status array (every byte written once), its window list, read from the
join area up to the completion's windows written, and the completion's join
bit, windows written and B blocks flagged. Quarantine entries of tag B must
carry bit 0 of byte 0x03. The payload and header byte counts must equal the
bytes the memory model served inside both tags' windows and directories.
Reads of the window list and of the B descriptor count in neither. Every
join job that a join test compares in full is also checked against the engine's own
B status bytes, without the model: each window it wrote must lie where a
matching sample of a B block that it ended ``OK`` holds, a last sample for at
most its step plus the limit, and every result record must start inside a
window. The join
area and the B status array are allowed regions of the write checker only
when both descriptors are valid. A job cut short is told apart by its status
bytes, in the B phase, between the phases or in the A phase, and compared
with ``mcs::run_reference_aborted_b`` or ``mcs::run_reference_aborted``.
The directed tests run on a read latency of 60 cycles to keep their cycle
counts down.

``xor_watchdog_slow`` uses the smallest ``WATCHDOG`` that a healthy block passes
under the memory model: the read latency of 200 cycles plus 512 cycles of beats
of the other fifteen bursts that may be sent first. Decoding the two large
blocks takes far longer than that, so the test fails if decode work is counted
as wait time.

Random jobs draw bucket settings on every seed, with counts from 0 to 1,024,
origins around the archive's time span, and widths from 1 ns to 2^64 - 1.

The ``job_fields`` tests look for a lane that keeps a field of the previous
job (value type, NaN policy, bucket count or as-of limit) after it was busy,
stalled, idle or aborted at the start of the next one. Their archives are
built so that such a lane changes the results of every block it decodes.
Each bucket holds one group of 16 samples from one block, and every group
holds values whose minimum or maximum differs between the two value orders
(negative values, both zeros, NaNs of both signs and infinities). Before a job
is submitted, the test checks from the model's decoding that every matching
block has such a bucket, that the integer sum of every block is nonzero and of
one sign, so that sums cannot cancel, and that the NaN policy changes the
matches of every block where the policies alternate. In
``job_fields_bucket_counts`` the count of the job before must move samples of
some block into another bucket or out of the array. This holds for every block
at each change except from three narrow buckets to none, where only block 0
has samples in them. A lane that adds samples to buckets past the count is
seen only when those entries reach memory, as a write outside the area or a
changed fill byte. In ``job_fields_join_limits`` every B block ends in five
matching samples 1,750 ns ahead of a trusted next base, so every pair of
limits in the test ends every window at a different A sample, and B's
predicate matches other samples of every B block under the other value type.

Duration pattern tests
~~~~~~~~~~~~~~~~~~~~~~

The pattern tests are built piece by piece with ``make_pattern_archive``, so
that the class and time of every sample are known. Unless a row says
otherwise, a job is an integer job whose product 0 takes values from 410 up
(``H``) and whose product 1 takes values up to 379 (``R``), with a recovery
mask of 0x02. Each test first checks that the model gives the episodes that
its stimulus was built for, and then compares the design with the model.

A pattern job is compared like any job, with episode records in place of
interval records. Every field of every record is compared in ring order,
the flags included, and every record must carry flag bit 0. The extension
must be read once, as one beat, before any other read of the job, and never
when the job descriptor fails. Extension reads count in neither byte count
of the completion entry. The tests run on a read latency of 60 cycles. The
processor times are those of seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``pattern_thresholds``
     - the specification's example with ``T`` and ``U`` met exactly and
       missed by 1 ns, ``T`` of 0 on holds of one sample, ``U`` of 0 at the
       hold's end and behind samples of neither class, and a recovery 2^40 ns
       after its hold under ``U`` of all ones, of 2^40 and of 2^40 - 1
       (5.6 s)
   * - ``pattern_join_blocks``
     - a hold that reaches ``T`` only when joined across two and across
       three blocks, with ``T`` 1 ns above it, the same blocks 10 ns apart,
       and a recovery that starts before the end of the hold it follows
       (3.3 s)
   * - ``pattern_flagged_recovery``
     - a head block of about 3 KiB that holds the recovery of a long hold
       and fails its CRC, followed by a recovery in time, 1 ns late, and
       after a gap in time (5.3 s)
   * - ``pattern_flagged_between``
     - a block that fails its CRC and holds a short hold, and a pruned
       block, between a hold and its recovery, with the deadline met and
       missed by 1 ns, and the same with a bad magic after the pruned block
       (1.3 s)
   * - ``pattern_overlap``
     - ``H`` and ``R`` that share the values 410 to 450, which must be hold,
       with ``R`` as product 1 and as product 0, and ``H`` as the OR of two
       products (1.7 s)
   * - ``pattern_short_hold``
     - a short hold between a waiting hold and its recovery, the same hold
       long enough itself, a second long hold that replaces the first, and a
       short hold in the next block that cancels a wait (2.6 s)
   * - ``pattern_literal_pairs``
     - literal pairs of every order of hold, recovery and neither behind
       open intervals of each class, once with the write channel always
       ready and once under write backpressure, and a literal group of 200
       alternating hold and recovery samples (3.6 s)
   * - ``pattern_linear``
     - one linear segment that falls through the hold band, the band of
       neither class and the recovery band and holds a whole episode, with
       ``T`` and ``U`` missed by 1 ns, segments that cross an edge shared by
       ``H`` and ``R`` both ways, and a time term that cuts the hold inside
       the segment (4.0 s)
   * - ``pattern_xor``
     - binary32 holds and recoveries in XOR repeat strings of up to 300
       codes, which cross beats, with a hold of exactly ``T`` and one joined
       across two blocks (1.4 s)
   * - ``pattern_buckets``
     - the aggregate area and 16, 1 and 1,024 buckets over hold samples,
       with a flagged and a pruned block, checked in the model against the
       job on ``H`` alone, and the same under the abort policy (4.3 s)
   * - ``pattern_abort``
     - a host abort once block 5, 12 or 20 has its status, one job each,
       while the hold of block 3 waits for the recovery of block 23, and the
       abort policy with a ``WRONG_TAG`` and with a ``CRC_MISMATCH`` block in
       the wait (6.3 s)
   * - ``pattern_reset``
     - reset while a hold waits, with an ``ID`` read and a doorbell in the
       first cycle after release, then a job that starts with a recovery and
       must give no episode from the hold before the reset (1.8 s)
   * - ``pattern_ring_full``
     - 33,000 episodes into a result ring of 32,769 records that software
       does not read until the engine has written exactly 32,769 records
       and stopped, then reads 16 records every 400 cycles (58.5 s)
   * - ``pattern_descriptor_errors``
     - each extension rule with product counts of 2, 3 and 8, near misses
       that must run, a zero and a 32-byte aligned extension address, the
       pattern flag with the join flag and with a bad version, a read error
       on the extension, ``RR_SIZE`` of 32,768 with a valid and an invalid
       extension, and a plain job and a join job queued right after pattern
       jobs that end with a hold waiting (5.7 s)

The tests below work through the rows of the design review on duration
patterns and run random pattern jobs. Each review test first checks that the
model gives the episodes worked out by hand for the review's case. The
figures are those of seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``pattern_random``
     - three rounds of three pattern jobs behind one doorbell, each on 6 to
       28 random blocks of runs, literal pairs, linear or XOR pieces, gaps
       and blocks that start inside the last step, now and then moved up
       against 2^64 - 1. ``H`` and ``R`` are one band each in either order,
       overlapping bands, four products, a negated ``R`` or ``H`` with a
       time term. ``T`` and ``U`` are 0, all ones, small values, or a hold
       length or wait of the model's own episodes, exact or 1 ns off. Blocks
       get structural faults with sealed CRCs, CRC faults, a bad magic or
       tag, ``ORDER`` step-backs and payload read errors, under both
       policies, with random buckets, a read latency of 20 to 400 cycles
       and backpressure on every channel (seeds 1 to 4, 12.8 s, 15.4 s,
       20.1 s and 24.8 s)
   * - ``pattern_two_flagged_heads``
     - P-1: block 4 ends with a recovery that completes its own long hold,
       or with a long hold that block 7 completes, and blocks 5 and 6 of
       200 to 600 episodes each fail their CRC, or block 6 fails
       ``VALUE_RANGE`` near its end. Both blocks write their episodes into
       the ring as head blocks and are rewound (799 and 849 ring writes
       beyond the three records) (14.7 s)
   * - ``two_flagged_heads``
     - P-1 in a plain job: the same archives on ``H`` alone and on ``R``
       alone, with block 4's last interval open at block 5's base (13.0 s)
   * - ``pattern_time_gap``
     - P-2: holds of 60 and 60 or 60 and 90 at the edge of two blocks
       3,600 ns apart, 1 ns apart, touching and with block 1 starting
       inside the last step, with ``T`` just above each part, at the joined
       length and 1 ns above it, and the same blocks touching in time
       across a flagged block (6.9 s)
   * - ``pattern_next_base``
     - P-3: the review's archive with its time 0 at 1,000,000, block 10
       ending in a hold up to 1,000, block 11 with a bad magic and block 12
       at 500 starting with a recovery and failing its CRC, in a pattern job
       with 32 buckets from time 0 and 64 from -2,000. Block 10 must end
       ``TIME_ORDER`` and no episode may have its recovery before its hold's
       end. Block 10 ending at 490, with block 12 flagged and intact, gives
       the episode (50, 450, 500). It fails at present, as
       ``next_base_buckets`` does, because the design ends block 10 ``OK``
       (5.6 s)
   * - ``pattern_end_of_time``
     - P-4: a hold of 100 and one of 99 samples of step 1 that end at
       2^64 - 1, the second behind a long hold, each followed across a block
       flagged ``ORDER`` by a recovery at a lower time, with ``T`` of 0, 99,
       100, 101, 200 and all ones, and the specification's hold of 99 from
       2^64 - 100 with ``T`` of 200 and 99 (3.9 s)
   * - ``pattern_class_pairs``
     - PR-1: the review's hold from 1000 to 1300 closed by 370 at 1300 and
       420 at 1310 in one literal group, its mirror behind an open recovery,
       12 more pairs of each order in six blocks whose lead-ins move the
       pairs across beat edges, with the write channel always ready and
       under two levels of write backpressure, and ramps across the edge
       that ``H`` from 410 and ``R`` up to 409 share, with and without
       backpressure (9.0 s)
   * - ``pattern_recovery_before_end``
     - PR-2: block 7 holding from 905 to 995 with step 10 and block 8 at
       1000 starting with a recovery, which gives (905, 1005, 1000) with
       ``T`` of 100 and ``U`` of 0 and nothing with ``T`` of 101, block 8 at
       1004 and at 1005, and block 8 starting with a hold that joins (2.7 s)
   * - ``pattern_cancelling_hold``
     - PR-3: hold [0, 200), hold [300, 310) and a recovery at 320 with ``T``
       of 100, ``U`` of all ones and of 120, ``T`` of 10, and the short hold
       in a block of its own, intact and flagged (2.6 s)
   * - ``pattern_abort_at_start``
     - PR-4: ``ABORT`` handshaken in each cycle from the last beat of the
       job descriptor to two cycles after the first directory read, one job
       each, on a fixed read latency of 24 cycles. An abort up to the
       extension's beat must be ignored, one from the directory read on must
       take effect, and none may be ignored after one that took effect. The
       extension returns 40 cycles after the descriptor beat and the
       directory read is issued at 55. Aborts up to 49 are ignored, and
       those from 50 end the job, three of them before the directory read,
       which are compared with the model field by field (17.7 s)

The pattern unit has a unit testbench of its own, ``unit-pattern`` (duration
patterns chapter, Unit testbench). The formal job ``pattern`` and the commit
protocol model with two flagged head blocks in a row are described under
Formal proofs and in the protocol model chapter.

Measurements
~~~~~~~~~~~~

``throughput`` builds a 2,000-block archive with payloads averaging 4 KiB. Its
segments are runs with a mean encoded size of 4 bytes, with 5% step changes,
5% quality changes and 2% literal groups of up to 16 samples. It runs one
two-term predicate (a value term and a time term) that every zone map admits,
with a fixed read latency of 200 cycles, beats of due bursts interleaved at
random, and no backpressure. The figure counts each byte of compressed input
once (the payload bytes read on the bus and the directory at 64 bytes per
block) over the cycles from the doorbell handshake to the rising edge of
``irq_o``, converted at 360 MHz. The candidate pass reads the entry of every
candidate again. Those reads are printed with the directory pass's as header
bytes read and are not counted. The test checks that the directory bytes
counted equal 64 times the block count. It also prints the record
density, the cycles with all 16 read slots busy and with none busy, and the
peak slot occupancy. It fails below 10.0 GB/s. ``pattern_throughput``,
``bucket_throughput`` and the linear rates count their bytes in the same way.

``join_throughput`` builds two archives of 1,000 blocks with the shape of the
``throughput`` archive and overlapping spans. A has the value and time terms
of ``throughput``, and B a quality term of 0 to 31 whose windows number at
most one per 512 bytes of A payload, under an as-of limit of 100,000 ns. The
figure counts the payload bytes of both tags and each tag's directory once
over the cycles from the doorbell to ``irq_o``, on the 200-cycle memory without write backpressure, and fails below
9.0 GB/s. It also prints the window list bytes read and written, the cycles
with all 16 read slots busy and with none, and the cycles of each phase, the
A phase starting at the first read of A's directory. ``join_dense`` runs the
same measurement on 40 A blocks with a step of 1 ns against B blocks of pulses
8 ns long, so a window edge falls inside most A runs, and has no target. Both
print how many A runs of two or more samples hold a window edge.

``pattern_throughput`` runs a pattern job over the ``throughput`` archive on
the same memory, with ``H`` a value term from the median of the blocks' middle
values up and ``R`` a value term below it, so that every zone map admits the
job. On seed 1 a hold or recovery interval then starts once per 370 payload
bytes. A band of neither class opens around the median when intervals would
start more than once per 64 bytes. ``T`` is 0 and ``U`` all ones, so every hold
followed by a recovery gives an episode (10,556 on seed 1). The figure is that
of ``throughput`` and fails below 10.0 GB/s. ``pattern_dense`` runs 200 blocks
of about 4 KiB whose class changes at every run (3.8 bytes per run), once with
``T`` of 0 and once with ``T`` of all ones, and has no target. On seed 1
``pattern_throughput`` measured 9.94 GB/s in 301,181 cycles, below its
target (known issues), where ``throughput`` on the same archive and design
measured 10.12 GB/s in 295,832 cycles. On seed 5, the lowest seed of
``throughput``, it measured 10.04 GB/s in 299,124 cycles. ``pattern_dense``
measured 1.52 GB/s with either ``T``, with 197,983 class intervals in 200,904
and 201,422 cycles. All were measured on ``1ab8036`` by ``make
top-pattern_throughput`` and ``make top-pattern_dense``.

``pruning_measure`` uses a 200-block archive and a time term over ten
consecutive blocks, so the zone maps admit 5% of blocks. It fails when the
payload bytes read reach 8% of the archive.

``fuzz_corpus`` lets the model's fuzzer put one fault (bit flip, truncation,
bad count or time reversal, and in blocks with XOR groups also faults of their
codes, windows, counts, pad bits and length) into half of the blocks and
recompute their CRCs. The corpus is split into two jobs, the first half of
the blocks scaled-integer and the second half binary32, of which at least a
quarter must hold XOR groups. The detection figure is the share of faulty blocks whose
status equals the model's, over both jobs and over the blocks with XOR groups
alone, and every miss is printed. ``make test`` runs the 1,000-block corpus
on seed 1 and four corpora of 5,000 blocks on seeds 2 to 5 side by side,
whose detections it sums into the figure of 20,000 blocks.

The ``throughput`` archive holds runs, literal groups, step changes and quality
changes and no XOR group, which the test checks and prints.

``xor_rate`` builds 2,000 binary32 blocks of 500 to 1,500 samples each. The
values move in steps of 1/16 and 40% of samples repeat the one before. XOR
groups of up to 400 codes make 90% of the segments, runs 4%, literal groups 2%,
and step and quality changes 2% each. It runs one value term and
one time term that every zone map admits, under a fixed read latency of 200
cycles. The figure is the number of samples over the cycles from the doorbell
handshake to the rising edge of ``irq_o``. The test prints the code length
distribution and the share of repeat codes, and fails below 7.0 samples per
cycle.

``linear_throughput`` builds 2,000 integer blocks from a signal of
integer-slope lines between turning points inside a value range, with an
excursion just past one of its edges before about one turning point in 40,
and codes it with the model's swinging-door encoder at a deviation of 2.
Payloads are cut to lengths drawn from 3,072 to 5,120 bytes, so their mean
matches the ``throughput`` archive, and every slope takes two or three bytes,
so the mean encoded segment is 4 bytes or more. The job has one value term
over the range and one time term, and runs under the conditions of
``throughput``. The
test checks by construction that no segment crosses two edges and that at
most one in sixteen crosses one, and prints that share. It prints the pieces
per cycle (segments and other elements plus every cut), the samples per
cycle, the records per block and each lane's busy fraction. It fails below
10.0 GB/s. ``linear_dense`` builds 150 blocks in which every segment runs
from below the range to above it or back, so each crosses both edges, and
reports the same figures without a target. Each of its segments gives a
record of its own, so records rather than the read port bound this run. Both
compare the job with the model.

``throughput`` and the linear measurements also print, from probes of the
testbench wrapper, each lane's busy fraction, the cycles in which some lane
and every lane held its full credit of blocks, the share of cycles in
which the dispatcher held a candidate that no lane could take, and the share
of lane cycles in which a lane held its full credit with no block left to
decode (``idle with every credit held``). The probes
serve only these figures, the cover points, and the timing of the abort and
the reset and the occupancy checks of ``random_four_blocks``. No expected
value comes from them. ``fuzz_corpus`` prints the
share of integer blocks with linear segments, which must be a quarter or
more, and its detection figure over those blocks alone, which must be 99%.

The read port bounds this figure. At the 10.0 GB/s target of ``throughput``,
about 27 payload bytes arrive per cycle, so 7.0 samples per cycle
needs no more than about 31 bits per sample, counting tags, counts and pad
bits. Each group also holds its lane for about three cycles beyond its codes
(header, handover to the bit decoder and pad check), so archives of short
groups or long codes stay below the figure.

The figures below were measured with the make target named in each row, on
the revision named in its result. ``make measure`` runs the measurements
that the requirements do not set for CI, before every release: throughput
seeds 2 to 4 and 6 to 8, the linear, bucket and XOR rates and the join's two
rates. The rates in bytes per second were first measured on ``1ab8036``,
each by its own make target. ``make measure`` ran in full on ``ea06f16``,
whose RTL is that of ``4764c11``, and gave every rate in the same cycles as
before, with ``xor_rate`` at 8.57 samples per cycle and
``pattern_throughput`` as its one listed failure.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Make target
     - Result
     - Target
   * - throughput, eight lanes, four blocks per lane
     - ``make test`` (``throughput``, seeds 1 and 5) and ``make measure``
       (seeds 2 to 4 and 6 to 8)
     - 9.98 to 10.19 GB/s, seeds 1 to 8 10.12, 10.12, 10.17, 10.19, 9.98,
       10.06, 10.06 and 10.13 GB/s, seeds 1 and 5 on ``f7a19f8`` and the
       others on ``ea06f16``. Seed 5 misses the target
       (known issues). Lanes idle with every credit held in 1.46% and 1.64%
       of lane cycles on seeds 1 and 5
     - 10.0 GB/s
   * - as-of join, two archives of 1,000 blocks
     - ``make measure`` (``join_throughput``)
     - 9.83 GB/s, B phase 150,188 and A phase 91,089 cycles, window list
       116,000 bytes read and 103,712 written, all 16 slots busy 41,659
       cycles and none busy 4,521 (``1ab8036``, by ``make
       top-join_throughput``)
     - 9.0 GB/s
   * - as-of join with a window edge in most A runs
     - ``make measure`` (``join_dense``)
     - 0.35 GB/s, 42,000 windows, edges inside 30,826 of 38,192 runs, B
       phase 85,433 and A phase 337,791 cycles, window list 1,326,464 bytes
       read and 672,000 written (``1ab8036``, by ``make top-join_dense``)
     - none
   * - throughput, eight lanes, three and four blocks per lane
     - ``make credit-compare`` (``throughput``, seeds 1 to 8)
     - 10.03 to 10.15 GB/s with three, 10.13 to 10.34 GB/s with four, on the
       RTL of ``37ed1e4``, counted with the candidate pass's header reads
       and not measured again with each byte counted once
     - none
   * - throughput with 1,024 buckets and an edge every three runs
     - ``make measure`` (``bucket_throughput``)
     - 9.65 GB/s in 310,194 cycles (``1ab8036``, by ``make
       top-bucket_throughput``)
     - none, see the known issues
   * - pruning, payload bytes fetched
     - ``make test`` (``pruning_measure``)
     - 6.07% of the archive (``f7a19f8``)
     - under 8%
   * - structural detection, 1,000 blocks
     - ``make test`` (``fuzz_corpus``)
     - 464 of 464 faulty blocks, 116 of 116 with XOR groups, 113 of 113 with
       linear segments (227 of 500 integer blocks hold them) (``f7a19f8``)
     - 99%
   * - structural detection, 20,000 blocks
     - ``make test`` (``fuzz_corpus:2`` to ``:5``, ``+blocks=5000``, summed)
     - 9,118 of 9,118 faulty blocks, 2,325 of 2,325 with XOR groups, 2,303
       of 2,303 with linear segments (``f7a19f8``)
     - 99%
   * - decode lane rate on runs and linear segments
     - ``make unit-lane SEED=1`` to ``8``
     - 4.13 bytes per cycle on runs and 0.99 linear segments per cycle, the
       lowest of the eight seeds (``12c2126``)
     - 4.0 bytes per cycle on runs
   * - XOR decode rate, eight lanes
     - ``make measure`` (``xor_rate``)
     - 8.57 samples per cycle, with codes of 7.5 bits on average and 40% of
       them repeat codes (``2bd960b``, by ``make top-xor_rate``), and the
       same on ``ea06f16``
     - 7.0 samples per cycle
   * - linear throughput, eight lanes
     - ``make measure`` (``linear_throughput``)
     - 11.11 GB/s in 271,983 cycles, 7.71 pieces per cycle, an edge inside
       one segment in 34 (``1ab8036``, by ``make top-linear_throughput``)
     - 10.0 GB/s
   * - dense linear crossings, eight lanes
     - ``make measure`` (``linear_dense``)
     - 0.85 GB/s in 259,395 cycles (``1ab8036``, by ``make
       top-linear_dense``)
     - none

Cover points
------------

Every run prints its cover points, and the runner sums them over the
top-level tests into ``cover.txt`` in its output folder, with the points never
reached listed in the log.

.. list-table::
   :header-rows: 1

   * - Point
     - Reached when
   * - ``read_slots_all_busy``
     - 16 reads are outstanding
   * - ``read_interleaved``
     - a beat of another ID is sent while a burst is unfinished
   * - ``read_out_of_order``
     - a burst finishes while an older one is outstanding
   * - ``read_error_first_beat``, ``read_error_mid_burst``, ``read_error_last_beat``
     - an error on that beat of a burst
   * - ``read_32_beats``, ``read_ends_at_1k``
     - a burst of 32 beats, a burst ending on a 1 KiB boundary
   * - ``write_error_response``
     - a B response with an error
   * - ``write_data_before_address``
     - W taken before its AW
   * - ``writes_over_64_outstanding``
     - more than 64 writes await B
   * - ``lite_address_first``, ``lite_data_first``, ``lite_together``
     - the order of AW and W of a register write
   * - ``reset_reads_in_flight``, ``reset_writes_in_flight``
     - reset asserted with reads or writes outstanding
   * - ``result_ring_wrap``, ``result_ring_full_wait``
     - ``RR_TAIL`` in the other phase than ``RR_HEAD``, the result ring seen full
   * - ``result_ring_large_free``
     - the free space of a result ring of more than 2^16 records brought below the power of two under ``RR_SIZE`` by a job that completed with every record visible
   * - ``qlog_drop``, ``completion_ring_full``
     - a quarantine entry dropped, the completion ring seen full
   * - ``abort_directory_pass``, ``abort_query_phase``, ``abort_ignored``
     - where a host abort took effect, or that it was ignored
   * - ``irq_count_set``, ``irq_timeout_set``
     - ``COMPLETION`` set by the count and by the timeout
   * - ``status_*``
     - each block status seen in a compared status array
   * - ``completion_code_*``
     - each completion code seen in a compared completion entry
   * - ``xor_code_repeat``, ``xor_code_reuse``, ``xor_code_window``
     - a code of that kind in the stimulus of an XOR test
   * - ``xor_repeat_end_code``, ``xor_repeat_end_count``, ``xor_repeat_end_beat``
     - a repeat string ended by a code of another kind, by the group's count, or by a beat boundary
   * - ``xor_repeat_over_32``
     - a repeat string of more than 32 codes in one element
   * - ``xor_fault_*``
     - an XOR fault whose status the model and the design both give, one point per fault kind
   * - ``lane_four_blocks``, ``credit_wait``
     - a lane holds its full credit of blocks, the dispatcher holds a candidate that no lane can take (from the wrapper's probes)
   * - ``lane_idle_credits_held``
     - a lane holds its full credit of blocks and has none left to decode, its blocks waiting to commit (from the wrapper's probes)
   * - ``linear_cuts_0``, ``linear_cuts_1``, ``linear_cuts_2``, ``linear_cuts_3_up``
     - a linear segment with that many distinct value cuts in a job's stimulus
   * - ``linear_cut_shared``
     - two edges between the same two samples of a segment, so both give one cut index
   * - ``linear_time_cut``, ``linear_bucket_cut``
     - a time-term edge or a bucket edge strictly inside a linear segment
   * - ``linear_time_value_same_cut``, ``linear_bucket_value_same_cut``
     - such an edge at the sample of a value cut
   * - ``linear_only_block``, ``linear_beat_straddle``
     - a block of linear segments only, a segment whose bytes span two beats
   * - ``linear_watchdog_behind_crossing``
     - a held block ended ``WATCHDOG`` behind a block that ended in crossing segments
   * - ``linear_fault_*``
     - a linear fault whose status the model and the design both give, one point per fault kind
   * - ``join_job``, ``join_b_flagged``, ``join_b_quarantine``
     - a compared join job with a B phase, one with a flagged B block, a quarantine entry of tag B
   * - ``join_empty_list``, ``join_window_pruned``
     - a join job whose list is empty, an A candidate ``PRUNED`` for holding no window
   * - ``join_interval_across_gap``
     - a result record that runs past the end of a window
   * - ``join_edge_in_run``, ``join_edge_between_samples``, ``join_linear_cut``
     - a window edge between two samples of a run, on a sample, and inside a linear segment, in a job the design completed ``OK``
   * - ``join_hold_cut_by_base``, ``join_hold_limit``
     - a hold cut by a trusted next base, and one ended by the limit
   * - ``join_window_clipped``
     - a clipped window read back as the model gives it
   * - ``join_overflow_final``, ``join_overflow_rewound``
     - ``JOIN_OVERFLOW`` from the design, and an area too small only while a flagged B block streams
   * - ``join_window_reads_held``
     - a host abort while a read of the join area has waited past the memory's latency without a beat, and beats of other reads have returned since its address was taken
   * - ``join_abort_b_phase``, ``join_abort_between_phases``, ``join_abort_a_phase``
     - where a host abort of a join job took effect. When every B block keeps its status and every A block is ``ABORTED``, a read of A's directory, A's window or the join area, outside the descriptors and B's archive, places the abort in the A phase, and a B status byte whose write awaits its B response both before and after the ``ABORT`` write places it between the phases. A case with neither counts toward no point and the test prints a line for it
   * - ``join_reset_b_phase``, ``join_reset_a_phase``
     - reset before the job's completion entry, in the B phase after reads of the B descriptor and of B's archive and before any read of A's archive or the join area, and in the A phase after such a read while an A block has no status byte
   * - ``join_then_plain``, ``join_four_blocks``
     - a plain job completed after a join job, every lane holding four blocks in the A phase of a join job
   * - ``join_watchdog_window``
     - an A block ended ``WATCHDOG`` while the lane's read of its windows was held
   * - ``join_watchdog_earlier_block``
     - an A block ended ``WATCHDOG`` in a window wait before its held read returned, while the next block on its lane could not be read to its end until the limit had passed
   * - ``next_base_far_bound_time_order``
     - a block ended ``TIME_ORDER`` against the base of a block above a bad header
   * - ``next_base_candidate_pruned``
     - a candidate ended ``PRUNED`` by a next bound from a block above a bad header

The watchdog tests reach ``status_WATCHDOG``.

Running
-------

``make test`` runs the model self-test, every unit test and every top-level
test, and prints one line per test and the totals. The top-level tests run in
parallel, one per core. A test listed in ``dv/known_issues.txt`` is reported as
``KNOWN`` when it fails and does not fail the run. An entry there is the name
the suite gives the run, so ``throughput:5`` names seed 5 alone and
``throughput`` the run on seed 1.

.. list-table::
   :header-rows: 1

   * - Command
     - Action
   * - ``make test``
     - the whole suite, into ``build/test``
   * - ``make top``
     - builds the top-level harness into ``build/top``
   * - ``make top TOP_COVERAGE=1``
     - builds it with line coverage, as ``make test`` does for eight lanes;
       a run then writes its counts where ``+coverage=FILE`` names
   * - ``make top-NAME SEED=N``
     - builds and runs one top-level test
   * - ``make top TB_LANES=1 BUILD=build/lanes1``
     - builds the harness with one lane
   * - ``make top TB_QUEUE_DEPTH=8 BUILD=build/queue8``
     - builds the harness with result queues of eight records
   * - ``make top TB_LANE_BLOCKS=3 BUILD=build/blocks3``
     - builds the harness with three blocks per lane instead of four
   * - ``make credit-compare``
     - the ``throughput`` test on seeds 1 to 8 with three and with four
       blocks per lane, each count built in a folder of its own
   * - ``make print-TOP_TESTS``
     - lists the top-level tests of the suite

Besides the eight-lane build, the suite runs a subset on one lane
(``TOP_TESTS_ONE_LANE``) and two dense bucket jobs on result queues of eight
records (``TOP_TESTS_SMALL_QUEUE``). The product's queues of 128 records never
fill in these jobs, so only the small queues reach the lane slice's hold of a
block summary behind a bucket partial that is still between two slice units.

A test prints ``NAME: N checks, M failed`` as its last line and exits with
zero only when every check passed and at least one check ran. A test that
cannot build or run counts as failed.

``make lint`` runs Verilator with ``-Wall`` and slang on the simulation file
list, then runs both again with ``SYNTHESIS`` defined on the simulation and the
synthesis file lists, as a synthesis or lint front end reads them. The memory
macros of the synthesis list are then found as library cells in ``rtl/models``.

Coverage
--------

``make coverage`` builds every unit testbench with line and branch coverage,
runs one seed of each, and sums the points of the RTL over those runs and the
eight-lane top-level runs of ``make test``, each of which writes its own counts
(``coverage/`` in the output folder of ``make test``). It therefore runs after
``make test`` and fails when the counts of any eight-lane run are missing.
Every lane instance counts toward the same source point. It fails below 90% of
lines or of branches. Points that cannot be reached may be excluded in
``dv/coverage_waivers.txt``, each with its reason, and none is excluded today.
The uncovered points are written to ``uncovered.txt`` in the output folder.
Release 1.1 reached 97.9% of lines and 98.7% of branches, and 82 of 82 cover
points, and ``6e097d9`` 98.1%, 98.9% and 112 of 112.

Until ``2381cab`` the stage built the top-level harness a second time and ran
every top-level test again but the runs of a list that the other runs
covered. Summing the counts of ``make test`` instead gave the same figures on
the RTL of ``547d791`` as the last run of the old stage on ``a6d99cb``
(1,260 of 1,282 lines and 1,809 of 1,824 branches), now over all 158
eight-lane runs, and the stage's processor time fell from 49 min to 11 min
(``make coverage`` on a machine loaded with layouts).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Result
     - Target
   * - line coverage
     - 1,337 of 1,357 points, 98.5% (``f7a19f8``)
     - 90%
   * - branch coverage
     - 1,913 of 1,926 points, 99.3% (``f7a19f8``)
     - 90%
   * - cover points of the test plan (``make test``)
     - 178 of 178 (``f7a19f8``)
     - all

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``formal/`` on reduced sizes, set
through ``mcs_cfg_t`` and module parameters without changes to the logic.
Each property also runs in simulation as a concurrent assertion in the RTL,
or for the ramp splitter's piece values and edges in its unit testbench. Each
task of each job runs in a processor slot of its own (see Continuous
integration), the three longest first. The times in the table are wall-clock seconds of
earlier runs, noted under the table. In the CI rehearsal on ``a6d99cb`` all
15 tasks passed with the other stages sharing the eight processor slots, and
``make formal`` took 1,584 s of wall time and 22 min of processor time. In a
rehearsal on ``6e097d9``, with every task started at once, it took 882 s and
14 min, and the longest tasks were ``values`` (881 s), ``reorder_bmc``
(724 s) and ``bucket_prove`` (477 s).
On ``662675c``, with the window writer's and the window walk's jobs, all 18
tasks and both equivalence runs passed, and ``make formal`` took 762 s of
wall time and 19 min of processor time at a load of 20 to 26.

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Size
     - Result
     - Time (s)
   * - ``dispatch``
     - every candidate leaves as exactly one dispatch-order entry, in order and
       numbered, the offer goes to one lane on all three ports, and a lane
       holds at most ``Cfg.lane_blocks`` (four) blocks; with it three helper
       invariants over the dispatcher's credit state: a lane's credits, its
       block on offer, the blocks it holds and a credit on its way back add
       up to four until an abort, no lane has more than four credits, and the
       ring of payload lengths holds one entry per credit taken
     - two lanes of four credits, queue of four, numbering modulo 8, bucket
       count 0, plain jobs only
     - unbounded proof (PDR)
     - 119 (1)
   * - ``dispatch_join``
     - the properties of ``dispatch`` in join jobs, with at most 13
       candidates between the ports and the order output (the join's
       candidate queue of eight, the hold stage and four in flight), and the
       count of those candidates equal to the levels of the candidate queue,
       the hold stage and the order queue
     - as ``dispatch``, join and plain jobs, numbering modulo 16
     - bounded, 14 cycles from reset (BMC)
     - 48 (3)
   * - ``reorder_prove``
     - one status per dispatch-order entry in queue order, none lost when
       idle, every streamed block framed by start and end, and no queue read
       under abort
     - two lanes that each hold up to four blocks, queues of four, numbering
       modulo 8
     - unbounded proof (PDR)
     - 91 (1)
   * - ``reorder_bmc``
     - credits are returned only for blocks a lane holds, and a head block
       whose records and summary are present commits within 7 ready cycles
     - two lanes that each hold up to four blocks, queues of four, numbering
       modulo 8
     - bounded, 20 cycles from reset (BMC)
     - 2,911 (1)
   * - ``bucket_prove``
     - a bucket partial of a block that ends flagged or aborted never enters
       the bucket table, and each partial of a block that ends ``OK`` enters
       it exactly once, at most 10 cycles after its ``CommitEnd`` and before
       the write-out, and is written to its bucket two cycles later
     - ring and table of eight entries, bucket counts up to 8, any number of
       blocks and of partials per block
     - unbounded proof (PDR)
     - 134
   * - ``bucket_cover``
     - each case of ``bucket_prove`` is reached, as are the full-ring
       hold-back and a second job
     - as ``bucket_prove``
     - all five covers reached within 24 cycles
     - 20
   * - ``ramp_split``
     - a watched linear element leaves as words that carry its fields and
       tile its samples once, in order, with no empty piece, each piece has
       the first value, last value and sum of its samples, and no valid edge
       lies strictly inside a piece; every word has its pieces in order,
       every division fits the quotient and the issue walk stays on edges of
       the crossed-edge mask; the crossing divider's quotient and
       remainder give ``q * d + r`` equal to the dividend with ``r < d``
     - 8-bit values, counts below 16, four edges (two in ``values``), queue
       and cut FIFO of four, divider of two stages
     - ``tiling`` bounded, 14 cycles from reset (BMC); ``values`` bounded,
       10 cycles (BMC); ``divider`` unbounded proof by induction; ``cover``
       all eight covers reached within 10 cycles
     - ``tiling`` 130, ``values`` 371, ``divider`` 11, ``cover`` 51 (2)
   * - ``flush`` (``dv/unit/pred/equiv``)
     - the interval builder and a copy with mutant M07's flush give the same
       outputs, and in both the copies of ``join_phase_b`` and ``asof_limit``
       equal the job whenever a word, an open interval, a queued bound or a
       block take is present. The interface rules are that ``abort`` stays
       high until the next ``job_start``, that the job changes only at a
       ``job_start``, that a ``job_start`` without an abort finds the builder
       idle with its bounds queue empty and takes no block, that no block is
       taken in the cycle after a ``job_start`` or a reset, and that in the B
       phase a block's bounds are queued while its words or its open interval
       are in the builder. Helper invariants state that outside an abort the
       two copies agree on the stage valids, the pending second record of a
       word that closes two intervals (``second_q``), the held word, the open
       interval with its class (``open_recovery_q``), the output record, the
       queued bounds from the head and the as-of hold registers of an open
       interval, that a second record is pending only while its word is held,
       and that each bounds queue's write index is its read index plus its
       level
     - full size, with the job, block, piece and class inputs free
     - ``induct`` unbounded proof by induction of depth 4; ``cover`` all
       four covers reached within 7 cycles, one with a second record pending
       outside an abort and one with a B-phase interval record whose end the
       as-of hold has moved
     - ``induct`` 79, ``cover`` 2
   * - ``window_split``
     - a watched element leaves as parts with none empty, each starting
       where the one before stopped and together of the element's count,
       each part's window bit equal to the window test of its first
       sample, no window edge inside a part of a run or segment, a literal
       pair carrying the test of each sample, and every division fitting
       its quotient; a watchdog timeout of the walker's block leaves the
       walker still in its cycle and the block timed out from then on,
       with no window wait and every later whole element outside the
       windows, and the window tests are checked up to the timeout; the
       divider's quotient and remainder give the dividend
     - 6-bit times, 3-bit counts, plan and cut FIFOs of two, two windows
       fixed after reset, no end element in ``bounded``; a timeout at any
       time, naming the walker's block or the next, each block at most
       once between flushes
     - ``bounded`` 12 cycles from reset (BMC), in which the first part of a
       cut element leaves; ``divider`` unbounded proof by induction;
       ``cover`` depth 16, all nine covers reached within 12 cycles
     - ``bounded`` 81, ``cover`` 13, ``divider`` 2 (4)
   * - ``window_writer``, ``window_writer_cover``
     - every window write lies inside the join area, at the slot after the
       last window placed and with the clipped times of its window, in the
       order the windows were taken; a commit copies the speculative tail to
       the committed one and a rewind the reverse, so a rewound window is
       written again at the same slot; the written count and the speculative
       and final overflow flags equal those of a reference list, so overflow
       is flagged exactly when a window does not fit and nothing is written
       once it is final; with the writer's own assertions
     - areas of one to seven windows at any 32-byte aligned base, times below
       16, two writes without their response, any number of jobs
     - unbounded proof by induction (depth 4); the cover job reaches all
       three covers within 8 cycles
     - 12 and 3 of processor time (5)
   * - ``window_writer_progress``
     - with a write DMA that takes every write and answers it a cycle later,
       the writer takes a window in every cycle of the B phase, and each
       window placed leaves as a write in the next cycle
     - as ``window_writer``
     - unbounded proof by induction (depth 4)
     - 3 of processor time (5)
   * - ``join_walk``, ``join_walk_cover``
     - candidates leave once and in order; a final-status candidate leaves
       unchanged and every candidate under an abort as ``ABORTED``; every
       other gets as first window the first that ends after its base and as
       count the windows from there that start before its next bound, or all
       to the list's end when it has none, and ``PRUNED`` when the count is
       zero, in any candidate order (steps back included); the walk passes
       on only candidates that the windows below the first bad window settle
       and stops, with ``window_error_o``, at the first that they do not;
       with the walk's own assertions
     - lists of up to four windows at a 32-byte aligned base below 4 KiB,
       times below 16, at most one faulty beat, which fails every read, one
       A-phase job
     - bounded, 17 cycles from reset (BMC); the cover job reaches all five
       covers within 14 cycles
     - 99 and 14 of processor time (5)
   * - ``pattern``
     - two copies of the pattern unit, one given a merge stream with flagged
       blocks (start, intervals, rewind) and the other the same stream
       without them, leave the same committed records in a stand-in write
       DMA that erases every record since the last commit at a rewind: the
       record committed at any ring slot and the committed count after any
       commit agree, in plain and pattern jobs
     - times, ``T`` and ``U`` below 16 and ``U`` also all ones, sample counts
       below 4, block indices 0 and 1, fewer than 63 records and 63 commits
       in a job, any number of jobs
     - ``prove`` unbounded proof by induction (depth 6) with both write DMAs
       ready; ``stall`` bounded, 17 cycles from reset (BMC) with random
       readiness on each side; ``cover`` all four covers reached within 14
       cycles
     - ``prove`` 15, ``stall`` 58, ``cover`` 19 (6)

A PDR run of the two ``reorder_bmc`` properties did not finish within
900 s, so they stay bounded.

(1) Measured with four blocks per lane on the shared machine at a load of 80
to 150 on eight cores, so not comparable with the other times. Without its
helper invariants the ``dispatch`` proof at four credits did not finish within
its 600 s limit at that load (frame 19 of PDR after 180 s of engine time). The
reorder wrappers let each lane hold up to ``Cfg.lane_blocks`` blocks instead
of two. At that load ``reorder_bmc`` with up to four blocks per lane advanced
step for step at the pace of the same wrapper with two blocks per lane, which
took 144 s at a load of about 10, so its time limit is now 3,600 s.

(2) Measured at a load of 25 to 75 on eight cores, ``values`` at a load of
about 20. ``tiling`` took 159 s of processor time and ``values`` 353 s. The
``values`` depth of 10 cycles is the first at which a crossing segment
leaves, so it checks the values and edges of one crossing segment. A second
crossing segment leaves by cycle 11, and a run to that depth had not
finished after 1,300 s, so it is not part of ``make formal``. In every task
but ``divider`` the quotient and remainder of the divider are cut free and
constrained by the relation that ``divider`` proves, and ``tiling`` ran
about 1.7 times as fast that way.

(3) Measured on ``a805e9b`` at a load of about 35 on eight cores. The
join's candidate queue of eight entries came with ``12e9894``, after which
the earlier bound of five candidates between the ports failed at step 9 of
a join job. With the queue a PDR run did not finish within 1,200 s, with or
without the levels' invariant, and BMC steps grow about threefold per cycle
beyond 14 (15 cycles took 466 s), so join jobs are checked to 14 cycles,
in which up to 12 candidates are taken. The ``dispatch`` proof assumes plain
jobs and passes unbounded with the levels' invariant in 113 s.

(4) The window splitter's proof is described with its unit (The as-of join,
Window splitter). A PDR run did not converge in runs of up to ten minutes.
Its tiling rules also run in every simulation as concurrent assertions of
``mcs_window_part`` and ``mcs_window_split``. The times were measured in
``make formal-window_split`` on ``63d68c4`` at a load of about 13 on eight
cores, with 79 s of processor time for ``bounded``. The timeout input is free
in every task, and the cover task also takes end elements, so that a block
can end after its timeout. The formal flow merges cover statements of the
same condition and reports only one of their names, so the wrapper repeats
no cover of the RTL.

(5) Processor time in ``make formal`` on ``662675c`` at a load of 20 to 26
on eight cores, where ``join_walk`` took 449 s of wall time. The writer's
wrapper keeps a reference list of the windows owed and checks each write
against its head. Its helper invariants tie the writer's speculative and
committed places and its write queue to that list, which makes the state
inductive at depth 4. PDR on the wrapper without them had not finished after
250 s. Areas of 2^36 bytes or more, in which the writer holds the window
count at 2^32 - 1, are left out. The walk's wrapper answers list reads in
order with free delays and computes each candidate's range, and whether it
is settled, from the list alone. By 14 cycles a candidate has left with two
windows after a restart, and the walk has stopped at a bad window after a
candidate with windows left. The run time grows about twofold a cycle
beyond that (step 16 took 92 s of wall time at a load of about 6). The
walk's check bounds no time to progress, a read error that only some reads
of a beat return is not modelled, and the walk's plain-job pass-through is
not checked. The covers run as jobs of their own, because the walk's cover
task, then a task of ``join_walk``, once failed to open the status database
that it shares with the other tasks of its job.

(6) Measured in ``make formal-pattern`` on ``0d35569``, with its three tasks
on two processor slots at a load of about 5 on eight cores. The stream keeps
the merge's order of markers: a block opens with a start and ends with a
commit, a flagged block ends with a rewind followed by at most one restored
interval and a commit, and an interval outside a block is followed by its
commit. With both write DMAs ready the two units run in step, and helper
invariants make the state inductive. They tie the units' stages together,
with the reference unit's stage empty exactly where the other holds a
flagged item, hold the waiting holds equal outside a flagged block and the
rewound unit's copy equal to the reference unit's waiting hold inside one,
and tie the output registers and the stand-ins' tails together. In that
task the synthesis script merges the stage registers of the two units,
whose inputs are equal when both advance in every cycle. Under random
readiness the units drift apart, so that task is bounded. The cover task
commits an episode that a restored recovery completes after a rewind at 14
cycles, and the bound of 17 leaves three cycles of stalls on top of it.
BMC time grows about 2.5 times a cycle from there (frame 17 ended at 93 s
in an earlier run), so deeper runs are left out. The merge itself, job
starts within a stream, the write DMA and ``finish_done_o`` are not part of
the proof. The order of the merge's markers is checked by the commit
protocol model.

A unit that does not restore its waiting hold from the copy at a rewind
fails ``stall`` at step 13 within 4 s, and ``prove`` in its induction step.
The rewind property also runs in simulation, as the concurrent assertions
``committed_record_agrees`` and ``committed_length_agrees`` of the wrapper,
driven by a random stream from the driver in the same file. ``make
formal-sim-pattern``, which ``make formal`` runs first, builds the wrapper
in both forms and runs 200,000 cycles of each on ``SEED``. The form in step
also checks the helper invariants. On seed 1 it compared 13,963 committed
records and 44,019 committed counts over 1,275 jobs with 6,627 rewinds, and
the form with random readiness 11,939 records and 42,710 counts over 1,239
jobs with 6,372 rewinds. The unit without the restore fails
``committed_record_agrees`` at cycle 233 of seed 1.

Three one-line faults were applied to copies of the sources. A writer that
rewinds only its count and room, and one that always finds room, each made
``window_writer`` fail within 5 s on its induction step, and the second gave
a trace from reset in a run to a depth of 12. The first also fails the
assertion ``rewind_restores_tail`` in ``make unit-window_writer``. A walk that
takes the head instead of the straddling window as a candidate's first window
failed the range assertion at step 13 of a 15-cycle run.

In simulation the bucket properties are kept as counts and content sums of
the committed partials and of the partials that leave the ring, because a
simulation cannot choose one partial freely (Commit path, Aggregator).

The bucket proof was checked against seven one-line faults, each applied to
a copy of the sources in the build folder. Each made ``bucket_prove`` fail
within 2 to 6 seconds:

.. list-table::
   :header-rows: 1

   * - Fault
     - Failing property
   * - the ring ignores a rewind
     - entry only after commit
   * - the ring drains up to the write pointer instead of the mark
     - entry only after commit
   * - the read pointer steps by two
     - entry only after commit
   * - the ring's output valid holds itself
     - at most one entry
   * - the ring drops the read of every odd entry
     - the 10-cycle bound
   * - the table drops a partial that matches the fold stage
     - written two cycles later
   * - the aggregator commits every block not ended ``ABORTED``
     - entry only after commit

The last fault in a copy of the tree also fails the simulation assertion
``table_after_commit`` in ``make unit-agg``, and an ignored rewind fails the
ring's assertion ``rewind_drops_block`` there.

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults on lines drawn with
``shuf`` from a fixed seed across the eight units, half of them in control
logic, each with the fault chosen from a fixed list of operators, its old and
new text and the test that kills it. ``make mutants`` applies each fault to a
copy of the tree and runs its test. A mutant is killed when the test fails on
a check, an assertion or its cycle watchdog. A build error or a wall-clock
time-out is not a kill. A row leaves the table only when its mutant does not
build or its line is gone, and later draws only add rows. Units join through
``dv/mutants/enabled.txt``. At most two survivors may be waived, each with its
reason, in ``dv/mutants/waivers.txt``.

The table holds 67 rows. M01 to M44 lie across all eight unit groups of the
table, and four of them (M35, M37, M42 and M44) on the lines of the time
buckets. The later groups were drawn on the lines below, each committed before
it was run. M80 was added by hand after a run of its own.

.. list-table::
   :header-rows: 1

   * - Rows
     - Lines
   * - M45 to M49
     - the decode lane's bit-stream decoder
   * - M50 to M57
     - linear segments in the decode lane, the ramp splitter, the crossing
       divider and the aggregate lane
   * - M58 to M63
     - the window walk, the window writer and the window splitter
   * - M64 to M67
     - the last timestamp in the decode lane and the window splitter
   * - M68 to M73
     - duration patterns in the front end, the interval builder and the
       pattern unit
   * - M74 to M79
     - the lines added since ``5975e7e`` to the ramp splitter and the
       crossing divider
   * - M80
     - the width of the result ring's free-space count, a fault found
       outside the draw on a ``localparam`` line, which the draw leaves out

M74 and M78 lie on the ramp splitter's arrival trees, an edge compare and
the carry tree of the piece sum. M75 lies on the load condition of its issue
registers and M79 on the crossing divider's carry-select sum of three
divisors. M76 changes the plain compare that the assertion ``compares_exact``
holds the arrival compare trees against. That compare exists only in
simulation, so M76 exercises a checker rather than the design.
``unit-ramp_split`` kills all five.

M80 narrows the free-space count of the result ring to 22 bits. Every
other top-level test uses rings below 2^16 records. ``result_ring_large``
kills it by its cycle watchdog in the job at ``RR_SIZE`` 2^21 plus a few
hundred records, which waits for ring space it has.

Four rows are killed by checks aimed at them. ``unit-window_writer`` checks
that the writer is idle once no window or pulse has been offered for two
cycles and no write is outstanding, which kills M61, a rewind pulse in the
cycle after a job start. ``unit-front`` checks that the error manager's first
pick after reset goes to the scanner and that the picks then alternate, which
kills M33. The interval builder and the pattern unit assert that they leave
reset with their open interval and marker state clear, and the pattern unit
that head block starts and ends alternate. These assertions kill M72, the
reset value of the interval builder's open interval class, and M73, the
pattern unit's simulation-only record that a head block is open.

Two survivors are waived as equivalent: M25 by argument, and M07 by the
``flush`` proof of ``make formal``.

``make mutants`` builds no unmutated tree, because ``make test`` runs every
killing test on it. The first build of each testbench runs alone with a
compiler cache, and the other mutated copies then take the harness and model
objects from the cache, whose paths are taken relative to the mutants'
folder, so only the simulator's own part of the model is rebuilt. A
testbench is built only when the first mutant that needs it is due. A
top-level test stops at its first failed check, and a time-out ends the
test's whole process group. Each mutant's line gives its wall and processor
time.

Continuous integration
----------------------

CI runs ``.ci/run`` as root on a clean clone with an empty home folder. The
script checks the tools that the checks use, installs the open ones that are
missing, and runs the goals of the test command of the README (Building and testing) as one
``make -j --output-sync=target lint elab test coverage formal mutants``. The
six stages start together, each prints its output when it ends, and make
fails when any of them fails. Every stage can also be run alone and gives the
same results. Each stage prints its wall time and the processor time of its
runs when it ends, and ``make test`` also lists the processor time of every
top-level run (``processor_time.txt`` in its output folder).

``make test`` runs its eight-lane top-level tests in Verilator's coverage
build, and every run writes its coverage counts, which ``make coverage`` then
sums with those of the unit testbenches instead of running the top-level
tests again. The one-lane and small-queue runs, the unit testbenches, the
mutants and ``make measure`` stay on the simulator. The same run takes 3.4
to 3.5 times the processor time on the simulator that it takes in the
coverage build (``join_wide_range``, 51.6 s against 15.1 s on ``547d791``),
and the simulator offers no faster mode to the C++ harness (Tools, Simulation
speed).

A rehearsal of ``.ci/run`` restricted to cores 0 and 1 (``taskset -c 0,1``),
as root with an empty home folder on a clean clone of ``f7a19f8``, passed in
49 min 27 s with nothing else running on the machine. ``make test`` took
44 min 32 s of wall time and 63 min of processor time and reported 276 runs
passed, and ``throughput`` on seed 5 and ``join_four_blocks`` failed, as
listed, with 178 of 178 cover points. Its 256 top-level runs took 2,442 s of
processor time, the longest ``throughput`` on seed 1 with 114 s, and
``result_ring_large`` 9.4 s. ``make coverage`` took 4 min 55 s and 10 min
after it, ``make formal`` 1,086 s and 14 min, and ``make mutants`` 44 min
and 10 min.

The same rehearsal on ``9ee1092``, run on the same machine right after,
passed in 50 min 7 s, with ``make test`` in 45 min 38 s and 64 min of
processor time and 255 top-level runs in 2,397 s. An earlier rehearsal of
``9ee1092`` on another machine had passed in 39 min 44 s with 78 min of
processor time, ``make test`` in 36 min 27 s and 52 min, and its top-level
runs in 2,047 s, so the rise comes from the machine and not from the added
test. A two-core rehearsal of ``7f65729`` took 30 min 46 s, with 262 runs. On all
eight cores of that earlier machine, beside a synthesis of the one-lane top,
``.ci/run`` on ``9ee1092`` passed in 12 min 31 s with 74 min of processor
time, ``make test`` in 11 min 17 s.

The rehearsal of release 1.3 on ``e58da0e``, on the same two cores, passed in
52 min 4 s with 103 min of processor time, while the other six cores ran
simulations and a synthesis of the whole design. ``make test`` took 47 min 7 s
of wall time and 60 min of processor time, ``make coverage`` 4 min 57 s and
10 min after it, ``make formal`` 19 min of processor time (1,879 s of wall
time) and ``make mutants`` 14 min (40 min 53 s of wall time). ``make test``
reported 191 runs passed and one failed, ``join_four_blocks``, which is listed
as known, and its 172 top-level runs took 2,259 s of processor time, the
longest ``throughput`` on seed 5 with 127 s. The same commit on
eight cores, with nothing else running on the machine, passed in 22 min 10 s
with 111 min of processor time: ``make test`` 19 min 41 s and 64 min, ``make
coverage`` 2 min 28 s and 13 min, ``make formal`` 506 s and 20 min, and
``make mutants`` 9 min 24 s and 15 min. Its eight-lane top-level harness is
built in one slot with two compiles and was ready 12 min 32 s after the start
on eight cores and 12 min 56 s on two, so the eight-lane runs wait for the
build on either machine.

Before the change, a rehearsal on eight cores on ``a6d99cb`` passed in 36 min
24 s with 273 min of processor time (183 in ``make test``, whose 168
top-level runs took 10,262 s, 49 in ``make coverage``, 22 in ``make formal``
and 17 in ``make mutants``), and a two-core rehearsal on ``dc6f49a`` was
stopped after 65 min and would have needed about 140 min.

The stages share one budget of processor slots, one per core that the make
call may use (``nproc``, which follows ``taskset``). The make call leaves one
lock file per slot under its build folder, and every build, simulation, formal
task, mutant step, lint and elaboration runs through ``dv/slot.sh``, which holds
a lock with ``flock`` while the process runs, so a process that crashes frees
its slot. A waiting process takes no slot while one of a lower priority number
waits, so the builds that a whole stage waits for start first (10), then the
measurements, the tests they repeat and the three longest formal tasks (20),
the other builds with lint and elaboration (30), ``TOP_TESTS_SLOW`` (40), the
other formal tasks (45), the other top-level runs and the mutants' tests (50)
and the unit tests (60). The corpus of 20,000 blocks runs as four corpora of
5,000 so that they can run side by side, each needing 320 to 410 s of
processor time instead of about 1,400 s for the whole corpus. A build holds
one slot and runs two compiles at a time, because its code generation and
link are serial. ``make test`` prints its results in the order of the test
lists, whatever the order in which the runs end.

Runs outside CI
~~~~~~~~~~~~~~~

CI keeps every functional test, ``throughput`` on seeds 1 and 5 (seed 5 was
the lowest at release 1.2), ``pruning_measure`` and the structural detection
corpora of 1,000 and 20,000 blocks, because the requirements set targets for
them. The targets below run outside CI because each takes far longer than CI
allows or needs tools and memory that a CI machine may lack.

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Why it is outside CI
   * - ``make measure``
     - ``TOP_TESTS_RELEASE``: ``throughput`` on seeds 2 to 4 and 6 to 8,
       ``linear_throughput``, ``bucket_throughput``, ``xor_rate``,
       ``linear_dense``, ``join_throughput``, ``join_dense``,
       ``pattern_throughput`` and ``pattern_dense``
     - no target of the requirements rests on them, and they take more
       than an hour of processor time, most of a two-core CI run; run before
       every release
   * - ``make credit-compare``
     - ``throughput`` on eight seeds with three and with four lane credits
     - a design study of the credit count
   * - ``make model``
     - the protocol models
     - model checking of the commit protocol, needed only when it changes
   * - ``make synth``, ``make cross-unit``
     - synthesis of the whole eight-lane design and its paths between units
     - about 16 GB of memory and 15 min on eight threads
   * - ``make pnr``, ``make pnr-top``, ``make gate-top``
     - unit and top layouts, the gate-level top test
     - release sign-off, hours of processor time

Each simulation is limited in processor seconds, so a run that shares its core
is not stopped for waiting. The limits are 600 s for a test, 1,500 s for a
measurement and 900 s for a unit testbench under coverage. They are set well above the
runs they bound, because the processor time of one run changes with the load
of the machine: ``throughput`` on seed 5 took 513 s alone on a core of an
idle machine and 874 s on the same core while the other cores were busy. A wall-clock limit of one
hour stops a run that waits without computing, and a mutant's test target
has the same hour. Both limits start once the run holds its processor slot, and
a run stopped by either limit fails.
