Mineral-CSE physical design
===========================

The engine is laid out on ASAP7 one unit at a time. The full design
synthesizes to about 2.6 million cells, far more than a block that is placed
and routed whole, so each unit top is taken from RTL to GDS on its own with the
default configuration (``mcs_pkg::DefaultCfg``). Every module of the design
lies inside one of the unit tops below, which are all instantiated by
``mcs_top``. No wrapper was needed for layout.

.. list-table::
   :header-rows: 1

   * - Unit top
     - Contains
   * - ``mcs_front_end``
     - register file, queue fetch and completion writer, job control, interrupt
   * - ``mcs_rd_dma``
     - read split, arbiter and reassembly buffer
   * - ``mcs_wr_dma``
     - write ring
   * - ``mcs_dir_scan``
     - candidate walk and check, header check, zone evaluation, CRC
   * - ``mcs_integrity``
     - payload CRC per lane
   * - ``mcs_dispatch``
     - block dispatcher
   * - ``mcs_lane``
     - decode lane (window, predecode, parse, decode, extract)
   * - ``mcs_pred_lane``
     - predicate lane (term setup and value edges, ramp splitter, evaluation
       pipeline, piece walk with its bucket cut and output word, float key)
   * - ``mcs_piece_span``
     - piece spans of a lane slice
   * - ``mcs_result_build``
     - interval records
   * - ``mcs_agg_lane``
     - aggregate lane
   * - ``mcs_div64``
     - shared 64-bit divider
   * - ``mcs_div_port``
     - divider port (registered requests and grant, held division, registered
       response)
   * - ``mcs_part_arbiter``
     - order of interval records and bucket partials into the result queue
   * - ``mcs_result_queue``
     - per-lane record and summary queue
   * - ``mcs_reorder``
     - commit order
   * - ``mcs_merge``
     - interval merge
   * - ``mcs_agg``
     - job aggregate and time buckets (bucket ring and table)
   * - ``mcs_err_mgr``
     - error manager, query log, watchdog
   * - ``mcs_rst_sync``
     - reset synchronizer
   * - ``mcs_join_walk``
     - window walk of the join (window list reads, walk of each B candidate)
   * - ``mcs_window_writer``
     - window writer of the join (widening, clip and list write)
   * - ``mcs_window_split``
     - window splitter of a lane slice, with its cut assembly
       (``mcs_window_part``)
   * - ``mcs_window_queue``
     - window queue of a lane slice

The FIFOs, RAM wrappers and carry-select adders of ``rtl/prim`` and
``rtl/commit`` lie inside the units that use them. The ramp splitter
(``mcs_ramp_split``) and its crossing divider (``mcs_cross_div``) lie inside
``mcs_pred_lane`` and are also laid out as unit tops of their own, because
they are new and the splitter holds almost half of the predicate lane's
cells. The window queue lies in the lane slice beside the window splitter and
not inside it, so it is a unit top of its own.

Every unit uses the same layout configuration (``syn/pnr/config.mk``) and the
project constraints (``syn/constraints.sdc``), which are not relaxed for
layout. Paths between units are timed in a layout of the whole top with one
lane (see `Whole top`_) and listed from the whole-design synthesis (see
`Paths between units`_).

Flow
----

``make pnr-UNIT`` runs the steps below for one unit, and ``make pnr`` runs them
for every unit in ``PNR_UNITS``. Results are written to ``$(BUILD)/pnr/UNIT``,
and ``BUILD`` may be relative to the checkout or absolute.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
   * - ``pnr-synth-UNIT``
     - exports ``rtl``, ``syn`` and the gate-level testbenches from
       ``PNR_REVISION`` (``HEAD`` unless set, the working tree if empty),
       synthesizes the unit top at the slow corner and writes the reference
       for the equivalence check
   * - ``pnr-layout-UNIT``
     - floorplan, placement, clock tree, global and detailed routing and fill
       in the stock OpenROAD flow scripts, starting from the synthesized
       netlist, and writes the routed netlist (``6_1_fill.odb.v``)
   * - ``pnr-signoff-UNIT``
     - GDS merge and the flow's final report, then times the routed design
       with extracted parasitics once per corner, counts unrouted nets and
       cells, and reads the router's final DRC count
   * - ``pnr-eq-UNIT``
     - proves the routed netlist equal to the RTL
   * - ``pnr-gate-UNIT``
     - runs the synthesized netlist from an unknown state with the PDK's
       cell models through reset, with the testbench of the same revision
       (``dv/gate``)
   * - ``pnr-UNIT``
     - all of the above, and fails unless every criterion below holds

A unit passes when every signal net is routed, the router reports no DRC
violation, setup and hold slack are zero or positive at both corners, the
equivalence check ends with exit code 0, and the gate-level testbench finds
every checked output known.

The gate-level testbenches (``dv/gate/mcs_gate_UNIT_tb.sv``) share their
clock, reset sequence and checks through the include ``mcs_gate_reset.svh``
and the package ``mcs_gate_pkg``. Each testbench holds every input of its unit
at a known idle value and lists the valid, ready and other control outputs
that must be known.

Constraints
-----------

The clock ``clk`` on ``clk_i`` has a period of 2,778 ps with 50 ps of
uncertainty for setup and 20 ps for hold. Hold compares launch and capture on
the same clock edge, so period jitter does not apply, and after clock tree
synthesis the skew is timed from the propagated tree. The hold figure covers
the variation between the launch and capture branches of the tree, which the
platform does not derate. Every input other than the clock has a maximum
delay of 833.4 ps and a minimum delay of 138.9 ps, and every output has the
same two delays. Paths from ``rst_ni`` are false paths, because at the top
level the reset reaches the units through ``mcs_rst_sync``.

Before ``c2f6249`` the 50 ps applied to hold as well. The layouts in
`Results`_ on earlier revisions, which include the current ones of
``mcs_window_queue``, ``mcs_integrity``, ``mcs_div_port`` and
``mcs_rst_sync``, had their hold repaired and signed off against the stricter
figure. They stay valid under the new one, because the setup check is
unchanged and every hold slack grows by 30 ps.

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries
     - Use
   * - ``WC``
     - RVT, SS, NLDM, plus the macro libraries
     - synthesis, repair and sign-off (``CORNER``)
   * - ``BC``
     - RVT, FF, NLDM, plus the macro libraries
     - repair and sign-off

Layout settings
---------------

Units whose ports need more die edge than their cell area gives get a fixed
square die, sized so that the pins fit on every second track of M4 and M5.
The synchronizer gets a 10 um die, which leaves room for the supply mesh. The
other units use a core utilization of 40%. Macros of the RAM wrappers
(``fakeregfile_128x64`` and ``fakeram7_256x256``) are read from the platform
and placed by the flow with a halo of 2 um.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports (bits)
     - Die
   * - ``mcs_err_mgr``
     - 3,440
     - 88 x 88 um
   * - ``mcs_integrity``
     - 6,773
     - 168 x 168 um
   * - ``mcs_front_end``
     - 3,582
     - 92 x 92 um
   * - ``mcs_wr_dma``
     - 4,881
     - 120 x 120 um
   * - ``mcs_dispatch``
     - 8,405
     - 204 x 204 um
   * - ``mcs_reorder``
     - 7,354
     - 192 x 192 um
   * - ``mcs_merge``
     - 2,807
     - 72 x 72 um
   * - ``mcs_result_build``
     - 3,566
     - 88 x 88 um
   * - ``mcs_agg_lane``
     - 3,452
     - 88 x 88 um
   * - ``mcs_join_walk``
     - 3,362
     - 88 x 88 um
   * - ``mcs_window_writer``
     - 2,591
     - 66 x 66 um
   * - ``mcs_div64``
     - 1,178
     - 32 x 32 um
   * - ``mcs_div_port``
     - 1,437
     - 40 x 40 um
   * - ``mcs_part_arbiter``
     - 488
     - 16 x 16 um
   * - ``mcs_rst_sync``
     - 3
     - 10 x 10 um
   * - all other units
     -
     - 40% utilization

Port counts are those of the revisions in `Results`_. The pin placer puts
pins on every second track of M4 and M5, which gives about 10.2 positions per
micrometre of die perimeter (3,436 on an 84 um die). The job and dispatch
entries grew for the join, so the dies of ``mcs_wr_dma`` (116 um before) and
``mcs_dispatch`` (184 um) were raised, and ``mcs_result_build`` got a fixed
die. The error manager and the aggregate lane then had more port bits than
the 3,436 positions of their 84 um dies and were given 88 um. The aggregate
lane had grown from 76 um to 84 um earlier, when the fields of linear pieces
raised its port count from 2,740 to 3,225.

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
parasitics after detailed routing add a few picoseconds of skew that the
repair before routing does not see. Without the margin ``mcs_err_mgr`` missed
hold at the fast corner by 0.85 ps. The hook ``syn/pnr/post_cts.tcl`` repeats
the hold repair after clock tree synthesis with a limit of 80% new buffers.
With the hold uncertainty of 50 ps used before ``c2f6249``, every register
that holds its value through its own enable multiplexer needed hold padding
at the fast corner, and ``mcs_integrity`` ran out of the stock limit (3,672
buffers) with 2,163 endpoints still failing by up to 7.3 ps.

RAM macro pins
~~~~~~~~~~~~~~

The signal pins of both RAM macros are 0.024 um squares on M4 along one
vertical edge, on a pitch of 0.144 um. The macro's M4 supply straps (0.096 um
wide, every 0.384 um) end 0.024 um inside that edge, and the M4 obstruction of
``fakeregfile_128x64`` begins 0.1 um inside it. Of its 210 pins, 105 lie
within 0.034 um of a strap. A wire that enters such a pin on M4 from outside
the macro is legal. A via from M5 onto the pin is not, because its M4 landing
reaches 0.011 um past the cut, towards a strap or its end, and any M4 beyond
the pin falls inside the 0.072 um spacing that the wide strap and obstruction
require.

Where the channel in front of a pin edge was crowded, the router took the via.
On ``mcs_rd_dma`` (commit ``d6be229``, without the hook below) it left 2,017
violations (metal spacing, end of line, corner spacing and shorts on M4 and
M5). Every one lay within 0.6 um of a macro pin edge, on 8 of the 16 macros,
each with its pin edge facing another macro across a channel of 2.6 to 7 um.
The power grid was not the cause. The distance from a pin edge to the nearest
M5 stripe of the mesh ranged from 0.02 to 2.5 um and did not follow the
violation count, and the three macros with a stripe right on their pin column
had none, most likely because the stripe itself kept vias off the pins. A
placement of the macros in rows with 16 um channels on their pin side, tried
earlier by hand, had raised the count to 2,333.

The hook ``syn/pnr/macro_pins.tcl`` runs after the power grid
(``POST_PDN_TCL``). For every macro it finds the column of signal pins from
the placed instance and puts an M5 routing obstruction over it, from 0.048 um
outside the edge to 0.1 um inside, so the router reaches every macro pin on
M4. The macro placement and the power grid are the flow's and the platform's
own, and the halo stays at 2 um. With the hook the read DMA, the decode lane,
the result queue, the scanner and the aggregator route with no violation (see
`Results`_).

Results
-------

Carry-select dividers and lane-local copies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The carry-select steps of the crossing divider and the shared divider's start
tests, the lane-local job copies and the ramp splitter's arrival trees change
eight unit tops. Each was laid out again with ``make PNR_THREADS=2
PNR_REVISION=REV pnr-UNIT`` on the revision of its row, up to three at once
beside simulations and the whole-design synthesis, and each passes every
criterion: all nets routed, 0 router DRC, no negative slack at WC or BC, the
routed netlist equivalent to the RTL, and the reset test from an unknown
state. ``mcs_pred_lane`` holds the ramp splitter and the bucket cursor with
their changes. ``mcs_div_port`` did not change and keeps its earlier layout.

After these revisions the RTL of the eight units changed only in comments
and in checks that synthesis does not read. ``make pnr-synth-UNIT`` on the
revision of each row and on ``9ee1092`` gave byte-identical netlists for all
eight, so the layouts of the table stand for the RTL of ``9ee1092``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Revision
     - WC setup (ps)
     - BC hold (ps)
     - Cells
   * - ``mcs_cross_div``
     - ``ab6f595``
     - 649.28
     - 19.30
     - 5,320
   * - ``mcs_window_split``
     - ``ab6f595``
     - 70.77
     - 17.08
     - 74,116
   * - ``mcs_div64``
     - ``ab6f595``
     - 329.92
     - 23.32
     - 3,270
   * - ``mcs_agg_lane``
     - ``ab6f595``
     - 534.13
     - 19.52
     - 15,338
   * - ``mcs_result_build``
     - ``ab6f595``
     - 174.11
     - 21.09
     - 5,318
   * - ``mcs_ramp_split``
     - ``cc0f31b``
     - 224.24
     - 18.17
     - 64,418
   * - ``mcs_pred_lane``
     - ``cc0f31b``
     - 269.54
     - 17.28
     - 139,187
   * - ``mcs_lane``
     - ``4764c11``
     - 460.22
     - 18.58
     - 85,514

Containment mends
~~~~~~~~~~~~~~~~~

The decode lane's end-of-payload rule, the read DMA's timeout marks, the
front end's fields after a descriptor read error and the ramp splitter's
checker guard change four unit tops. Each was laid out again with ``make
PNR_THREADS=2 PNR_REVISION=REV pnr-UNIT`` on the revision of its row, up to
three at once beside simulations, and each passes every criterion: all nets
routed, 0 router DRC, no negative slack at WC or BC, the routed netlist
equivalent to the RTL, and the reset test from an unknown state. The ramp
splitter's change moves only assertions, and its netlist and figures are those
of ``8293e35``. Each run took 2 min 24 s to 4 min 31 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Revision
     - WC setup (ps)
     - BC hold (ps)
     - Cells
   * - ``mcs_lane``
     - ``060d548``
     - 517.92
     - 18.75
     - 85,065
   * - ``mcs_rd_dma``
     - ``c8d5795``
     - 303.02
     - 10.72
     - 94,118
   * - ``mcs_front_end``
     - ``c8d5795``
     - 220.94
     - 18.42
     - 37,963
   * - ``mcs_ramp_split``
     - ``5ac04dc``
     - 197.20
     - 17.66
     - 60,975

Duration patterns and the next bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Duration patterns widen the job entry by 201 bits (the pattern flag, the
extension address, ``T``, ``U`` and the recovery mask) and the piece and
interval record by one class bit, and the next-bound rule and the window-wait
watchdog change the scanner, the window splitter and the error manager. Every
unit top whose RTL or ports changed was laid out again with ``make
PNR_THREADS=2 PNR_REVISION=REV pnr-UNIT`` on the revision of its row, up to
three at once beside simulations, and every one passes every criterion: all
nets routed, 0 router DRC, no negative slack at WC or BC, the routed netlist
equivalent to the RTL, and the reset test from an unknown state. The fixed
dies of the units that take the job entry grew by about 6 um (``6258f98``),
because the wider port no longer fit on every second track. ``mcs_pred_lane``
was run on ``661ac23``, whose RTL of that unit is that of the release,
``mcs_merge`` and ``mcs_pattern`` on ``6c89713``, after the merge's item
bypass, and ``mcs_window_split`` on ``02b5d2b``, after its
watchdog change, since its ports carry neither entry. ``mcs_window_queue``,
``mcs_cross_div``, ``mcs_integrity``, ``mcs_div64``, ``mcs_div_port`` and
``mcs_rst_sync`` did not change and keep their earlier layouts. The
assertions added to ``mcs_result_build`` and ``mcs_pattern`` after
``8293e35`` are not synthesized. Each run took 43 s to 4 min 27 s.

.. list-table::
   :header-rows: 1

   * - Unit
     - Revision
     - WC setup (ps)
     - BC hold (ps)
     - Cells
   * - ``mcs_dir_scan``
     - ``8293e35``
     - 532.28
     - 17.38
     - 122,351
   * - ``mcs_err_mgr``
     - ``8293e35``
     - 566.79
     - 18.35
     - 12,239
   * - ``mcs_front_end``
     - ``8293e35``
     - 178.56
     - 19.05
     - 37,911
   * - ``mcs_wr_dma``
     - ``8293e35``
     - 180.44
     - 18.37
     - 35,199
   * - ``mcs_rd_dma``
     - ``8293e35``
     - 309.16
     - 17.10
     - 93,684
   * - ``mcs_lane``
     - ``8293e35``
     - 413.69
     - 16.41
     - 87,737
   * - ``mcs_dispatch``
     - ``8293e35``
     - 453.35
     - 20.69
     - 47,740
   * - ``mcs_reorder``
     - ``8293e35``
     - 523.07
     - 22.96
     - 12,057
   * - ``mcs_merge``
     - ``6c89713``
     - 287.51
     - 19.96
     - 5,027
   * - ``mcs_pattern``
     - ``6c89713``
     - 140.66
     - 19.48
     - 6,098
   * - ``mcs_pred_lane``
     - ``661ac23``
     - 227.13
     - 17.16
     - 144,602
   * - ``mcs_piece_span``
     - ``8293e35``
     - 777.72
     - 18.38
     - 21,083
   * - ``mcs_part_arbiter``
     - ``8293e35``
     - 759.40
     - 37.66
     - 688
   * - ``mcs_result_build``
     - ``8293e35``
     - 173.09
     - 20.14
     - 5,558
   * - ``mcs_result_queue``
     - ``8293e35``
     - 1,114.42
     - 20.70
     - 10,264
   * - ``mcs_agg_lane``
     - ``8293e35``
     - 506.88
     - 19.00
     - 15,759
   * - ``mcs_agg``
     - ``8293e35``
     - 251.69
     - 12.27
     - 29,766
   * - ``mcs_ramp_split``
     - ``8293e35``
     - 197.20
     - 17.66
     - 60,975
   * - ``mcs_join_walk``
     - ``8293e35``
     - 465.91
     - 19.06
     - 12,562
   * - ``mcs_window_writer``
     - ``8293e35``
     - 197.62
     - 19.94
     - 4,543
   * - ``mcs_window_split``
     - ``02b5d2b``
     - 76.58
     - 17.04
     - 72,159

Join layouts
~~~~~~~~~~~~

For the as-of join every unit top was laid out again with ``make
PNR_THREADS=2 PNR_REVISION=REV pnr-UNIT`` on the revision given in its row,
which was ``HEAD`` when the run started. The job entry (``job_t``) and the
dispatch entry (``block_t``) grew, so every unit that takes one of them
changed, and four unit tops are new. The units that were still being changed
were run again on the commit that completed their RTL: ``mcs_reorder``,
``mcs_err_mgr``, ``mcs_join_walk`` and ``mcs_window_writer`` on ``08812aa``,
after the reorder unit came to hold after every B-phase block until the
window writer's commit (``d17de2e``). Up to four layouts ran at once beside
other builds and simulations, at a load average of 50 to 75 on 8 cores.

Later commits of the join changed eight unit tops again, and each was laid
out with the same command on a commit that holds its change. The
dispatcher's candidate queue (``12e9894``), the scanner's candidate walk and
check (``5a03762`` and ``a96cd57``) and the window writer's room report,
which the reorder unit reads (``2f7779d``), are in ``ea7d039``, on which
``mcs_dispatch``, ``mcs_dir_scan`` and ``mcs_reorder`` were run.
``mcs_window_writer`` was run on ``85afdfc``, and ``mcs_join_walk`` on
``7d54bdc``, which holds the walk's change for a candidate without a next
bound (``56b0537``). The read DMA's window-only skip (``c7d4eef``) was run on
``ad9ccc9``. The window splitter was run on ``259d7e3`` and the window queue
on ``a805e9b``, and both revisions hold the end of window use (``750df51``)
and the splitter's registered end compare (``935cba7``). Two layouts ran at
a time, and for a few minutes three, beside other builds and simulations, at
a load average of about 50 on 8 cores (between 24 and 73 when it was read).
Their run times are five to six times those of the same units in the first
round.

After the join, the last timestamp of each element and the crossing
divider's head step changed five unit tops. The decode lane gives the
timestamp on a new port, ``elem_last_o`` (``f15f2b0``), and ``mcs_lane`` was
laid out on that commit with ``make PNR_REVISION=f15f2b0 pnr-mcs_lane`` and
the layout scripts and constraints of that commit. The window splitter takes
the timestamp into a new pass-through and window head (``6f8cd48``), and
``mcs_window_split`` was laid out with ``make PNR_THREADS=4
PNR_REVISION=6f8cd48 pnr-mcs_window_split``. The divider forms the third trial
of its head step in carry-save form (``875bc0e``), which ``6f8cd48`` holds.
``mcs_cross_div`` was laid out with ``make PNR_REVISION=704fee0
pnr-mcs_cross_div`` on the commit that was ``HEAD`` when the run started,
and ``mcs_ramp_split`` and ``mcs_pred_lane``, which contain the divider, were
then laid out in the same way. The three runs used the default of four
threads, one layout at a time, at a load average of 8 to 19 on 8 cores. The
head step is the only change to the RTL of the divider, the ramp splitter and
the predicate lane since ``aeed101``, and the RTL of the decode lane and the
window splitter on ``704fee0`` is that of their layouts. The run time of the
decode lane's layout was not kept. The other 21 unit tops were not laid out
again, because their RTL has not changed since the revisions of their rows.

The candidate walk's output queue now carries only the fields that the
re-check fills (``f021aef``), so its eight entries are held in flops instead
of RAM macros. ``mcs_dir_scan`` was laid out with ``make PNR_THREADS=2
PNR_REVISION=f021aef pnr-mcs_dir_scan`` and the constraints and layout
scripts of that commit, beside one or two top-level simulations, at a load
average of 8 to 17 on 8 cores. The nine macros of the
queue are gone, and its 3,160 data flops raise the synthesized cells from
91,607 to 94,003 (24,034 registers), while the cell area falls from 26,837.3
to 25,202.8 um2. The synthesis estimate meets the clock by 5 ps. The worst
setup path at WC still runs from the job fields into the zone evaluation, now
with 79.67 ps against 92.36 ps on ``ea7d039``, and does not pass the queue.
No other unit changed.

The synthesized cell count comes from ``pnr-synth-UNIT``. Routed cells and
cell area come from ``pnr-signoff-UNIT`` and include buffers and hold cells
but no tap, fill or decap cells. The cell area also includes the macros.
Slack is the worst slack in picoseconds, so a worst negative slack (WNS) of
zero is reported as the positive worst slack. The router DRC count is the
last count of detailed routing. Equivalence comes from ``pnr-eq-UNIT`` and the
reset test from ``pnr-gate-UNIT``, and the last column is the exit status of
``pnr-UNIT``, which checks all of them. The peak memory is that of the
largest single process of the run.

Eight units that the join left unchanged (``mcs_piece_span``, ``mcs_div64``,
``mcs_div_port``, ``mcs_part_arbiter``, ``mcs_result_queue``,
``mcs_rst_sync``, ``mcs_ramp_split`` and ``mcs_cross_div``) gave exactly the
cell counts, area and slack of their previous layouts.

.. list-table:: Size and routing
   :header-rows: 1

   * - Unit
     - Revision
     - Synthesized cells
     - Routed cells
     - Macros
     - Cell area (um2)
     - Unrouted nets
     - Router DRC
   * - ``mcs_front_end``
     - ``aeed101``
     - 27,406
     - 46,789
     - 0
     - 5,734.7
     - 0
     - 0
   * - ``mcs_rd_dma``
     - ``ad9ccc9``
     - 74,688
     - 126,343
     - 16
     - 19,457.5
     - 0
     - 0
   * - ``mcs_wr_dma``
     - ``aeed101``
     - 18,998
     - 41,812
     - 0
     - 4,810.5
     - 0
     - 0
   * - ``mcs_dir_scan``
     - ``f021aef``
     - 94,003
     - 153,668
     - 4
     - 25,202.8
     - 0
     - 0
   * - ``mcs_integrity``
     - ``aeed101``
     - 17,236
     - 31,345
     - 0
     - 3,657.5
     - 0
     - 0
   * - ``mcs_dispatch``
     - ``ea7d039``
     - 36,240
     - 61,611
     - 0
     - 7,191.7
     - 0
     - 0
   * - ``mcs_lane``
     - ``f15f2b0``
     - 72,080
     - 110,542
     - 5
     - 15,705.2
     - 0
     - 0
   * - ``mcs_pred_lane``
     - ``704fee0``
     - 109,081
     - 178,865
     - 0
     - 21,563.5
     - 0
     - 0
   * - ``mcs_piece_span``
     - ``aeed101``
     - 18,222
     - 28,934
     - 0
     - 3,480.9
     - 0
     - 0
   * - ``mcs_result_build``
     - ``aeed101``
     - 3,784
     - 6,670
     - 0
     - 804.1
     - 0
     - 0
   * - ``mcs_agg_lane``
     - ``66c803e``
     - 13,619
     - 20,421
     - 0
     - 2,548.1
     - 0
     - 0
   * - ``mcs_div64``
     - ``aeed101``
     - 1,954
     - 3,490
     - 0
     - 370.7
     - 0
     - 0
   * - ``mcs_div_port``
     - ``aeed101``
     - 1,327
     - 3,216
     - 0
     - 344.3
     - 0
     - 0
   * - ``mcs_part_arbiter``
     - ``aeed101``
     - 189
     - 687
     - 0
     - 58.4
     - 0
     - 0
   * - ``mcs_result_queue``
     - ``aeed101``
     - 7,325
     - 15,410
     - 3
     - 2,637.5
     - 0
     - 0
   * - ``mcs_reorder``
     - ``ea7d039``
     - 3,975
     - 12,800
     - 0
     - 1,313.4
     - 0
     - 0
   * - ``mcs_merge``
     - ``aeed101``
     - 3,659
     - 5,984
     - 0
     - 736.6
     - 0
     - 0
   * - ``mcs_agg``
     - ``aeed101``
     - 15,470
     - 35,837
     - 48
     - 17,637.3
     - 0
     - 0
   * - ``mcs_err_mgr``
     - ``08812aa``
     - 7,853
     - 13,584
     - 0
     - 1,652.1
     - 0
     - 0
   * - ``mcs_rst_sync``
     - ``aeed101``
     - 5
     - 11
     - 0
     - 1.3
     - 0
     - 0
   * - ``mcs_ramp_split``
     - ``704fee0``
     - 53,326
     - 86,381
     - 0
     - 10,895.2
     - 0
     - 0
   * - ``mcs_cross_div``
     - ``704fee0``
     - 4,749
     - 5,720
     - 0
     - 759.2
     - 0
     - 0
   * - ``mcs_join_walk``
     - ``7d54bdc``
     - 8,826
     - 16,897
     - 4
     - 3,069.0
     - 0
     - 0
   * - ``mcs_window_writer``
     - ``85afdfc``
     - 3,839
     - 6,118
     - 0
     - 761.2
     - 0
     - 0
   * - ``mcs_window_split``
     - ``6f8cd48``
     - 61,934
     - 99,655
     - 0
     - 12,533.7
     - 0
     - 0
   * - ``mcs_window_queue``
     - ``a805e9b``
     - 18,814
     - 30,781
     - 0
     - 3,843.0
     - 0
     - 0

.. list-table:: Timing after detailed routing (ps)
   :header-rows: 1

   * - Unit
     - WC setup slack / TNS
     - WC hold slack / TNS
     - BC setup slack / TNS
     - BC hold slack / TNS
   * - ``mcs_front_end``
     - 170.56 / 0
     - 34.57 / 0
     - 935.71 / 0
     - 15.63 / 0
   * - ``mcs_rd_dma``
     - 343.64 / 0
     - 69.86 / 0
     - 1,169.07 / 0
     - 11.39 / 0
   * - ``mcs_wr_dma``
     - 178.35 / 0
     - 50.74 / 0
     - 1,000.18 / 0
     - 19.06 / 0
   * - ``mcs_dir_scan``
     - 79.67 / 0
     - 54.54 / 0
     - 839.48 / 0
     - 13.40 / 0
   * - ``mcs_integrity``
     - 793.92 / 0
     - 42.47 / 0
     - 931.28 / 0
     - 8.54 / 0
   * - ``mcs_dispatch``
     - 319.98 / 0
     - 38.23 / 0
     - 855.20 / 0
     - 13.15 / 0
   * - ``mcs_lane``
     - 314.34 / 0
     - 52.41 / 0
     - 1,331.28 / 0
     - 14.71 / 0
   * - ``mcs_pred_lane``
     - 223.92 / 0
     - 47.48 / 0
     - 746.27 / 0
     - 15.92 / 0
   * - ``mcs_piece_span``
     - 763.14 / 0
     - 41.34 / 0
     - 929.45 / 0
     - 18.09 / 0
   * - ``mcs_result_build``
     - 184.54 / 0
     - 50.85 / 0
     - 896.20 / 0
     - 18.68 / 0
   * - ``mcs_agg_lane``
     - 560.02 / 0
     - 42.71 / 0
     - 845.07 / 0
     - 17.14 / 0
   * - ``mcs_div64``
     - 340.92 / 0
     - 94.98 / 0
     - 829.44 / 0
     - 19.88 / 0
   * - ``mcs_div_port``
     - 1,514.06 / 0
     - 51.88 / 0
     - 1,710.86 / 0
     - 17.09 / 0
   * - ``mcs_part_arbiter``
     - 749.75 / 0
     - 102.98 / 0
     - 907.65 / 0
     - 23.19 / 0
   * - ``mcs_result_queue``
     - 1,147.39 / 0
     - 48.93 / 0
     - 1,520.61 / 0
     - 19.80 / 0
   * - ``mcs_reorder``
     - 713.98 / 0
     - 70.47 / 0
     - 891.91 / 0
     - 20.91 / 0
   * - ``mcs_merge``
     - 411.41 / 0
     - 36.69 / 0
     - 1,195.39 / 0
     - 18.97 / 0
   * - ``mcs_agg``
     - 25.15 / 0
     - 44.21 / 0
     - 973.82 / 0
     - 12.84 / 0
   * - ``mcs_err_mgr``
     - 915.17 / 0
     - 48.43 / 0
     - 1,430.30 / 0
     - 18.60 / 0
   * - ``mcs_rst_sync``
     - 1,750.04 / 0
     - 109.24 / 0
     - 1,828.27 / 0
     - 23.00 / 0
   * - ``mcs_ramp_split``
     - 196.89 / 0
     - 46.45 / 0
     - 651.48 / 0
     - 17.52 / 0
   * - ``mcs_cross_div``
     - 234.24 / 0
     - 51.18 / 0
     - 1,082.69 / 0
     - 18.44 / 0
   * - ``mcs_join_walk``
     - 353.77 / 0
     - 40.05 / 0
     - 922.35 / 0
     - 16.29 / 0
   * - ``mcs_window_writer``
     - 316.01 / 0
     - 37.56 / 0
     - 894.92 / 0
     - 17.06 / 0
   * - ``mcs_window_split``
     - 40.75 / 0
     - 44.37 / 0
     - 574.73 / 0
     - 15.88 / 0
   * - ``mcs_window_queue``
     - 483.60 / 0
     - 45.77 / 0
     - 888.99 / 0
     - 16.41 / 0

.. list-table:: Checks
   :header-rows: 1

   * - Unit
     - Equivalence of the routed netlist
     - Gate-level reset test
     - ``pnr-UNIT``
   * - ``mcs_front_end``
     - equivalent
     - 288 checks, 0 failed
     - pass
   * - ``mcs_rd_dma``
     - equivalent
     - 264 checks, 0 failed
     - pass
   * - ``mcs_wr_dma``
     - equivalent
     - 192 checks, 0 failed
     - pass
   * - ``mcs_dir_scan``
     - equivalent
     - 120 checks, 0 failed
     - pass
   * - ``mcs_integrity``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_dispatch``
     - equivalent
     - 168 checks, 0 failed
     - pass
   * - ``mcs_lane``
     - equivalent
     - 168 checks, 0 failed
     - every criterion met, exit status not kept
   * - ``mcs_pred_lane``
     - equivalent
     - 96 checks, 0 failed
     - pass
   * - ``mcs_piece_span``
     - equivalent
     - 48 checks, 0 failed
     - pass
   * - ``mcs_result_build``
     - equivalent
     - 48 checks, 0 failed
     - pass
   * - ``mcs_agg_lane``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_div64``
     - equivalent
     - 48 checks, 0 failed
     - pass
   * - ``mcs_div_port``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_part_arbiter``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_result_queue``
     - equivalent
     - 144 checks, 0 failed
     - pass
   * - ``mcs_reorder``
     - equivalent
     - 192 checks, 0 failed
     - pass
   * - ``mcs_merge``
     - equivalent
     - 120 checks, 0 failed
     - pass
   * - ``mcs_agg``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_err_mgr``
     - equivalent
     - 240 checks, 0 failed
     - pass
   * - ``mcs_rst_sync``
     - equivalent
     - 24 checks, 0 failed
     - pass
   * - ``mcs_ramp_split``
     - equivalent
     - 48 checks, 0 failed
     - pass
   * - ``mcs_cross_div``
     - equivalent
     - 24 checks, 0 failed
     - pass
   * - ``mcs_join_walk``
     - equivalent
     - 144 checks, 0 failed
     - pass
   * - ``mcs_window_writer``
     - equivalent
     - 192 checks, 0 failed
     - pass
   * - ``mcs_window_split``
     - equivalent
     - 120 checks, 0 failed
     - every criterion met, exit status not kept
   * - ``mcs_window_queue``
     - equivalent
     - 120 checks, 0 failed
     - pass

.. list-table:: Run time of ``make pnr-UNIT`` since the join
   :header-rows: 1

   * - Unit
     - Revision
     - Run time
     - Peak memory
   * - ``mcs_front_end``
     - ``aeed101``
     - 4 min 18 s
     - 0.8 GB
   * - ``mcs_rd_dma``
     - ``ad9ccc9``
     - 50 min 17 s
     - 1.7 GB
   * - ``mcs_wr_dma``
     - ``aeed101``
     - 4 min 4 s
     - 0.7 GB
   * - ``mcs_dir_scan``
     - ``f021aef``
     - 16 min 44 s
     - 2.6 GB
   * - ``mcs_integrity``
     - ``aeed101``
     - 3 min 51 s
     - 0.6 GB
   * - ``mcs_dispatch``
     - ``ea7d039``
     - 22 min 41 s
     - 1.0 GB
   * - ``mcs_lane``
     - ``f15f2b0``
     - not kept
     - not kept
   * - ``mcs_pred_lane``
     - ``704fee0``
     - 10 min 1 s with ``PNR_THREADS=4``
     - 3.4 GB
   * - ``mcs_piece_span``
     - ``aeed101``
     - 5 min 11 s
     - 0.9 GB
   * - ``mcs_result_build``
     - ``aeed101``
     - 2 min 31 s
     - 0.4 GB
   * - ``mcs_agg_lane``
     - ``66c803e``
     - 2 min 51 s
     - 0.5 GB
   * - ``mcs_div64``
     - ``aeed101``
     - 2 min 11 s
     - 0.4 GB
   * - ``mcs_div_port``
     - ``aeed101``
     - 2 min 3 s
     - 0.4 GB
   * - ``mcs_part_arbiter``
     - ``aeed101``
     - 1 min 51 s
     - 0.4 GB
   * - ``mcs_result_queue``
     - ``aeed101``
     - 2 min 4 s
     - 0.4 GB
   * - ``mcs_reorder``
     - ``ea7d039``
     - 16 min 0 s
     - 0.5 GB
   * - ``mcs_merge``
     - ``aeed101``
     - 2 min 17 s
     - 0.4 GB
   * - ``mcs_agg``
     - ``aeed101``
     - 7 min 26 s
     - 1.0 GB
   * - ``mcs_err_mgr``
     - ``08812aa``
     - 2 min 8 s
     - 0.4 GB
   * - ``mcs_rst_sync``
     - ``aeed101``
     - 1 min 51 s
     - 0.4 GB
   * - ``mcs_ramp_split``
     - ``704fee0``
     - 5 min 12 s with ``PNR_THREADS=4``
     - 1.7 GB
   * - ``mcs_cross_div``
     - ``704fee0``
     - 1 min 22 s with ``PNR_THREADS=4``
     - 0.4 GB
   * - ``mcs_join_walk``
     - ``7d54bdc``
     - 13 min 36 s
     - 0.5 GB
   * - ``mcs_window_writer``
     - ``85afdfc``
     - 12 min 34 s
     - 0.4 GB
   * - ``mcs_window_split``
     - ``6f8cd48``
     - about 7 min with ``PNR_THREADS=4``
     - 1.9 GB
   * - ``mcs_window_queue``
     - ``a805e9b``
     - 11 min 32 s
     - 0.5 GB

The worst setup path of each unit at the slow corner is listed below. Paths
from a port carry the 833.4 ps input delay, and paths to a port the 833.4 ps
output delay. The window splitter failed setup at WC on ``259d7e3`` by
378.67 ps (TNS -1,221.14 ps), on its pass-through from ``elem_i[344]`` to
``elem_valid_o``, and by 195.41 ps from ``win_i[4]`` to the window ready
(``win_ready_o``). On ``6f8cd48`` the pass-through compares only the first
and last timestamps with the window, and ``win_i`` no longer reaches
``win_ready_o``. The pass-through is still the worst path, from
``elem_i[177]`` to ``elem_valid_o`` with 40.75 ps, and the worst path between
registers lies in the radix-4 stages of the crossing divider
(``u_div.stage_q[1]`` to ``u_div.stage_q[2]``, 116.15 ps). Its synthesis
gives 61,934 cells (15,828 registers), 7,108 fewer than on ``259d7e3``, with
the layout estimate met by 12 ps and the plain report failing by 37.5 ps.

The crossing divider's worst path on ``704fee0`` starts at the divisor port
(``divisor_i[2]``) and ends in the first stage, with 234.24 ps against
226.53 ps on ``aeed101``. Its worst path between registers, from the first
stage into the second, has 441.30 ps. In the ramp splitter the worst path
at WC now runs from the value edges (``value_edge_i[363]``) to
``p1_before_q[30]`` with 196.89 ps, where ``aeed101`` had 147.60 ps from
``elem_i[283]`` to ``word_o[97]``. The path from the element port to
``word_o[97]`` has 210.65 ps on ``704fee0``, and no path that ends in the
divider is among the ten worst. The predicate lane's worst path at WC stays
in the term setup, from ``u_setup.bump_q`` to ``u_setup.sort_edge_q[767]``,
with 223.92 ps against 187.18 ps on ``aeed101``, and no path through the
splitter's divider is among its ten worst. The decode lane meets setup at WC
with 314.34 ps on ``f15f2b0``, against 438.34 ps on ``aeed101``. Its worst
path of that run was not kept. The synthesis of ``make pnr-synth-mcs_lane``
on ``f15f2b0`` gives 72,080 cells (17,108 registers), with the layout
estimate met by 61.0 ps and the plain report failing by 37.4 ps (TNS
-18,870.8 ps) from the parse pointer to the byte window. On ``c974695``,
before the last timestamp, it gave 68,356 cells, an estimate met by 41.9 ps
and a plain report met by 64.7 ps. The plain report is not a criterion of
the layout.

The smallest setup margin is that of ``mcs_agg``, 25.15 ps from the bucket
address (``addr_q``) to its look-ahead (``addr_ahead_q``), where it had
212.66 ps before the join. The window splitter follows with 40.75 ps, and
then ``mcs_dir_scan`` with 79.67 ps from the job fields into the zone
evaluation (``term_empty_q``). The smallest hold margin, 8.54 ps at BC, is
that of ``mcs_integrity``.

.. list-table:: Worst setup path at WC
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Startpoint
     - Endpoint
   * - ``mcs_front_end``
     - 170.56
     - ``stats_i[0]``
     - ``u_job_ctrl.header_low_q[31]``
   * - ``mcs_rd_dma``
     - 343.64
     - ``win_i[516]``
     - ``g_window[5].u_window.u_queue.g_flops.mem_q[3][0]``
   * - ``mcs_wr_dma``
     - 178.35
     - ``job_i[96]``
     - ``join_low_q[31]``
   * - ``mcs_dir_scan``
     - 79.67
     - ``job_i[1360]``
     - ``u_walk.u_check.u_zone.term_empty_q[7]``
   * - ``mcs_integrity``
     - 793.92
     - ``abort_i``
     - ``beat_valid_o[5]``
   * - ``mcs_dispatch``
     - 319.98
     - ``high_q[1]``
     - ``position_q[9]``
   * - ``mcs_lane``
     - 314.34
     - not kept
     - not kept
   * - ``mcs_pred_lane``
     - 223.92
     - ``u_setup.bump_q``
     - ``u_setup.sort_edge_q[767]``
   * - ``mcs_piece_span``
     - 763.14
     - ``e_span_q[32]``
     - ``f_span_q[63]``
   * - ``mcs_result_build``
     - 184.54
     - ``limit_q[0]``
     - ``hold_sum_q[0]``
   * - ``mcs_agg_lane``
     - 560.02
     - ``f_block_end_q``
     - ``summary_q[0]``
   * - ``mcs_div64``
     - 340.92
     - ``req_valid_i[5]``
     - ``step_q[5]``
   * - ``mcs_div_port``
     - 1,514.06
     - ``req_valid_i[3]``
     - ``held_dividend_q[49]``
   * - ``mcs_part_arbiter``
     - 749.75
     - ``sum_valid_i``
     - ``push_o[79]``
   * - ``mcs_result_queue``
     - 1,147.39
     - ``u_summary_fifo.g_flops.read_index_q[1]``
     - ``head_sum_o[382]``
   * - ``mcs_reorder``
     - 713.98
     - ``sum_valid_i[4]``
     - ``order_ready_o``
   * - ``mcs_merge``
     - 411.41
     - ``commit_i[521]``
     - ``u_out_fifo.g_flops.mem_q[0][233]``
   * - ``mcs_agg``
     - 25.15
     - ``addr_q[5]``
     - ``addr_ahead_q[62]``
   * - ``mcs_err_mgr``
     - 915.17
     - ``cfg_i[89]``
     - ``u_qlog.visible_q[0]``
   * - ``mcs_rst_sync``
     - 1,750.04
     - ``sync_q[1]``
     - ``rst_no``
   * - ``mcs_ramp_split``
     - 196.89
     - ``value_edge_i[363]``
     - ``p1_before_q[30]``
   * - ``mcs_cross_div``
     - 234.24
     - ``divisor_i[2]``
     - ``stage_q[0][33]``
   * - ``mcs_join_walk``
     - 353.77
     - ``u_beats.g_ram.out_head_q``
     - ``u_beats.g_ram.stored_q[5]``
   * - ``mcs_window_writer``
     - 316.01
     - ``spec_q[130]``
     - ``spec_q[188]``
   * - ``mcs_window_split``
     - 40.75
     - ``elem_i[177]``
     - ``elem_valid_o``
   * - ``mcs_window_queue``
     - 483.60
     - ``u_lines.g_flops.read_index_q[2]``
     - ``token_q[0]``

Earlier rounds
~~~~~~~~~~~~~~

The rows of the tables above replaced those of the rounds below, whose
figures are kept in the history of this file. Before the join every unit top
was run with ``make pnr-UNIT PNR_REVISION=REV`` on the latest commit when its
run started, with the default ``PNR_THREADS`` of 4. The rows of
``mcs_div64`` and ``mcs_div_port`` were run with ``make PNR_THREADS=2
PNR_REVISION= pnr-UNIT`` from the working tree. The row of ``mcs_agg`` was
run again with ``make PNR_THREADS=2 pnr-mcs_agg`` on ``990cd43``, after its
ring and table took their depth from the configured bucket count, and every
figure equalled that of ``b9fe9ea``.

The units changed for the fourth lane credit (``mcs_dispatch``,
``mcs_integrity`` and ``mcs_rd_dma``, and ``mcs_err_mgr``, whose payload
positions grew to 4 bits) and for linear segments, and the new unit tops
``mcs_ramp_split`` and ``mcs_cross_div``, were run with ``make PNR_THREADS=2
pnr-UNIT`` on the commit that was ``HEAD`` when the run started, given in the
row. The linear units are ``mcs_lane``, ``mcs_pred_lane``, ``mcs_piece_span``,
``mcs_agg_lane`` and ``mcs_result_build``, and every one of them was run on
its final RTL (``f30ff58`` for the decode lane, ``52b7508`` for the others).
``mcs_rd_dma`` was laid out again on ``7d00e23``, after its splitter queued a
payload command for every block a lane holds (``37ed1e4``). The reset tests of
``mcs_lane``, ``mcs_pred_lane``, ``mcs_agg_lane`` and ``mcs_rd_dma`` were
brought up to their ports in the same round. They now drive the value edges,
the divider remainder and the skip inputs, which earlier versions left
unconnected, and also check the value edge valids, the bucket partial valid
and the memory waits, so the check counts of the last three grew. The run
times of these runs are listed after the checks. The machine was kept fully loaded by other
builds and simulations during these runs, so the times are longer than on an
idle machine. The first layout of ``mcs_pred_lane`` was stopped by the kernel
in detailed routing when the machine ran out of memory, and the row is from
the second.

``mcs_agg_lane`` was laid out again on ``54aeba5`` with ``make
PNR_THREADS=4 pnr-mcs_agg_lane``, after its job copies lost their reset
(``eb40851``), and ``mcs_err_mgr`` on ``3caa434`` in the same way, after the
decode watchdog came to restart its count whenever the lane is not waiting on
an issued read. ``mcs_lane`` and ``mcs_ramp_split`` were laid out again in the
same way on ``4733e49``, after the decode lane's element head register and the
splitter's faster pass-through, and ``mcs_pred_lane``, which holds the
splitter, on ``b36f649``. The rows of ``mcs_agg_lane``, ``mcs_err_mgr`` and
``mcs_lane`` are from these runs. Their run times are listed beside those of
the earlier runs but were taken with four threads, so they do not compare with
the two-thread times of the other rows.

``mcs_ramp_split`` and ``mcs_pred_lane`` were laid out again side by side with
``make PNR_REVISION=5db6539 PNR_THREADS=2 pnr-UNIT``, after the splitter came
to decide which cuts it keeps and to form their piece counts and sums before
the cut FIFO (``5db6539``). That revision also holds the two in-window bits
that ``d4e558e`` added to the element, so the splitter's element queue is two
bits wider. The load average was about 40 on 8 cores. The rows of both units
are from these runs. In both, the worst setup path at WC now starts at an
element input port and runs through logic that the change did not touch.

The change was made for the plain path report of the unit synthesis. On
``3b4422a`` the plain report of ``make pnr-synth-mcs_pred_lane`` failed by
220.3 ps from the splitter's cut FIFO read index
(``u_split.u_cuts.g_flops.read_index_q[0]``) to its output word
(``u_split.out_q[97]``), through the adds at the splitter's head. On
``adb4c4b``, the revision before the change, where the predicate lane differs
from ``3b4422a`` only in the package, the same path passed that report by
38.7 ps and was the latest path of the layout estimate (12.3 ps). On
``5db6539`` it is listed in neither report. The plain report there fails by
224.7 ps from ``u_eval.a_word_q`` to ``u_eval.b_parts_q`` and by 199.2 ps from
the divider's quotient to ``u_split.p1_parts_q``. The change left both paths
as they were. Each passes through nets of 40 to 63 pins with no buffer near
its start, which the layout estimate buffers as the layout does.

.. list-table:: Run time of ``make PNR_THREADS=2 pnr-UNIT`` before the join
   :header-rows: 1

   * - Unit
     - Revision
     - Run time
   * - ``mcs_dispatch``
     - ``5589db6``
     - 7 min 44 s
   * - ``mcs_integrity``
     - ``5589db6``
     - 7 min 45 s
   * - ``mcs_rd_dma``
     - ``7d00e23``
     - 9 min 28 s
   * - ``mcs_err_mgr``
     - ``5c2d2ba``
     - 6 min 15 s
   * - ``mcs_err_mgr``
     - ``3caa434``
     - 2 min 19 s with ``PNR_THREADS=4``
   * - ``mcs_lane``
     - ``75fb52d``
     - 65 min 55 s
   * - ``mcs_lane``
     - ``4733e49``
     - 10 min 10 s with ``PNR_THREADS=4``
   * - ``mcs_pred_lane``
     - ``e85635b``
     - 39 min 20 s
   * - ``mcs_pred_lane``
     - ``b36f649``
     - 9 min 16 s with ``PNR_THREADS=4``
   * - ``mcs_pred_lane``
     - ``5db6539``
     - 17 min 1 s, beside ``mcs_ramp_split``
   * - ``mcs_agg_lane``
     - ``75fb52d``
     - 8 min 41 s
   * - ``mcs_agg_lane``
     - ``54aeba5``
     - 3 min 11 s with ``PNR_THREADS=4``
   * - ``mcs_piece_span``
     - ``491899d``
     - 19 min 45 s
   * - ``mcs_result_build``
     - ``aa022f6``
     - 16 min 7 s
   * - ``mcs_ramp_split``
     - ``2d2853c``
     - 12 min 58 s
   * - ``mcs_ramp_split``
     - ``4733e49``
     - 5 min 33 s with ``PNR_THREADS=4``
   * - ``mcs_ramp_split``
     - ``5db6539``
     - 5 min 50 s, beside ``mcs_pred_lane``
   * - ``mcs_cross_div``
     - ``5c2d2ba``
     - 4 min 23 s

Whole top
---------

``make pnr-top`` (the rules of ``pnr-mcs_top``) lays out ``mcs_top`` whole
with the steps, layout configuration, constraints and pass criteria of a
unit, so the paths between units are timed after routing with extracted
parasitics at both corners. The eight-lane design is far too large for one
layout, so the top is synthesized with one lane. Every other field of
``DefaultCfg`` keeps its value, and the front end, both DMA engines, the
scanner, the dispatcher, the commit path, the aggregator, the error manager
and the shared divider are laid out at full size with one lane slice, so
every unit boundary of a lane slice and of the shared units is present once.
Smaller directory and queue sizes were not needed. ``PNR_TOP_SIZES``
(``lanes=1`` unless set) replaces fields of ``DefaultCfg`` through the ``Cfg``
parameter of ``mcs_top``, so the RTL is not changed. The die is sized by the
40% utilization of the unit flow, and the flow places the macros (80 on
``c2f6249``, 78 ``fakeregfile_128x64`` and 2 ``fakeram7_256x256``, and 76
before the join).

At the top, ``rst_ni`` reaches the registers through ``mcs_rst_sync``, so
reset recovery and removal are timed at every asynchronous set and clear pin
(the false path covers only the port). The reset test runs the testbench of
the gate-level top test (``dv/gate_top``) on the synthesized netlist.

The equivalence check of the top runs without the control rule, because the
checker cannot pair a register that drives clears when registers are compared
free, as they are for every unit. With the rule the check ends with exit
code 2 on the synchronizer (``u_rst_sync.sync_q[1]``), as it did on the
release RTL after 32 minutes and on a two-register test design. Glitches on
the reset net are therefore not checked by the proof. The reset net of the
routed top was checked apart: from the synchronizer to every clear and set
pin it passes only through buffers and inverters (see `Limitations`_).

The figures below come from ``make pnr-top`` on the revision in the column
heading, and the second column names the step that produced each. The
release RTL was run with ``PNR_THREADS=2`` and the merged RTL with 4. In both
runs the equivalence job still held the control rule. The release run ended
there, and the merged run was stopped there. On both layouts the
equivalence check, the reset test and the final check were then run with
``make -o pnr-synth-mcs_top -o pnr-layout-mcs_top -o pnr-signoff-mcs_top
pnr-top`` and ``PNR_THREADS=4``. The latest RTL, with the predicate lane's last
carry-select adders, was run once with ``make PNR_THREADS=4 pnr-top``, which
passed every step in one pass. The RTL with four lane credits and linear
segments (``52b7508``) was run the same way on ``71b59de``, beside three unit
layouts, the whole-design synthesis and other simulations, and
also passed in one pass. It does not hold the read DMA change of ``37ed1e4``,
which landed after the run had started, but the unit layout of
``mcs_rd_dma`` does.

The column of ``9833f22`` was run with ``make PNR_THREADS=4
pnr-top`` while other runs kept the load average at about 40 on
8 cores, and it also passed in one pass. Its RTL holds the read DMA change,
the aggregate lane's job copies without reset (``eb40851``), the decode
watchdog's restart outside read waits (``3caa434``), the decode lane's element
head register (``09ab14e``) and the splitter's faster pass-through
(``4733e49``). A first run on ``f257065``, which held neither of the last two,
was stopped after detailed routing when they landed. The later decode lane
changes (``93a0b5b``, which sizes the bucket queue by the block count, and
``fda62ec``, which moves the range checks into ``mcs_lane_range``) are not in
this layout. They are meant to leave the netlist unchanged, and the one-lane
synthesis of ``make gate-top`` gives the same count of every cell type, the
same area and the same slack on ``fda62ec`` as on ``9833f22``. The netlists
were not compared by the equivalence checker.

The first run on RTL with the as-of join did not complete. It was run with
``PNR_THREADS=3`` in an export of ``a1ff312``, whose RTL is that of
``750df51``, and synthesized 549,616 cells (134,884 registers, 112,760.9 um2)
with the estimate met by 12 ps, on a die of 527.3 um. After the clock tree
(latency 443.3 to 568.5 ps, skew 125.2 ps) 120,953 endpoints failed hold.
The first repair stopped at its limit of 119,730 buffers, and the hook after
the clock tree added 98,753 more, 218,483 in all against 129,218 on the
merged RTL, which raised the utilization to 48.5%. The run was stopped in
global routing at iteration 10 of the overflow repair, with 7,179 tracks of
overflow on 5,920 gcell edges.

The hold endpoints were then counted on the RTL of ``6f8cd48``. The top was
synthesized with ``pnr-synth-mcs_top`` and taken through the steps of
``pnr-layout-mcs_top`` by hand up to the clock tree, without the hold repair
that follows it, and the worst hold path to every endpoint was timed with the
propagated clock and placement parasitics. At BC, with the hold uncertainty of
50 ps that applied then, 121,780 endpoints had less slack than the repair
margin of 20 ps, and 61,833 of them had negative slack. For 89,550 of them the
path starts at the register itself, and 88,742 of those are registers that
hold their value through their own enable multiplexer. Such a path has no
skew, and its slack had a median of 1.0 ps and a minimum of -17.2 ps, so the
median register needed 19 ps of padding and the worst 37 ps. The repair on
``a1ff312`` inserted 1.8 buffers per failing endpoint. Words of FIFOs held in
flops (``mcs_fifo`` up to 4,096 bits) account for 50,306 of the endpoints, and
the four unit tops that the join added for 22,876. The counts by unit are
given below, the last column with the hold uncertainty of 20 ps on the same
placement.

.. list-table:: Hold endpoints below the margin before repair, BC, ``6f8cd48``
   :header-rows: 1

   * - Unit top
     - With 50 ps
     - Path from the register itself
     - With 20 ps
   * - ``mcs_pred_lane``
     - 20,151
     - 15,339
     - 3,020
   * - ``mcs_dir_scan``
     - 18,108
     - 10,749
     - 4,713
   * - ``mcs_lane``
     - 15,828
     - 12,505
     - 6,456
   * - ``mcs_window_split``
     - 14,863
     - 12,026
     - 2,521
   * - ``mcs_front_end``
     - 7,264
     - 4,615
     - 1,620
   * - ``mcs_dispatch``
     - 6,725
     - 5,813
     - 231
   * - ``mcs_rd_dma``
     - 5,646
     - 4,369
     - 956
   * - ``mcs_window_queue``
     - 5,188
     - 5,150
     - 23
   * - ``mcs_wr_dma``
     - 4,918
     - 3,267
     - 1,312
   * - ``mcs_piece_span``
     - 3,913
     - 1,989
     - 1,106
   * - ``mcs_agg``
     - 3,484
     - 2,539
     - 611
   * - all other units and the lane slice's skid buffers
     - 15,692
     - 11,189
     - 3,902
   * - total
     - 121,780
     - 89,550
     - 26,471

No hold path was found that points to an RTL fault. The worst 383 endpoints,
up to 246.32 ps below zero with 50 ps, are registers loaded from the ports
``m_axi_rsp_i`` (``u_rd_dma.u_reasm.r_q`` and others) and ``s_axil_req_i``
(``u_front_end.u_regs``). Their minimum input delay of 138.9 ps is given
against the clock at the port, while the registers take the clock after the
tree, so they need padding at any hold uncertainty. The worst path between
registers (-40.45 ps with 50 ps) runs inside the scanner's header check
(``mcs_hdr_check``), from ``check_base_low_q`` to ``high_base_end_q``.

The hold uncertainty was therefore set to 20 ps (``c2f6249``, see
`Constraints`_). From the placement above, the clock tree and the rest of the
layout were run again by hand with that figure added to its constraints. The
repair after the clock tree inserted 30,860 buffers, the hook 206 and the
repair after global routing 6,193. Global routing ended with 352 tracks over
the adjusted capacity and none over the real one, and detailed routing left no
violation. That layout met setup at WC by 226.14 ps and hold at BC by 12.23
ps. Its equivalence check and reset test were not run, because the run below
replaced it.

The last column is from ``c2f6249``, whose RTL is that of ``f4e5c13``. It
holds the scanner's candidate walk with its output queue in flops again
(``f021aef``), so the top has 80 macros. It was run with ``make PNR_THREADS=4
PNR_REVISION=c2f6249 pnr-top`` beside the layout above and other runs, at a
load average of 8 to 25 on 8 cores, and it passed in one pass. The clock tree
has a latency of 493.6 to 517.4 ps with 23.8 ps of skew. Hold repair inserted
318 buffers in the floorplan, 34,424 after the clock tree, 301 in the hook and
7,578 after global routing, so 34,725 after the clock tree against 218,483 on
``a1ff312``. The hold slack of the earlier columns is against 50 ps of
uncertainty and that of the last column against 20 ps.

Utilization is the cell area, macros included, over the core area.

.. list-table:: Whole top, one lane
   :header-rows: 1

   * - Figure
     - Step
     - Release RTL (``196715c``)
     - Merged RTL (``987e912``)
     - Latest RTL (``ee01483``)
     - Linear RTL (``71b59de``)
     - Head register RTL (``9833f22``)
     - Join RTL (``c2f6249``)
   * - synthesized cells (registers)
     - ``pnr-synth-mcs_top``
     - 322,462 (79,987)
     - 337,766 (83,333)
     - 336,752 (83,333)
     - 415,344 (100,543)
     - 411,970 (100,959)
     - 548,560 (137,727)
   * - synthesized area, layout estimate
     - ``pnr-synth-mcs_top``
     - 75,321.2 um2, met by 30 ps
     - 77,305.6 um2, met by 13 ps
     - 77,367.3 um2, met by 34 ps
     - 88,706.2 um2, met by 13 ps
     - 88,805.6 um2, met by 7 ps
     - 110,942.5 um2, met by 47 ps
   * - routed cells, macros
     - ``pnr-signoff-mcs_top``
     - 459,736, 76
     - 481,711, 76
     - 478,678, 76
     - 584,210, 76
     - 585,763, 76
     - 611,785, 80
   * - cell area, die, utilization
     - ``pnr-signoff-mcs_top``
     - 85,994.4 um2, 430.8 x 430.8 um, 47.2%
     - 88,203.7 um2, 435.8 x 435.8 um, 47.4%
     - 88,223.3 um2, 436.0 x 436.0 um, 47.3%
     - 101,590.9 um2, 466.3 x 466.3 um, 47.5%
     - 102,104.2 um2, 466.6 x 466.6 um, 47.8%
     - 114,595.8 um2, 522.6 x 522.6 um, 42.6%
   * - unrouted nets, router DRC
     - ``pnr-signoff-mcs_top``
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
   * - WC setup slack / TNS (ps)
     - ``pnr-signoff-mcs_top``
     - 163.14 / 0
     - 146.83 / 0
     - 288.53 / 0
     - 325.00 / 0
     - 274.01 / 0
     - 256.37 / 0
   * - WC hold slack / TNS (ps)
     - ``pnr-signoff-mcs_top``
     - 59.68 / 0
     - 48.53 / 0
     - 54.03 / 0
     - 55.16 / 0
     - 65.90 / 0
     - 25.97 / 0
   * - BC setup slack / TNS (ps)
     - ``pnr-signoff-mcs_top``
     - 1,158.45 / 0
     - 1,095.46 / 0
     - 1,122.66 / 0
     - 1,154.93 / 0
     - 1,126.65 / 0
     - 1,129.61 / 0
   * - BC hold slack / TNS (ps)
     - ``pnr-signoff-mcs_top``
     - 9.65 / 0
     - 4.94 / 0
     - 8.37 / 0
     - 7.93 / 0
     - 6.37 / 0
     - 10.12 / 0
   * - equivalence of the routed netlist
     - ``pnr-eq-mcs_top``
     - equivalent, without the control rule (214 s, 8.9 GB)
     - equivalent, without the control rule (283 s, 9.5 GB)
     - equivalent, without the control rule
     - equivalent, without the control rule (620 s)
     - equivalent, without the control rule (482 s, 11.5 GB)
     - equivalent, without the control rule (536 s, 10.0 GB)
   * - gate-level reset test
     - ``pnr-gate-mcs_top``
     - 312 checks, 0 failed
     - 312 checks, 0 failed
     - 312 checks, 0 failed
     - 312 checks, 0 failed
     - 312 checks, 0 failed
     - 312 checks, 0 failed
   * - all criteria
     - ``pnr-top``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - run time to sign-off, peak memory
     - ``pnr-top``
     - 31 min, 5.3 GB (detailed routing)
     - 16 min, 5.6 GB (detailed routing)
     - 19 min 39 s for the whole target, equivalence included
     - 85 min 44 s for the whole target, 6.3 GB (detailed routing)
     - 30 min 51 s for the whole target, 6.1 GB (detailed routing)
     - 56 min 56 s for the whole target, 7.1 GB (detailed routing)

On the merged RTL the clock tree has a latency of 445 to 558 ps with 113 ps
of skew (387 to 504 ps and 117 ps on the release RTL). Hold repair inserted
73,293 buffers after the clock tree, 55,925 more in the hook and 8,252 after
global routing. The worst setup path at WC lies inside the predicate lane's
piece walk, from ``rate_step_q`` to ``rate_back_q``. The worst hold path at
BC runs inside ``mcs_agg`` into a bucket table macro (4.94 ps), and the worst
one between units from ``u_integrity.beat_q`` into an input FIFO macro of the
lane (6.74 ps). Reset recovery has at least 1,453.86 ps of slack at WC and
removal at least 37.84 ps at BC.

On ``71b59de`` the worst setup path at WC lies inside ``mcs_agg``, from
``time_in_range_q[24]`` to ``time_in_range_q[62]`` (325.00 ps), and the worst
hold path at BC inside the dispatcher, from ``hold_q`` to ``offer_q`` (7.93
ps). Reset recovery has at least 1,251.19 ps of slack at WC and removal at
least 73.73 ps at BC.

On ``9833f22`` the worst setup path at WC lies inside ``mcs_agg``, from
``addr_ahead_q[5]`` to ``addr_ahead_q[63]`` (274.01 ps). The worst hold path
at BC runs between units, from the commit word of ``mcs_reorder``
(``commit_q``) into a bucket ring macro of ``mcs_agg`` (6.37 ps). Reset
recovery has at least 1,208.96 ps of slack at WC (into the scanner's
``remaining_q``) and removal at least 26.72 ps at BC (into the aggregate
lane's ``open_max_q``).

On ``c2f6249`` the worst setup path at WC lies inside the window splitter,
from ``div_dividend_q[15]`` into the first stage of its divider
(``u_div.stage_q[0][432]``, 256.37 ps). The worst hold path at BC runs inside
``mcs_rd_dma``, from the reassembly's ``write_data_q[2]`` into a buffer macro
(10.12 ps). Reset recovery has at least 777.85 ps of slack at WC (into the
predicate lane's ``value_valid_q``) and removal at least 24.32 ps at BC (into
the scanner's ``remaining_q``). Of its 145,522 endpoints, 64,601 have a worst
setup path at WC and 10,300 a worst hold path at BC that crosses units, and
none of them fails (``make PNR_REVISION=c2f6249 pnr-ends-mcs_top``). The least
margin between units is 346.9 ps of setup, from ``mcs_front_end`` into
``mcs_dir_scan``, and 16.0 ps of hold, from the lane's result queue into
``mcs_reorder``.

``pnr-ends-mcs_top`` writes the worst path to every endpoint of the routed top
at both corners and lists those that cross units (see `Paths between units`_).

The RTL of duration patterns and the next bound (``8293e35``) was laid out
with ``make PNR_THREADS=4 PNR_REVISION=a3fdb01 pnr-top``, whose RTL is that
of ``8293e35``, beside unit layouts and simulations. It passed every step in
one pass in 19 min 40 s: WC setup +314.37 ps, WC hold +44.56 ps, BC setup
+1,144.74 ps, BC hold +2.65 ps, no negative TNS, 0 router DRC, no unrouted
net, 636,758 cells with 80 macros on a die of 528.6 um, the routed netlist
equivalent with the control rule off as before, and the reset test (312
checks) passed. The BC hold margin is thin but not negative, and lies under
the 20 ps that hold repair aims at (``HOLD_SLACK_MARGIN``).

``9fc2d74``, whose RTL is that of ``060d548`` with the containment mends,
was laid out with ``make PNR_THREADS=4 PNR_REVISION=9fc2d74 pnr-top`` in
about 20 minutes beside the gate-level top test and two unit layouts, and
passed every step in one pass: WC setup +256.10 ps, WC hold +40.66 ps, BC
setup +1,152.68 ps, BC hold +12.85 ps, no negative TNS, 0 router DRC, no
unrouted net, 630,159 cells with 80 macros on a die of 528.5 um, the routed
netlist equivalent with the control rule off, and the reset test (312
checks) passed.

``4764c11`` was laid out with ``make PNR_THREADS=4 PNR_REVISION=4764c11
pnr-top`` in about 15 minutes beside the gate-level top test, a unit layout
and a CI run, and passed every step in one pass: WC setup +312.59 ps, WC
hold +49.60 ps, BC setup +1,142.79 ps, BC hold +4.07 ps, no negative TNS, 0
router DRC, no unrouted net, 632,727 cells with 80 macros on a die of
528.9 um, the routed netlist equivalent with the control rule off, and the
reset test (312 checks) passed. A second run of the same command on an
otherwise idle machine gave the same figures. The BC hold margin is thin but
not negative. The RTL of ``9ee1092`` differs from that of ``4764c11`` only in
comments and in checks that synthesis does not read, and ``make
PNR_REVISION=9ee1092 pnr-synth-mcs_top`` gives the netlist of this layout
byte for byte.

On that layout the worst setup path at WC runs inside the write DMA's ring,
from ``spec_tail_q`` into its queue (312.59 ps), and the worst hold path at
BC inside ``mcs_agg``, from ``write_entry_q`` into a bucket table macro
(4.07 ps). Reset recovery has at least 887.71 ps of slack at WC (into the
predicate setup's ``edge_valid_o``) and removal at least 76.98 ps at BC
(into the aggregate lane's ``last_q``). Of its 149,787 endpoints, 57,322 have
a worst setup path at WC and 9,153 a worst hold path at BC that crosses
units, and none of them fails (``make PNR_REVISION=4764c11
pnr-ends-mcs_top``). The least margin between units is 408.4 ps of setup,
from ``mcs_front_end`` into ``mcs_pattern``, and 16.4 ps of hold, from
``mcs_reorder`` into ``mcs_agg``.

The release candidate ``79f0093``, whose merge offers an item to the pattern
unit in the cycle it is pushed (``6c89713``), was laid out the same way in
21 min 8 s and passed every step in one pass: WC setup +63.82 ps, WC hold
+38.58 ps, BC setup +1,056.70 ps, BC hold +10.62 ps, no negative TNS, 0
router DRC, no unrouted net, 631,348 cells with 80 macros on a die of
528.3 um, the routed netlist equivalent with the control rule off, and the
reset test (312 checks) passed. ``mcs_merge`` on ``6c89713`` passes its unit
layout with WC setup +287.51 ps and BC hold +19.96 ps (5,027 cells), and
``mcs_pattern`` with +140.66 ps and +19.48 ps as before.

Limitations
-----------

The following checks were not run, or not run in full.

* The units were run one after another on the revision of the day, while
  several of them were still being changed. Every unit was synthesized again
  on ``d5eef95`` with ``pnr-gate-UNIT``, which passed for all of them, and
  each netlist matched the one laid out before. The units whose RTL changed
  after that commit (``mcs_lane``, ``mcs_dir_scan``, ``mcs_agg``,
  ``mcs_rd_dma``, ``mcs_wr_dma``, ``mcs_piece_span``, ``mcs_result_build``,
  ``mcs_agg_lane`` and ``mcs_pred_lane``) were laid out again on the revision
  in their row. The RTL of the other units did not change up to ``908d827``.
  After it only ``mcs_pred_lane`` and ``mcs_div64`` changed (and the
  predicate package gained two functions that no other unit uses), and both
  were laid out again. The predicate lane was then split into
  ``mcs_pred_eval`` and ``mcs_piece_walk``, the divider gained its 8-step
  division and ``mcs_div_port`` was added, and these three unit tops were
  laid out again on the revision in their row.
* For the fourth lane credit and linear segments, only the unit tops whose
  RTL or package types changed since the previous round were laid out again.
  The other units (``mcs_front_end``, ``mcs_wr_dma``, ``mcs_dir_scan``,
  ``mcs_reorder``, ``mcs_merge``, ``mcs_result_queue``, ``mcs_div64``,
  ``mcs_div_port``, ``mcs_agg``, ``mcs_part_arbiter`` and ``mcs_rst_sync``)
  keep the figures of their row. Their sources did not change, and they use
  none of the changed package types and constants (the element, piece, span
  and split words, the value edges, the payload position width and the lane
  block count). Each was synthesized again on ``5c04277`` or ``853844b`` with
  ``pnr-synth-UNIT`` and gave the synthesized cell count of its row, but the
  netlists were not compared.
* ``mcs_top`` connects ``mcs_div64`` with one requester, the divider port,
  while its unit layout uses the default of eight requesters, whose grant
  and operand multiplexer the top no longer uses.
* In the unit layouts each unit sees its neighbours only through the port
  delays of the SDC. Paths between units are timed after routing only in the
  one-lane layout of the whole top (`Whole top`_). The paths that exist only
  with several lanes (the other seven lane slices into the divider port, the
  dispatcher, the integrity checker, the reorder stage and the error manager)
  are timed only by the eight-lane synthesis (`Paths between units`_), and
  the wires between the shared units and the lanes are longer in an
  eight-lane die than in the one-lane layout.
* Reset recovery and removal are not checked in the unit layouts, because
  ``rst_ni`` is a false path at the unit ports. They are checked in the whole
  top.
* The equivalence check of the whole top runs without the control rule, so
  the proof does not look for glitches on the clock and reset nets. The reset
  net of the routed top was traced instead (``pnr-ends-mcs_top``): on the
  merged RTL the synchronizer output reaches 7,924 clear and 8 set pins
  through 411 buffers and inverters and nothing else, and its one further load
  is an AND gate of a data path. On ``71b59de`` it reaches 8,042 clear and 8
  set pins through 447 buffers and inverters, with the same AND gate, and on
  ``9833f22`` 8,033 clear and 8 set pins through 412 buffers and inverters,
  with one AND gate of a data path. On ``c2f6249`` it reaches 9,458 clear and
  12 set pins through 491 buffers and inverters, and its one further load is
  an OR gate of a data path. On ``4764c11`` it reaches 10,046 clear and 12
  set pins through 555 buffers and inverters, and its one further load is an
  AND gate of a data path.
* The gate-level testbenches run the synthesized netlist, not the routed one,
  without delays or timing checks. They hold every input at a known idle
  value and check only the valid, ready and other control outputs, in reset
  from the second clock edge and for 16 cycles after it.
* The equivalence check lets the registers of the netlist power up in any
  state that the RTL can also reach, and treats unknown values in the RTL as
  free. Reset values are therefore covered by the gate-level test alone.
* No DRC or LVS other than the router's own checks was run on the GDS. The
  macro pin fix rests on the router's rule checks against the platform's
  abstract views of the macros.
* The power grid over and around the macros was not analysed for voltage
  drop.
* ``mcs_lane`` (85,514 routed cells), ``mcs_dir_scan`` (122,351),
  ``mcs_pred_lane`` (139,187), ``mcs_ramp_split`` (64,418) and
  ``mcs_window_split`` (74,116) are more than the 40,000 cells up to which a
  block is normally laid out whole. Each was laid out whole as its own unit
  top. The ramp splitter is also laid out inside ``mcs_pred_lane``, and the
  crossing divider, a unit top of its own, inside both splitters.
* ``mcs_cross_div`` is laid out with its default one-bit tag. Inside the
  splitter its tag is 214 bits wide, which adds registers that only carry the
  tag along the stages and no logic.

Whole-design synthesis
----------------------

``make synth`` synthesizes the whole design with the default configuration
(eight lanes) at the slow corner, with the project constraints, the cells and
don't-use list of the layout flow, and ``rst_ni`` named as the reset. The
clock is not relaxed. Two timing views come from the same run:

* The layout estimate (``estimate.rpt``) buffers high-fanout nets, adds the
  clock tree and estimates wires as layout will. It is the figure against
  which the design is judged. It lists at most four paths of each kind (from a
  register or port to a register or port) for the top and for each module that
  synthesis builds apart (``mcs_lane``, ``mcs_piece_span`` and ``mcs_crc32c``,
  whose paths hold for every instance), and gives no per-unit figure.
* The plain path report times every endpoint with an ideal clock and wires by
  fan-out, before any buffering. It is pessimistic on nets of high fan-out.
  The run writes the 50 worst endpoints in full (``timing_setup.rpt``), every
  endpoint with its slack and startpoint (``timing_ends.rpt``), the worst
  endpoint of each path family (``paths.rpt``, a pair of start and end
  registers with every index dropped, so bus bits and lanes count once) and
  the worst slack of each unit instance (``units.rpt``).

Synthesis does not time hold. Reset recovery at the asynchronous set and clear
pins is counted apart from the data pins, and has at least +2,388 ps of slack
in the plain report.

Synthesis results
~~~~~~~~~~~~~~~~~

The figures below were measured on commit ``e44bcb8`` (RTL of ``4764c11``)
with ``make SYNTH_THREADS=4 synth`` and ``make cross-unit`` in an export of
that commit. The run took about 8 minutes and about 16 GB of memory, and a
second run of both targets gave the same figures. Slack is in picoseconds.
``make synth`` fails when a path that the layout estimate lists, or the
estimate's timing of the whole design, has negative slack, and ``make
cross-unit`` when any endpoint between units fails.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - cells
     - 2,646,329 (628,542 registers)
   * - area
     - 442,486.8 um2
   * - worst slack of the layout estimate
     - +94.4, from the directory scanner's job register (``job_q``) into a
       predicate lane's term compare (``u_eval.c_hit_q``)
   * - slack of the whole design by the estimate
     - +94 (whole picoseconds)
   * - plain report, worst slack and TNS
     - -253.4 and -118,006.7
   * - plain report, failing endpoints
     - 1,830 of 663,427, all inside units
   * - endpoints between units
     - 236,138, none failing, the worst +166.6

.. list-table:: ``make synth`` on successive revisions (ps)
   :header-rows: 1

   * - Commit
     - RTL
     - Cells
     - Worst slack of the estimate
     - Plain worst slack / TNS
     - Plain failing endpoints
   * - ``df32601``
     - ``eb84827``
     - 1,000,365
     - +17.1
     - -4,538.6 / -6,670,233.0
     - not counted
   * - ``fecdc7c``
     - ``eb84827``
     - 1,081,320
     - -22.3
     - -176.6 / -52,163.2
     - not kept
   * - ``6e0b4ee``
     - ``06a78bd``
     - 1,131,682
     - -38.6
     - -228.3 / -45,976.0
     - 1,232
   * - ``5c02a12``
     - ``bd4d954``
     - 1,136,260
     - -74.6
     - -316.3 / -25,512.4
     - 653
   * - ``28ae690``
     - ``21f898a``
     - 1,135,625
     - -150.8
     - -209.8 / -129,075.1
     - 3,547
   * - ``7946b84``
     - ``ccb602c``
     - 1,134,203
     - -58 (timing of the whole), -7.4 (paths listed)
     - -370.9 / -302,580.7
     - 2,129
   * - ``908d827``
     - ``8239ee0``
     - 1,174,488
     - -6
     - -275.3 / -791,471.7
     - 6,782
   * - ``a15c735``
     - ``a15c735``
     - 1,176,348
     - -1
     - -145.2 / -104,805.2
     - 1,829
   * - ``023d66a``
     - ``023d66a``
     - 1,176,501
     - -47
     - -370.8 / -467,717.3
     - 2,311
   * - ``622733d``
     - ``ed9ffea``
     - 1,178,927
     - +78
     - -222.3 / -168,151.1
     - 2,734
   * - ``196715c``
     - ``ed9ffea``
     - 1,178,927
     - +78
     - -222.3 / -168,151.1
     - 2,734
   * - ``987e912``
     - ``2005d97``
     - 1,221,540
     - +3
     - -387.0 / -531,168.3
     - 4,304
   * - ``49874f0``
     - ``49874f0``
     - 1,229,401
     - +78
     - -272.1 / -88,722.7
     - 1,995
   * - ``71b59de``
     - ``52b7508``
     - 1,796,777
     - +49
     - -361.4 / -141,802.8
     - 3,354
   * - ``e72ef2a``
     - ``e72ef2a``
     - 2,625,746
     - -28.4
     - -370.7 / -488,336.8
     - 5,945
   * - ``8293e35``
     - ``8293e35``
     - 2,617,195
     - +24.2
     - -419.5 / -491,939.3
     - not kept
   * - ``5975e7e``
     - ``060d548``
     - 2,617,865
     - -169.7
     - -520.4 / -731,660.1
     - 6,020
   * - ``e44bcb8``
     - ``4764c11``
     - 2,646,329
     - +94.4
     - -253.4 / -118,006.7
     - 1,830

The row of ``e44bcb8`` fails in the plain report only inside units, and the
units that hold its failing endpoints are listed in the known issues
(Whole-design timing).

The row of ``622733d`` is the release, and ``196715c`` repeats it. The
release's layout estimate meets the clock with 78 ps to spare, after the
bucket loop's offsets, the predicate lane's time sums and the divider's step
were moved onto carry-select adders. The latest path of that run runs from
``b_parts_q`` to ``c_span_q`` in ``mcs_pred_lane``. The plain report, which
buffers no net, still shows failing endpoints, mostly from the predicate
lanes' ``d_last_time_q`` into the divider request and the shared divider's
negation at its start, which the estimate and the unit layouts repair. The row
of ``987e912`` is the design with the registered lane slice, the divider port
and the XOR mode of the decode lane. Its estimate meets the clock by 3 ps, and
its plain report fails only inside units (see `Paths between units`_). The row
of ``49874f0`` adds carry-select adders for the predicate lane's remaining
long adds and subtracts (rate gap and back, offset compare, cut end and span
sum). Its estimate meets the clock by 78 ps, with the latest path from a
predicate lane's edge setup into the bucket cursor of another lane, whose
registers synthesis merged. Its plain report fails on 1,995 endpoints, all
inside units: 1,823 in the decode lanes (worst -272.1 ps, from the bit
decoder's position into its group register, and -168.5 ps on the parse pointer
loop), 113 in the predicate lanes (-202.6 ps, the span multiply) and 59 in the
aggregate lanes (-89.1 ps). The lane decoder's RTL did not change between the
rows of ``987e912`` and ``49874f0``, so its move from -387.0 ps is a swing of
the synthesis. ``make synth`` took about 7 minutes with ``SYNTH_THREADS=4``.

The row of ``71b59de`` is the design with four lane credits and linear
segments, run with ``make BUILD=build/phys SYNTH_THREADS=4 synth`` in an
export of that commit. The design grew by 567,376 cells to 1,796,777, of
which 406,314 are registers, and its area is 311,039.1 um2. Most of the growth
is the ramp splitter, which synthesizes to 45,986 cells (11,653 registers)
per lane as a unit top, because its element queue and cut queue are kept in
flops. The layout estimate meets the clock by 49 ps, its latest path inside
the splitter of lane 7 from the read index of the element queue
(``u_queue_high``) to the output word (``out_q``). The plain report fails on
3,354 endpoints in 32 path families, all in the lane slices: 2,104 in the
decode lanes (worst -198.1 ps, ``u_xor.position_q`` to ``u_xor.group_o``),
1,226 in the predicate lanes (-361.4 ps, from ``u_eval.a_word_q`` to
``u_eval.b_parts_q``), 17 in the aggregate lanes (-74.4 ps, the count times
sum product), 6 in the piece spans (-67.5 ps) and 1 in ``mcs_agg`` (-0.0
ps). The run took 48 min 43 s with a peak memory of 10.2 GB, while three
layouts and other simulations filled the machine's memory.

The row of ``e72ef2a`` is the design with the as-of join, run with ``make
BUILD=... synth`` in an export of that commit. It grew by 828,969 cells to
2,625,746, of which 615,159 are registers, with an area of 441,261.4 um2,
mostly in the window splitter and window queue of every lane. The layout
estimate misses the clock by 28.4 ps inside the window splitter of lane 7,
from the divisor stage (``div_dividend_q``) into the first stage of its
crossing divider (``u_div.stage_q``). The plain report fails on 5,945
endpoints, all in the lane slices: 2,699 in the window splitters (worst
-253.9 ps), 2,153 in the predicate lanes (-370.7 ps), 958 in the decode lanes
(-162.2 ps), 126 in the interval builders (-25.8 ps), 7 in the aggregate
lanes and 2 in the piece spans. The run took 15 min 32 s with a peak memory
of 16.6 GB. An earlier run on ``ea7d039`` was killed for lack of memory while
other layouts and simulations shared the machine. The failing paths between
units are listed under `Paths between units`_.

The first row used the older synthesis settings described below. On
``7946b84`` the miss of 58 ps comes from the timing of the whole design with
the estimate's wires, on ``mcs_pred_lane`` from ``cut_offset_q`` to
``piece_left_q``, and the worst path that the estimate lists is the
``mcs_lane`` decode path at -7.4. The tables below are from ``28ae690``.

The layout estimate fails on two paths, both inside the lane slices:

* ``mcs_pred_lane``, ``piece_time_q`` to ``dividend_q``: -150.8 on
  ``dividend_q[63]`` of lane 0, and -113.0, -83.1 and -42.2 on bits 62 to 60.
* ``mcs_lane``, ``u_decode.time_q`` to ``u_decode.time_q`` and
  ``u_decode.timed_q``: -7.4 on ``time_q[62]``, -6.6 on ``timed_q[130]``, -3.5
  on ``timed_q[128]`` and -3.2 on ``time_q[63]``, in every lane.

The estimate moves by tens of picoseconds with changes elsewhere in the design
(see the table of revisions above). The RTL of ``5c02a12`` and ``28ae690``
differs only in three lines of ``mcs_job_ctrl``, yet the worst slack went from
-74.6 to -150.8 and the failing endpoints of the plain report from 653 to
3,547. The ``mcs_pred_lane`` path from ``piece_time_q`` to ``dividend_q`` was
the worst of the estimate on ``fecdc7c``, ``5c02a12`` and ``28ae690``, and the
path from ``c_elem_q`` to ``d_last_time_q`` on ``6e0b4ee``. ``mcs_lane`` is
built apart, and its figures were the same on the last four revisions. With
the older synthesis settings (every RVT library including the fake multi-bit
registers, no don't-use list and no named reset) the RTL of ``fecdc7c`` gave
+17.1 and 1,000,365 cells (on ``df32601``), using cells that layout never
places. The read reassembly, which led the plain report before its write
register was added in ``06a78bd`` (-4,538.6 on ``df32601`` with the older
settings, -39.3 on ``fecdc7c``), has +480.7 at its worst endpoint.

.. list-table:: Layout estimate, the 20 worst paths listed (ps)
   :header-rows: 1

   * - Slack
     - Start unit
     - Startpoint
     - End unit
     - Endpoint
   * - -150.8
     - ``mcs_pred_lane`` (lane 0)
     - ``piece_time_q[0]``
     - ``mcs_pred_lane`` (lane 0)
     - ``dividend_q[63]``
   * - -113.0
     - ``mcs_pred_lane`` (lane 0)
     - ``piece_time_q[0]``
     - ``mcs_pred_lane`` (lane 0)
     - ``dividend_q[62]``
   * - -83.1
     - ``mcs_pred_lane`` (lane 0)
     - ``piece_time_q[0]``
     - ``mcs_pred_lane`` (lane 0)
     - ``dividend_q[61]``
   * - -42.2
     - ``mcs_pred_lane`` (lane 0)
     - ``piece_time_q[0]``
     - ``mcs_pred_lane`` (lane 0)
     - ``dividend_q[60]``
   * - -7.4
     - ``mcs_lane``
     - ``u_decode.time_q[0]``
     - ``mcs_lane``
     - ``u_decode.time_q[62]``
   * - -6.6
     - ``mcs_lane``
     - ``u_decode.time_q[0]``
     - ``mcs_lane``
     - ``u_decode.timed_q[130]``
   * - -3.5
     - ``mcs_lane``
     - ``u_decode.time_q[0]``
     - ``mcs_lane``
     - ``u_decode.timed_q[128]``
   * - -3.2
     - ``mcs_lane``
     - ``u_decode.time_q[0]``
     - ``mcs_lane``
     - ``u_decode.time_q[63]``
   * - 18.9
     - ``mcs_piece_span`` port
     - ``out_ready_i``
     - ``mcs_piece_span`` port
     - ``in_ready_o``
   * - 49.7
     - ``mcs_piece_span``
     - ``m_word_q[70]``
     - ``mcs_piece_span``
     - ``s_parts_q[95]``
   * - 67.0
     - ``mcs_piece_span``
     - ``m_word_q[70]``
     - ``mcs_piece_span``
     - ``s_parts_q[63]``
   * - 101.0
     - ``mcs_lane``
     - ``skip_pos_q[0]``
     - ``mcs_lane`` port
     - ``skip_o[0]``
   * - 105.6
     - ``mcs_lane``
     - ``skip_pos_q[1]``
     - ``mcs_lane`` port
     - ``skip_o[1]``
   * - 106.4
     - ``mcs_lane``
     - ``skip_pos_q[2]``
     - ``mcs_lane`` port
     - ``skip_o[2]``
   * - 114.9
     - ``mcs_piece_span``
     - ``o_valid_q``
     - ``mcs_piece_span`` port
     - ``out_valid_o``
   * - 116.1
     - ``mcs_lane``
     - ``skip_valid_q``
     - ``mcs_lane`` port
     - ``skip_valid_o``
   * - 136.9
     - ``mcs_crc32c``
     - ``out_state_q[8]``
     - ``mcs_crc32c`` port
     - ``out_state_o[8]``
   * - 136.9
     - ``mcs_crc32c``
     - ``out_state_q[7]``
     - ``mcs_crc32c`` port
     - ``out_state_o[7]``
   * - 136.9
     - ``mcs_crc32c``
     - ``out_state_q[9]``
     - ``mcs_crc32c`` port
     - ``out_state_o[9]``
   * - 137.4
     - ``mcs_crc32c``
     - ``out_state_q[29]``
     - ``mcs_crc32c`` port
     - ``out_state_o[29]``

In the plain report 43 path families fail: 17 in ``mcs_pred_lane``, 11 in
``mcs_agg_lane`` (one of them ends in ``mcs_pred_lane``), 8 in ``mcs_lane``
(paths from the parse pointer and through the decode time adder), 2 in
``mcs_dir_scan``, 2 in ``mcs_wr_dma`` (one from ``mcs_front_end``), 1 in
``mcs_rd_dma`` (from ``mcs_front_end``), 1 in ``mcs_piece_span`` and 1 in
``mcs_agg``. Each row of the table below gives the worst endpoint of a family
and its startpoint. The layout estimate passes all of them but the two
families above. Which of the others layout closes is not known until the
lanes are laid out with the rest of the design.

.. list-table:: Plain path report, the 24 worst path families (ps)
   :header-rows: 1

   * - Slack
     - Start unit
     - Startpoint
     - End unit
     - Endpoint
   * - -209.8
     - ``mcs_piece_span`` (lane 7)
     - ``m_word_q[70]``
     - ``mcs_piece_span`` (lane 7)
     - ``s_parts_q[94]``
   * - -200.6
     - ``mcs_pred_lane`` (lane 2)
     - ``cut_offset_q[0]``
     - ``mcs_pred_lane`` (lane 2)
     - ``piece_left_q[13]``
   * - -174.8
     - ``mcs_pred_lane`` (lane 4)
     - ``a_elem_q[301]``
     - ``mcs_pred_lane`` (lane 4)
     - ``b_parts_q[31]``
   * - -173.3
     - ``mcs_pred_lane`` (lane 3)
     - ``piece_count_q[6]``
     - ``mcs_pred_lane`` (lane 3)
     - ``piece_parts_q[95]``
   * - -170.3
     - ``mcs_lane`` (lane 4)
     - ``u_parse.pointer_q[1]``
     - ``mcs_lane`` (lane 4)
     - ``u_parse.length_left_q[5]``
   * - -168.9
     - ``mcs_agg_lane`` (lane 0)
     - ``a_word_q[192]``
     - ``mcs_agg_lane`` (lane 0)
     - ``b_last_q[95]``
   * - -163.9
     - ``mcs_lane`` (lane 4)
     - ``u_parse.pointer_q[4]``
     - ``mcs_lane`` (lane 4)
     - ``u_parse.literal_left_q[20]``
   * - -153.8
     - ``mcs_pred_lane`` (lane 4)
     - ``cut_offset_q[0]``
     - ``mcs_pred_lane`` (lane 4)
     - ``cut_offset_q[63]``
   * - -153.4
     - ``mcs_pred_lane`` (lane 2)
     - ``cut_offset_q[0]``
     - ``mcs_pred_lane`` (lane 2)
     - ``out_q[211]``
   * - -153.2
     - ``mcs_pred_lane`` (lane 2)
     - ``cut_offset_q[0]``
     - ``mcs_pred_lane`` (lane 2)
     - ``resume_time_q[63]``
   * - -150.4
     - ``mcs_lane`` (lane 4)
     - ``u_parse.pointer_q[1]``
     - ``mcs_lane`` (lane 4)
     - ``u_parse.line_base_q[5]``
   * - -148.8
     - ``mcs_agg_lane`` (lane 7)
     - ``open_pos_q[0]``
     - ``mcs_pred_lane`` (lane 7)
     - ``cut_offset_q[62]``
   * - -147.3
     - ``mcs_pred_lane`` (lane 2)
     - ``b_parts_q[32]``
     - ``mcs_pred_lane`` (lane 2)
     - ``c_span_q[62]``
   * - -144.5
     - ``mcs_pred_lane`` (lane 6)
     - ``c_elem_q[173]``
     - ``mcs_pred_lane`` (lane 6)
     - ``d_last_time_q[63]``
   * - -142.0
     - ``mcs_pred_lane`` (lane 5)
     - ``c_span_q[0]``
     - ``mcs_pred_lane`` (lane 5)
     - ``d_last_time_q[63]``
   * - -141.1
     - ``mcs_pred_lane`` (lane 7)
     - ``rate_remainder_q[0]``
     - ``mcs_pred_lane`` (lane 7)
     - ``rate_gap_q[63]``
   * - -140.4
     - ``mcs_agg_lane`` (lane 0)
     - ``f_time_q[0]``
     - ``mcs_agg_lane`` (lane 0)
     - ``time_in_range_q[63]``
   * - -135.3
     - ``mcs_agg_lane`` (lane 0)
     - ``sum_q[0]``
     - ``mcs_agg_lane`` (lane 0)
     - ``overflow_q``
   * - -120.9
     - ``mcs_pred_lane`` (lane 4)
     - ``rate_remainder_q[0]``
     - ``mcs_pred_lane`` (lane 4)
     - ``piece_left_q[15]``
   * - -119.3
     - ``mcs_agg_lane`` (lane 2)
     - ``b_span0_q[0]``
     - ``mcs_agg_lane`` (lane 2)
     - ``f_time_q[63]``
   * - -114.1
     - ``mcs_pred_lane`` (lane 6)
     - ``piece_time_q[1]``
     - ``mcs_pred_lane`` (lane 6)
     - ``piece_end_q[63]``
   * - -108.8
     - ``mcs_pred_lane`` (lane 1)
     - ``a_elem_q[109]``
     - ``mcs_pred_lane`` (lane 1)
     - ``b_next_time_q[63]``
   * - -99.2
     - ``mcs_agg_lane`` (lane 5)
     - ``sum_q[0]``
     - ``mcs_agg_lane`` (lane 5)
     - ``sum_q[63]``
   * - -97.6
     - ``mcs_agg_lane`` (lane 2)
     - ``time_in_range_q[0]``
     - ``mcs_agg_lane`` (lane 2)
     - ``time_in_range_q[63]``

.. list-table:: Plain path report, worst slack by the unit of the endpoint (ps)
   :header-rows: 1

   * - Unit
     - Instances
     - Worst slack
     - Failing endpoints
     - Worst endpoint
     - Its startpoint
   * - ``mcs_piece_span``
     - 8
     - -209.8
     - 52
     - ``s_parts_q[94]`` (lane 7)
     - ``m_word_q[70]``
   * - ``mcs_pred_lane``
     - 8
     - -200.6
     - 331
     - ``piece_left_q[13]`` (lane 2)
     - ``cut_offset_q[0]``
   * - ``mcs_lane``
     - 8
     - -170.3
     - 3,077
     - ``u_parse.length_left_q[5]`` (lane 4)
     - ``u_parse.pointer_q[1]``
   * - ``mcs_agg_lane``
     - 8
     - -168.9
     - 73
     - ``b_last_q[95]`` (lane 0)
     - ``a_word_q[192]``
   * - ``mcs_rd_dma``
     - 1
     - -88.2
     - 3
     - ``window_end_q[64]``
     - ``u_job_ctrl.job_q[1588]`` in ``mcs_front_end``
   * - ``mcs_agg``
     - 1
     - -52.5
     - 2
     - ``u_table.write_entry_q[127]``
     - ``u_table.u_ram.g_macro.g_read_mux.read_row_q[2]``
   * - ``mcs_dir_scan``
     - 1
     - -42.8
     - 4
     - ``u_zone.term_true_q[6]``
     - ``u_walk.u_check.u_zone.term_kind_q[13]``
   * - ``mcs_wr_dma``
     - 1
     - -29.3
     - 5
     - ``end_q[128]``
     - ``u_regs.ql_size_q[0]`` in ``mcs_front_end``
   * - ``mcs_div64``
     - 1
     - 96.0
     - 0
     - ``remainder_q[38]``
     - ``piece_state_q[4]`` in ``mcs_pred_lane`` (lane 4)
   * - ``mcs_merge``
     - 1
     - 262.5
     - 0
     - ``open_q[32]``
     - ``commit_q[440]`` in ``mcs_reorder``
   * - ``mcs_err_mgr``
     - 1
     - 353.2
     - 0
     - ``byte_addr_q[45]``
     - ``select_q[25]``
   * - ``mcs_dispatch``
     - 1
     - 392.6
     - 0
     - ``low_q[37]``
     - ``low_q[1]``
   * - ``mcs_front_end``
     - 1
     - 558.1
     - 0
     - ``u_sq_fetch.window_end_q[63]``
     - ``u_sq_fetch.raw_q[96]``
   * - ``mcs_integrity``
     - 1
     - 823.6
     - 0
     - ``u_crc.out_state_q[20]``
     - ``u_crc.coarse_state_q[23]``
   * - ``mcs_result_build``
     - 8
     - 939.9
     - 0
     - ``rec_q[93]`` (lane 5)
     - ``ahead_q[1]`` in ``mcs_part_arbiter`` (lane 5)
   * - ``mcs_result_queue``
     - 8
     - 943.0
     - 0
     - ``u_record_fifo.g_ram.stored_q[7]`` (lane 0)
     - ``head_q[25]`` in ``mcs_reorder``
   * - ``mcs_reorder``
     - 1
     - 1,285.3
     - 0
     - ``commit_q[233]``
     - ``u_order_fifo.g_flops.read_index_q[1]`` in ``mcs_dispatch``
   * - ``mcs_part_arbiter``
     - 8
     - 1,784.8
     - 0
     - ``ahead_q[2]`` (lane 5)
     - ``ahead_q[1]``
   * - ``mcs_rst_sync``
     - 1
     - 2,585.7
     - 0
     - ``sync_q[1]``
     - ``sync_q[0]``
   * - output ports
     - 
     - 964.9
     - 0
     - ``m_axi_req_o[90]``
     - ``u_wr_dma.u_track.g_flops.read_index_q[2]``

Paths between units
~~~~~~~~~~~~~~~~~~~

A path between units starts at a register or macro of one unit instance and
ends at one of another, with no register between them. The units of each lane
count apart. Inside the lane slice the skid stages (``u_elem_skid``,
``u_pred_skid``, ``u_build_skid``, ``u_agg_skid``, ``u_record_skid`` and
``u_part_skid``) count as instances of their own, and so do the registers of
the slice itself. ``make cross-unit`` lists, from the plain path report of
``make synth``, every endpoint whose worst path crosses units, and
``pnr-ends-mcs_top`` does the same for the routed one-lane top at both corners,
for setup and for hold. Only the worst path to each endpoint is reported, so
a crossing path to an endpoint whose worst path stays inside one unit is not
listed. Ports and the asynchronous set and clear pins are left out.

``make synth`` was run on the release RTL (``196715c``, whose RTL differs from
that of ``622733d`` only in two unused package constants, and which gave the
same figures) and on the merged RTL (``987e912``, RTL of ``2005d97``), each
with ``SYNTH_THREADS=4``. The runs took 7 min 12 s and 6 min 28 s, with a
peak memory of 5.4 GB and 7.6 GB.

.. list-table:: Endpoints whose worst path crosses units
   :header-rows: 1

   * - Run
     - Endpoints
     - Crossing
     - Failing
     - Worst crossing slack (ps)
   * - ``make synth``, release RTL
     - 285,832
     - 113,739
     - 17
     - -186.6
   * - ``make synth``, merged RTL
     - 304,588
     - 76,252
     - 0
     - +125.6
   * - ``make synth``, ``49874f0``
     - 304,586
     - 77,982
     - 0
     - +137.1
   * - ``make synth``, ``71b59de``
     - 436,056
     - 112,763
     - 66
     - -257.8
   * - ``make synth``, ``4733e49``
     - 439,390
     - 101,048
     - 0
     - +128.3
   * - ``make synth``, ``e72ef2a``
     - 648,449
     - 281,214
     - 1,130
     - -234.1
   * - ``make synth``, ``704fee0``
     - 655,595
     - 250,649
     - 105
     - -248.2
   * - ``make synth``, ``2bd960b``
     - 656,799
     - 215,956
     - 2
     - -13.5
   * - ``make synth``, ``5975e7e``
     - 661,173
     - 236,177
     - 96
     - -189.7
   * - ``make synth``, ``e44bcb8``
     - 663,427
     - 236,138
     - 0
     - +166.6
   * - routed top, WC setup, release RTL
     - 87,774
     - 31,941
     - 0
     - +253.0
   * - routed top, WC setup, merged RTL
     - 90,805
     - 38,219
     - 0
     - +257.5
   * - routed top, WC setup, ``71b59de``
     - 107,166
     - 40,971
     - 0
     - +347.5
   * - routed top, WC setup, ``9833f22``
     - 107,573
     - 30,358
     - 0
     - +287.7
   * - routed top, BC hold, release RTL
     - 87,774
     - 8,555
     - 0
     - +9.7
   * - routed top, BC hold, merged RTL
     - 90,805
     - 9,457
     - 0
     - +6.7
   * - routed top, BC hold, ``71b59de``
     - 107,166
     - 9,481
     - 0
     - +10.0
   * - routed top, BC hold, ``9833f22``
     - 107,573
     - 9,513
     - 0
     - +6.4

On the release RTL every failing crossing ran from the piece state of a
predicate lane into the negated divisor of the shared divider
(``divisor_negated_q``), at -186.6 ps on 17 endpoints. The same piece state
also reached the state of the other lanes through the divider's grant (+750.7
ps). With the divider port, which registers the requests, the grant and the
operands, neither path remains. The lanes reach the port with +1,180.3 ps and
the port's held operands reach the divider with +269.7 ps.

On ``e72ef2a``, with the as-of join, 1,124 failing crossings run from a
lane's element skid buffer through the window splitter's pass-through into
the predicate lane (worst -153.5 ps) and 6 from the window queue into the
window splitter (-234.1 ps). These are the paths on which the window
splitter missed its port budget in its unit layout on ``259d7e3``. Every
other pair passed, the thinnest the front end into the directory scan
(+32.3 ps), the aggregate lanes' merged job copies (+39.6 ps) and the reorder
unit into the merge (+245.8 ps).

On ``704fee0``, whose window splitter takes the last timestamp from the decode
lane and holds its window in a head register, the element skid buffer reaches
the predicate lane with +207.9 ps and the window queue reaches the splitter
with more than 800 ps. The 105 failing crossings all run from the value type
register of lane 0's aggregate lane, which synthesis merged with the equal
registers of the other lanes, into the minimum and maximum registers of
lane 7's (worst -248.2 ps). Every other pair passes, the thinnest the front
end into the directory scan (+88.2 ps). The layout estimate of that run meets
the clock with 5 ps to spare, on a path inside a lane's window splitter into
the first stage of its crossing divider, and the run took 17 min 44 s with a
peak memory of 16.6 GB.

On ``2bd960b``, whose scanner carries the narrower output queue, the merged
register of the aggregate lanes no longer reaches another lane's registers
on a failing path (the aggregate lanes' own crossings pass by 398.7 ps). Two
crossings fail, both from the job register of the front end into the zone
evaluation's empty-term flags of the directory scan (-13.5 ps and -9.8 ps),
the pair that earlier runs put between -7.8 ps and +88.2 ps with unrelated
changes. The thinnest passing pair is the front end into the window
splitters (+49.6 ps). The layout estimate meets the clock with 0.6 ps to
spare, again inside a lane's window splitter between the first two stages of
its crossing divider. The run took 1,628 s of processor time with a peak
memory of 16.9 GB, and 2,590,362 cells (623,750 registers).

On ``e44bcb8`` no crossing fails. The thinnest pairs are the directory
scanner's job register into a predicate lane's bucket cursor (``next_edge_q``,
+166.6 ps), the window splitter into its window queue (+214.7 ps) and the
reorder stage into the merge (+236.3 ps). The element skid buffer reaches the
predicate lane with +514.9 ps, and the front end's result ring head reaches
the write DMA's free-space registers with +495.8 ps. No aggregate lane or
interval builder reaches another lane's registers. The only crossings from one
lane into another start at a flush register of the decode lanes that synthesis
merged across lanes (+1,248.4 ps).

The table below lists every pair of units on the merged RTL whose worst
crossing in the plain report has less than 800 ps of slack, with the worst
crossing of the same pair in the routed one-lane top. A dash means that no
endpoint of the routed top has its worst path in that pair. Every other pair
has more than 800 ps in the plain report.

.. list-table:: Crossings on the merged RTL with the least slack (ps)
   :header-rows: 1

   * - Start unit
     - End unit
     - Paths
     - Plain report
     - Routed WC setup
     - Routed BC hold
   * - ``mcs_pred_lane`` (lane 4)
     - ``mcs_pred_lane`` (other lanes)
     - 4,138
     - 125.6
     - -
     - -
   * - ``mcs_front_end``
     - ``mcs_agg_lane``
     - 76
     - 179.2
     - 789.0
     - -
   * - ``mcs_dir_scan``
     - ``mcs_rd_dma``
     - 1
     - 201.1
     - -
     - 24.4
   * - ``mcs_front_end``
     - ``mcs_dir_scan``
     - 5,294
     - 202.5
     - 257.5
     - 18.3
   * - ``mcs_reorder``
     - ``mcs_merge``
     - 532
     - 235.6
     - 727.0
     - 17.1
   * - ``mcs_div_port``
     - ``mcs_div64``
     - 126
     - 269.7
     - 485.4
     - 20.7
   * - ``mcs_err_mgr``
     - ``mcs_wr_dma``
     - 649
     - 298.6
     - 267.5
     - 18.2
   * - ``mcs_front_end``
     - ``mcs_rd_dma``
     - 263
     - 370.2
     - 392.9
     - 18.9
   * - ``mcs_front_end``
     - ``mcs_wr_dma``
     - 786
     - 510.8
     - 771.1
     - 17.6
   * - ``mcs_err_mgr``
     - ``mcs_front_end``
     - 8
     - 522.5
     - -
     - 19.0
   * - ``mcs_reorder``
     - ``mcs_result_queue`` (every lane)
     - 280
     - 754.7
     - -
     - -

These crossings are safe for the reasons below, and none needs an RTL change.

* The predicate lanes each compute the same term edges from the job
  (``u_setup.edge_o``). Synthesis keeps one copy of these equal registers, in
  lane 4, and drives all eight lanes from it, so the path is an artefact of
  register merging and not of the RTL. It meets the clock even unbuffered.
  In an eight-lane layout the merged register has to reach every lane, which
  layout can repair by cloning, or synthesis can be told to keep the copies
  apart.
* The paths from ``mcs_front_end`` start at the job and configuration
  registers (``job_q``, ``sq_base_q``, ``ql_size_q``), which are written
  before a job starts and held while it runs. They are timed as single-cycle
  paths all the same, and meet in both views. The path into the zone
  evaluation of ``mcs_dir_scan`` is the worst crossing of the routed top.
* ``mcs_reorder`` to ``mcs_merge`` and ``mcs_err_mgr`` to ``mcs_wr_dma`` and
  ``mcs_front_end`` run between two shared units that the one-lane layout
  holds at full size, so the routed figures apply to the eight-lane design.
* ``mcs_div_port`` to ``mcs_div64`` starts at the port's held operands and
  is the divider's first step.
* ``mcs_reorder`` to the result queues fans out to every lane. The one-lane
  layout has a single queue, so only the plain report times the eight-lane
  fan-out, with 754.7 ps to spare.

On ``71b59de`` every failing crossing runs inside a lane slice from the read
index of the decode lane's element FIFO (``u_lane.u_elem_fifo``) through the
element skid buffer, which passes a word straight through while its spare is
empty, and the splitter's pass-through of a non-linear element, which adds the
piece sum, into the splitter's output word (``u_split.out_q``, -257.8 ps), the
evaluation stage's input register (``u_eval.a_word_q``, -244.1 ps) and the
splitter's issue index (``u_split.issue_index_q``, -155.7 ps). These 66
endpoints lie in all eight lanes. In the plain report the read index drives 99
loads unbuffered, which alone costs about 215 ps. The layout estimate, which
buffers that net, lists none of these paths among its four worst, so they have
at least 48.9 ps there. The decode lane and the splitter each met their share
of the path against the port delays of their own layouts, because the budget
of a unit port assumes a register close to it on the other side. The routed
one-lane top times the path whole, and there the worst path from the decode
lane into the predicate lane has 354.0 ps of slack at WC (to
``u_split.issue_index_q``). In the routed top of ``71b59de`` the worst
crossing has 347.5 ps at WC (``mcs_err_mgr`` into ``mcs_wr_dma``) and every
crossing has at least 10.0 ps of hold margin at BC (the dispatcher into the
decode lane).

On ``4733e49`` no crossing fails. The decode lane keeps the oldest element of
its element queue in a head register, which a push into an empty queue fills
directly, so the lane still delivers an element in the cycle after its push
and the read index drives only the refill of the head. The splitter finds the
first edge to divide by from the compare mask, as the lowest edge above the
first sample of a rising segment or the highest edge at or below it of a
falling one, instead of counting the edges below the first sample. The sum of
a whole element, in the pass-through and at the queue head, is formed on a
carry-select adder, because the plain add ripples through all 33 bits. The
worst path from the decode lane into the predicate lane now starts at the
element skid's spare valid and has 271.1 ps of slack (to
``u_split.issue_index_q``), and 281.9 ps into ``u_eval.a_word_q``. The worst
crossing of the run has 128.3 ps (``u_front_end`` into the zone evaluation of
``mcs_dir_scan``). The decode lane's copy of the job's value type is loaded
once per job, in its flush cycle. Loaded in every cycle it equalled the
aggregate lanes' copies, and in one run synthesis merged all sixteen into a
register of one decode lane, whose fan-out failed 29 endpoints of the
aggregate lanes by up to 34.6 ps.

The plain report of ``4733e49`` fails 5,321 endpoints, all inside units: 3,952
in the decode lanes (worst -237.2 ps, ``u_xor.position_q`` to
``u_xor.group_o``), 1,257 in the predicate lanes (-256.4 ps, from the read
index of the splitter's cut queue to ``u_split.out_q``) and 112 in the
aggregate lanes (-120.0 ps, the count times sum product). The layout estimate
meets the clock by 33 ps. The same flow on ``8948ed8``, before these changes,
gave 59 failing crossings (-256.6 ps) and 1,700 failing endpoints inside units
(worst -303.5 ps in the splitter). Five runs of this work moved paths
that the changes did not touch by up to 144 ps (the crossing from
``u_front_end`` into ``mcs_dir_scan`` between -7.8 and +136.5 ps) and the
failing endpoints of the decode lanes between 837 and 3,974, so single
figures of the plain report carry that much noise. ``make synth`` took 9 min
2 s with ``SYNTH_THREADS=4``.

In the routed top the hold margin of every crossing is at least 6.7 ps at BC
(``u_integrity.beat_q`` into an input FIFO macro of the decode lane), against
the 20 ps margin that the repair aims for. The repair aims at the parasitics
before detailed routing.

The plain report of the merged RTL still fails 4,304 endpoints, all inside
units: 3,783 in the decode lanes (worst -387.0, from the parse pointer
``u_parse.pointer_q`` to ``u_parse.length_left_q`` in lane 0, and -242.0 from
``u_xor.position_q`` to ``u_xor.group_o`` in lane 1), 360 in the predicate
lanes (-261.8), 125 in the aggregate lanes (-187.4), 22 in the piece spans,
8 in ``mcs_wr_dma``, 4 in ``mcs_dir_scan`` and 2 in ``mcs_agg``. The layout
estimate of the same run meets the clock by 3 ps, its worst path inside the
predicate lane's piece walk (``cut_offset_q`` to ``out_q``). On the merged
RTL no module is built apart (the release run built ``mcs_lane``,
``mcs_piece_span`` and ``mcs_crc32c`` apart), so the estimate gives no path
of the decode lane alone. It lists the four worst paths of each kind, all in
the predicate lanes between +2.9 and +22.4 ps, so the decode lane's worst
path in the estimate has at least 22.4 ps of slack. The unit layout of ``mcs_lane`` meets setup
at WC with 430.98 ps.

``make cross-unit`` on the synthesis of ``8293e35`` finds 245,384 endpoints
whose worst path crosses units and none that fails. The front end's job
register into the directory scan, which failed by 13.5 ps on ``2bd960b``, now
ends in the scanner's own job register and has 1,635.1 ps to spare. The
thinnest crossing is from a lane's element skid into its predicate lane
(84.9 ps), then the directory scan into the predicate lanes (200.0 ps).

Gate-level top test
-------------------

The top-level harness (``dv/tb/mcs_tb.sv`` and ``dv/harness``) also runs on a
synthesized netlist of ``mcs_top``. The eight-lane netlist of over a million
cells was not tried, because its build and run would take far longer, so this
test uses a one-lane configuration: ``mcs_pkg::DefaultCfg`` with ``lanes`` set to 1,
given to ``mcs_top`` as its ``Cfg`` parameter at synthesis. The harness runs
the same configuration with ``TB_LANES=1``, as it does for its one-lane tests.
The netlist keeps the name ``mcs_top`` and has no parameters, and the
testbench instantiates it without parameters when ``MCS_TB_NETLIST`` is
defined. Logic that is repeated or sized by the lane count is therefore tested
with one lane only.

``make gate-top`` runs the steps below and fails if any of them fails. Results
are written to ``$(BUILD)/gate-top``.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
   * - ``gate-top-synth``
     - exports ``rtl``, ``syn`` and ``dv`` from ``GATE_TOP_REVISION`` (``HEAD``
       unless set, the working tree if empty) and synthesizes the one-lane
       ``mcs_top`` at the slow corner with the settings of the unit layout
       flow, in which every register keeps the reset behaviour of the source
   * - ``gate-top-build``
     - builds the top-level testbench and harness around the netlist, the
       PDK's cell models and the macro models in ``rtl/models`` with the
       simulator's compiled flow (two-state, registers start at random values)
   * - ``gate-top-run``
     - runs ``basic_job`` (``GATE_TOP_TEST``) with ``SEED``, and passes when
       the test ends with at least one check and none failed
   * - ``gate-top-xstart``
     - runs the netlist in the four-state simulator from an unknown state,
       with the PDK's cell models and no timing (``dv/gate_top``), through 8
       cycles of reset and 16 after it, with every input held at zero

The reset test checks every control output at each falling clock edge from the
second edge in reset on. The payload that a valid qualifies is not checked,
because it is held in FIFO storage without reset. It stays unknown through
and after reset, which the bus protocols allow while the valid is low, and the
test prints how many samples showed it unknown.

.. list-table::
   :header-rows: 1

   * - Port
     - Checked known
     - Not checked (data)
   * - ``s_axil_rsp_o``
     - ``aw_ready``, ``w_ready``, ``b_valid``, ``b_resp``, ``ar_ready``,
       ``r_valid``, ``r_resp``
     - ``r_data``
   * - ``m_axi_req_o``
     - ``aw_valid``, ``w_valid``, ``b_ready``, ``ar_valid``, ``r_ready``
     - ``aw`` and ``ar`` (``id``, ``addr``, ``len``, ``size``, ``burst``,
       ``cache``, ``prot``), ``w`` (``data``, ``strb``, ``last``)
   * - ``irq_o``
     - ``irq_o``
     -

The figures below were measured with ``make JOBS=4 gate-top`` and
``GATE_TOP_REVISION`` set to the commit in the column heading. The run on
``990cd43`` (release 1.1) shared the machine with the test suite. The runs on
``14494a9`` and ``9833f22`` shared it with other runs, and the
load average was about 44 on 8 cores during the first.
``9833f22`` is the revision of the whole-top layout (see `Whole top`_).
``ea7d039`` holds the as-of join and was run with ``make JOBS=4 gate-top``
in an export of that commit at a load average of about 50 on 8 cores. Only
the two runs of the target were made on it.
``704fee0`` holds the last timestamp and the window splitter's window head,
and was run with ``make gate-top`` in a checkout of that commit on an otherwise
idle machine. Only the two runs of the target were made on it.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``990cd43``
     - ``14494a9``
     - ``9833f22``
     - ``ea7d039``
     - ``704fee0``
   * - one-lane netlist
     - 337,766 cells (83,333 registers), 77,305.6 um2, layout estimate met
       with 13 ps to spare
     - 411,144 cells (100,707 registers), 88,708.4 um2, layout estimate met
       with 13 ps to spare
     - 411,970 cells (100,959 registers), 88,805.6 um2, layout estimate met
       with 7 ps to spare
     - 544,010 cells (133,825 registers), 112,149.5 um2, layout estimate met
       with 95 ps to spare
     - 548,008 cells (135,659 registers), 112,821.4 um2, layout estimate
       missed by 22 ps, from the window splitter's divisor register into the
       first stage of its crossing divider
   * - ``basic_job`` on the netlist (seed 1)
     - 6,542 checks, 0 failed
     - 6,491 checks, 0 failed
     - 6,491 checks, 0 failed
     - 6,586 checks, 0 failed
     - 6,586 checks, 0 failed
   * - reset from an unknown state
     - 312 checks, 0 failed; payload unknown in 24 of 24 samples
     - 312 checks, 0 failed; payload unknown in 24 of 24 samples
     - 312 checks, 0 failed; payload unknown in 24 of 24 samples
     - 312 checks, 0 failed; payload unknown in 24 of 24 samples
     - 312 checks, 0 failed; payload unknown in 24 of 24 samples
   * - run time of ``make gate-top``
     - 2 min 19 s on 4 threads; 1 min 34 s on 8 cores on ``28ae690`` at
       release 1.0
     - 3 min 15 s on 4 threads, 2.9 GB peak memory
     - 1 min 53 s on 4 threads, 3.0 GB peak memory
     - 13 min 31 s on 4 threads under load, 3.9 GB peak memory
     - 1 min 51 s, 3.7 GB peak memory

On both revisions the other seven entries of the harness's one-lane list
(``structural_codes``, ``directory_codes``, ``interval_multi_block``,
``host_abort``, ``payload_read_error`` and ``random_jobs`` with seeds 1 and 2)
were also run by hand on the same build, outside the target, and all passed
with no failed check. On ``14494a9`` and ``9833f22`` the eight tests were
also run on the one-lane RTL build (``TB_LANES=1``) of the same commit. Every
test took the same number of cycles and made the same number of checks on the
netlist as on the RTL, and the same on both commits. ``basic_job`` makes fewer checks than on ``990cd43`` because the
RTL, the harness and the model changed between the two revisions.

The worst path of the layout estimate on ``14494a9`` runs from the read index
of the decode lane's element FIFO into the splitter's issue index
(``u_split.issue_index_q``), the crossing described in `Paths between units`_.
Without the estimate's buffering, with ideal clocks and wires by fan-out
alone, the same path misses the clock by 435.7 ps, because the read index
reaches about 250 loads through one inverter and one buffer. On ``9833f22``,
with the element head register, the worst path of the estimate stays inside
the splitter, from the read index of its upper queue to its output word
(``u_split.out_q``).

A netlist with one register input of the integrity checker's CRC inverted by
hand failed ``basic_job`` with 23 failed checks, so the harness build
simulates the netlist and not the source. A first version of the reset
testbench that also checked the payload failed 312 of 624 checks on the
thirteen payload fields of the address and write channels, so the
four-state run does start from unknown values.

Later runs of ``make gate-top`` passed ``basic_job`` (6,494 checks) and
reset from an unknown state (312 checks) on the one-lane netlists below.

.. list-table::
   :header-rows: 1

   * - Revision
     - Netlist cells
     - Slack of the estimate (ps)
   * - ``ecf25b7`` (duration patterns)
     - 570,513 (142,111 registers)
     - +89
   * - ``79f0093``
     - 565,652
     - +6
   * - ``9fc2d74``
     - 568,413
     - +70
   * - ``4764c11``
     - 573,039
     - +8
