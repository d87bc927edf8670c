Job front end
=============

``mcs_front_end`` is the software-facing side of the engine. It holds the
register file behind the AXI4-Lite slave, fetches and validates descriptors,
starts one job at a time, writes the completion entry and drives the
interrupt. A join job is presented to the other units as two jobs in turn, the
B phase and the A phase. A pattern job is presented as one job that carries
its pattern extension. It contains five submodules.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``mcs_regs``
     - AXI4-Lite slave, register file, ``cfg_o``, doorbell and abort writes
   * - ``mcs_job_ctrl``
     - job state machine, ``SQ_HEAD``, ``CQ_TAIL``, ``JOBS_DONE`` and the fatal bits
   * - ``mcs_sq_fetch``
     - job descriptor, B descriptor and pattern extension reads on read
       client 0 and their validation
   * - ``mcs_cq_write``
     - completion entry on write client 4
   * - ``mcs_irq``
     - ``IRQ_STATUS``, completion coalescing and ``irq_o``

Register bus
------------

The write channel has one holding register for AW and one for W. Each is
accepted independently, in either order or together. The write takes effect
in the cycle after both are held, and B is raised in the cycle after that.
Neither channel accepts again until B has been taken. The read channel takes
one address at a time and registers it. Read data is sampled from the
registers in the next cycle and held until R is taken, so a write that takes
effect in the sampling cycle is not seen by the read.

Every ready output is low in reset and in the first cycle after reset is
released. An access presented in that cycle is accepted in the next one.
Offsets are decoded on all 12 address bits, so an offset that is not word
aligned is unmapped.

Job sequencing
--------------

``mcs_job_ctrl`` runs one job at a time through these states.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - ``StIdle``
     - compares ``SQ_TAIL`` and ``SQ_HEAD`` every cycle
     - ``CTRL.ENABLE`` is set, ``HALTED`` is clear and the pointers differ
   * - ``StFetch``
     - reads and validates the descriptor at ``SQ_HEAD``
     - validation ends, to ``StFetchSecond`` for a join or pattern job that
       passed, ``StRun`` for a valid plain job, or ``StComplete``
   * - ``StFetchSecond``
     - reads and validates the B descriptor of a join job or the extension
       of a pattern job
     - validation ends, to ``StRun`` for a valid job or ``StComplete``
   * - ``StRun``
     - ``job_active_o`` is high
     - ``query_done_i``
   * - ``StFinish``
     - ``finish_o`` has pulsed, ``query_code_i`` is sampled every cycle
     - ``finish_done_i`` and ``write_idle_i`` are both high, to ``StSwitch``
       after a B phase or ``StComplete``
   * - ``StSwitch``
     - loads the A phase into ``job_o``
     - after one cycle, to ``StRun``
   * - ``StComplete``
     - waits while the completion ring holds 64 entries
     - ``CQ_TAIL - CQ_HEAD`` is below 64
   * - ``StCqWait``
     - the completion entry is written and both acknowledgements counted
     - the second acknowledgement

``STATUS.BUSY`` is high in every state but ``StIdle``, and also in the
cycle in which ``StIdle`` starts a fetch. The fetch address is taken from
``SQ_BASE`` in that cycle, so a guarded register write in the same cycle is
ignored like any other write while ``BUSY`` is set.

``job_start_o`` pulses and ``job_active_o`` rises in the same cycle, the
sixth cycle after the last descriptor beat. ``job_active_o`` falls in the
cycle after ``query_done_i``, and ``finish_o`` pulses in that cycle. ``job_o``
is loaded with the pulse and is not written again until the next pulse. A
plain job takes the same cycles as before the join was added, and its
``job_o`` has every join field and every pattern field zero.

Descriptor fetch and validation
-------------------------------

The descriptor at ``SQ_BASE + 256 * SQ_HEAD[5:0]`` is read as one 8-beat
command. A beat that returns an error is stored as zero. ``SQ_HEAD``
advances in the cycle after the last beat, whether or not a beat failed.

Validation takes four pipeline stages, so that no stage holds more than a
32-bit add or compare. The first registers the single-field rules of the
specification and the low halves of ``window_base + window_size`` and
``directory + 64 * block_count``. The second completes both sums to 65 bits.
The third compares the halves, and the fourth combines the results, so that
a window ending exactly at 2^64 passes. The code is then selected in this
order: ``READ_ERROR`` when any beat failed, ``DESCRIPTOR_ERROR`` when any
rule failed, ``CONFIG_ERROR`` when ``RR_SIZE`` is below 32,769, otherwise
``OK``.

A term counts as used when a product below the product count has it in its
use mask. Only used terms are checked for kind and quality bounds. The
``job_t`` handed to the units carries the descriptor fields unchanged,
except that terms at or above the term count and products at or above the
product count are zero, and a term kind is cut to its low two bits.

A job descriptor with the join flag also fails when its B descriptor address
is zero or not 256-byte aligned. When it passes, the B descriptor is read
from that address one cycle after validation ends, as another 8-beat command,
and ``SQ_HEAD`` does not advance again. The B descriptor goes through the
same four stages with these changes:

- bytes 0x00, 0x01, 0x24, 0x25 and 0x48 to 0x4F must be zero, and flag bits
  7:2 clear;
- the bucket and aggregate area rules are replaced by the join area rules
  (base 32-byte aligned, size nonzero and a multiple of 16, end at or below
  2^64, summed in halves like the window);
- the job descriptor's rule on its B descriptor address does not apply.

The code of the B descriptor decides the job, so a B read error gives
``READ_ERROR``, a failed B rule ``DESCRIPTOR_ERROR``, and ``CONFIG_ERROR``
is given only after both descriptors passed. A job descriptor that itself
gives ``CONFIG_ERROR`` still has its B descriptor read.

Pattern jobs
------------

Flag bit 4 of the job descriptor is the pattern flag, and bits 7:5 are
reserved. With the pattern flag set, the descriptor also fails when the join
flag is set or when the extension address at 0x48 is zero or not 64-byte
aligned. These rules join the single-field rules of the first stage.

A pattern job that passes, or that gives ``CONFIG_ERROR``, has its extension
read from that address one cycle after validation ends, as a one-beat
command, and ``SQ_HEAD`` does not advance again. ``rd_second_o`` is set for
this command as for a B descriptor, so the read DMA waives the submission
ring check for it. The beat is kept in registers of its own (``T``, ``U``,
the recovery mask and one bit for a nonzero byte from 0x11 to 0x1F), stored
as zero when it returns an error, so the job descriptor stays whole. The
descriptor then passes through the four stages again and gives the same
result, and the second stage adds the extension rules, checked against the
registered mask of products below the product count (``P``):

- the recovery mask has no bit in ``P``, or every bit of ``P``;
- the recovery mask has a bit outside ``P``;
- the reserved byte bit is set.

A product count of 1 therefore always fails. As for a B descriptor, the code
of the extension decides the job: ``READ_ERROR`` for a read error,
``DESCRIPTOR_ERROR`` for a failed rule, and ``CONFIG_ERROR`` only after both
passed.

``job_start_o`` pulses in the sixth cycle after the extension beat. The
unit keeps the job descriptor's fields from the end of the first fetch and
adds ``pattern_job``, ``pattern_addr``, ``hold_min``, ``recovery_wait`` and
``recovery_mask`` from the extension. These five fields are filled only from
an extension read, so they are zero in every other job, also in a plain job
or either phase of a join job that follows a pattern job.

Join jobs
---------

A join job runs as two phases, each with its own ``job_start_o``, query
phase and finish. The fields of ``job_o`` in each phase are:

.. list-table::
   :header-rows: 1

   * - Field
     - B phase
     - A phase
   * - ``job_id``, ``sq_index``, ``abort_on_error``
     - job descriptor
     - job descriptor
   * - tag, value type, NaN policy, window, directory, block count,
       status array, terms, products
     - B descriptor
     - job descriptor
   * - ``bucket_count``, ``bucket_origin``, ``bucket_width``,
       ``aggregate_addr``
     - zero
     - job descriptor
   * - ``join_job``, ``join_phase_b``
     - 1, 1
     - 1, 0
   * - ``join_base``, ``join_size``, ``asof_limit``
     - B descriptor
     - B descriptor
   * - ``abort_at_start``, ``window_total``
     - 0, 0
     - see below

``StFinish`` of the B phase ends once every write of the phase, the window
list included, has its B response. In that cycle the unit keeps the B
phase's ``query_code_i``, ``join_overflow_i`` and ``windows_written_i``, and
the flagged block count, quarantine entry count and byte counts of
``stats_i``. ``job_start_o`` of the A phase pulses two cycles later, with the
kept window count as ``window_total``. ``abort_at_start`` is set when the B
phase did not end ``OK``, when ``join_overflow_i`` was high, or when a host
abort arrived between the phases. The error manager then ends the A phase
without reading anything.

The completion code of a join job is chosen when its A phase finishes, in
this order:

.. list-table::
   :header-rows: 1

   * - Code
     - Condition
   * - ``WRITE_ERROR``
     - either phase ended with it
   * - ``POLICY_ABORTED``
     - either phase ended with it
   * - ``ABORTED``
     - the B phase ended with it, after a host abort that took effect in
       the B phase
   * - ``JOIN_OVERFLOW``
     - the B phase ended with it, or ``join_overflow_i`` was high at the end
       of the B phase, so an overflow found at the B phase's finish counts
   * - ``ABORTED``
     - a host abort arrived between the phases
   * - the A phase's code
     - in every other case

An overflow found while the B phase streams or at its finish therefore ranks
above a host abort that arrived after the B phase's ``query_done_i``, and a
host abort that took effect before that ``query_done_i`` ranks above an
overflow found at the finish, as the interface specification states in its
section Join completion.

Host abort
----------

A write to ``ABORT`` with bit 31 set pulses ``host_abort_o`` in the cycle in
which it takes effect when all of these hold:

- ``job_active_o`` is high, which includes the ``job_start_o`` cycle;
- bits 5:0 equal ``job_o.sq_index``;
- ``query_done_i`` is low in that cycle.

The extension read of a pattern job and its checks come before
``job_active_o`` rises, so an abort written then is ignored.

For a join job the three conditions hold in either phase. An abort for the
job that takes effect from the ``query_done_i`` cycle of the B phase until
the A phase starts does not pulse ``host_abort_o``. It is kept instead and
makes the A phase start aborted, and it decides the code only when the B
phase found no overflow. Any other abort write is ignored.

Completion entry
----------------

The entry is written as two full-strobe beats at ``CQ_BASE + 64 * CQ_TAIL[5:0]``
and ``+32``. The completion code is the code from validation for a job that
never started and ``query_code_i`` as sampled on leaving ``StFinish``
otherwise. The phase bit is the inverse of ``CQ_TAIL[6]``.

For a job that never started, every count and byte total is zero. The job ID
and block count are taken from the job descriptor, and are zero when any
beat of that descriptor failed. A join job that fails on its B descriptor
and a pattern job that fails on its extension report the job ID and block
count of their job descriptor.

In the top, ``finish_done_i`` takes ``finish_done_o`` of ``mcs_pattern`` in
place of the merge's, so the entry of a pattern job counts its last episode
record.

Bit 1 of byte 0x03 is the join flag of the job descriptor, zero when any beat
of that descriptor failed. For a join job that started, the entry takes the
block and record counts of the A phase, adds the quarantine entry, payload
and header counts of both phases, and writes the kept ``window_total`` at
0x38 and the B phase's flagged count at 0x3C. Both are zero otherwise.

When both acknowledgements are free of error, ``CQ_TAIL`` and ``JOBS_DONE``
advance and the interrupt coalescer counts one completion. An error on
either beat sets ``CQ_WRITE_ERROR`` instead, and leaves ``CQ_TAIL``,
``JOBS_DONE`` and the coalescer unchanged. ``BUSY`` clears in both cases.

Status and interrupt
--------------------

``MEM_TIMEOUT`` follows ``mem_timeout_i`` and stays set until reset.
``HALTED`` is the OR of both fatal bits and blocks ``StIdle`` from starting a
fetch. ``FATAL`` sets on the cycle in which either fatal bit sets, once per
bit.

``IRQ_STATUS`` is updated as ``(status & ~clear) | set``, so a hardware set
wins over a W1C of the same bit. ``irq_o`` is the OR of ``IRQ_STATUS &
IRQ_ENABLE`` without a register stage.

The coalescer counts completions since ``COMPLETION`` was last set. The bit
is set by the completion that brings the count to ``COUNT``, by every
completion when ``COUNT`` is 0 or 1, or ``TIMEOUT`` cycles after the oldest
counted completion when ``TIMEOUT`` is nonzero. Setting the bit clears the
count and the timer. A completion is counted in the cycle after its second
acknowledgement. When that is cycle ``c`` and the timeout path sets the bit,
it does so in cycle ``c + TIMEOUT``, and the bit reads as set from
``c + TIMEOUT + 1``.

``QL_DROPS`` is not a counter of its own. The error manager counts drops
since reset, and a write to ``QL_DROPS`` captures that count as an offset
that later reads subtract. The count includes a drop one cycle after
``qlog_drop_event_i`` reports it, so a drop reported in the cycle of the
write is not in the offset and reads as 1 afterwards.

Same-cycle outcomes
-------------------

.. list-table::
   :header-rows: 1

   * - Events in one cycle
     - Outcome
   * - W1C of an ``IRQ_STATUS`` bit and a hardware set of it
     - the bit is set
   * - write to ``QL_DROPS`` and a drop event
     - ``QL_DROPS`` reads 1
   * - ``SQ_TAIL`` write and the head compare in ``StIdle``
     - the new tail is seen one cycle later
   * - ``SQ_TAIL`` write and ``SQ_HEAD`` advancing
     - the tail is checked against the old head
   * - guarded register write and the engine leaving ``StIdle``
     - the write is ignored
   * - ``ABORT`` write and ``query_done_i``
     - the abort is ignored
   * - ``ABORT`` write and ``job_start_o``
     - the abort is taken
   * - read data sampling and a register write
     - the read returns the old value

Verification
------------

``dv/unit/front`` connects ``mcs_front_end`` to ``mcs_err_mgr`` as
``mcs_top`` does and plays the other units from C++. Descriptor validity and
field parsing are checked against the reference model (``read_descriptor``
and ``descriptor_valid``), which the testbench also applies to the shared
fields of B descriptors before it adds the join rules of the specification
itself. Completion entries, status bytes and quarantine entries are checked
against what the testbench sent, and the register map against the table of
the interface specification. A directed case fails each beat of the job
descriptor in turn, under a plain, a join and a pattern job with a nonzero
job ID, and requires ``READ_ERROR`` with every other field of the entry zero
but the phase bit and the submission index. Run it with ``make unit-front``.

Join jobs are checked phase by phase: the job of each phase, the B
descriptor read, ``abort_at_start`` and its fill of ``ABORTED``, the tag bit
of B quarantine entries, and the completion entry's join bit, counts and
code. Every B descriptor rule is broken alone, B reads return errors, host
aborts are written in the B phase, between the phases and in the A phase,
and overflows and window list read errors are raised, also in the very cycle
of an abort. Plain jobs follow join jobs, and noise is driven on the join
inputs that a phase must ignore.

Pattern jobs are checked against the reference model's pattern rules
(``pattern_fields_valid`` and ``pattern_extension_valid``). Each pattern
rule of the job descriptor and of the extension is broken alone, with an
expected code from the specification as well as from the model, and the
bench counts extension reads to show that a failed job descriptor has none.
Extension read errors, also with a broken extension, the ``RR_SIZE`` check
after the extension, and product counts of 1 and masks one product short of
full are included. Pattern jobs with every outcome are each followed by a
plain job or a join job, and every pattern field of ``job_o`` is checked in
every job. ``ABORT`` is written in each of 30 cycles from the last beat of
the job descriptor on, and the bench requires aborts before, during and
after the extension read, taken exactly from ``job_start_o``.

The testbench passed on seeds 1 to 12 before the pattern tests were added,
and passes on seeds 1 to 8 with them (between 834,392 and 892,099 checks per
seed). With seed 1, line coverage of both units was complete except for the
default branch of the state machine, which cannot be reached. It has not
been measured again since the pattern extension was added. Of 22 single-line faults applied by hand to the two
units before the join was added, 20 were caught. The other two change no
output: a ready term that another term already implies, and the count stage
in the idle condition of ``query_done``. All 15 faults applied by hand to
the join logic were caught, the two on the order of a join cause and a host
abort in the same cycle only by the directed case for it. Five faults
applied by hand to the pattern logic were all caught: the reserved byte
check and the full mask check removed, ``rd_second_o`` left low for the
extension, ``hold_min`` taken from the job descriptor, and ``hold_min``
passed on in jobs without the flag.

Timing
------

The unit was synthesized alone at the slow corner with
``syn/constraints.sdc`` (``make pnr-synth-mcs_front_end``) and is estimated
to meet 2,778 ps with 209 ps to spare before layout, at 27,446 cells of which
8,237 are registers. The latest path runs from ``stats_i`` through the 32-bit
sum of both phases' quarantine entry counts. The byte totals of a join job
are summed in 32-bit halves over two cycles, which is exact because the
counters no longer change after ``query_done_i``. These figures predate the
pattern extension, whose rules add a few gates to the first two validation
stages, and have not been measured again.
