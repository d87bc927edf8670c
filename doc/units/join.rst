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
