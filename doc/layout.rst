Layout
======

We lay out single units of the large build with the stock OpenROAD flow
scripts on the ASAP7 platform. A unit is laid out alone, inside its synthesis
wrapper, from the netlist of synthesis and with the constraints of synthesis
(see "Synthesis", section "Constraints"). The whole block has not been laid
out yet.

Targets
-------

A layout meets its targets when all of the following hold:

* the clock of 1,667 ps (600 MHz) with no negative setup or hold slack at the
  slow corner (WC: SS, 0.63 V, 100 C) and at the fast corner (BC: FF,
  0.77 V), after extraction of the routed wires
* every signal net routed
* no violation left by the detailed router

The clock is never relaxed to meet them. A path that misses is mended in the
RTL.

Flow
----

``make pnr UNIT=rvt`` lays out ``fg_rvt``, and ``UNIT=csr`` and ``UNIT=dma``
the other units set up so far. The target runs in two steps:

#. Synthesis of the unit as ``make synth`` runs it, except that the
   simulation models of the register files are left out of the file list. The
   macro instances of the RAM wrapper therefore stay cells of the macros'
   Liberty files, and the target fails if the netlist defines one of them.
#. The flow from floorplan to the final report, with the netlist given as
   ``SYNTH_NETLIST_FILES``, so that the flow's own synthesis step only copies
   it.

Everything goes to ``build/pnr/<unit>``, with the flow's ``logs``,
``reports`` and ``results`` below it. At the end the target prints the summary
of ``syn/pnr/report.py`` and fails if the flow stopped or a target was missed.
``make pnr-report UNIT=rvt`` prints the summary again. The flow runs on four
threads (``PNR_CORES``), and only one layout should run at a time on a shared
machine.

The report reads the router's violation count from the metrics of the routing
step, the cell count and cell area from the metrics of the final report, and
the slack at each corner and the count of unrouted nets from
``6_corners.rpt``, which a hook of the final report writes. A missing file,
key or line and any line it cannot parse make it fail.

Settings
--------

``syn/pnr/config.mk`` holds the settings of every unit and selects the unit
by ``UNIT``.

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``CORNERS``, ``CORNER``
     - ``WC BC``, ``WC``
     - setup and hold are checked at both corners, and the slow one drives
       the repairs
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - the platform's NLDM files and ``ADDITIONAL_LIBS``
     - the macros are timed at both corners
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeregfile_32x46``, ``_64x64`` and ``_128x64`` of the platform
     - the register files of the RAM wrapper
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the register files have no layout of their own
   * - ``MACRO_PLACE_HALO``
     - 2 um by 2 um
     - the platform's 10 um would take more room than the register files
   * - ``CORE_UTILIZATION``
     - 50% (30% for ``fg_dma``)
     - room for port buffers, the reset tree and hold buffers
   * - ``PLACE_DENSITY_LB_ADDON``
     - 0.20
     - spreads cells for routing
   * - ``SKIP_CTS_REPAIR_TIMING``
     - 1
     - timing is repaired after global routing, once the port budget follows
       the clock tree
   * - ``FG_RESET_TIMED``
     - 1
     - the reset is timed like any input, except in the floorplan step

The wrapper of ``fg_dma`` has 8,111 ports, which do not fit the perimeter of
a die at 50% utilization. Its pins take every track
(``PLACE_PINS_ARGS``), and its core is sized at 30%.

Hooks
-----

The flow rewrites the constraints in its own form at its first step, and every
later step reads that copy. Four hooks in ``syn/pnr`` therefore adjust the
constraints and the macros at the steps where it matters.

* Reset (``PRE_FLOORPLAN_TCL``, ``POST_FLOORPLAN_TCL``). Before placement the
  reset net has no buffer tree and a fan-out of thousands. An ideal net does
  not survive the rewritten constraints, so the floorplan step sets a false
  path from ``rst_ni`` and removes it before it writes the constraints for
  placement. Only the data paths are timed in the floorplan's repair, and from
  placement on the reset is timed in full.
* Port budget (``POST_CTS_TCL``). The port delays of the constraints count
  from the clock edge at the neighbour's registers. After clock tree
  synthesis the hook takes the register whose clock arrives closest to the
  mean of the tree and reads the constraints again, with every port delay on
  ``clk`` referred to that register's clock pin (``-reference_pin``). The
  budget then follows the tree at each corner. A single source latency on
  ``clk_io`` does not, because a hold check takes the late value for the
  capturing clock. At the fast corner every output was then checked against
  the slow corner's tree, and ``fg_csr`` missed hold by 20.9 ps there.
* Macros (``POST_MACRO_PLACE_TCL``). Every signal pin of a register file lies
  on its left edge, one on each M4 track. The hook places the macros in rows,
  unturned, so that each channel of 6 um between them holds one edge of pins.
  It gave ``fg_dma`` fewer router violations than the flow's macro placer, but
  does not clear them (see below).
* Final checks (``POST_FINAL_REPORT_TCL``). Writes the worst setup and hold
  slack of each corner and the count of signal nets without wires to
  ``6_corners.rpt``.

Results
-------

Each unit at the large build, 1,667 ps, from ``make pnr UNIT=<unit>``. Cells
and area count every standard cell except fill cells, so they include tap
cells, port buffers, the reset and clock trees and hold buffers. The run time
is that of the flow on four threads of a shared machine, without synthesis.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_rvt``
     - 3,479
     - 412
     - +160.1
     - +65.1
     - +646.8
     - +29.6
     - 0 of 3,999
     - 0
     - 71
   * - ``fg_csr``
     - 30,122
     - 3,927
     - +95.9
     - +54.5
     - +437.5
     - +27.8
     - 0 of 30,307
     - 0
     - 117

Both units meet every target. Synthesis counted 2,390 cells for ``fg_rvt``
and 24,487 for ``fg_csr``. The rest are tap cells, the buffers that the flow
puts on every port, the reset and clock trees and the buffers of the timing
repair.

``fg_dma`` (13,225 cells and 8 register files after synthesis) misses. The
routing step's own check finds every net routed, but the router leaves
violations on M4 at the pin edge of one register file, where it reports more
nets than tracks and pins hemmed in by the macro's supply rails. Extraction then refuses the layout's shorts, so the
final report and its timing are missing and ``make pnr UNIT=dma`` fails. The
three placements tried gave these counts:

.. list-table::
   :header-rows: 1

   * - macro placement
     - router violations
     - where
   * - the flow's macro placer
     - 428
     - one pin edge, 2.6 um from the next macro
   * - pairs back to back, pin edges facing channels of 10 um
     - 1,157
     - channels with two pin edges
   * - rows, one pin edge in each channel of 6 um (kept)
     - 377
     - 369 at the pin edge of one ``fg_ram_1r1w`` tile of the record buffer

After global routing the estimate of the kept run showed +83 ps of setup and
+34 ps of hold slack over both corners, with 23,476 cells and
2,596 um2 of cell area. The flow took 129 s. A placement that spreads the
record buffer's tiles, or a wider channel in front of each pin edge, is the
next step.

Equivalence
-----------

``make pnr-equiv UNIT=rvt`` proves the routed netlist of ``fg_rvt`` equal to
its RTL in two steps. The RTL is proved against the synthesized netlist with
the inner stages of synthesis as hints and free registers, and the
synthesized netlist against the routed one register by register. Both proofs
pass. The other units have not been checked.

Not run
-------

* The other eight units and the whole large build.
* The equivalence check of ``fg_csr`` and ``fg_dma``.
* Sign-off timing of ``fg_dma``, which has no final report.
* DRC and LVS of the merged GDS in KLayout, IR drop and a comparison of
  several placement seeds.
