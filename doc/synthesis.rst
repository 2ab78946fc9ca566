Synthesis
=========

Flow
----

We synthesize every unit alone at the parameters of the large build, and the
large build as a whole, against the slow corner of the ASAP7 platform library:
the RVT cells at SS, 0.63 V and 100 C, from the NLDM tables. The cells that the
platform bars (the smallest drive strengths, scan flip-flops and clock gates)
are not used.

A unit whose ports are interfaces cannot be a synthesis top. Each unit
therefore has a wrapper in ``syn/wrap`` that instantiates its interfaces and
brings every signal of the unit's modport out as a plain port, named
``<interface>_<signal>_i`` or ``_o``. The wrapper passes the unit the
parameters that ``fg_doa_large`` gives it. A unit reads the shared package,
the interfaces and the RAM wrapper, its own folder, and the folders of units
whose modules it instantiates (``fg_steer`` uses the multipliers of
``fg_spec``). The wrappers must follow the modports when an interface changes.

The following settings hold for every run:

* Arrays over 4,096 bits are built by the RAM wrapper from the platform's
  register files, whose Liberty models synthesis reads, so they stay macro
  instances. In the large build these are the record buffer (eight
  ``fakeregfile_128x64``), the export buffer (two ``fakeregfile_128x64``) and
  the dump FIFO (two ``fakeregfile_64x64``) of ``fg_dma``, the overrun queue of ``fg_cov`` (six ``fakeregfile_32x46``) and
  the overrun queue of ``fg_rank``. A unit's area includes its macros.
* A register that more than 24 cell pins read is copied, where it has a
  reset. A register without a reset is never copied, because a copy could
  power up with another value. The write data and the armed flag of the
  pending set in ``fg_csr`` and the earliest start time in ``fg_dwell`` get
  copies, and the steering terms of ``fg_spec`` do not.
* Registers keep the polarity of the RTL, which the equivalence check needs.
* Synthesis runs at high effort.

``make synth`` synthesizes every unit and ``make synth-cov`` one of them.
``make synth-top`` synthesizes ``fg_doa_large`` from ``rtl/fg_doa_large.f``.
Each run writes ``build/syn/<unit>`` (``build/syn/top`` for the whole build)
with the netlist, the path and area reports and a one-line summary, and
``make synth`` collects the summaries in ``build/syn/summary.txt``.
``SYNTH_THREADS`` and ``SYNTH_EFFORT`` change the thread count and the effort.
A unit that does not build gets a line marked failed and its first errors in
``failure.txt``, and the other units still run. The commands are in
``tools/synth.mk`` and ``tools/synth.tcl``.

Constraints
-----------

``syn/fg_doa.sdc`` serves the whole build and every wrapper, because it names
only ``clk_i``, ``rst_ni`` and the lists of all inputs and outputs.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk`` on ``clk_i``
     - 1,667 ps (600 MHz)
   * - setup uncertainty
     - 50 ps
   * - input delay, maximum and minimum
     - 500 ps and 50 ps, on the virtual clock ``clk_io``
   * - output delay, maximum and minimum
     - 500 ps and 0 ps, on ``clk_io``
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 4 fF
   * - ``rst_ni``
     - ideal net until placement

The uncertainty covers clock jitter and the difference between the estimate
of synthesis and the routed design.

Every port of the block, and every port of a unit wrapper, meets a register
of a neighbouring block or unit on the same clock tree. The budget therefore
counts from the clock edge at the registers, which is what port delays on a
virtual clock of the same period mean. On the real clock they would count
from the clock port and credit every input with the insertion delay of the
tree, 120 to 250 ps at the size of a unit.

We give the outside 30% of the period on each side: the clock-to-output of
the launching register, a route across part of the die and one repeater. The
unit keeps 1,117 ps after the uncertainty for the logic behind an input and
before an output, and a path from an input straight to an output gets 617 ps.
Between units this is pessimistic, because most unit outputs come straight
from a register. The minimum input delay of 50 ps is the clock-to-output of
the library's flip-flop at the fast corner (34 to 45 ps) and a short wire.
The minimum output delay of 0 ps asks that an output hold until a neighbour
register with no hold time has captured it. Synthesis times setup only, so
the minimum delays serve the router and sign-off timing.

After clock tree synthesis the layout flow moves the port delays from
``clk_io`` to ``clk``, referred to the clock pin of a register whose latency
is close to the mean of the tree, so the budget keeps counting from the
registers at every corner.

Reset
~~~~~

``rst_ni`` is synchronous and reaches only data pins, through the reset terms
in front of the registers. Before placement its net has no buffer tree and a
fan-out of tens of thousands, which would swamp the timing of every register.
The constraints therefore mark it ideal, and only the logic between the net
and the data pins is timed. From placement on the router has built the tree,
and the layout flow sets the environment variable ``FG_RESET_TIMED=1``, so
that the reset is timed like any other input.

Reading the results
-------------------

Synthesis gives two slacks. We quote its estimate of the layout, with wires
from a rough placement, a clock tree and buffers at the ports, because that
is the figure synthesis builds for. The second is static timing of the mapped
netlist with ideal clocks and wire loads by fan-out alone. It reads lower
wherever synthesis has left a wide net to placement to buffer, and we use it
only to find paths of great logic depth.

Synthesis trades spare time for area. A unit that meets the clock therefore
shows only a few picoseconds of slack, and that is not a lack of margin. A
unit that misses the clock by far relaxes its whole build, so the first path
to mend is the one named as latest, not the many paths behind it.

Results
-------

Each unit alone at the large build, slow corner, 1,667 ps, measured by ``make
synth-<unit>``. Area is cell area in square micrometres, macros included. The
run time is in seconds on two to four threads, with other jobs sharing the
machine.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - slack, estimate (ps)
     - slack, netlist (ps)
     - run time
   * - ``fg_ingest``
     - 30,642
     - 4,551
     - +7
     - -107
     - 50
   * - ``fg_dwell``
     - 23,452
     - 3,286
     - +3
     - -81
     - 37
   * - ``fg_rvt``
     - 2,390
     - 339
     - +78
     - +92
     - 2
   * - ``fg_cov``
     - 107,377
     - 15,774
     - +5
     - -236
     - 211
   * - ``fg_jacobi``
     - 217,643
     - 32,591
     - +9
     - -267
     - 229
   * - ``fg_rank``
     - 85,022
     - 12,708
     - +11
     - -139
     - 149
   * - ``fg_steer``
     - 72,048
     - 10,942
     - +1
     - -240
     - 64
   * - ``fg_spec``
     - 407,531
     - 62,622
     - +0
     - -251
     - 388
   * - ``fg_valley``
     - 42,654
     - 6,418
     - +1
     - -37
     - 84
   * - ``fg_dma``
     - 13,787
     - 4,099
     - +2
     - -1
     - 66
   * - ``fg_csr``
     - 24,487
     - 3,522
     - +6
     - -198
     - 62

The whole large build (``make synth-top``) on the RTL as it stands, with the
coupling correction and the shared divider, has 1,626,786 cells, 304,148 of
them registers, and 247,495 square micrometres of cell area, macros
included. It meets the clock with 3 ps to spare by the estimate, and the
netlist timing reads -384.3 ps. The latest path by the estimate runs from a
steering register of one W column of the spectrum unit into the partial
products of a W multiplier of another column, because synthesis merges the
equal steering registers of the eight columns. The latest netlist path runs
from an operand select register of the spectrum unit's E bank (``e_q``),
which drives 32 loads, into a partial product, through nets that layout
would buffer, and the next from a Jacobi vectoring stage into a rotation unit
(-378.4 ps). The run took 21 minutes on four threads, with other jobs
sharing the machine. Before the coupling correction the whole build had
1,366,409 cells, -25 ps by the estimate on the same W column path and -459 ps
by netlist timing. Before the folded columns were widened to 25 bits it had
1,163,716 cells, and at the release 1,027,051 cells.

Paths near the limit
--------------------

These are the latest paths by the estimate after the timing changes of the
steering, spectrum and Jacobi units. A miss of a few picoseconds is small
against the difference between the estimate and the layouts (see "Layout"),
and more effort in synthesis no longer helps there. The static timing of the netlists reads 100 to
260 ps short in most units, on wide nets that synthesis leaves to placement to
buffer. The layouts (see "Layout") closed them without an RTL change in every
unit laid out whole and in the Jacobi and spectrum units at six elements.

.. list-table::
   :header-rows: 1

   * - unit
     - path
     - remedy
   * - ``fg_spec``
     - a W-bank multiplier stage behind a copy of the steering term ``s_q``,
       0 ps to spare; the steering terms are copied once per W column in the
       RTL and the subspace columns are registered inside the unit
     - copy the steering terms per half column if the layout shows the path
   * - ``fg_steer``
     - the phase-lookup multiplier, 1 ps to spare; the wide multiplier now
       compresses its three digit products to two words before its last stage
     - none needed now
   * - ``fg_jacobi``
     - the vectoring unit's direction-bit counter through the broadcast
       direction bits into a rotator stage, 12 ps to spare; the diagonal
       entries are registered ahead of the vectoring subtraction
     - none needed now
   * - ``fg_ingest``
     - calibration lane, first multiplier stage (``sample_q`` to ``low_q``),
       moved unchanged from the dwell sequencer, 7 ps to spare
     - none needed now
   * - ``fg_cov``
     - first multiplier stage of a MAC behind its operand select, 5 ps to
       spare
     - none needed now

Units changed since the release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table above is the release run. These units were synthesized again alone
by ``make synth-<unit>`` after their RTL changed. The rows of ``fg_cov``,
``fg_rank`` and ``fg_jacobi`` are from their RTL with the re-centre pass,
whose two window sizes widen the grid profile that they carry in the dwell
context. They were measured by ``make synth-cov``, ``make synth-rank`` and
``make synth-jacobi`` in 55 s, 39 s and 111 s on four threads, one after the
other. The rows of ``fg_dma`` and ``fg_dwell`` are from their RTL
with track mode, measured by ``make synth-dma`` and ``make synth-dwell`` in
143 s and 106 s on two threads, one after the other, while a layout ran
beside them. The rows of ``fg_valley`` and ``fg_csr`` are from their RTL with
the re-centre pass, measured by ``make synth-valley`` and ``make synth-csr``
in 29 s and 39 s on four threads, one after the other. The row of ``fg_dma``
is from its RTL with the exact issue room of the export and the dump,
measured by ``make synth-dma`` in 72 s on two threads.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - slack, estimate (ps)
     - slack, netlist (ps)
   * - ``fg_valley``
     - 50,539
     - 7,629
     - +1
     - -102
   * - ``fg_dma``
     - 20,849
     - 6,238
     - +16
     - +3.7
   * - ``fg_cov``
     - 107,531
     - 15,769
     - +8
     - -220
   * - ``fg_rank``
     - 85,250
     - 12,792
     - +5
     - -139
   * - ``fg_jacobi``
     - 218,446
     - 32,647
     - +1
     - -335
   * - ``fg_csr``
     - 27,989
     - 4,039
     - +0
     - -267
   * - ``fg_dwell``
     - 24,266
     - 3,363
     - +0
     - -113
   * - ``fg_spec``
     - 407,201
     - 62,676
     - +2
     - -245
   * - ``fg_polar``
     - 108,784
     - 16,916
     - +2
     - -312

The latest path of ``fg_jacobi`` by the estimate still runs from a vectoring
unit's turn count through the broadcast direction bits into a rotator stage,
now with 1 ps to spare, and its latest netlist path from a vectoring unit's
bypass flag into a rotator stage. That of ``fg_cov`` by the estimate is still
the first multiplier stage of a MAC behind its operand select, and that of
``fg_rank`` runs from ``g00_q`` of the reciprocal stage into the upper half
of its diagonal product (``diag_hi_q``). The layouts of ``fg_cov``, ``fg_rank`` and ``fg_jacobi_n6``
meet the clock at both corners.

The latest netlist path of ``fg_polar`` runs from a high-fanout output
register of the elevation CORDIC into the partial products of the ``sin el``
multiplier. Its layout meets the clock at both corners.

``fg_valley`` has 7,885 cells more than at the release. Its latest path by
the estimate and by the netlist timing is the insertion into the pool, from
the valley's elevation register through the compare chain of the pool's
entries into a key register. Its layout meets the clock at both corners,
with +150.6 ps of setup slack at the slow corner.

The latest path of ``fg_csr`` by the estimate runs from the working copy of a
configuration set into the fine window's span register of the grid check,
with 0 ps to spare. Its netlist timing reads short from the input
``cfg_apply_i`` into the armed flag of the pending set, whose net of 121
register pins synthesis leaves to layout to buffer. Its layout meets the
clock at both corners, with +125.6 ps of setup slack at the slow corner.

The area of ``fg_dma`` includes its twelve register files: eight for the
record buffer of 416 words, two for the export buffer and two for the dump
FIFO. Its latest path by the estimate runs from the input ``result_valid_i``
into the commit registers of the record buffer, and its latest netlist path
from the input ``cfg_ring_tail_i`` into the writer's address register. Before
the exact issue room the same command gave 20,968 cells, +2 ps by the estimate
and -28.6 ps by netlist timing, whose latest path ran from the export's copy
of ``RING_TAIL`` through the issue subtraction into its check register. Its layout meets
the clock at both corners. At the slow corner the worst path of the unit now
runs from the input ``overrun_a_valid_i`` into the commit pointer, with
+105.4 ps (see the layout note).

The latest path of ``fg_dwell`` by the estimate runs from the earliest start
time into the late flags of the queue, and its latest netlist path from the
queue's head pointer back into the pointer through the removal logic.

Coupling correction
~~~~~~~~~~~~~~~~~~~

``fg_couple`` is new. ``make synth-couple`` synthesized it at ``N = 16`` in
147 s on four threads, with other jobs sharing the machine.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - slack, estimate (ps)
     - slack, netlist (ps)
   * - ``fg_couple``
     - 304,928
     - 44,774
     - -4
     - -369

54,061 of the cells are registers, among them the pending and the active
coefficient set of 9,216 bits each. Each set is read whole (the active set
by the channels, the pending set by the load), so both stay registers and no
memory is inferred. The unit is past 40,000 cells and is laid out as one
output channel at 16 elements and as the whole unit at six (see "Layout").

The estimate misses the clock by 4 ps. The latest path runs in channel 0 from
a complex term (``term_q``) into the first sum of the adder tree
(``pair_q``), a 36-bit addition that synthesis builds as a chain of full
adders. The next path (-1.3 ps) runs from an operand register of channel 0
(``sample_q``) into a partial product of channel 1. Every channel registers
the same lane operands, and synthesis merges these equal registers, so the
operand registers of channel 0 drive the multipliers of all 16 channels.
The netlist timing reads
-369 ps, from a coefficient operand register (``coef_q``) into a partial
product of its multiplier, on nets that synthesis leaves to layout to buffer.

The first path lies inside one channel and meets the clock in the layout of
the channel at 16 elements (see "Layout"), on a far smaller die. Neither
layout has the second at the fan-out of the large build.

Units around the coupling correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coupling correction changed the ports of three units. ``fg_ingest`` now
hands its calibrated beat to ``fg_couple`` on the beat port and reads the
armed state of the pending set. The take marks of ``fg_dwell`` wait
``CAL_LATENCY + COUPLE_LATENCY`` clocks, and the sequencer gives out the
sequence number of the starting dwell. ``fg_csr`` gained the coupling port,
``COUPLE_STATUS``, ``COUPLE_SEQ``, the commit cancel and the decode of the
coupling window. Their wrappers follow the new modports. ``make
synth-ingest`` synthesized the first on four threads in 26 s, and ``make
synth-dwell`` and ``make synth-csr`` the other two on two threads in 27 s
each, beside a layout. These rows replace the earlier ones of the three
units.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - slack, estimate (ps)
     - slack, netlist (ps)
   * - ``fg_ingest``
     - 30,648
     - 4,560
     - +10
     - -142.7
   * - ``fg_dwell``
     - 24,379
     - 3,401
     - +7
     - -83.3
   * - ``fg_csr``
     - 28,751
     - 4,114
     - +5
     - -62.4

The latest path of ``fg_ingest`` by the estimate lies in a calibration lane,
from a product register into the sum of the real part (``product_q`` to
``real_q``). Its netlist timing reads short in the lane's first multiplier
stage (``sample_q`` to ``middle_q``). The latest path of ``fg_dwell`` runs
from the queue's head pointer into a late mark (``head_q`` to
``late_mark_q``) by the estimate and by the netlist timing alike. That of
``fg_csr`` by the estimate runs from the input ``stat_late_event_i`` into an
event counter (``count_q``), and its netlist timing reads short from the
working copy of a configuration set into the grid check (``working_q`` to
``circle_low_q``). The armed flag of the pending set still has a net of 121
register pins, which synthesis leaves to layout to buffer. The layouts of
all three meet the clock at both corners (see "Layout").

Gate-level simulation
---------------------

We simulate the netlist of ``make synth-top`` with the platform's RVT cell
models and without their timing, so every cell has zero delay. The register
files stay macro instances and run on their simulation models in
``rtl/common``. The simulator runs the netlist in four states at 46 to 145
clocks per second on a shared machine.

``make gl-test`` runs ``top_large_target`` against the netlist, with the
generator, testbench and model checks of the RTL run and the port checker
bound to ``fg_doa_large``. The unit checkers are left out, because they read
signals that synthesis removes. The dwell of 1,024 snapshots, four sources and
six sweeps on the target grid is checked in full. On the netlist of the RTL
as it stands (1,626,764 standard cells and 22 register files) it passed in
185 s over 37,022 clocks (200 clocks per second), and both reset runs of
``make gl-reset`` passed in 8 s.

``make gl-reset`` starts the netlist with every register and register-file
word unknown, holds ``rst_ni`` low for one clock, and in a second run for two,
and reads ``BUILD`` in the first clock after reset, followed by a write and a
read-back of ``IRQ_ENABLE``. For 1,000 clocks every valid, ready, interrupt
and strobe output must be known, each data output must be known while its
valid is high, and the outputs that the specification's reset rules name must
be low while ``rst_ni`` is low. Data inputs are unknown while their valid is
low. ``m_axi_wlast_o`` is unknown after reset while ``m_axi_wvalid_o`` is low,
in the RTL as well, which AXI allows.

``make gl`` runs both, and synthesizes the netlist again first when an RTL
file, the constraints or the synthesis script is newer than it. These targets
are not part of CI.
