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
  ``W_k1 = sum_n X_kn1 c_n + X_kn3 s_n``, exactly;
* in the noise form, a block shift of ``W`` by ``sigma`` bits (below);
* ``H = W^T W`` from three squares per column,
  ``H00 = sum W_k0^2``, ``H11 = sum W_k1^2`` and
  ``2 H01 = sum (W_k0 + W_k1)^2 - H00 - H11``;
* ``G = G0 + sum_n e_n g_n`` with ``e_n = c_n^2 + s_n^2 - 1`` and ``g_n`` the
  pointing coefficients, which equals ``sum_n (c_n^2 + s_n^2) g_n`` exactly;
* ``A = G - H`` in the signal form and ``A = H`` in the noise form;
* a block shift of the three terms ``A00 + A11``, ``A00 - A11`` and ``A01`` by
  ``tau`` bits;
* ``num = det A = ((A00 + A11)^2 - (A00 - A11)^2) / 4 - A01^2``, clamped at 0;
* the spectrum code of ``num * recip * 2^-recip_shift``, formed from a 19-bit
  mantissa of ``num``, the top 19 bits of ``recip`` and an exponent that
  collects ``sigma``, ``tau``, the position of the leading one of ``num`` and
  ``recip_shift``.

Writing ``H`` and ``det A`` as sums of squares lets every wide product use the
squaring form of the multiplier, which needs three digit products instead of
four. The correction form of ``G`` keeps its products narrow, because ``e_n``
is within a few LSB of zero. ``G0`` and the coefficient sums ``g00 + g11``,
``g00 - g11`` and ``g01`` are constant over a dwell and are registered from the
bank two clocks after it changes, long before the first point reaches them.
The columns are registered inside the unit for the same reason.

Block shifts
~~~~~~~~~~~~

A fixed-point code loses every valley below its step, and a floating code is
only as good as the numerator behind it. We keep range in two places, because
the two forms lose precision in different ways.

* In the noise form a valley is a point where ``W`` is small (circular and
  elliptical emitters) or nearly of rank one (linear emitters). ``det H`` is
  homogeneous of degree 4 in ``W``, so every ``W`` of the point is shifted left
  by a common ``sigma`` (0 to 42) that brings the largest ``|W_k0|`` or
  ``|W_k1|`` to bit 41 of its 44-bit word. The sums ``W_k0 + W_k1`` are formed
  before the shift and keep one bit of headroom. The exponent takes back
  ``4 sigma``.
* In the signal form ``H`` is close to ``G`` at a valley, so ``W`` cannot be
  scaled. ``W`` is kept exact with 41 fraction bits, the squares keep 40
  fraction bits, and ``G - H`` is an exact subtraction. The guard scale of the
  folded products, ``1 - 2^-19``, keeps the smallest eigenvalue of ``G - H``
  near ``2^-18`` of that of ``G``, so 40 fraction bits leave more than 18 bits
  below the deepest signal-form valley.

After the subtraction the three ``A`` terms of the point are shifted left by a
common ``tau`` (2 to 50) that brings the largest to bit 49 of the 51-bit word,
and the top 37 bits are the determinant operands. The exponent takes back
``2 tau``. Both shift counts are leading-zero counts of the OR of the terms'
magnitudes (one's complement), each in a stage of its own, and the shifts
follow in the next stage.

Number formats
--------------

Fraction bits are counted before the shifts. In the noise form ``H``, ``A``
and ``num`` carry ``2 sigma``, ``2 sigma`` and ``4 sigma + 2 tau`` more.

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - fraction bits
   * - folded columns ``X``
     - 25
     - 24
   * - pointing terms ``g_n``
     - 22
     - 21
   * - products ``X c``, ``X s``
     - 43
     - 41
   * - ``W_k0``, ``W_k1``, ``W_k0 + W_k1``
     - 44
     - 41
   * - squares of ``W`` (truncated)
     - 46
     - 40
   * - ``e_n``
     - 20
     - 34
   * - ``H``, ``G`` and ``A`` terms
     - 51
     - 40
   * - determinant operands
     - 37
     - ``40 + tau - 14``
   * - squares of the operands (truncated)
     - 46
     - ``52 + 2 tau - 28``
   * - ``num``, clamped
     - 44
     - ``24 + 2 tau``
   * - mantissa of ``num``, top of ``recip``
     - 19, 19
     - none
   * - their product
     - 40
     - none

The width of ``W`` assumes columns of norm at most one, as the ranking unit
writes them: then ``|W_k0|`` and ``|W_k1|`` are below ``sqrt(K)`` and
``|W_k0 + W_k1|`` below ``sqrt(2K)``, both under 4. ``e_n`` is not saturated,
because the steering unit keeps ``c_n`` and ``s_n`` within one LSB of the
cosine and sine, which bounds ``|e_n|`` by about ``2^-15.4``, inside the 20-bit
range of ``+-2^-15``. The checker asserts this bound on every point.

Spectrum code
~~~~~~~~~~~~~

With ``lz`` the leading zeros of the 44-bit ``num``, the 19-bit mantissa
``m`` is ``num`` shifted left by ``lz`` and cut to its top 19 bits, and
``r = recip[31:13]``. Their product lies in ``[2^36, 2^38)``, and its top bit
``L`` is 36 or 37. The code is

``E = L + 174 - lz - 4 sigma - 2 tau - recip_shift``

with the fraction taken as the 24 bits below bit ``L`` (truncated). A zero
``num`` gives the product 0 and the code 0. The constant is
``160 + (44 - 19) + (32 - 19) - 24``. The steps from the determinant squares
to the registered code, including the product with ``recip``, are a module of
their own (``fg_spec_code``). It takes the exponent parts of ``sigma``, ``tau``
and ``recip_shift`` as one input, in the clock of the squares, and its code
register drives ``pval.pcode``.

Range of the code
~~~~~~~~~~~~~~~~~

The largest ``num`` is below ``2^42`` for any input, since every determinant
operand is below ``2^36`` in magnitude, and the ``A`` terms are below ``2^48``,
so ``tau >= 2``. With ``lz >= 1``, ``sigma >= 0`` and ``recip_shift >= 0`` the
exponent is at most ``37 + 174 - 1 - 4 = 206``, so ``P < 2^47``.

For the smallest nonzero ``P`` we need ``recip_shift <= 36``. This holds
because ``det G0 <= (K/2)^2 <= 16`` (up to the rounding of ``g_n``) and the
ranking unit chooses the smallest shift that sets the top bit of ``recip``
(``D <= 64`` gives 0).

* Signal form: ``sigma = 0``, ``tau <= 50`` and ``lz <= 43`` give
  ``E >= 36 + 174 - 43 - 100 - 36 = 31``.
* Noise form: after the shift the largest ``W_k0`` or ``W_k1`` is at least
  ``2^41`` (in units of ``2^-41``), so ``H00 + H11`` is at least ``2^40`` in its
  own units and ``tau <= 9``. When ``4 sigma + 2 tau <= 127`` the exponent is
  at least ``36 + 174 - 43 - 127 - 36 = 4``. Otherwise ``sigma >= 28``, and
  ``W`` has at least ``sigma`` trailing zeros after its shift, so ``num`` is
  ``2^(4 sigma + 2 tau - 140)`` times the determinant of the integer Gram
  matrix of ``W``, which is at least 1 when it is not 0. Hence
  ``lz <= 183 - 4 sigma - 2 tau`` and ``E >= -9``.

Every nonzero code of the signal form has ``31 <= E <= 206``. In the noise form
the exponent can fall below 1 only where every ``W`` of the point is within a
few LSB (``2^-41``) of zero, the integer Gram determinant is small and
``det G0`` is close to 16. ``P`` can then reach about ``2^-168``, below the
``2^-159`` of the format, because the 41 fraction bits of ``W`` reach 7 bits
deeper than the 34 of the 18-bit columns did. ``E`` is formed at its full
signed width of 10 bits, and where it is below 1 for a nonzero product the code
register takes ``0x01000000``, the smallest nonzero code, as the specification
requires. The select is one compare on the 10-bit exponent ahead of the code
register and adds no clock. The checker asserts ``E <= 255``
before the cut to 8 bits, and that a nonzero product with ``E < 1`` gives
exactly ``0x01000000``. The bias stays at 160, because ``DEPTH_THRESH`` and
every stored code depend on it.

Accuracy
~~~~~~~~

Against a float64 evaluation with the same folded columns and exact ``c_n``
and ``s_n``, the code meets

``|P_hw - P_ref| <= 2^-16 P_ref + (1 + 2^-16) (T + F) / det G0``

with ``P_hw`` the value of the code and, with ``A`` from the float64
evaluation:

* ``T``, the effect of the steering terms. Each ``A_ij`` is a quadratic form
  ``z^T S_ij z`` of ``z = (c, s)``. With ``delta = 2^-17`` (the steering unit's
  error is below one LSB, and exactly one LSB where it saturates at 1),
  ``d_ij = 2 delta ||S_ij z||_1 + delta^2 sum |S_ij|`` and
  ``T = |A00| d11 + |A11| d00 + 2 |A01| d01 + d00 d11 + d01^2``.
* ``F``, the floor of the arithmetic. With
  ``t = |A00| + |A11| + |A01| + d00 + d11 + d01``, ``F = 2^-32 t^2`` in the
  noise form and ``F = 2^-32 t^2 + 2^-33 t`` in the signal form.

The relative term covers the 19-bit mantissas (``2^-18`` each), the truncated
fraction and the reciprocal. The ``t^2`` term covers the truncation of the
determinant operands to 37 bits (``1.5 2^-35 t^2``), and the ``t`` term the
absolute error of ``G - H`` (``K`` truncated squares and products of
``2^-40`` each). In the noise form the errors of ``H`` scale with
``2^-2 sigma``, so there is no absolute floor. A valley of a linear emitter in
the noise form is the weakest case: its depth relative to ``t^2`` is the
ratio of the two eigenvalues of ``H``, and below about ``2^-28`` the floor
exceeds ``2^-4`` of ``P``.

Multipliers
-----------

Every multiplier is split over two register stages. ``fg_spec_mul`` forms the
partial products of the first operand with 5-bit chunks of the second in one
stage and adds them in the next. The narrower operand is the second, so the
column products (25 x 18) and the corrections (23 x 20) have four chunks, as
the 18 x 18 products have. Operands wider than 23 bits (``SPEC_SINGLE_W``) are
cut into 17-bit digits (``fg_spec_mul_wide``), whose digit products take two
more stages: full adders reduce them to a sum and a carry word, each truncated to
the kept bits before the register, and the last stage adds the two words. The
truncation costs less than 2 LSB of the product. The 25-bit column value of
the ``X c`` and ``X s`` products is the exception. It stays whole
(``SPEC_COLUMN_SINGLE_W``), so the column products keep two stages and the
latency did not grow when the columns were widened. No adder is wider than 51
bits, and each wide adder has its own stage.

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
   * - ``X c``, ``X s`` (25 x 18)
     - 256
     - 256
     - 100
     - 50
   * - ``c^2``, ``s^2`` (18 x 18)
     - 16
     - 16
     - 10
     - 5
   * - ``e g`` (23 x 20)
     - 24
     - 24
     - 15
     - 8
   * - squares of ``W`` (44 bits, three digit products each)
     - 24
     - 72
     - 15
     - 24
   * - squares of the determinant operands (37 bits, three digit products
       each)
     - 3
     - 9
     - 3
     - 6
   * - mantissa times ``recip`` (20 x 20)
     - 1
     - 1
     - 1
     - 1
   * - total
     - 324
     - 378
     - 144
     - 94

The small build without sharing would need 180 multipliers, so sharing keeps
52% of them.

Pipeline and timing
-------------------

Let ``s = 1`` when ``SPEC_II = 2`` and 0 otherwise, ``LW = ceil(log2(2K))`` and
``LK = ceil(log2 K)``. A bank of narrow products takes ``2 + s`` clocks, a bank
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
     - ``W_k0``, ``W_k1``, ``W_k0 + W_k1`` and the OR of the magnitudes
   * - 1
     - ``sigma``
   * - 1
     - shift by ``sigma`` into the operand registers
   * - ``4 + s``
     - squares of ``W``
   * - ``LK``
     - column sums
   * - 1
     - ``H`` terms
   * - 1
     - ``A`` terms (``G`` arrives here through an alignment delay)
   * - 1
     - ``tau``
   * - 1
     - shift by ``tau`` into the operand registers, exponent part
   * - ``4 + s``
     - squares of the determinant operands
   * - 1
     - ``num``
   * - 1
     - clamp, leading zeros of ``num``
   * - 1
     - mantissa, exponent part
   * - ``2 + s``
     - product with ``recip``
   * - 1
     - code

The latency from ``steer.valid`` to ``pval.valid`` is

``T_spec = 24 + 4 s + ceil(log2(2K)) + ceil(log2 K)``

which is 31 clocks in the large build and 35 in the small build. With the
steering unit's 32 clocks, a point issued on ``point`` returns on ``pval`` 63
clocks later in the large build and 67 in the small build. ``sigma`` and the
exponent parts travel in delay lines beside the data. The azimuth, elevation
and tag wait in a register FIFO of ``2^ceil(log2(floor(T_spec / SPEC_II) + 1))``
entries (32 in both builds), written on ``steer.valid``. The output register
of the FIFO loads in every clock from the entry after the one whose code
leaves in that clock, so it meets each code in the code register of
``fg_spec_code``. Between points it shows the oldest waiting entry.

The clocks of a product bank, of a W column and of the code step are
functions of the shared package (``spec_mul_latency``, ``spec_wcol_latency``
and ``spec_code_latency``), which the modules and ``fg_spec`` use alike. An
elaboration check of each module compares its own stages with its function,
and ``fg_spec`` compares the sum with ``spec_latency``.

Points must be at least ``SPEC_II`` clocks apart. The checker asserts it,
because a closer point would overwrite the operands of a shared multiplier.

Each column of ``W`` is a module of its own (``fg_spec_wcol``) that holds its
copy of the steering terms, the registered subspace column, its ``4K``
products in one bank and the two sums. The module fixes the operand order of
the products, and the layout wrapper of one W column instantiates it as the
unit does. The squares have one more copy of the steering terms, so that no
register drives more than the two multipliers of its column. The shift counts
have a reset so that synthesis may copy them.

The determinant operands, that is the ``A`` terms after their block shift,
are registered as ``pencil_q`` in the same clock as their exponent part
(``pencil_exp_q``). They also leave the unit on ``pencil`` (``fg_pencil_if``)
as the pencil terms of the polarization unit, with the shift ``2 sigma +
tau`` and the point's tag. The tag is read from the tag FIFO by a second
pointer that advances with the shifted terms, so the code path is untouched.

Synthesis of the unit alone at the large build (``make synth-spec``), at the
slow corner with a 1,667 ps clock, estimated a slack of +2 ps (407,201 cells,
62,676 um^2). The latest path runs from a product of a W column into the
first level of its sum tree. The static timing of the netlist reads -245 ps,
from a bit of a registered column into the first stage of a multiplier. These
figures are from the RTL with 18-bit folded columns, and ``make synth-spec``
has not been run on the wider columns.

Verification
------------

The testbench ``dv/unit/spec`` connects ``fg_steer`` and ``fg_spec`` and drives
the bank and the points itself. A generator writes, for each dwell, the folded
columns, pointing coefficients, ``recip`` and ``recip_shift`` built from the
specification's rules, and for each point the float64 spectrum with exact
``c_n`` and ``s_n``, the bound above and the codes of ``P - bound`` and
``P + bound`` by the specification's formula. Each dwell is one of:

* random orthonormal subspaces of dimension 1 to ``K``;
* the eigenvectors of a covariance of one to three emitters with random
  direction and elliptical, circular or linear polarization at 20 dB per
  element, in the signal form, or in the noise form when ``2M > K``;
* the same at 60 to 80 dB per element (deep valleys), in the signal form and
  in a forced noise form with ``r = K + 1`` or more;
* a column of norm 1.1 along the steering of one point, so that ``G - H`` is
  indefinite near it and the numerator clamp acts;
* noise-form columns without sine parts, so that ``W_k1 = 0`` and
  ``det H = 0`` exactly while ``W`` is not zero (the code must be 0);
* all-zero columns in the signal form (``P`` near 1) and in the noise form
  (``P = 0``).

The large build's default tests add a floor dwell in the noise form. Its
pointing angles are spaced by ``180/K`` degrees, so ``det G0`` is 16 to within
the rounding of ``g_n``, and its only nonzero column values are one LSB in
``X_000`` and ``X_101``. Its seven points are chosen so that the cosine of
element 0 is within 0.01 LSB of 0, 1 or 2 LSB, which the steering unit's
0.75 LSB bound pins to that integer. ``W`` is then that integer times the
identity in its first two rows, the integer Gram determinant is 0, 1 or 16,
and ``P`` is 0, about ``2^-160`` or about ``2^-156``. The reference takes the
pinned cosine and no rounding term, so the bounds are tight, and the four
points at ``2^-160`` must read exactly ``0x01000000``. With the code stage as
it was before the clamp, ``spec_large`` failed on all four (code 0 and checker
errors). The small build cannot reach the clamp, because its ``det G0`` is at
most 6.25, which keeps ``P`` at ``2^-159`` or above.

Points are random, at the elevation edges, within three degrees or 0.05
degree of an emitter, or exactly on it, and 2% of them at an azimuth of 90 or
270 degrees.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - content
   * - ``spec_large``, ``spec_small``
     - large, small
     - 10 dwells of 500 points, back-to-back at ``SPEC_II`` and with gaps,
       and the floor dwell in the large build
   * - ``spec_large_reset``, ``spec_small_reset``
     - large, small
     - as above, with a reset in mid-traffic in two dwells and a point in the
       first clock after it
   * - ``spec_large_axis``, ``spec_small_axis``
     - large, small
     - 10 dwells of 500 points, every one at an azimuth of 90 or 270 degrees,
       over radii from 0.5 to ``16 - 2^-12`` wavelengths
   * - ``spec_large_sweep``, ``spec_small_sweep`` (long list)
     - large, small
     - 10 dwells of 4,000 points over eight radii from ``2^-12`` to
       ``16 - 2^-12`` wavelengths

Every code must lie between the two bounding codes, and a nonzero code must
have ``E >= 1``. When the bounds of two successive points do not overlap,
their codes must be in the order of the float64 values. Every output must
arrive exactly at the latency, in order, with its azimuth, elevation and tag.
After a reset no output of a point from before it may appear. In
``spec_large`` 106 points (160 in ``spec_small``) have ``P < 2^-60``, and 1,001
(1,000 in ``spec_small``) must read exactly 0. With 18-bit columns the worst code error seen was 0.74 of
the bound, in ``spec_small_sweep``. With the wider columns ``spec_small``,
``spec_small_reset`` and both sweeps reach 1.0 of the bound, at noise-form
points on an emitter whose code is 0 and whose bound reaches down to 0 (a
nearly linear ``H``, where the floor ``F`` dominates). Elsewhere the worst was
0.70 of the bound. The largest errors that we looked at were at the zenith,
where every ``c_n`` saturates one LSB below 1 and the term ``T`` dominates.

The reset tests of both builds were also run by hand in the main simulator
with the registers of both units started from random two-state values, and
passed. These runs are not in the test lists. The Verilator runs of the reset
tests have not been repeated since the floating code.

``fg_spec_chk`` asserts the fixed latency, the passed azimuth, elevation and
tag, the spacing of inputs and outputs when ``SPEC_II = 2``, known outputs
while valid, and ``|c_n^2 + s_n^2 - 1| < 2^-15`` on every point.
``fg_spec_code_chk`` asserts an exponent of at most 255 before it is cut to 8
bits, the code ``0x01000000`` for a nonzero product whose exponent is below 1,
and a code of at least ``0x01000000`` for every nonzero product.
