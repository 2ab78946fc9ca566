Spectrum unit (fg_spec)
=======================

Design
------

The unit evaluates the reduced-dimension polarization spectrum of every grid
point that ``fg_steer`` delivers, using the subspace bank that stage B is
running (``sub``). It returns the spectrum code with the point's azimuth,
elevation and tag on ``pval``. The large build takes a point in every clock,
the small build one in every two clocks (``SPEC_II``). The unit never stalls
and its latency is fixed.

Per point, with ``X`` the ``K`` folded subspace columns and ``c_n``, ``s_n``
from the steering unit, the unit computes:

* ``W = X^T D``, that is ``W_k0 = sum_n X_kn0 c_n + X_kn2 s_n`` and
  ``W_k1 = sum_n X_kn1 c_n + X_kn3 s_n``;
* ``H = W^T W`` from three squares per column,
  ``H00 = sum W_k0^2``, ``H11 = sum W_k1^2`` and
  ``2 H01 = sum (W_k0 + W_k1)^2 - H00 - H11``;
* ``G = G0 + sum_n e_n g_n`` with ``e_n = c_n^2 + s_n^2 - 1`` and ``g_n`` the
  pointing coefficients, which equals ``sum_n (c_n^2 + s_n^2) g_n`` exactly;
* ``A = G - H`` in the signal form and ``A = H`` in the noise form;
* ``num = det A = ((A00 + A11)^2 - (A00 - A11)^2) / 4 - A01^2``, clamped at 0;
* ``pcode = min(floor(num * recip * 2^(32 - recip_shift)), 2^32 - 1)``.

Writing ``H`` and ``det A`` as sums of squares lets every wide product use the
squaring form of the multiplier, which needs three digit products instead of
four. The correction form of ``G`` keeps its products narrow, because ``e_n``
is within a few LSB of zero. ``G0`` and the coefficient sums ``g00 + g11``,
``g00 - g11`` and ``g01`` are constant over a dwell and are registered from the
bank two clocks after it changes, long before the first point reaches them.

Number formats
--------------

No step keeps fewer than 28 fraction bits from ``W`` through ``num``.

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - fraction bits
   * - products ``X c``, ``X s``
     - 36
     - 34
   * - ``W_k0``, ``W_k1``, ``W_k0 + W_k1``
     - 35
     - 30
   * - squares of ``W`` (truncated)
     - 42
     - 32
   * - ``e_n``, saturated
     - 20
     - 34
   * - ``H`` and ``G`` terms
     - 47
     - 32
   * - ``A00 + A11``, ``A00 - A11``, ``A01``
     - 36
     - 30
   * - squares of ``A`` (truncated)
     - 44
     - 32
   * - ``num``, clamped and saturated below 16
     - 34
     - 30

The scale uses the top 18 bits of ``recip``. This changes ``P`` by less than
``2^-17`` of its value, far inside the bound of the specification, and keeps
the last product to two digit products. A shift of 68 bits places the code and
saturates it. With ``recip_shift < 2`` every nonzero ``num`` saturates.

The width of ``W`` assumes columns of norm at most one, as the ranking unit
writes them. The saturation of ``e_n`` at ``+-2^-15`` is never reached with the
steering unit's accuracy (``|e_n| < 2^-16``).

Multipliers
-----------

Every multiplier is split over two register stages. ``fg_spec_mul`` forms the
partial products of the first operand with 5-bit chunks of the second in one
stage and adds them in the next. Operands wider than 20 bits are cut into
17-bit digits (``fg_spec_mul_wide``), whose digit products are added in two more
stages, each term truncated before the add. No adder is wider than 47 bits,
and each wide adder has its own stage.

``fg_spec_mul_bank`` holds the products of one step. With ``SPEC_II = 2`` each
multiplier serves two products of the bank, the first in the clock in which
the operands arrive and the second in the next. The operand registers load
only on a valid point, so they hold for both clocks, and the first result waits
one clock in a register. This adds one clock to each bank.

.. list-table::
   :header-rows: 1

   * - step
     - products (large)
     - multipliers (large, ``SPEC_II = 1``)
     - products (small)
     - multipliers (small, ``SPEC_II = 2``)
   * - ``X c``, ``X s`` (18 x 18)
     - 256
     - 256
     - 100
     - 50
   * - ``c^2``, ``s^2`` (18 x 18)
     - 16
     - 16
     - 10
     - 5
   * - ``e g`` (20 x 19)
     - 24
     - 24
     - 15
     - 8
   * - squares of ``W`` (35 bits, three digit products each)
     - 24
     - 72
     - 15
     - 24
   * - squares of ``A`` (36 bits, three digit products each)
     - 3
     - 9
     - 3
     - 6
   * - ``num * recip`` (35 x 19, two digit products)
     - 1
     - 2
     - 1
     - 2
   * - total
     - 324
     - 379
     - 144
     - 95

The small build without sharing would need 181 multipliers, so sharing keeps
52% of them.

Pipeline and timing
-------------------

Let ``s = 1`` when ``SPEC_II = 2`` and 0 otherwise, ``LW = ceil(log2(2K))`` and
``LK = ceil(log2 K)``. A bank of 18-bit products takes ``2 + s`` clocks, a bank
of wide products ``4 + s``, and each adder-tree level one clock.

.. list-table::
   :header-rows: 1

   * - clocks
     - step
   * - 1
     - operand register (loads on ``steer.valid``)
   * - ``2 + s``
     - products ``X c``, ``X s``
   * - ``LW``
     - sums to ``W``
   * - 1
     - operands ``W_k0``, ``W_k1``, ``W_k0 + W_k1``
   * - ``4 + s``
     - squares of ``W``
   * - ``LK``
     - column sums
   * - 1
     - ``H`` terms
   * - 1
     - ``A`` terms (``G`` arrives here through an alignment delay of
       ``LW + 2`` clocks)
   * - ``4 + s``
     - squares of ``A``
   * - 2
     - ``num``, then clamp and saturation
   * - ``4 + s``
     - product with ``recip``
   * - 2
     - shift, then saturation to the code

The latency from ``steer.valid`` to ``pval.valid`` is

``T_spec = 22 + 4 s + ceil(log2(2K)) + ceil(log2 K)``

which is 29 clocks in the large build and 33 in the small build. With the
steering unit's 32 clocks, a point issued on ``point`` returns on ``pval`` 61
clocks later in the large build and 65 in the small build. The azimuth,
elevation and tag wait in a register FIFO of
``2^ceil(log2(floor(T_spec / SPEC_II) + 2))`` entries (32 in both builds),
written on ``steer.valid`` and read when the code is registered.

Points must be at least ``SPEC_II`` clocks apart. The checker asserts it,
because a closer point would overwrite the operands of a shared multiplier.

Synthesis of the two units together, flat, at the slow corner with a 1,667 ps
clock and without layout, estimated a slack of +24 ps for the large build
(448,000 cells, 63,900 um^2) and +9 ps for the small build (174,000 cells,
25,300 um^2). The worst paths are the first multiplier stage behind the operand
registers of ``c_n`` and ``s_n``, which feed 16 multipliers each in the large
build, and the operand select of the shared multipliers in the small build.
Chunks of 6 bits missed the clock by 139 ps in the large build, and chunks of 4
bits took 14% more area.

Verification
------------

The testbench ``dv/unit/spec`` connects ``fg_steer`` and ``fg_spec`` and drives
the bank and the points itself. A generator writes, for each dwell, the folded
columns, pointing coefficients, ``recip`` and ``recip_shift`` built from the
specification's rules, and for each point the float64 spectrum with exact
``c_n`` and ``s_n``. Each dwell is one of:

* random orthonormal subspaces of dimension 1 to ``K``;
* the eigenvectors of a covariance of one to three emitters with random
  direction and elliptical polarization, in the signal form, or in the noise
  form when ``2M > K``;
* a forced noise form with ``r = K + 1`` or more;
* all-zero columns in the signal form (``P`` near 1, the code saturates) and in
  the noise form (``P = 0``).

Points are random, at the elevation edges, within three degrees of an emitter,
or exactly on it. About a quarter of them have ``P < 2^-10``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - content
   * - ``spec_large``, ``spec_small``
     - large, small
     - 8 dwells of 500 points, back-to-back at ``SPEC_II`` and with gaps
   * - ``spec_large_reset``, ``spec_small_reset``
     - large, small
     - as above, with a reset in mid-traffic in two dwells and a point in the
       first clock after it
   * - ``spec_large_sweep``, ``spec_small_sweep`` (long list)
     - large, small
     - 8 dwells of 5,000 points over eight radii from ``2^-12`` to
       ``16 - 2^-12`` wavelengths

Every code must lie within ``2^-20 + 2^-10 P`` of the float64 value (plus one
code for the floor). Every output must arrive exactly at the latency, in order,
with its azimuth, elevation and tag. The worst code error seen was 0.07 of the
bound. After a reset no output of a point from before it may appear.

The reset tests of both builds were also run by hand in Verilator, and in the
main simulator with the registers of either unit started from random two-state
values. All passed. These runs are not in the test lists.

``fg_spec_chk`` asserts the fixed latency, the passed azimuth, elevation and
tag, the spacing of inputs and outputs when ``SPEC_II = 2``, and known outputs
while valid.
