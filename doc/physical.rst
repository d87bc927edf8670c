Mineral-CSE physical design
===========================

The engine is laid out on ASAP7 one unit at a time. The full design
synthesizes to about 900,000 cells, far more than a block that is placed and
routed whole, so each unit top (``mcs_err_mgr``, ``mcs_integrity``,
``mcs_front_end``, ``mcs_wr_dma``, ``mcs_rd_dma`` and ``mcs_lane``) is taken
from RTL to GDS on its own with the default configuration
(``mcs_pkg::DefaultCfg``). Every unit uses the same layout configuration
(``syn/pnr/config.mk``) and the project constraints (``syn/constraints.sdc``),
which are not relaxed for layout. Paths between units are not timed by this
flow (see `Limitations`_).

Flow
----

``make pnr-UNIT`` runs the steps below for one unit, and ``make pnr`` runs them
for every unit in ``PNR_UNITS``. Results are written to ``$(BUILD)/pnr/UNIT``.

.. list-table::
   :header-rows: 1

   * - Target
     - Step
   * - ``pnr-synth-UNIT``
     - exports ``rtl`` and ``syn`` from ``PNR_REVISION`` (``HEAD`` unless set,
       the working tree if empty), synthesizes the unit top at the slow corner
       and writes the reference for the equivalence check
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
       cell models through reset (``dv/gate``)
   * - ``pnr-UNIT``
     - all of the above, and fails unless every criterion below holds

A unit passes when every signal net is routed, the router reports no DRC
violation, setup and hold slack are zero or positive at both corners, the
equivalence check ends with exit code 0, and the gate-level testbench finds
every checked output known.

Constraints
-----------

The clock ``clk`` on ``clk_i`` has a period of 2,778 ps with 50 ps of
uncertainty, which applies to both setup and hold. Every input other than the
clock has a maximum delay of 833.4 ps and a minimum delay of 138.9 ps, and
every output has the same two delays. Paths from ``rst_ni`` are false paths,
because at the top level the reset reaches the units through
``mcs_rst_sync``.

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
The other units use a core utilization of 40%. Macros of the RAM wrappers
(``fakeregfile_128x64`` and ``fakeram7_256x256``) are read from the platform
with a halo of 2 um.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports (bits)
     - Die
   * - ``mcs_err_mgr``
     - 3,137
     - 84 x 84 um
   * - ``mcs_integrity``
     - 6,236
     - 168 x 168 um
   * - ``mcs_front_end``
     - 3,321
     - 92 x 92 um
   * - ``mcs_wr_dma``
     - 4,298
     - 116 x 116 um
   * - ``mcs_rd_dma``
     - 4,546
     - 40% utilization
   * - ``mcs_lane``
     - 2,708
     - 40% utilization

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
parasitics after detailed routing add a few picoseconds of skew that the
repair before routing does not see. Without the margin ``mcs_err_mgr`` missed
hold at the fast corner by 0.85 ps. The hook ``syn/pnr/post_cts.tcl`` repeats
the hold repair after clock tree synthesis with a limit of 80% new buffers.
Every register that holds its value through its own enable multiplexer needs
hold padding at the fast corner, because the clock uncertainty also applies
to hold, and ``mcs_integrity`` ran out of the stock limit (3,672 buffers)
with 2,163 endpoints still failing by up to 7.3 ps.

Results
-------

All figures below were measured on commit ``dd1e5b6`` with ``make pnr-UNIT
PNR_REVISION=dd1e5b6`` and the default ``PNR_THREADS`` of 4. The synthesized
cell count comes from ``pnr-synth-UNIT``. Routed cells and cell area come from
``pnr-signoff-UNIT`` and include buffers and hold cells but no tap, fill or
decap cells. Slack is the worst slack in picoseconds, so a worst negative
slack (WNS) of zero is reported as the positive worst slack.

.. list-table:: Size and routing
   :header-rows: 1

   * - Unit
     - Synthesized cells
     - Routed cells
     - Macros
     - Cell area (um2)
     - Unrouted nets
     - Router DRC
   * - ``mcs_err_mgr``
     - 7,617
     - 13,191
     - 0
     - 1,600.8
     - 0
     - 0
   * - ``mcs_integrity``
     - 13,316
     - 24,560
     - 0
     - 2,804.3
     - 0
     - 0
   * - ``mcs_front_end``
     - 18,469
     - 32,130
     - 0
     - 3,865.2
     - 0
     - 0
   * - ``mcs_wr_dma``
     - 17,262
     - 32,465
     - 0
     - 3,946.8
     - 0
     - 0
   * - ``mcs_rd_dma``
     - 33,287
     - not measured
     - 16
     - not measured
     - none left by the router
     - 1,364
   * - ``mcs_lane``
     - 56,182
     - not measured
     - 4
     - not measured
     - none left by the router
     - 1,114

.. list-table:: Timing after detailed routing (ps)
   :header-rows: 1

   * - Unit
     - WC setup slack / TNS
     - WC hold slack / TNS
     - BC setup slack / TNS
     - BC hold slack / TNS
   * - ``mcs_err_mgr``
     - 904.77 / 0
     - 61.12 / 0
     - 1,426.34 / 0
     - 17.37 / 0
   * - ``mcs_integrity``
     - 904.55 / 0
     - 60.48 / 0
     - 983.63 / 0
     - 14.79 / 0
   * - ``mcs_front_end``
     - 298.13 / 0
     - 40.25 / 0
     - 978.02 / 0
     - 12.56 / 0
   * - ``mcs_wr_dma``
     - 201.81 / 0
     - 48.34 / 0
     - 1,000.79 / 0
     - 18.88 / 0

.. list-table:: Checks
   :header-rows: 1

   * - Unit
     - Equivalence of the routed netlist (``pnr-eq-UNIT``)
     - Gate-level reset test (``pnr-gate-UNIT``)
     - ``pnr-UNIT``
   * - ``mcs_err_mgr``
     - equivalent
     - 240 checks, 0 failed
     - pass
   * - ``mcs_integrity``
     - equivalent
     - 72 checks, 0 failed
     - pass
   * - ``mcs_front_end``
     - equivalent
     - 288 checks, 0 failed
     - pass
   * - ``mcs_wr_dma``
     - equivalent
     - 192 checks, 0 failed
     - pass
   * - ``mcs_rd_dma``
     - equivalent
     - 192 checks, 0 failed
     - fail (router DRC)
   * - ``mcs_lane``
     - equivalent
     - 120 checks, 0 failed
     - fail (router DRC)

Every unit that was routed meets setup and hold at both corners. The worst
setup path of each of them at the slow corner starts at an input port and
carries the 833.4 ps input delay. In ``mcs_front_end`` it runs from
``qlog_drops_i`` to the register read data (``u_regs.r_data_q``), in
``mcs_wr_dma`` from ``cfg_i`` to the queue of outstanding writes, and in
``mcs_integrity`` from ``abort_i`` straight to ``beat_valid_o``, which also
carries the 833.4 ps output delay.

Read DMA and decode lane
~~~~~~~~~~~~~~~~~~~~~~~~

``mcs_rd_dma`` (16 ``fakeregfile_128x64`` macros for the reassembly buffer)
and ``mcs_lane`` (4 macros for the input FIFO) route every net but leave
router DRC violations, so ``pnr-signoff-UNIT`` stops when the final report
refuses to extract parasitics from a layout with shorts. Of the 1,364
violations of ``mcs_rd_dma``, 1,356 lie within 0.6 um of a macro pin edge, and
so do all 1,114 of ``mcs_lane``. They are metal spacing, end-of-line and short violations on M4 and M5 between
the wires that enter the macro pins and the macro's own M4 supply straps and
obstruction. The pins of ``fakeregfile_128x64`` are 0.024 um squares on M4 at
the macro edge, and the macro's M4 supply straps start 0.024 um inside it and
repeat every 0.768 um. The violations gather at the pins next to these straps
(475 signal nets in ``mcs_rd_dma``), where a wire that enters the pin has no
legal line end. A placement of the macros in rows
with 16 um channels on their pin side (tried by hand, not kept) raised the
count to 2,333 and left nets unrouted, so the placer's own macro placement is
kept.

Timing of these two units was therefore only seen at global route, in the
flow's own metrics (``logs/asap7/UNIT/base/5_1_grt.json`` of
``pnr-layout-UNIT``), worst over both corners with estimated parasitics.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup slack / TNS
     - Hold slack / TNS
   * - ``mcs_rd_dma``
     - 234.01 / 0
     - 20.00 / 0
   * - ``mcs_lane``
     - 371.00 / 0
     - 20.00 / 0

Limitations
-----------

The following checks were not run, or not run in full.

* The units of the commit path, the scanner, the dispatcher, the predicate
  lanes, the divider and the aggregator were not laid out. ``make pnr`` covers
  only the six units above.
* ``mcs_rd_dma`` and ``mcs_lane`` do not pass, because of the macro pin DRC
  violations described above. Their timing after detailed routing was not
  measured.
* ``mcs_lane`` synthesizes to 56,182 cells, which is more than the 40,000
  cells up to which a block is normally laid out whole. It was laid out whole
  because it is a single unit with no smaller top.
* Paths between units are not timed. Each unit sees its neighbours only
  through the port delays of the SDC, so the sum of the delays on the two
  sides of a port is not checked against the period.
* Reset recovery and removal are not checked, because ``rst_ni`` is a false
  path at the unit ports.
* The gate-level testbenches run the synthesized netlist, not the routed one,
  without delays or timing checks. They hold every input at a known idle
  value and check only the valid, ready and other control outputs, in reset
  from the second clock edge and for 16 cycles after it. No top-level test was
  run on a synthesized netlist.
* The equivalence check lets the registers of the netlist power up in any
  state that the RTL can also reach, and treats unknown values in the RTL as
  free. Reset values are therefore covered by the gate-level test alone.
* No DRC or LVS other than the router's own checks was run on the GDS.

Whole-design synthesis
----------------------

``make synth`` synthesizes the whole design at the slow corner with the
project constraints. Its layout estimate buffers high-fanout nets as layout
will, and is the figure used. The plain path report of the same run leaves
those nets unbuffered and shows large negative slack, chiefly on the read
reassembly's slot table, which layout must buffer.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - cells
     - 920,760
   * - area
     - 157,828 um2
   * - worst setup slack of the layout estimate
     - +0.9 ps (predicate lane, ``c_elem_q`` to ``d_last_time_q``, a 64-bit add)
   * - next paths
     - +6.0 ps (aggregate lane), +9.5 ps and +9.6 ps (predicate lane)

The margin is below 10 ps, so a change elsewhere can bring paths back.
