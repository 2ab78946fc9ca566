Coupling correction (fg_couple)
===============================

Design
------

The unit sits between the calibration and the dwell sequencer. It multiplies
every calibrated beat by the active coupling matrix, ``x' = C x``, and passes
the corrected beat on ``cal`` exactly ``COUPLE_LATENCY = 13`` clocks after
``beat.valid``. It has no backpressure and never stalls. Beats come at least
four clocks apart, at any larger spacing, and the work of one beat is spread
over those four clocks.

The unit is made of three modules:

* ``fg_couple_sets`` holds the pending and the active set in registers, with
  the write, read and load logic;
* ``fg_couple_channel`` computes one output channel, and ``fg_couple`` holds
  ``N`` of them;
* ``fg_couple`` holds the beat, steps the four-clock rotation and registers the
  outputs.

Each output channel has ``L = ceil(N/4)`` complex multipliers. In the clocks
after a beat, lane ``j`` takes input channel ``4 j + p`` in rotation phase
``p = 0 .. 3``. The beat is held in a shift register that moves one channel a
clock, so lane ``j`` reads a fixed position, and the channel selects its
coefficient ``c_m(4j+p)`` with the phase. Positions beyond ``N`` hold zero.

Arithmetic
----------

Every complex product uses four real 16 x 18 multiplies, so it is exact. Each
multiply is split over two register stages: the coefficient times the unsigned
low byte and the signed high byte of the sample, then the sum of the two
partial products. The widths are:

.. list-table::
   :header-rows: 1

   * - value
     - bits
   * - partial product
     - 27
   * - product
     - 34
   * - real or imaginary part of one complex product
     - 35
   * - pair of lanes
     - 36
   * - sum of four lanes
     - 37
   * - accumulated sum of four phases
     - 39

Every adder of 34 bits or more is on a register stage of its own. The adder
tree always has two levels, and lanes beyond ``L`` add zero. The rounding
constant ``2^15`` enters with the first phase of each beat, in place of the
accumulator, so rounding costs no adder. The result is ``floor(sum / 2^16)``,
saturated to 16 bits, and a channel flags saturation when either part does.

Pipeline
--------

Clocks are counted from the clock of ``beat.valid`` (clock 0).

.. list-table::
   :header-rows: 1

   * - clock
     - step
   * - 0
     - beat into the shift register, active set loaded if ``beat.load``
   * - 1 to 4
     - operand registers of phase 0 to 3 (lane sample and coefficient)
   * - 2 to 5
     - partial products
   * - 3 to 6
     - products
   * - 4 to 7
     - complex parts, ``rr - ii`` and ``ri + ir``
   * - 5 to 8
     - first tree level
   * - 6 to 9
     - second tree level
   * - 7 to 10
     - accumulation, started with ``2^15``
   * - 11
     - rounding and saturation in the channel
   * - 12
     - output registers, saturation of all channels ORed with ``beat.saturated``
   * - 13
     - ``cal.valid``

Each register stage is used by one phase at a time, and the accumulator of a
beat is free again in clock 11, when the first phase of the next beat at the
closest spacing arrives. The depth needs no padding. ``fg_couple`` refuses to
elaborate when its stage count differs from ``COUPLE_LATENCY``.

Sets
----

Both sets hold ``N^2`` complex coefficients of two signed 18-bit parts and
reset to the identity. A write merges the byte lanes of ``write_strb`` with the
stored pending value (lane 0 is bits 7:0, lane 1 bits 15:8, lane 2 bits 17:16).
A write to an index at or beyond ``N^2`` is ignored.

A beat with ``beat.load`` copies the pending set into the active set at the end
of its own clock. Its first phase reads the active set in clock 1, so the beat
is corrected with the new set, and ``port.loaded`` pulses in clock 1. The
register block refuses coupling writes from the commit to the load, so no write
comes in the clock of a load. If one did, the load would take the pending value
from before the write.

A read returns the pending value two clocks after the read pulse
(``COUPLE_READ_LATENCY``). The first clock picks one word of each group of 16
indices, the second picks the group, and ``read_data`` holds until the next
read answers. A read in the clock of a write to the same coefficient returns
the value from before the write. Indices at or beyond ``N^2`` read zero.

Note that the load enables all ``2 N^2 x 18`` active-set registers from
``beat.valid`` in one clock, so synthesis must buffer that net.

Ports
-----

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``beat.valid``, ``re``, ``im``, ``saturated``
     - the calibrated beat and its calibration saturation
   * - ``beat.load``
     - load the active set from the pending set with this beat
   * - ``cal.valid``, ``re``, ``im``
     - the corrected beat, ``COUPLE_LATENCY`` clocks after ``beat.valid``
   * - ``cal.saturated``
     - calibration or coupling saturation of that beat
   * - ``port.write``, ``write_index``, ``write_imag``, ``write_data``, ``write_strb``
     - a write of the pending set at ``N m + n``
   * - ``port.read``, ``read_index``, ``read_imag``, ``read_data``
     - a read of the pending set
   * - ``port.loaded``
     - pulse in the clock after a load

``fg_couple_channel`` is a layout block of its own. All its inputs come from
registers in ``fg_couple`` and its outputs leave from registers.

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``start_i``
     - rotation phase 0 of a beat is in the operand stage (clock 1)
   * - ``phase_i``
     - rotation phase, selects coefficient ``4 j + phase_i`` of lane ``j``
   * - ``lane_i[j]``
     - input channel ``4 j + phase_i`` of the held beat, ``[0]`` real
   * - ``row_i[n]``
     - active coefficient ``c_mn`` of this channel, ``[0]`` real
   * - ``re_o``, ``im_o``, ``saturated_o``
     - the rounded and saturated result, valid in clock 12

Size
----

The counts are those of the RTL. Registers of lanes that carry constant zero
(``N = 10`` and ``N = 6``) are left to synthesis.

.. list-table::
   :header-rows: 1

   * - 
     - N = 16
     - N = 10
     - N = 6
   * - lanes per channel
     - 4
     - 3
     - 2
   * - real 16 x 18 multipliers
     - 256
     - 120
     - 48
   * - set registers (pending and active)
     - 18,432
     - 7,200
     - 2,592
   * - registers per channel
     - 2,295
     - 1,805
     - 1,315
   * - registers in all
     - 56,517
     - 26,133
     - 11,037

Every channel registers its own copy of the lane samples, so that it can be
placed alone. This costs ``N L x 32`` registers (2,048 at ``N = 16``).

Synthesis
---------

``make synth-couple`` (the whole unit at ``N = 16``, slow corner, 1,667 ps)
gives 304,928 cells and 44,774 um^2. The clock is missed by 4 ps by the
estimate of the layout. The latest path is the first tree level of a channel,
a 36-bit adder that synthesis built as a ripple chain to save area. Netlist
timing reads -369 ps, on the phase select of the coefficient multiplexers
before placement buffers it. We have not yet run the layout of the unit.

Verification
------------

The unit testbench (``dv/unit/couple``) runs at ``N = 16``, 10 and 6. Its
model applies the formula of the specification on whole integers, with its
own copies of both sets, and every output beat, the load pulse and every read
are compared with it in every clock. The cases are:

.. list-table::
   :header-rows: 1

   * - case
     - content
   * - ``random``
     - full-range and narrower random sets, full-scale and smaller beats at
       random spacings, random loads, writes with random strobes and reads
   * - ``spacing``
     - beats at exactly four clocks, loads on consecutive beats with writes in
       the clocks between
   * - ``strobe``
     - byte-strobe writes checked by reads, a read and a write of one
       coefficient in one clock, a read of the whole set
   * - ``saturation``
     - one part of one channel just inside and just outside the range, both
       signs, real and imaginary, and ``beat.saturated`` passed through
   * - ``reset``
     - reset in the middle of traffic, then the identity by reads and beats

Every case starts with a read of the whole reset set and beats through the
identity. The bound checker ``fg_couple_chk`` asserts the beat spacing, the
latency of ``cal.valid``, ``port.loaded`` one clock after a load, indices below
``N^2``, no write in the clock of a load, ``read_data`` held between reads, an
active set that changes only after a load, no saturation flag without a beat,
and the corrected beat against a reference with whole 64-bit products.
