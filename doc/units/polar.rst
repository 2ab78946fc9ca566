Polarization unit (fg_polar)
============================

Design
------

The unit turns the pencil terms of each point of the polarization pass into
the record field of its source: the tilt, the three marks and the codes of
``mu1`` and ``mu2``, as the interface specification defines them under
"Polarization state", in the layout of the package's ``pol_state_t``. The
spectrum unit passes the terms on ``pencil``, and the
unit returns one field on ``pol`` for every point of the pass, 80 clocks later,
in the order of the points. It never stalls and nothing in it depends on the
data.

The work splits in two parts:

* once per dwell, from ``sub.start``, the terms of ``G0`` that whiten the
  pencil, the scale that turns its eigenvalues into absolute values, and the
  spread floor (``fg_polar_setup``);
* per point, a pipeline of 80 stages that whitens the pencil, finds its
  eigenvalues and null vector with one CORDIC vectoring, maps the null vector
  back to the polarization frame and finds the tilt with a second vectoring.

With ``G0 = [[a, b], [b, d]]``, ``Delta = det G0`` and ``r = sqrt(Delta)``, the
matrix ``M = [[r, 0], [-b, a]]`` gives ``M G0 M^T = a Delta I``. The pencil's
eigenvalues are therefore those of ``M Q M^T`` divided by ``a Delta``, and a
null vector ``x'`` of ``M Q M^T`` maps back to ``x = M^T x'``. Only one square
root per dwell is needed.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - port
     - type
     - use
   * - ``N``
     - parameter
     - elements, 16 or 10
   * - ``clk_i``, ``rst_ni``
     - input
     - clock and synchronous reset
   * - ``sub``
     - ``fg_sub_if.dst``
     - ``start``, ``noise_form``, ``gcoef``, ``recip``, ``recip_shift`` and
       ``ctx.thresh.pol_ratio``, ``ctx.thresh.pol_el_min`` of the active bank
   * - ``pencil``
     - ``fg_pencil_if.dst``
     - the pencil terms of each point, from ``fg_spec``
   * - ``pol``
     - ``fg_pol_if.src``
     - ``valid`` and the 64-bit ``state`` of one source, to ``fg_valley``

The pencil interface carries the spectrum unit's determinant operands, which
are the ``A`` terms of the point after the block shifts.

.. list-table::
   :header-rows: 1

   * - signal
     - bits
     - content
   * - ``valid``
     - 1
     - the terms belong to a point
   * - ``plus``
     - 37, signed
     - ``A00 + A11``
   * - ``minus``
     - 37, signed
     - ``A00 - A11``
   * - ``mixed``
     - 37, signed
     - ``A01``
   * - ``shift``
     - 8
     - ``2 sigma + tau``; the terms carry ``26 + shift`` fraction bits
   * - ``az``, ``el``, ``meta``
     - 16 each
     - the point's angles and search tag

``fg_spec`` raises ``pencil.valid`` ``14 + 2 (SPEC_II - 1) + ceil(log2 N) +
ceil(log2 K)`` clocks after ``steer.valid`` (21 in the large build, 23 in the
small), ten clocks (twelve in the small build) before the point's code leaves
on ``pval``. The tag is read from the spectrum unit's tag FIFO by a second
pointer. Every point raises ``pencil.valid``, and ``fg_polar`` keeps only those
whose tag has bits ``[15:14]`` equal to 3, the polarization pass of
``fg_valley``.

From a point's issue on ``point`` to its field on ``pol`` the delay is
``PP = PL + 72 - 2 SPEC_II`` (``pol_latency`` in ``fg_pkg``), 133 clocks in the
large build and 135 in the small.

Per-dwell setup
---------------

``fg_polar_setup`` sums the ``g`` terms into ``a``, ``b`` and ``d`` (21
fraction bits) in the clock of ``sub.start`` and then runs a fixed schedule on
one shared multiplier of 37 x 37 bits:

.. list-table::
   :header-rows: 1

   * - clock after ``sub.start``
     - step
   * - 1 to 5
     - products ``ad``, ``b^2``, ``a^2``, ``ab``, ``K (a + d)``
   * - 2 to 35
     - ``1/a`` by restoring division of ``a`` normalized to 33 bits
       (``fg_recip``, with a dividend of ``2^65 - 1``)
   * - 7
     - ``Delta = ad - b^2``, exact with 42 fraction bits
   * - 8 to 36
     - ``r = floor(sqrt(Delta 2^6))`` (24 fraction bits), one bit a clock
   * - 10 to 15
     - spread floor ``K (a + d) recip 2^(21 - recip_shift)`` with 62 fraction
       bits, saturated to 64 bits
   * - 36 to 41
     - scale ``recip * (1/a)``, cut to a 33-bit mantissa and its shift
   * - 37 to 43
     - products ``rb``, ``ra`` and the nine coefficients
   * - 44, 45
     - a common shift that brings the largest coefficient to 27 bits, and the
       same for ``(r, b, a)``

The setup's divider subtracts its 34 bits whole and takes one quotient bit a
clock, while the ranking unit's divider splits its 53-bit subtraction and takes
two. Both are ``fg_recip``, with the split as a parameter, because the split
here would move the scale, and with it clock 46, by 33 clocks.

The per-dwell terms hold from clock 46 until the next ``sub.start``. The first
point of the polarization pass must reach the unit after that. On the smallest
valid profile (one coarse column of two rows, 3x3 fine windows) it comes about
290 clocks after ``sub.start``, and the checker asserts the order.

The products of ``a``, ``b`` and ``d`` carry 42 fraction bits and are cut
by 8 bits before they form the coefficients. With ``det G0 >= 1/16`` the
largest coefficient is at least ``2^30`` at 35 fraction bits, so the common
shift below drops at least 5 more bits and the cut costs the 27-bit words no
precision. The coefficients are, with 35 fraction bits,

* trace row: ``a (a + d) / 2``, ``a (d - a) / 2``, ``-2 a b`` on ``plus``,
  ``minus`` and ``mixed``;
* difference row: ``(ad - 2b^2 - a^2) / 2``, ``(ad - 2b^2 + a^2) / 2``,
  ``2 a b``;
* cross row: ``-r b``, ``-r b``, ``2 r a``,

which give the trace of ``M Q M^T``, the difference of its diagonal terms and
twice its off-diagonal term.

Per-point pipeline
------------------

After stage 34 the eigenvalues and the null vector run side by side, so the
stage numbers of the two branches overlap.

.. list-table::
   :header-rows: 1

   * - stage
     - step
   * - 1
     - terms cut to 28 bits (``>>> 9``), pass test, elevation mark
   * - 2 to 5
     - nine products of a term and a coefficient
   * - 6
     - trace ``T``, difference ``D`` and cross term ``O``
   * - 7
     - ``(|D|, O)`` with three guard bits
   * - 8 to 29
     - vectoring, 22 iterations
   * - 30 to 33
     - gain correction, spread ``S = |(D, O)|``
   * - 34
     - ``T - S``, ``T + S`` (twice the whitened eigenvalues) and the null
       vector, ``(O, -(D + S))`` for ``D >= 0``, else ``(D - S, O)``
   * - 35 to 38
     - eigenvalues times the scale
   * - 39, 40
     - alignment to 62 fraction bits, saturated to 66 bits
   * - 41
     - offset ``2^-18 - 2^-38`` removed in the signal form, spread
   * - 42
     - spread mark, eigenvalue codes, leading one of ``mu2``
   * - 43 to 46
     - 32-bit windows of ``mu1`` and ``mu2`` at the leading one of ``mu2``,
       ``POL_RATIO`` times the ``mu2`` window, ratio mark
   * - 35, 36
     - null vector normalized to 28 bits
   * - 37 to 41
     - ``x = (r x'0 - b x'1, a x'1)``
   * - 42 to 46
     - rotation by ``-az``: radial and tangential parts of ``x``
   * - 47 to 50
     - tangential part times ``sin el``
   * - 51 to 53
     - ``p`` normalized to 28 bits, turned into the right half-plane
   * - 54 to 77
     - vectoring with angle, 24 iterations
   * - 78
     - angle rounded to 0.01 degree, reduced to ``[0, 18000)``
   * - 79
     - field, tilt cleared when a mark is set
   * - 80
     - ``pol`` register

The cosine and sine of ``az`` and the sine of ``el`` come from two pipelined
rotation CORDICs (``fg_polar_trig``, 22 iterations and 20-bit results with 18
fraction bits). Each starts on a delayed copy of the point's angle, so that its
result arrives in the stage that uses it.

The eigenvalues reach stage 40 as ``Pm 2^(63 + cs - ss - shift)``, where ``Pm``
is the scaled product, ``cs`` the coefficient shift, ``ss`` the scale shift and
``shift`` the pencil's. The sum is formed in stage 2 and travels beside the
data. For dwells with ``det G0 >= 1/16`` it lies between -100 and 80.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - note
   * - pencil terms after the cut
     - 28
     - largest below ``2^26``
   * - coefficients, ``(r, b, a)``
     - 27
     - largest below ``2^26``, per-dwell shift
   * - ``T``, ``D``, ``O``
     - 36
     - products truncated by 20 bits
   * - spread vectoring
     - 40
     - three guard bits
   * - twice the eigenvalues, null vector
     - 37
     - 
   * - scale
     - 33
     - top bit set
   * - ``mu1``, ``mu2``
     - 66 (67 after the offset)
     - 62 fraction bits
   * - tilt vectoring
     - 34, angle 28
     - three guard bits, angle in 0.01 degree with 12 fraction bits

The arithmetic of the unit keeps the whitened terms to about ``2^-30`` of their
largest magnitude, far inside the ``2^-20 t`` that the specification allows
for the block's arithmetic.

Multipliers
-----------

Every product uses ``fg_spec_mul_wide`` or ``fg_spec_mul`` of the spectrum
unit, so it is split over two register stages (four for operands wider than 23
bits).

.. list-table::
   :header-rows: 1

   * - step
     - products
   * - whitening (28 x 27)
     - 9
   * - gain correction (37 x 36)
     - 1
   * - scale (37 x 34)
     - 2
   * - ratio (33 x 17)
     - 1
   * - back mapping (28 x 27)
     - 3
   * - rotation (36 x 20)
     - 4
   * - ``sin el`` (37 x 20)
     - 1
   * - per-dwell setup (37 x 37, shared)
     - 1
   * - total
     - 22

Synthesis and layout
--------------------

With 18-bit folded columns and 17-bit ``g`` terms, synthesis of the unit alone
at the large build (``make synth-polar``), at the slow corner with a 1,667 ps
clock, estimated a slack of 2 ps (108,784 cells, 24,996 of them registers,
16,916 um^2). The latest path of that estimate is one stage of the spread
vectoring, a 40-bit add whose direction comes from the sign of the stage
before. The static timing of that netlist reads -312 ps, on the partial
products of the ``sin el`` multiplier behind the output register of the
elevation's CORDIC, which drives them with a fan-out of about 40 before
placement buffers it. ``make synth-polar`` has not been run on the wider
``g`` terms.

The layout of the unit whole (``make pnr UNIT=polar``) with the ``g`` terms at
21 fraction bits, the offset of the guard ``2^-19`` and the spread floor
``2^-20 K tr(G0^-1)`` starts from a synthesis of 109,511 cells (25,095 registers, 17,071 um^2)
whose estimate meets the clock by 9 ps. It routes every net with no violation
in 117,472 cells and 17,658 um^2. The worst setup and hold slacks are +92.5 ps
and +32.6 ps at the slow corner and +642.7 ps and +16.3 ps at the fast corner,
and the routed netlist is proved equal to the RTL.

Verification
------------

The testbench ``dv/unit/polar`` drives the unit alone in both builds. Its
generator draws pointing angles (evenly spread or random, with
``det G0 >= 1/16``), both spectrum forms and random ``POL_RATIO`` and
``POL_EL_MIN``, and for each dwell 48 pencils built from whitened eigenvalues
of these kinds: near-linear, round, a spread near the floor, tiny values of
the noise form, equal eigenvalues and all-zero terms. Points lie at random
angles, on the axes, at the zenith, on the horizon and on both sides of
``POL_EL_MIN``, and one in seven carries another pass in its tag. The
expected values are float64 evaluations of the specification's rules on the
exact terms, held to its accuracy bound with ``E_ij = 2^-20 t``. Marks within
that bound of their thresholds may take either value.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - content
   * - ``polar_large``, ``polar_small``
     - large, small
     - 24 dwells of 48 pencils, back to back and with gaps
   * - ``polar_large_reset``, ``polar_small_reset``
     - large, small
     - as above, with a reset after every 97th pencil, after which no state of
       a pencil from before it may appear, and the dwell's start again

The bound checker ``fg_polar_chk`` asserts the latency of 80 clocks for
exactly the points of the pass, that the per-dwell terms are ready before the
first of them, a tilt below 18000 that is 0 whenever a mark is set, zero
reserved bits, a ``mu1`` code not above the ``mu2`` code, and known values.
