Layout
======

We lay out the units of the large build one by one with the stock OpenROAD
flow scripts on the ASAP7 platform. A unit is laid out alone, inside its
synthesis wrapper, from the netlist of synthesis and with the constraints of
synthesis (see "Synthesis", section "Constraints"). Ten units, ``fg_polar``
among them, are laid out whole. The Jacobi unit (218,446 cells), the
spectrum unit (407,201 cells) and the coupling correction (304,928 cells)
are past 40,000 cells by far and are laid out at a reduced size, with six
elements in place of 16 (see "Reduced units"). One rotation unit of the
Jacobi unit, one W column of the spectrum unit and one output channel of the
coupling correction are laid out at 16 elements as well (see "Partial
units"). The whole block has not been laid out.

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

``make pnr`` lays out every unit and proves each routed netlist equal to its
RTL (see "Equivalence"). ``make pnr UNIT="cov rank"`` does the same for the
units named. Each unit writes its outcome to ``build/pnr/<unit>.outcome``, so
several calls on different units can run side by side, and the call prints the
outcomes of its units and fails if one of them failed. ``make pnr-unit
UNIT=rvt`` lays out one unit without the proofs. A layout runs in two steps:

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
``make pnr-report UNIT=rvt`` prints the summary again. The flow runs on
``PNR_CORES`` threads (four by default).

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
     - 50% (30% for ``fg_dma``, 40% for ``fg_dwell``)
     - room for port buffers, the reset tree and hold buffers
   * - ``PLACE_PINS_ARGS``
     - every track, for ``fg_dma``, ``fg_dwell``, ``fg_ingest``, ``fg_rank``,
       ``fg_steer`` and ``fg_jacobi_rot16``
     - their wrappers have 4,375 to 10,070 ports, more than every second track
       of the die's edge holds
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

The wrapper of ``fg_dma`` has 10,070 ports with the covariance export, which
do not fit the perimeter of a die at 50% utilization even on every track, so
its core is sized at 30%.
The dwell sequencer's 7,367 ports almost fill every track at 50%, so its core
is sized at 40%.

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
  on its left edge, one on each M4 track, and a supply rail of the macro runs
  24 nm behind the pins. The hook places the macros in rows, unturned, so
  that each channel of 6 um between them holds one edge of pins, and moves
  each left edge right, by at most 47 nm, onto a track of M5. Where an M5
  track ran just inside the edge, the router put its vias on the pins and
  their M4 enclosure came within 17 nm of the rail (24 nm is the minimum). On
  a track, a via on a pin stays 25 nm from the rail. This cleared the 377
  router violations that ``fg_dma`` had with rows alone, 369 of them at one
  tile whose edge lay 8 nm off a track.
* Final checks (``POST_FINAL_REPORT_TCL``). Writes the worst setup and hold
  slack of each corner and the count of signal nets without wires to
  ``6_corners.rpt``.

Results
-------

Each unit at the large build, 1,667 ps, from ``make pnr`` (the reduced units
at six elements). Cells and area count every standard cell except fill cells,
so they include tap cells, port buffers, the reset and clock trees and hold
buffers. Macro area is not included. The run time is that of the flow on two
threads of a shared machine, without synthesis and the proofs. Slacks are in
ps. All rows come from one run of ``make pnr`` on four unit lists side by
side, on the same commit as the release run of ``make ci``.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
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
     - 193
   * - ``fg_csr``
     - 30,122
     - 3,926
     - +95.9
     - +54.5
     - +437.5
     - +27.8
     - 0 of 30,307
     - 0
     - 178
   * - ``fg_dma``
     - 23,178
     - 2,583
     - +106.3
     - +52.2
     - +425.9
     - +29.1
     - 0 of 25,223
     - 0
     - 385
   * - ``fg_ingest``
     - 35,611
     - 4,914
     - +81.6
     - +45.4
     - +649.3
     - +20.6
     - 0 of 39,250
     - 0
     - 371
   * - ``fg_dwell``
     - 29,869
     - 3,715
     - +74.4
     - +53.4
     - +394.1
     - +24.4
     - 0 of 30,962
     - 0
     - 464
   * - ``fg_valley``
     - 48,826
     - 6,875
     - +147.4
     - +54.1
     - +774.4
     - +22.4
     - 0 of 48,640
     - 0
     - 570
   * - ``fg_cov``
     - 124,941
     - 16,445
     - +95.5
     - +31.9
     - +679.5
     - +24.2
     - 0 of 128,121
     - 0
     - 1291
   * - ``fg_rank``
     - 102,607
     - 13,432
     - +89.4
     - +47.0
     - +610.1
     - +16.4
     - 0 of 104,610
     - 0
     - 1158
   * - ``fg_steer``
     - 77,091
     - 11,308
     - +109.8
     - +36.0
     - +631.7
     - +15.5
     - 0 of 86,464
     - 0
     - 336
   * - ``fg_jacobi_n6``
     - 73,053
     - 10,249
     - +108.8
     - +54.4
     - +747.4
     - +23.1
     - 0 of 79,030
     - 0
     - 378
   * - ``fg_spec_n6``
     - 80,754
     - 11,756
     - +91.3
     - +25.6
     - +621.5
     - +17.4
     - 0 of 90,544
     - 0
     - 886
   * - ``fg_jacobi_rot16``
     - 39,529
     - 5,351
     - +126.4
     - +29.1
     - +877.1
     - +21.6
     - 0 of 42,970
     - 0
     - 499
   * - ``fg_spec_wcol16``
     - 36,687
     - 5,372
     - +105.1
     - +27.9
     - +876.4
     - +19.3
     - 0 of 43,177
     - 0
     - 172

Every unit meets every layout target: every net routed, no router violation,
and positive setup and hold slack at both corners. The netlist timing of
synthesis read short in every unit but ``fg_rvt`` (see "Synthesis"), and
the repair after global routing closed all of it without an RTL change. In the
first layouts of the units the latest setup paths at the slow corner were
those that synthesis named: the first multiplier stage of a MAC behind its
operand select in ``fg_cov``, the phase-lookup multiplier in ``fg_steer``, a
rotator's gain stage into its partial sums in the Jacobi unit, and the
determinant stage's valid into the shared multiplier's operand select in the
spectrum unit. The closest hold path of ``fg_cov`` ran from a register file of
its overrun queue to an overrun record output.

The register files of ``fg_dma`` (eight), ``fg_cov`` (six) and ``fg_rank``
(six) are placed by the macro hook and route without a violation at their pin
edges.

Units laid out again
--------------------

The table above is the release run. Since then the record writer, the
register block, the valley search, the covariance unit, the spectrum unit and
its partial units, and the rotation unit's wrapper have changed, and the
polarization unit is new. Each of these was laid out again with
``make pnr UNIT=...`` on its RTL as it now stands, and the README's table
gives their figures. Every one routed every net with no router violation and
positive slack at both corners. Every routed netlist was proved equal to its
RTL except the record writer's, whose proof of the RTL against the
synthesized netlist gave no answer before the covariance export (see
"Equivalence").

The covariance export changed three of these units again. ``fg_cov`` gained a
registered tap on its normalization stream and the export port, and
``fg_csr`` gained the export base and stride registers, an eighth counter and
a descriptor bit. ``fg_dma`` gained the export as a second bulk source, with
an export buffer of two register files behind the RAM wrapper, a slot-address
module shared with the dump, registered copies of the ring registers for the
export's slot check, a registered address select into the write engine, and a
synchronous reset of the per-slot notes. We laid the three out again with
``make pnr UNIT=cov``, ``make pnr UNIT=csr`` and ``make pnr UNIT=dma``, one
after the other, on three threads (``PNR_CORES=3``), and all three meet every
layout target. The table gives their figures in the columns of the release
table, and these replace the release rows for the RTL as it now stands.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_csr``
     - 30,668
     - 4,006
     - +94.7
     - +57.7
     - +430.1
     - +30.6
     - 0 of 30,851
     - 0
     - 126
   * - ``fg_cov``
     - 123,655
     - 16,259
     - +109.4
     - +48.2
     - +529.1
     - +18.6
     - 0 of 126,946
     - 0
     - 458
   * - ``fg_dma``
     - 35,142
     - 3,912
     - +73.0
     - +33.0
     - +371.8
     - +31.4
     - 0 of 38,008
     - 0
     - 373

The synthesis step of these layouts counts 24,875 cells (3,589 um2) for
``fg_csr`` and 106,870 cells (15,703 um2, macros included) for ``fg_cov``.
The latest setup path of ``fg_csr`` at the slow corner runs from the input
``stat_overrun_event_i`` into the top bit of the overrun counter, and that of
``fg_cov`` from a partial-product register of MAC 32 into its product
register. The closest hold path of ``fg_cov`` now runs from the context
register into the write pins of an overrun-queue register file, at the fast
corner. Both routed netlists were proved equal to their RTL in both steps.
The proof of the RTL against synthesis took 111 s for ``fg_csr`` and 52 s for
``fg_cov``, and the proof of synthesis against layout took 2 s and 7 s.

The synthesis step of the layout of ``fg_dma`` counts 20,693 cells
(5,673 um2, with the ten register files). Its estimate meets the clock with
30 ps to spare on the path from ``cfg_ring_tail_i`` through the dump's slot
check, and its netlist timing with 12.0 ps. The layout's latest setup path at
the slow corner runs from the completion input ``overrun_b_valid_i`` through
the commit bypass into bit 31 of the commit pointer (+73.0 ps). The export's
slot check, which starts at its registered copy of ``RING_TAIL``, follows
with +102.7 ps, and the latest path from ``cfg_ring_tail_i`` runs through the
dump's slot check into its ready register with +136.7 ps. Both closest hold
paths end in the export, one from ``cfg_ring_tail_i`` into its registered
copy at the slow corner and one from its beat count into the write address of
the export buffer at the fast corner. The routed netlist of ``fg_dma`` was
proved equal to its RTL in both steps (see "Equivalence").

Track mode
~~~~~~~~~~

Track mode changed four units. ``fg_valley`` gained the seed table
(``fg_valley_seeds``) and the track pass, ``fg_dma`` the record's last beat
with the seed sequence number, ``fg_csr`` the track bit of ``DESC_MODE``, and
``fg_dwell`` the check that refuses a push with both track and dump. The new
beat takes the record buffer of the large build from 384 to 416 words, which
the RAM wrapper builds from eight ``fakeregfile_128x64`` in place of six, so
``fg_dma`` now has twelve register files. We laid the four out again with
``make pnr UNIT=valley``, ``make pnr UNIT=dma``, ``make pnr UNIT=csr`` and
``make pnr UNIT=dwell``, one after the other, on two threads
(``PNR_CORES=2``), with the settings above unchanged. All four meet every
layout target. The table gives their figures in the columns of the release
table, and these replace the earlier rows for the RTL as it now stands.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_valley``
     - 53,708
     - 7,619
     - +107.1
     - +47.7
     - +735.3
     - +20.7
     - 0 of 53,507
     - 0
     - 379
   * - ``fg_dma``
     - 36,241
     - 4,009
     - +77.0
     - +33.6
     - +387.7
     - +29.7
     - 0 of 38,584
     - 0
     - 518
   * - ``fg_csr``
     - 30,782
     - 4,014
     - +120.9
     - +54.9
     - +419.3
     - +26.7
     - 0 of 30,945
     - 0
     - 226
   * - ``fg_dwell``
     - 30,553
     - 3,781
     - +71.5
     - +55.5
     - +399.8
     - +26.4
     - 0 of 31,674
     - 0
     - 155

The synthesis steps of these layouts count 46,582 cells (7,069 um2) for
``fg_valley``, 21,213 cells (6,290 um2, with the twelve register files) for
``fg_dma``, 24,988 cells (3,597 um2) for ``fg_csr`` and 24,609 cells
(3,398 um2) for ``fg_dwell``, whose registers stay paired to the RTL (see
"Equivalence"). By the estimate they meet the clock with 0, 8, 1 and 5 ps to
spare, and the netlist timing reads -71.7, -55.4, -171.7 and -88.8 ps. The
layout of ``fg_dma`` also writes the hints of its split proof, so its
synthesis step differs a little from ``make synth-dma`` (see "Synthesis").

The die of ``fg_dma`` is still set by its ports at 30% utilization, 150 um on
a side, and the macro hook places the twelve register files in two rows of
nine and three. The first iteration of the detailed router left 3,861
violations, and none were left at the end of routing. Of the 1,130 in the
router's report after its fifth iteration, 1,123 lay at the pin edges of the
register files.

The latest setup paths at the slow corner and the closest hold paths are
listed below. The setup path of ``fg_valley`` is the insertion into the pool
that the netlist timing of synthesis named, and that of ``fg_dwell`` the late
check of the queue against the earliest start time that its estimate named.
The hold paths of ``fg_dma`` are those of the export layout.

.. list-table::
   :header-rows: 1

   * - unit
     - check
     - from
     - to
     - slack (ps)
   * - ``fg_valley``
     - setup WC
     - ``u_scan.valley_el_q[2]``
     - ``u_scan.u_pool.key_q[1040]``
     - +107.1
   * - ``fg_valley``
     - hold WC, BC
     - ``u_scan.diff_cand_q[54]``
     - ``u_scan.near_cand_q[54]``
     - +47.7, +20.7
   * - ``fg_dma``
     - setup WC
     - input ``cov_export_ahead_seq_i[0]``
     - ``u_export.check_q``
     - +77.0
   * - ``fg_dma``
     - hold WC
     - input ``cfg_ring_tail_i[26]``
     - ``u_export.tail_q[26]``
     - +33.6
   * - ``fg_dma``
     - hold BC
     - ``u_export.write_beat_q[4]``
     - ``u_export.ram_wr_addr_q[4]``
     - +29.7
   * - ``fg_csr``
     - setup WC
     - a copy of ``u_sets.working_q[331]``
     - ``u_sets.el_span_q[68]``
     - +120.9
   * - ``fg_csr``
     - hold WC
     - input ``stat_bus_resp_i[0]``
     - ``bus_err_resp_q[0]``
     - +54.9
   * - ``fg_csr``
     - hold BC
     - ``u_sets.full_circle_q[0]``
     - ``u_sets.pending_q[127]``
     - +26.7
   * - ``fg_dwell``
     - setup WC
     - ``earliest_q[1]``
     - ``late_q[1]``
     - +71.5
   * - ``fg_dwell``
     - hold WC
     - input ``cfg_active_set_i[765]``
     - ``closing_q[547]``
     - +55.5
   * - ``fg_dwell``
     - hold BC
     - ``mark_q[5]``
     - ``mark_q[10]``
     - +26.4

At the fast corner the latest setup paths run from an input to an output, or
from an input into a valid register, with 387.7 to 735.3 ps to spare.

All four routed netlists were proved equal to their RTL in every step. The
proof of the RTL against synthesis took 50 s for ``fg_valley`` and 213 s for
``fg_csr``, and the split proof of ``fg_dma`` took 25 s, 4 s and 4 s (see
"Equivalence"). The proofs of synthesis against layout took 8 s, 3 s and 4 s.

The proof of ``fg_dwell``'s RTL against its synthesized netlist first gave no
answer (exit 2) in two runs. Its budget of 900 s ran out at 829 s with no
relation found between the registers and no run found on which the two
designs part. Although every register is kept paired to the RTL, synthesis
merged bit 3 of ``mark_q`` and bit 0 of ``closed_valid_q`` with other
registers, held bit 2 of ``resp_q`` constant and copied bit 8 of ``mark_q``,
and the checker suspected that this bit holds the complement of
``span_add_q``. A second run that took registers left unset by the reset as
chosen after reset ended the same way at 837 s. ``fg_dwell`` is now also
synthesized with the hints for the proof (``PNR_COPY_HINTS``), and its first
proof is split at the netlist without register copies like that of
``fg_dma``. The three proofs then took 16 s, 4 s and 4 s, with the same
synthesized netlist (24,609 cells) and the same layout figures as above.

Latest RTL
~~~~~~~~~~

The export and track mode each added a bit to the shared descriptor type,
which ``fg_cov``, ``fg_rank``, ``fg_steer``, ``fg_polar`` and the Jacobi and
spectrum units carry in their dwell context without reading it. Since the
track-mode layouts, the dump and the export of ``fg_dma`` also share their
burst addresses through the slot-address module, ``fg_csr`` forms the
``DESC_MODE`` word once, and the seed copy of ``fg_valley`` is reset. We laid
every layout unit out again on the RTL as it now stands with ``make pnr
UNIT=...``, two at a time on two threads each (``PNR_CORES=2``, three for
``fg_dma``), with the settings above unchanged. All 14 meet every layout
target, and every routed netlist was proved equal to its RTL in every step.
``fg_rvt``, ``fg_dwell``, ``jacobi_rot16`` and ``spec_wcol16`` gave the same
figures as their earlier runs. The table gives the other ten, and replaces
their earlier rows.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_dma``
     - 36,360
     - 4,025
     - +74.9
     - +29.0
     - +367.0
     - +30.9
     - 0 of 38,703
     - 0
     - 175
   * - ``fg_csr``
     - 30,782
     - 4,014
     - +120.9
     - +54.9
     - +419.3
     - +26.7
     - 0 of 30,945
     - 0
     - 93
   * - ``fg_ingest``
     - 35,747
     - 4,934
     - +104.0
     - +43.5
     - +650.8
     - +19.5
     - 0 of 39,453
     - 0
     - 187
   * - ``fg_valley``
     - 54,823
     - 7,640
     - +194.3
     - +49.4
     - +732.9
     - +22.4
     - 0 of 54,617
     - 0
     - 271
   * - ``fg_cov``
     - 122,213
     - 16,232
     - +116.3
     - +50.6
     - +545.7
     - +12.1
     - 0 of 125,224
     - 0
     - 289
   * - ``fg_rank``
     - 106,323
     - 13,676
     - +146.7
     - +40.8
     - +640.7
     - +25.4
     - 0 of 108,278
     - 0
     - 247
   * - ``fg_steer``
     - 78,038
     - 11,327
     - +91.0
     - +40.0
     - +635.3
     - +18.9
     - 0 of 87,438
     - 0
     - 206
   * - ``fg_polar``
     - 117,017
     - 17,520
     - +95.3
     - +31.4
     - +630.2
     - +17.3
     - 0 of 130,178
     - 0
     - 282
   * - ``fg_jacobi_n6``
     - 73,106
     - 10,235
     - +87.3
     - +49.3
     - +730.3
     - +21.7
     - 0 of 79,120
     - 0
     - 264
   * - ``fg_spec_n6``
     - 81,103
     - 11,796
     - +94.1
     - +30.0
     - +632.3
     - +17.5
     - 0 of 90,550
     - 0
     - 328

The synthesis steps of these layouts count 21,213 cells (6,290 um2, with the
twelve register files) for ``fg_dma``, 24,988 (3,597 um2) for ``fg_csr``,
30,823 (4,571 um2) for ``fg_ingest``,
46,999 (7,071 um2) for ``fg_valley``, 106,497 (15,689 um2) for ``fg_cov``,
85,912 (12,803 um2) for ``fg_rank``, 72,277 (10,953 um2) for ``fg_steer``,
108,363 (16,909 um2) for ``fg_polar``, 66,421 (9,760 um2) for
``fg_jacobi_n6`` and 74,705 (11,338 um2) for ``fg_spec_n6``. By the estimate
each meets the clock, with 0 to 33 ps to spare. The synthesis steps of
``fg_dma`` and ``fg_csr`` count the same cells as on their track-mode RTL,
and the layout of ``fg_csr`` gives the same figures. The closest hold path is now that of ``fg_cov`` at the
fast corner (+12.1 ps).

Re-centre pass
~~~~~~~~~~~~~~

The re-centre pass is built in two units. ``fg_valley`` gained the pass itself,
with the inner-edge minima of the fine windows in the scan, and its planner,
merge and record moved out into ``fg_valley_plan``, ``fg_valley_merge`` and
``fg_valley_record``, next to the new running minimum ``fg_valley_min``.
``fg_csr`` gained the ``RECENTRE[p]`` register of each grid profile in the
configuration sets and the re-centre rule in the profile check, and its
synthesis wrapper now passes the large build's reset sizes (63 x 7). The
synthesis step of a layout reads every file of the unit's folder except the
checker, so the new modules needed no change of the file list. We laid the
two out again with ``make pnr UNIT=valley`` and ``make pnr UNIT=csr``, one
after the other, on four threads (``PNR_CORES=4``) of a loaded machine, with
the settings above unchanged. Both meet every layout target.

The pass also adds its two 7-bit window sizes (``recentre_along`` and
``recentre_across``) to the grid profile ``grid_t``, which the dwell context
``ctx_t`` carries. Every unit that registers the context therefore changed a
little. Besides ``fg_dwell``, ``fg_csr`` and ``fg_valley`` these are
``fg_cov``, ``fg_rank`` and the Jacobi unit, which we laid out again with
``make pnr UNIT=cov``, ``make pnr UNIT=rank`` and ``make pnr UNIT=jacobi_n6``,
one after the other, on four threads (``PNR_CORES=4``, ``SYNTH_THREADS=4``)
of a loaded machine. All three meet every layout target as well. The rows of
the table replace the earlier ones for the RTL as it now stands.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_valley``
     - 58,061
     - 8,198
     - +150.6
     - +46.8
     - +714.1
     - +17.9
     - 0 of 57,904
     - 0
     - 182
   * - ``fg_csr``
     - 33,920
     - 4,468
     - +125.6
     - +56.1
     - +410.4
     - +28.4
     - 0 of 34,409
     - 0
     - 127
   * - ``fg_cov``
     - 123,144
     - 16,296
     - +112.8
     - +49.4
     - +534.4
     - +16.0
     - 0 of 126,376
     - 0
     - 475
   * - ``fg_rank``
     - 106,016
     - 13,615
     - +104.9
     - +56.1
     - +611.9
     - +15.9
     - 0 of 108,048
     - 0
     - 298
   * - ``fg_jacobi_n6``
     - 74,259
     - 10,333
     - +109.9
     - +49.1
     - +733.0
     - +19.2
     - 0 of 79,948
     - 0
     - 170

The synthesis steps of the first two layouts count 50,539 cells (7,629 um2) for
``fg_valley`` and 27,989 cells (4,039 um2) for ``fg_csr``, 3,540 and 3,001
more than on the RTL before the pass. By the estimate they meet the clock
with 1 and 0 ps to spare, and the netlist timing reads -102.3 and -266.9 ps.
Both netlist paths run through nets of high fan-out that synthesis leaves to
layout to buffer. In ``fg_valley`` the path runs from the valley's elevation
register through the compare chain of the pool into a key register, and in
``fg_csr`` from ``cfg_apply_i`` into the armed flag of the pending set, whose
last net reaches 121 register pins.

The synthesis steps of the other three layouts count 107,448 cells
(15,754 um2, with its six register files) for ``fg_cov``, 85,613 cells
(12,792 um2, with six) for ``fg_rank`` and 67,576 cells (9,864 um2) for
``fg_jacobi_n6``. That is 951 more, 299 fewer and 1,155 more than on the RTL
before the pass. By the estimate they meet the clock with 2, 10 and 9 ps to
spare, and the netlist timing reads -180.8, -157.0 and -153.8 ps. The
netlist paths of ``fg_cov`` and ``fg_rank`` end in the partial products of
MAC 1 behind its phase register and of a fold stage, and that of the Jacobi
unit runs from a vectoring unit's turn count into a rotator stage.

The latest setup paths and the closest hold paths at each corner are listed
below. The setup path of ``fg_valley`` at the slow corner is still the
insertion into the pool, and its hold path now starts and ends in
``fg_valley_merge``. At the fast corner the latest setup paths run from an
input into a register or to an output. The setup paths of ``fg_cov``,
``fg_rank`` and the Jacobi unit at the slow corner end in partial-product
registers again. At the fast corner the closest hold paths of ``fg_cov`` and
``fg_rank`` run from the context register into the write data of an
overrun-queue register file.

.. list-table::
   :header-rows: 1

   * - unit
     - check
     - from
     - to
     - slack (ps)
   * - ``fg_valley``
     - setup WC
     - ``u_scan.valley_el_q[1]``
     - ``u_scan.u_pool.key_q[1484]``
     - +150.6
   * - ``fg_valley``
     - setup BC
     - input ``sub_start_i``
     - ``u_scan.u_coarse_list.valid_q[1]``
     - +714.1
   * - ``fg_valley``
     - hold WC, BC
     - ``u_merge.diff_cand_q[53]``
     - ``u_merge.near_cand_q[53]``
     - +46.8, +17.9
   * - ``fg_csr``
     - setup WC
     - input ``stat_overrun_event_i``
     - ``count_q[95]``, the top bit of the overrun counter
     - +125.6
   * - ``fg_csr``
     - setup BC
     - input ``rst_ni``
     - output ``axil_arready_o``
     - +410.4
   * - ``fg_csr``
     - hold WC
     - input ``push_resp_seq_i[18]``
     - ``push_seq_q[18]``
     - +56.1
   * - ``fg_csr``
     - hold BC
     - a copy of ``wr_data_q[1]``
     - ``arm_q``
     - +28.4
   * - ``fg_cov``
     - setup WC
     - ``phase_q[0]``
     - ``g_mac[5].part_hi_q[25]``
     - +112.8
   * - ``fg_cov``
     - setup BC
     - input ``mat_ready_i``
     - output ``export_take_o``
     - +534.4
   * - ``fg_cov``
     - hold WC
     - ``g_mac[17].part_lo_q[0]``
     - ``g_mac[17].prod_q[0]``
     - +49.4
   * - ``fg_cov``
     - hold BC
     - ``ctx_q[105]``
     - ``wdata_in[27]`` of an overrun-queue register file
     - +16.0
   * - ``fg_rank``
     - setup WC
     - ``product_part_q[0]``
     - ``g_fold[3].part_hi_q[31]``
     - +104.9
   * - ``fg_rank``
     - setup BC
     - input ``eigen_rd_data_i[349]``
     - ``scaled_q[358]``
     - +611.9
   * - ``fg_rank``
     - hold WC
     - ``u_recip.diag_lo_q[5]``
     - ``u_recip.diag_q[5]``
     - +56.1
   * - ``fg_rank``
     - hold BC
     - ``ctx_q[68]``
     - ``wdata_in[25]`` of an overrun-queue register file
     - +15.9
   * - ``fg_jacobi_n6``
     - setup WC
     - ``g_unit[2].u_unit.u_rot.y_q[28][21]``
     - ``g_unit[2].u_unit.u_rot.pp_hh_q[1][30]``
     - +109.9
   * - ``fg_jacobi_n6``
     - setup BC
     - input ``mat_row_i[2]``
     - ``g_unit[2].u_unit.a_q[284]``
     - +733.0
   * - ``fg_jacobi_n6``
     - hold WC
     - ``g_unit[0].u_unit.u_rot.comp_tag_q[0][2]``
     - ``g_unit[0].u_unit.u_rot.comp_tag_q[1][2]``
     - +49.1
   * - ``fg_jacobi_n6``
     - hold BC
     - ``g_unit[0].u_unit.u_rot.tag_q[19][4]``
     - ``g_unit[0].u_unit.u_rot.tag_q[20][4]``
     - +19.2

The routed netlists of ``fg_valley`` and ``fg_csr`` were proved equal to
their RTL in both steps at the first attempt. The proof of the RTL against
synthesis took 25 s for
``fg_valley`` and 340 s for ``fg_csr``, and the proof of synthesis against
layout 6 s and 5 s. The first proof of ``fg_csr`` has grown from 111 s
before track mode and 213 s after it, and now takes over a third of its
budget of 900 s.

The routed netlists of ``fg_cov``, ``fg_rank`` and ``fg_jacobi_n6`` were also
proved equal to their RTL in both steps at the first attempt. The proof of
the RTL against synthesis took 83 s, 66 s and 119 s, and the proof of
synthesis against layout 11 s, 5 s and 5 s. The closest hold path of the
layout units is now that of ``fg_rank`` at the fast corner (+15.9 ps),
followed by ``fg_cov`` (+16.0 ps).

Wider read port and fold
~~~~~~~~~~~~~~~~~~~~~~~~

The 26-bit eigenvector read port, the 25-bit folded columns and the 22-bit
``g`` terms changed the Jacobi unit's read port, the ranking unit's fold,
Gram terms and banks, the spectrum unit's ``W`` datapath, the polarization
unit's setup and the subspace ports of the steering unit's wrapper. We laid
out every unit that holds these parts again with ``make pnr``, on the RTL as
it stands. Every layout routes every net with no router violation, and every
routed netlist was proved equal to its RTL in both steps.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis cells
     - synthesis um2
     - layout cells
     - layout um2
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
   * - ``fg_jacobi_rot16``
     - 31,951
     - 4,784.6
     - 39,275
     - 5,326.2
     - +92.9
     - +30.2
     - +866.3
     - +22.1
   * - ``fg_jacobi_n6``
     - 67,002
     - 9,824.9
     - 73,597
     - 10,279.2
     - +95.8
     - +50.0
     - +756.9
     - +21.0
   * - ``fg_rank``
     - 102,568
     - 15,236.6
     - 125,355
     - 16,333.9
     - +118.1
     - +48.9
     - +733.9
     - +17.4
   * - ``fg_spec_n6``
     - 86,121
     - 13,096.3
     - 93,797
     - 13,633.9
     - +72.0
     - +25.0
     - +605.3
     - +16.0
   * - ``fg_spec_wcol16``
     - 45,510
     - 7,012.6
     - 50,308
     - 7,327.8
     - +73.1
     - +33.4
     - +860.9
     - +22.5
   * - ``fg_polar``
     - 109,511
     - 17,071.1
     - 117,472
     - 17,658.4
     - +92.5
     - +32.6
     - +642.7
     - +16.3
   * - ``fg_steer``
     - 71,975
     - 10,938.4
     - 77,426
     - 11,307.7
     - +99.4
     - +38.7
     - +636.3
     - +16.1

The layout area of ``fg_rank`` includes its six register-file macros
(612.9 um2). Every synthesis estimate met the clock, by 1 ps (``fg_rank``,
``fg_spec_wcol16``, ``fg_jacobi_rot16``) to 9 ps (``fg_polar``). The latest
path of the estimate of ``fg_spec_wcol16`` runs through a ``W`` product of the
whole 25-bit column value, from a partial-product register to the product
register, and that of ``fg_rank`` into a partial product of the fold.

Shared divider and exact issue room
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ranking unit and the polarization setup now share one divider
(``fg_recip``), the polarization unit takes the package's leading-zero search
and builds its field from the package's type, and the record writer checks
the issue room of the export and the dump exactly and builds the export
header from the package's type. We laid out the three units again with
``make pnr UNIT=dma``, ``make pnr UNIT=rank`` and ``make pnr UNIT=polar``, one
after the other, on two threads (``PNR_CORES=2``, ``SYNTH_THREADS=2``), with
the settings above unchanged. Each routes every net with no router
violation, meets the clock at both corners, and its routed netlist was proved
equal to its RTL in every step.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis cells
     - synthesis um2
     - layout cells
     - layout um2
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - run time (s)
   * - ``fg_dma``
     - 20,815
     - 6,238.9
     - 35,804
     - 3,948.5
     - +105.4
     - +46.7
     - +385.9
     - +27.3
     - 163
   * - ``fg_rank``
     - 102,049
     - 15,201.6
     - 125,193
     - 16,307.4
     - +101.4
     - +47.0
     - +669.5
     - +16.6
     - 203
   * - ``fg_polar``
     - 109,085
     - 17,038.6
     - 117,734
     - 17,638.4
     - +66.5
     - +27.4
     - +609.6
     - +20.3
     - 172

The synthesis estimates met the clock by 23 ps (``fg_dma``) and 3 ps
(``fg_polar``), and missed it by 2 ps in ``fg_rank``, whose latest path still
runs into a partial product of the fold. The worst setup path of ``fg_dma``
at the slow corner runs from the input ``overrun_a_valid_i`` into the commit
pointer, and no longer into the export's check register.
That of ``fg_polar`` runs from the input ``sub_gcoef_i`` into the setup's sum
``a_q``, which the divider does not touch, with 26 ps less than before.

Coupling correction
~~~~~~~~~~~~~~~~~~~

The coupling correction ``fg_couple`` is new. We laid out its output channel
at 16 elements and the whole unit at six (see "Reduced units" and "Partial
units") with ``make pnr UNIT=couple_ch16`` and ``make pnr UNIT=couple_n6``,
one after the other, on four threads of a shared machine. Both layouts route
every net with no router violation and meet the clock at both corners, and
both routed netlists were proved equal to their RTL.

.. list-table::
   :header-rows: 1

   * - unit
     - synthesis cells
     - synthesis um2
     - layout cells
     - layout um2
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
   * - ``fg_couple_ch16``
     - 14,690
     - 2,332.1
     - 16,848
     - 2,483.5
     - +115.9
     - +35.6
     - +886.0
     - +18.0
   * - ``fg_couple_n6``
     - 54,742
     - 8,165.1
     - 59,868
     - 8,516.7
     - +97.8
     - +31.3
     - +801.7
     - +16.5

``fg_couple_ch16`` routes 19,452 nets and ``fg_couple_n6`` 66,270, and the
flow took 58 s and 96 s. The synthesis estimate of the channel meets the
clock with 7 ps to spare, on a path from an operand register into a partial
product, and its netlist timing reads -74.9 ps. That of the reduced unit
misses by 7 ps, from a product register into a complex term (``product_q`` to
``term_q``), and its netlist timing reads -272.6 ps. The repair after global
routing closed both. After layout
the latest setup path at the slow corner of both units is that same sum of
two products into a complex term. The closest hold path at the fast corner
runs in both from a partial product into the product register of a
multiplier (``low_q`` to ``product_q``).

Units around the coupling correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coupling correction changed the ports of ``fg_ingest``, ``fg_dwell`` and
``fg_csr`` (see "Synthesis"), and their wrappers with them. We laid the three
out again with ``make pnr UNIT=ingest``, ``make pnr UNIT=dwell`` and ``make
pnr UNIT=csr``, with the settings above unchanged. The first two ran partly
side by side on two threads each (``PNR_CORES=2``), and ``fg_csr`` ran after
them on four. All three meet every layout target, and every routed netlist
was proved equal to its RTL in every step at the first attempt. The rows
replace the earlier ones of these units.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - unrouted nets
     - router violations
     - run time (s)
   * - ``fg_ingest``
     - 35,588
     - 4,917
     - +101.4
     - +50.9
     - +629.6
     - +20.6
     - 0 of 39,202
     - 0
     - 72
   * - ``fg_dwell``
     - 30,858
     - 3,822
     - +57.8
     - +53.7
     - +386.5
     - +25.6
     - 0 of 32,011
     - 0
     - 128
   * - ``fg_csr``
     - 34,951
     - 4,565
     - +135.3
     - +52.0
     - +406.5
     - +27.9
     - 0 of 35,443
     - 0
     - 52

The synthesis steps of these layouts count 30,648 cells (4,560 um2) for
``fg_ingest``, 24,815 cells (3,432 um2) for ``fg_dwell``, whose registers
stay paired to the RTL and whose hints for the split proof are written as
well, and 28,751 cells (4,114 um2) for ``fg_csr``. By the estimate they meet
the clock with 10, 1 and 5 ps to spare, and the netlist timing reads -142.7,
-28.0 and -62.4 ps. The wrapper of ``fg_dwell`` now has 7,367 ports, and its
pins still fit the die at 40% utilization on every track.

The latest setup paths at the slow corner and the closest hold paths at the
fast corner are listed below. The setup slack of ``fg_dwell`` fell from
+64.2 ps to +57.8 ps, and its latest path now runs from the input
``cfg_cycle_i`` into the context of the closing dwell.

.. list-table::
   :header-rows: 1

   * - unit
     - check
     - from
     - to
     - slack (ps)
   * - ``fg_ingest``
     - setup WC
     - ``u_ingest.u_cal.g_lane[0].u_lane.product_q[0]``
     - ``u_ingest.u_cal.g_lane[0].u_lane.imag_q[34]``
     - +101.4
   * - ``fg_ingest``
     - hold BC
     - ``u_ingest.u_cal.g_lane[3].u_lane.low_q[2]``
     - ``u_ingest.u_cal.g_lane[3].u_lane.product_q[2]``
     - +20.6
   * - ``fg_dwell``
     - setup WC
     - input ``cfg_cycle_i[3]``
     - ``u_dwell.closing_q[714]``
     - +57.8
   * - ``fg_dwell``
     - hold BC
     - ``u_dwell.mark_q[25]``
     - ``u_dwell.mark_q[30]``
     - +25.6
   * - ``fg_csr``
     - setup WC
     - ``u_csr.u_sets.working_q[219]``
     - ``u_csr.u_sets.el_span_q[43]``
     - +135.3
   * - ``fg_csr``
     - hold BC
     - ``u_csr.u_sets.working_q[1320]``
     - ``u_csr.u_sets.pending_q[1320]``
     - +27.9

The proof of the RTL against synthesis took 144 s for ``fg_ingest`` and
61 s for ``fg_csr``, and the proof of synthesis against layout 2 s for each.
The split proof of ``fg_dwell`` took 5 s, 1 s and 1 s.

Reduced units
-------------

``jacobi_n6`` is ``fg_jacobi`` with ``N = 6``: three of the eight rotation
units, with the control block, the pair schedule and the read port.
``spec_n6`` is ``fg_spec`` with ``N = 6`` and two clocks per point. It keeps
every multiplier bank (W, H, squares, correction, determinant and scale), the
sums and the tag store, each bank sized for ``K = 3``. Their wrappers are
``syn/wrap/fg_jacobi_n6_wrap.sv`` and ``fg_spec_n6_wrap.sv``. At the release
synthesis counted 66,606 and 74,780 cells. Eight and ten elements gave 92,984 and
121,311 cells for the Jacobi unit, and the spectrum unit at eight elements or
at one clock per point was past 98,000.

``couple_n6`` is ``fg_couple`` with ``N = 6``: six output channels of two
complex multipliers each, the held beat, and the pending and active sets of
36 coefficients with their register port. Its wrapper,
``syn/wrap/fg_couple_n6_wrap.sv``, puts a register on every input, and every
output leaves the unit from a register. The registers of the write port are
reset (see "Equivalence").

Six elements is not a build of the specification. The Jacobi and spectrum
units are not simulated at six elements, and the coupling correction is
simulated there by its unit testbench only (``couple_reduced_*``). The proofs
tie the layouts to the RTL at six elements only. The reduced units also test
the latest paths of the full units only in part: the direction bits reach
three rotators in place of eight, the die is smaller, and the spectrum unit at
two clocks per point puts an operand select ahead of each multiplier, which
the large build does not have, but lacks the large build's spread of the W
bank. In the coupling correction the lane
operands reach six channels in place of 16, a write reaches 72 coefficient
words in place of 512, a load reaches 2,592 register bits in place of 18,432,
and half of each channel's adder tree is constant zero.

Partial units
-------------

The reduced units do not hold the widest paths of the large build, so we also
lay out one part of each full unit at 16 elements, with the settings and
constraints of the other units. Their wrappers are
``syn/wrap/fg_jacobi_rot16_wrap.sv``, ``fg_spec_wcol16_wrap.sv`` and
``fg_couple_ch16_wrap.sv``.

* ``jacobi_rot16`` is one ``fg_jacobi_unit`` as ``fg_jacobi`` instantiates it
  at ``N = 16``. It holds the vectoring CORDIC, the rotator with its 28
  micro-rotations and gain compensation, the operand select and the unit's
  two rows of the matrix and of the eigenvectors. We take the fourth unit
  (``INDEX = 3``), whose operand select sees blocks of units below and above
  it. Its own direction bits reach its rotator as in the full unit, and those
  of the other seven units come from input registers.
* ``spec_wcol16`` is one W column of ``fg_spec`` at ``N = 16`` and one clock
  per point. It holds the column's 32 products (c and s of eight elements
  against the four parts of the column) in one ``fg_spec_mul_bank``, the two
  ``fg_spec_sum`` trees of 16 terms that reduce them to W0 and W1, and the
  valid strobe. The c and s registers load on valid as the column's own copy
  does in ``fg_spec``.
* ``couple_ch16`` is one ``fg_couple_channel`` at ``N = 16``. It holds the
  channel's four complex multipliers, each of four real products whose
  partial products and sum take two stages, the adder tree, the accumulation
  over the four phases of a beat, and the rounding and saturation. Its
  coefficient row, lane operands, phase and start come from input registers.

Every input of these wrappers goes to a register. Outputs that leave the unit
from a register go straight to a port, and the direction bits, which pass a
select on the turn count, have an output register. At the release synthesis
counted 32,244 cells (4,814 um2) for ``jacobi_rot16`` and 33,010 cells
(5,123 um2) for ``spec_wcol16``. The README gives the figures of the later
runs.

The wrappers leave out the parts around these paths in the full units:

* In the Jacobi unit, the control block, the other seven rotation units, the
  exchange between them and the eigenvector read port. There the control
  signals are decoded from the step counter in the same clock, the matrix
  entries and the start come from ports, and the direction bits of every unit
  reach all eight rotators across a far larger die.
* In the spectrum unit, the other seven W columns, the W block shift that
  takes the sums, the H, G and determinant stages and the tag store.
* In the coupling correction, the other 15 channels, the coefficient sets and
  the held beat. There the row comes from the active set and the lane
  operands from the held beat, which every channel reads. Synthesis merges
  the channels' equal operand registers, so in the full unit one set of them
  drives the multipliers of all 16 channels (see "Synthesis").

Synthesis's netlist timing read -98.7 ps on the direction bits from the
vectoring CORDIC's turn count into the last micro-rotation, and -128.2 ps from
a column register into a multiplier's partial products. The repair after
global routing closed both. After layout the latest setup paths at the slow
corner are the final sum of the rotator's gain compensation (+126.4 ps) and
the sum of the partial products in one W multiplier (+105.1 ps).

Equivalence
-----------

``make pnr-equiv UNIT=<unit>``, which ``make pnr`` runs after each layout,
proves the routed netlist equal to the RTL in two steps. The RTL is proved
against the synthesized netlist with the inner stages of synthesis as hints
and free registers, from one clock of reset. The synthesized netlist is then
proved against the routed one register by register. The register files are
compared at their pins. An unknown value in the RTL's reference is accepted,
because the proof must then hold for every value of it, and the reference
writer puts one only in the unused arm of an if chain whose register holds
otherwise.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL against synthesis
     - synthesis against layout
   * - ``fg_rvt``
     - equal
     - equal
   * - ``fg_csr``
     - equal
     - equal
   * - ``fg_dma``
     - equal
     - equal
   * - ``fg_ingest``
     - equal
     - equal
   * - ``fg_dwell``
     - equal
     - equal
   * - ``fg_valley``
     - equal
     - equal
   * - ``fg_cov``
     - equal
     - equal
   * - ``fg_rank``
     - equal
     - equal
   * - ``fg_steer``
     - equal
     - equal
   * - ``fg_polar``
     - equal
     - equal
   * - ``fg_jacobi_n6``
     - equal
     - equal
   * - ``fg_spec_n6``
     - equal
     - equal
   * - ``fg_jacobi_rot16``
     - equal
     - equal
   * - ``fg_spec_wcol16``
     - equal
     - equal
   * - ``fg_couple_n6``
     - equal
     - equal
   * - ``fg_couple_ch16``
     - equal
     - equal

``fg_dwell`` is synthesized for layout with every register paired to one of
the RTL (``PNR_KEEP_REGISTERS`` in ``tools/pnr.mk``). Otherwise synthesis
merges bit 0 of ``span_less_q`` with the complement of bit 0 of ``span_q``,
which holds by an invariant of the sequencer, and the proof found no relation
for it within 1,800 s. With the registers paired the proof passes, and the
layout still meets every target.

Synthesis copies bits of the commit and issue pointers of ``fg_dma`` for
their fan-out, and since the per-slot notes and the export also bits of the
allocation pointer and of the dump's note registers. The unit is synthesized
for layout with its hints for the proof written as well (``PNR_COPY_HINTS``
in ``tools/pnr.mk``), whose folder holds the netlist without these copies and
ties each copy to its source. The first proof of ``fg_dma`` is split at that
netlist: the RTL is proved equal to it, and it to the synthesized netlist,
then the synthesized netlist to the routed one. On the RTL with the export
the three proofs took 25 s, 5 s and 3 s.

Before the split, the proof of the RTL against the netlist with its copies
gave no answer (exit 2, no relation found for the copies of the allocation
pointer and the dump's note registers, and no differing run either) in three
runs while the per-slot notes had no reset, and in three more runs of a probe
with the notes reset (900 s each, one with every register paired to the RTL
and one with unset registers taken as chosen after reset). One run on the RTL
with the export decided it unsplit in 452 s on a loaded machine. The split
decides in seconds with and without the reset of the notes.

Synthesis copies the write port's registers of ``fg_couple_n6_wrap`` for
the fan-out of the pending set (36 copies of the write data and seven of the
strobes). With these copies in the netlist the proof of the RTL against it
gave no answer within 900 s, both under the default register policy and with
every register paired to the RTL. ``couple_n6`` is therefore synthesized for
layout with its hints as well (``PNR_COPY_HINTS``), and its first proof is
split at the netlist without the copies, as for ``fg_dma``. The split holds
only for copies of reset registers, so the wrapper resets the registers of
the write port. The three proofs took 21 s, 2 s and 2 s, and the two proofs
of ``couple_ch16`` 9 s and 1 s.

Not run
-------

* The whole block, and ``fg_jacobi``, ``fg_spec`` and ``fg_couple`` at their
  full size.
* DRC and LVS of the merged GDS in KLayout, IR drop and a comparison of
  several placement seeds.
* Timing of the register files at the slow and fast corners. Their Liberty
  files are typical only, so paths through them are timed at typical
  conditions at both corners.
