Steering unit (fg_steer)
========================

Design
------

For every grid point issued on ``point`` the unit returns the cosines and sines
of the ``K`` element phases, ``c_n = cos(2 pi u_n)`` and ``s_n = sin(2 pi u_n)``
with ``u_n = rho cos(el) cos(az - 360 n / N)`` in turns. Both are signed 18-bit
values with 17 fraction bits, saturated to ``+-(2^17 - 1)``. The azimuth,
elevation and tag of the point pass along unchanged. The unit accepts a point
in every clock and has no state besides its pipeline.

The phase is formed in three steps:

* ``cos(el)``, ``cos(az)`` and ``sin(az)`` with 30 fraction bits, by an exact
  angle-sum identity over constant tables (``fg_steer_angle``);
* ``x = rho cos(el) cos(az)`` and ``y = rho cos(el) sin(az)``, then
  ``u_n = x cos(phi_n) + y sin(phi_n)`` with constant element directions
  ``phi_n = 360 n / N``;
* the cosine and sine of the fractional turn by a second-order expansion around
  the centre of a table bin (``fg_steer_phase``).

Because ``phi_(K-n) = 180 - phi_n``, the products ``x cos(phi_n)`` and
``y sin(phi_n)`` for ``n <= K/2`` serve two elements each. Products with the
constants 0 and 1 are replaced by wires and delays, so the large build has six
element products and the small build four.

Angle lookup
~~~~~~~~~~~~

An angle in hundredths of a degree is folded into a quadrant and an offset
``r < 9000``. With ``r = 64 i + j`` the unit reads ``C_i`` and ``S_i``, the
cosine and sine of ``64 i``, from 141-row tables, and ``V_j = 1 - cos j`` and
``F_j = sin j`` from 64-row tables, and combines them as

``cos r = C_i - C_i V_j - S_i F_j`` and ``sin r = S_i - S_i V_j + C_i F_j``.

The identity is exact, so the error comes only from the rounding of the tables
and the truncation of the four products, a few units of ``2^-30``. The small factors ``V_j < 2^-14`` and
``F_j < 2^-6.5`` let the coarse value be truncated to 17 or 24 bits in the
products.

Phase to cosine and sine
~~~~~~~~~~~~~~~~~~~~~~~~

The turn keeps 26 fraction bits. Its top two bits select the quadrant, the next
seven a bin of the quarter turn, and the remaining 17 bits give the offset
``d`` from the bin centre (``|d| <= 0.0062`` rad). With the bin-centre values
``C`` and ``S`` (22 fraction bits) the unit computes

``cos = C - d S - (d^2 / 2) C`` and ``sin = S + d C - (d^2 / 2) S``

with 24 fraction bits. The third-order term is below ``2^-24``. The result is
rounded half up to 17 fraction bits and saturated.

Tables
~~~~~~

The tables and the element constants are in ``fg_steer_table_pkg``, which
``rtl/steer/fg_steer_tables.py`` writes. Run it without arguments to rewrite the
package in place. It holds element constants for ``N`` = 4, 6, 8, 10, 12 and
16.

.. list-table::
   :header-rows: 1

   * - table
     - rows
     - bits
     - content
   * - ``ANGLE_COS``, ``ANGLE_SIN``
     - 256 (141 used)
     - 31
     - ``cos``, ``sin`` of ``64 i`` hundredths of a degree, 30 fraction bits
   * - ``ANGLE_VERS``, ``ANGLE_FINE``
     - 64
     - 16, 24
     - ``1 - cos`` and ``sin`` of ``j`` hundredths of a degree, 30 fraction bits
   * - ``PHASE_COS``, ``PHASE_SIN``
     - 128
     - 22
     - ``cos``, ``sin`` of ``(i + 0.5) / 128`` of a quarter turn
   * - ``element_cos``, ``element_sin``
     - ``K/2 + 1``
     - 32
     - ``cos``, ``sin`` of ``360 n / N`` degrees, 30 fraction bits

Pipeline and timing
-------------------

Every multiplier is split over two register stages (``fg_spec_mul``, operand
chunks of 5 bits in the first stage and their sum in the second). Products of
operands wider than 20 bits are built from 17-bit digits and take two more
stages (``fg_spec_mul_wide``): full adders reduce the digit products to a sum
and a carry word before the register, and the last stage adds the two.

.. list-table::
   :header-rows: 1

   * - clocks
     - step
   * - 1
     - input register
   * - 8
     - angle lookup: fold, table read, products (4), angle sum, quadrant
   * - 4
     - ``rho cos(el)``
   * - 4
     - ``x`` and ``y``
   * - 4
     - element products
   * - 1
     - turn sums, modulo one turn
   * - 10
     - phase lookup: table read, offset in radians (2), first-order terms (2),
       second-order terms (2), sum, quadrant, rounding

The latency is fixed at 32 clocks in both builds: ``steer.valid`` is high
exactly 32 clocks after ``point.valid``.

Synthesis of the unit alone (``make synth-steer``) at the slow corner with a
1,667 ps clock estimated a slack of +1 ps (72,048 cells, 10,942 um^2). The
latest path is the first stage of a multiplier in the phase lookup. The
static timing of the netlist reads -240 ps.

The unit uses 102 two-stage multipliers in the large build and 76 in the small
build. Five of them, the sine products of the elevation lookup, have unread
outputs and are removed by synthesis. The offset-in-radians and element products
have one constant operand.

Accuracy
--------

Against float64 with the same saturation, the largest error of ``c_n`` and
``s_n`` is 0.574 LSB of the 17-bit format, over 40,000 random points in each
build with eight radii from ``2^-12`` to ``16 - 2^-12`` wavelengths. Rounding
alone accounts for 0.5 LSB. The error of ``u_n`` grows with ``rho``, so the
large radii carry most of the remainder.

Verification
------------

The testbench ``dv/unit/spec`` drives ``fg_steer`` and ``fg_spec`` together
(see the spectrum unit note). For this unit it checks every ``c_n`` and ``s_n``
against the float64 value within 0.75 LSB, and checks the latency and the
passed tag of every point. At an azimuth of 90 or 270 degrees ``x`` is exactly
0, so elements ``n`` and ``K - n`` must have the same ``c`` and ``s`` bit for
bit. The axis tests put every point there, over the whole radius range, which
exercises the quadrant fold at its edges. The long test list adds the radius
sweep that gives the accuracy figure above.

``fg_steer_chk`` asserts that the output valid follows the input valid by
exactly the latency, that azimuth, elevation and tag are passed along, that
outputs are known while valid, that no output reaches ``-2^17``, and that every
point lies inside the angle ranges.
