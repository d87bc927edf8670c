Directory scanner
=================

``mcs_dir_scan`` runs the directory pass and the candidate pass of every job.
It owns two bitmaps of 65,536 bits and a status queue. It instantiates the
header checker (``mcs_hdr_check``, which holds its own ``mcs_crc32c``), the
zone-map evaluator (``mcs_zone_eval``) and the candidate walk
(``mcs_cand_walk``). The walk holds the candidate re-check
(``mcs_cand_check``), which has a second header checker and zone-map
evaluator.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_i``, ``job_start_i``, ``abort_i``
     - in
     - job context, see the microarchitecture conventions
   * - ``dir_cmd_valid_o``, ``dir_cmd_o``, ``dir_cmd_ready_i``
     - out, out, in
     - directory reads on read client 1
   * - ``dir_data_valid_i``, ``dir_data_i``
     - in
     - directory data, one beat per cycle at most, no ready
   * - ``cand_cmd_valid_o``, ``cand_cmd_o``, ``cand_cmd_ready_i``
     - out, out, in
     - candidate-pass reads on read client 2
   * - ``cand_data_valid_i``, ``cand_data_i``
     - in
     - candidate-pass data, no ready
   * - ``cand_valid_o``, ``cand_o``, ``cand_ready_i``
     - out, out, in
     - candidates to the dispatcher in block order
   * - ``status_valid_o``, ``status_o``, ``status_ready_i``
     - out, out, in
     - status events for blocks that are not candidates, and ``ABORTED`` events
   * - ``done_o``
     - out
     - both passes over, status queue empty, no read of the scanner outstanding

Job register
------------

The job fields are taken into a register of the scanner at ``job_start_i``,
and every part of the scanner reads them from there. The front end holds
``job_i`` stable for the whole job, so only the timing changes. The register
ends the paths from the front end's job register, which otherwise ran
through the term bound keys and compares of the zone-map evaluator and the
tag and window compares of the header checker. Only the directory command
counter and address load from ``job_i`` itself, in the cycle of
``job_start_i``. Nothing else reads a job field in that cycle. The zone-map
evaluator registers its term bounds in compare form from the job register
and compares them for an empty range a cycle later, so its bounds are
settled three cycles after ``job_start_i``. The first block reaches the zone
map many cycles later, after its directory read.

Directory pass
--------------

The directory is read in commands that end at the next 1 KiB boundary or at
the last entry, so a command holds at most 16 entries (32 beats). A command is
issued while fewer than ``Cfg.read_slots`` commands are in flight and the
status queue has room for 16 more headers beyond those already reserved. Room
is reserved when a command is issued and released when its blocks are
classified, so directory data, which has no ready, always finds room. The
status queue holds 256 events.

Each pair of beats forms one entry. The header checker feeds both beats to
its CRC engine (bytes 0x2C to 0x33 masked) and, in parallel, unpacks the
fields, checks magic, tag, value type and bounds, and forms three sums: the
packed end (offset plus length rounded up to 32), the rounded end (offset plus
length, rounded up to 32) and the base time minus one, which is the span end
of the block before. Each 64-bit sum is split into 32-bit halves over two
stages, and the window compare follows. The fields wait in a four-entry queue
until the CRC result arrives, five cycles after the second beat, and the first
failing check in specification order gives the entry status. An entry whose
status is still none at this point is header-valid.

The neighbour stage compares each entry with registers that describe earlier
entries:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
     - Used for
   * - last valid base
     - base time of the nearest earlier header-valid entry
     - ``ORDER``
   * - last valid end
     - rounded end of the nearest earlier header-valid entry, 0 when none
     - ``LAYOUT`` when entry k - 1 is not header-valid
   * - previous header-valid, previous end
     - header-valid flag and packed end of entry k - 1
     - ``LAYOUT`` when entry k - 1 is header-valid
   * - previous base
     - base time of entry k - 1, valid or not
     - next bound of block k - 1
   * - last valid index
     - index of the latest header-valid entry
     - end of the candidate walk's follower search

The registers change only with the header-valid flag of the entry, which is
known before the neighbour stage, so the 64-bit compares sit alone in their
stage and the rate of one entry every two cycles holds.

Block k is held until entry k + 1 has passed the neighbour stage. It then
enters the zone-map evaluator with a next bound when entry k + 1 is
header-valid and has a larger base, and without one otherwise. The last
block enters on its own, one cycle after its neighbour stage, without a next
bound. A block whose following entry is not header-valid is bounded by a
later block only in the candidate pass. Its zone map is wider here than
there, so the directory pass never prunes a block that the candidate pass
would keep.

Zone map
~~~~~~~~

``mcs_zone_eval`` has three stages: value keys and the span end (taken from
the next header's base minus one), one range compare per term, then negation
and the sum of products. It accepts one block
per cycle. A term is false when its range is empty or disjoint from the
block's range, and true when the block's range lies inside it. Under NaN
policy 0 a binary32 value term whose block range reaches a NaN key is never
true. Blocks with inverted ranges (those that failed ``BOUNDS``) can meet both
conditions, and false then wins. Only terms below the term count and products
below the product count take part. The block is pruned when every product is
false. The 64-bit range compares are made on four 16-bit segments side by
side, because they follow the term kind select in the same cycle.

Classification
~~~~~~~~~~~~~~

Blocks leave the evaluator in block order. A block with a directory-pass
status keeps it, a block that passed every check is ``PRUNED`` when its
predicate is false and a candidate otherwise. Every block that is not a
candidate gets a status event with offset 0. The first block with a flag code
sets the lowest flagged index.

Two bitmaps, pass and mark, are written one 256-bit word at a time through
``mcs_ram_1rw`` (256 words each). Together they hold one of four states for
every block:

.. list-table::
   :header-rows: 1

   * - Pass
     - Mark
     - Block
   * - 0
     - 0
     - not header-valid
   * - 0
     - 1
     - header-valid, flagged ``ORDER`` or ``LAYOUT``
   * - 1
     - 0
     - ``PRUNED``
   * - 1
     - 1
     - candidate

A block is a candidate when both bits are set, header-valid when either is
set, and has passed every directory-pass check when its pass bit is set. The
walk reads all three from the same pair of words. Bits are gathered in
registers and a word is written when its last bit or the last block is
classified. Nothing is cleared between jobs, because the walk masks
candidate bits at or above its limit and header-valid bits at or above the
block count.

Candidate pass
--------------

The walk starts one cycle after the last block is classified, so a flag on the
last block still limits it. Under the abort policy with a flagged block, the
walk limit is the lowest flagged index, otherwise the block count.

The walk reads the entries of every candidate below the limit and of each
candidate's follower, the nearest header-valid block above it. The follower
gives the candidate's next bound. It can lie in a later word, a later 1 KiB
block of the directory or above the limit, and a candidate that is the last
header-valid block has none.

Each word takes two cycles before its entries are taken, as it did before
the follower search. The walk reads both bitmaps and, in the cycle the words
arrive, cuts the candidate bits at the limit and the header-valid bits at the
block count and finds the followers. Finding the first header-valid bit
above a candidate is a carry chain, which is generated at every candidate and
propagates through bits that are not header-valid. With ``valid`` and
``cand`` the cut bits, the carries into each bit of
``(cand | ~valid) + cand`` mark the followers where ``valid`` is set. The
carries are formed by a parallel prefix of eight levels over the 256 bits,
starting from the carry of the previous word. A written add was built by
synthesis as a ripple of full adders, which missed the clock even in 32-bit
segments. The prefix follows the bitmap read in the same cycle and is the
latest path of the walk. A registered stage before it, as in an earlier
version, moved the candidate stream against the payload reads and cost 1,548
cycles of plain throughput on seed 1. The carry out of bit 255 is the carry
into the next word. A candidate is read whether or not it is also a
follower.

The walk moves to the next word while the word holds candidates below the
limit, and also while a carry is pending and the word is below that of the
last valid index. Past the limit the words hold no candidates, so only the
search for the pending follower goes on. A carry still pending at the last
valid index's word belongs to the last header-valid block, which has no
follower, so no entry is read for it.

A priority encoder takes one entry per cycle and appends it to the run being
built while it is contiguous, the run holds fewer than seven entries and the
entry does not start a new 1 KiB block of the directory. Otherwise the run
is issued as a command and a new one starts.

Re-read candidates go to an eight-entry output queue, and a run is issued only
when the queue has room for its candidates beyond those already in flight.
Runs hold at most seven entries because a candidate whose follower lies in the
next run keeps its room while it waits. With seven, the next run always fits
once the others have drained. The dispatcher then waits out a whole
candidate-pass read, some 200 cycles behind full payload traffic. Runs cut
to four entries while the queue still held candidates removed part of that
wait, but the plain throughput fell on seeds 4, 6, 7 and 8 by up to 2.3%, so
runs are still filled to seven.

Entries are read in block order, and no entry between a candidate and its
follower is read, because every candidate and every follower is
header-valid. The follower is therefore always the next entry of the stream,
in the same run as its candidate or first in the next one, however many
words the walk read to find it. While the walk searches, the candidate's run
stays in the builder and holds no room, so the rule above holds as before.

The queue holds only the fields that the re-check fills, 395 of the 542 bits
of ``block_t``. The sequence number and bucket fields, which the dispatcher
fills, and the window range, which the join walk fills, leave the scanner as
zero. Eight entries of 395 bits stay within the 4,096 bits up to which a FIFO
is built from flops, so a candidate that enters the empty queue is offered on
the next cycle. In the RAM form, which the whole ``block_t`` selected, it was
offered two cycles later, and the plain throughput fell with it.

The pass has drained when no command or beat is outstanding, no room is
reserved and the output queue's level is zero. The level is checked beside the
queue's valid, because in the RAM form the valid trails a push by up to two
cycles.

Data returns in command order. Each entry passes the header checker. A
candidate whose index is below the last valid index waits for the next entry,
its follower, and is released with it. A candidate that is the last
header-valid block is released one cycle after its own entry. The candidate then gets:

.. list-table::
   :header-rows: 1

   * - Status
     - When
   * - ``HEADER_READ_ERROR``
     - either beat of its entry returned an error
   * - ``HEADER_CHANGED``
     - it fails its header CRC or a check up to ``WINDOW``, fails ``ORDER`` or ``LAYOUT`` against the entry read just before it, or the zone map prunes it without a bound from beyond block k + 1
   * - ``PRUNED``
     - the zone map prunes it with the bound of a follower above block k + 1
   * - none
     - otherwise, and the block is decoded

``ORDER`` and ``LAYOUT`` are repeated only when the entry read just before is
block k - 1 and passed its own checks. When block k - 1 was not read in the
candidate pass, they are not repeated, because the scanner keeps no copy of
earlier headers. The follower gives a next bound when it returned no read
error, passes its header CRC and has a larger base. The directory pass saw
the bound of block k + 1, so only a bound from a farther follower can prune
a candidate that is otherwise unchanged, and that gives ``PRUNED``. A
candidate without a next bound that the zone map prunes has changed in
memory and gets ``HEADER_CHANGED``.

.. list-table::
   :header-rows: 1

   * - ``block_t`` field
     - Value
   * - ``payload_addr``
     - window base plus payload offset
   * - ``header_state``
     - CRC register after the 64 masked header bytes, not inverted
   * - ``next_valid``, ``next_base``
     - next bound from the re-read follower
   * - ``next_trusted``
     - the follower is block k + 1, gives a next bound and passed every
       directory-pass check (its pass bit is set), or the block is the last
       one. In the B phase of a join job it decides how far the block's
       last sample holds (join chapter, section As-of widening)
   * - ``seq``, ``start_bucket``, ``bucket_edge``
     - zero, filled in by the dispatcher

Aborts
------

Every block ends with exactly one status. ``ABORTED`` events are sent after
the reads of the scanner have returned, in block order, one per cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - ``ABORTED`` for
   * - abort policy, flagged block in the directory pass
     - candidates at or above the lowest flagged index, after every candidate below it has been taken by the dispatcher
   * - ``abort_i`` in the directory pass
     - candidates already classified, then every block from the first unclassified index to the block count
   * - ``abort_i`` in the candidate pass
     - every candidate from the one after the last candidate taken by the dispatcher

In the A phase of a join job the window walk stands between the scanner and
the dispatcher and takes the candidates in their place, so the last
candidate taken is the last one the walk took. The walk passes every
candidate it took on to the dispatcher, as ``ABORTED`` when the abort finds
it holding one.

When ``abort_i`` rises the scanner stops issuing, drops a command that was not
yet accepted, ignores read data and empties the output queue. Before the walk
for the directory-pass case, the partly gathered bitmap word is written. An
abort during the policy events changes nothing, because the remaining events
are ``ABORTED`` either way.

``done_o`` falls at ``job_start_i``. It rises once the aborted events are
sent, the status queue is empty and every beat of both read clients has
returned. Because the scanner waits for those beats, the read DMA must deliver
the header data that was in flight when the abort was raised.
