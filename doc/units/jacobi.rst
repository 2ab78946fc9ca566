Jacobi unit (fg_jacobi)
=======================

Design
------

The unit computes the eigenvalues and eigenvectors of the normalized covariance
by the parallel cyclic Jacobi method of the reference paper ("FPGA
Implementation of DOA Estimation Method Based on Polarization Sensitive
Array", section 3.3). It holds the whole symmetric matrix ``A`` and the
transposed eigenvector matrix ``V^T`` in registers, ``N x N`` words of 32 bits
each, indexed by position.

There are ``K = N/2`` rotation units (``fg_jacobi_unit``). Unit ``i`` owns
positions ``p = 2i`` and ``q = 2i + 1``, that is the two rows ``p`` and ``q``
of ``A`` (its block row) and of ``V^T``. In every step each unit annihilates
``a_pq`` with one rotation, and all ``K`` rotations of a step are disjoint.
A unit contains:

* a vectoring unit (``fg_jacobi_vect``) that turns its 2 x 2 diagonal
  block into a rotation angle and then into CORDIC direction bits
* one rotator (``fg_jacobi_rot``), a CORDIC rotation pipeline with gain
  compensation that accepts one pair per clock and may take any unit's angle.

The controller (``fg_jacobi_ctrl``) runs the load window, the step schedule
and the result hold. The matrix entries stay where they are during a step and
move only between steps.

Exchange between steps
~~~~~~~~~~~~~~~~~~~~~~

After every step the contents of the positions are permuted by register
assignment. Position ``x`` receives the row and column of position
``pi(x)``, and ``V^T`` row ``x`` receives row ``pi(x)``:

* ``pi(0) = 0``, ``pi(1) = 3``, ``pi(2) = 1``
* ``pi(x) = x + 2`` for odd ``x`` from 3 to ``N - 3``
* ``pi(N - 1) = N - 2``
* ``pi(x) = x - 2`` for even ``x`` from 4 to ``N - 2``

Positions 1 to ``N - 1`` form one cycle of length ``N - 1``, so the
permutation returns to the identity after a sweep of ``N - 1`` steps, and
every index pair meets exactly once per sweep. This is the input and output
exchange of the paper's equation 28. For ``N = 10`` the pairs it produces are
the groups S1 to S9 of the paper's Table 1. The paper lists the fourth pair of
S5 as (5, 4), and the permutation gives (4, 5). The order within a pair only
decides which index is ``p``.

Rotation
~~~~~~~~

For the pair ``(p, q)`` the rotation ``R`` is the identity except
``R_pp = R_qq = cos t``, ``R_pq = sin t`` and ``R_qp = -sin t``. The unit
applies ``A <- R^T A R`` and ``V <- V R``. Every update is the same plane
rotation of a pair ``(x, y)`` by ``+t``:

``x' = x cos t - y sin t``, ``y' = x sin t + y cos t``

with the following pairs:

.. list-table::
   :header-rows: 1

   * - pass
     - pair
     - angle
   * - left, on column ``c``
     - ``(a_pc, a_qc)``
     - own ``t``
   * - right, on row ``r`` and column block ``j``
     - ``(a_r,2j , a_r,2j+1)``
     - ``t`` of unit ``j``
   * - eigenvectors, component ``n``
     - ``(v_pn, v_qn)`` of ``V^T``
     - own ``t``

Each unit rotates ``3N`` pairs per step (48 in the large build). Both copies
of an off-diagonal block ``(i, j)`` are rotated by the lower unit's angle
first. Unit ``i`` then forms the same pairs, in the same order, as unit ``j``
does on the transposed copy, so the two copies stay bit-identical and ``A``
stays symmetric without a transpose network. On the diagonal block the second
pass writes the new ``a_pq`` into both ``a_pq`` and ``a_qp``.

Angle
~~~~~

The vectoring unit reads ``a_pp``, ``a_pq`` and ``a_qq`` in step clock 0.
It registers the two diagonal entries, forms ``a_qq - a_pp`` in the next
clock, and then rotates the vector ``(|a_qq - a_pp|, sign(a_qq - a_pp) 2
a_pq)`` onto the x axis in 28 iterations at 37 bits with 2 guard bits. A unit
needs one angle per step, so a single stage runs the iterations, one per
clock, with a variable shift. Iteration ``m`` turns the vector toward the x
axis, clockwise when ``y >= 0``, with the shifted operands ``x >> m`` and
``y >> m`` truncated, and adds or subtracts ``atan(2^-m)`` from a table
rounded to 30 fraction bits. The accumulated angle is ``2t``, and ``t`` is its
half, taken by an arithmetic shift. The special cases override it:

* ``a_pq = 0`` gives ``t = 0`` and sets the unit's bypass flag, with which the
  rotators pass the pair through unchanged (the compensation multiplies by
  exactly one), so a diagonal matrix is returned untouched with ``V = I``
* ``a_qq = a_pp`` gives ``t = (pi/4) sign(a_pq)``.

Angles are held in radians with 30 fraction bits. A second single-stage loop
then converts ``t`` into the direction bits of CORDIC rotation mode, one bit
per clock. Bit ``m`` is set, a turn by ``+atan(2^-m)``, when the residual is
zero or positive, and the residual then loses or gains the table entry. It runs in step with the first pair, so bit ``m`` is driven from
the residual in the clock in which that pair is in rotator stage ``m``, and
from a stored copy for the rest of the step. The direction bits and bypass
flags of all units are broadcast to every rotator, and each rotator stage
picks the bits of the unit named by its pair.

Rotator
~~~~~~~

The rotator works at 38 bits (the 32-bit word, two bits for the CORDIC gain
and for a pair norm up to ``2^31``, and 4 guard bits). Each of its 28 stages is
one add and one subtract. The shifted operand is rounded half up through the
adder's carry input (``floor(v 2^-m)`` plus bit ``m - 1`` of ``v``), because
truncation alone moved the trace by about ``2^-19`` of the largest eigenvalue
over six sweeps.

Gain compensation multiplies by ``K = 0x26dd3b6a * 2^-30`` (30 bits, the
inverse of the CORDIC gain) in three stages: four partial products of at most
20 x 16 bits, two partial sums, and one 53-bit sum. The result is rounded half
up to the 32-bit word and saturated as it is written back. A bypassed pair is
neither turned nor scaled, and comes out unchanged.

Step schedule
-------------

Step clock 0 is the first clock of a step. A pair issued at step clock ``s``
is read from the registers in that clock and written back at the end of step
clock ``s + 32``. ``ITER_V`` and ``ITER_R`` are both 28. They and the 30
fraction bits of the eigenvector words are constants of the shared package
(``JAC_ITER_V``, ``JAC_ITER_R`` and ``JAC_V_FRAC``), so that the layout wrapper
of one rotation unit (``fg_jacobi_rot16_wrap``) builds the same unit as
``fg_jacobi``.

.. list-table::
   :header-rows: 1

   * - step clock
     - event
   * - 0
     - every unit reads its diagonal block
   * - 2
     - vectoring starts from the registered difference
   * - ``ITER_V + 3 = 31``
     - angle captured, and left-pass pairs issued, one per clock
   * - ``31 + N``
     - eigenvector pairs issued, one per clock
   * - ``31 + max(ITER_R + 6, 2N) = 65``
     - right-pass pairs issued, one per clock
   * - ``96 + N``
     - last write-back
   * - ``97 + N = T_step - 1``
     - exchange by register assignment

The right pass waits until both columns of its first block are written back.
The eigenvector pairs fill the gap between the passes, which holds while
``2N <= ITER_R + 6``.

Duration
--------

Duration depends on ``N`` and the dwell's sweep count ``S`` only. There is no
early exit.

``T_step = 31 + max(ITER_R + 6, 2N) + N + ITER_R + 5 = 98 + N`` for ``N <= 17``

``T_A,jacobi = N(N+1)/2 + S (N - 1) T_step``

``eig.done`` is first high ``T_A,jacobi`` clocks after the clock in which
``mat.start`` is accepted. The first term is the load window.

.. list-table::
   :header-rows: 1

   * - build
     - ``T_step``
     - clocks per sweep
     - ``S = 6``
     - ``S``
   * - small (``N = 10``)
     - 108
     - 972
     - 5,887
     - ``55 + 972 S``
   * - large (``N = 16``)
     - 114
     - 1,710
     - 10,396
     - ``136 + 1,710 S``

The architecture budget is 200 clocks for the load and 120 clocks per step
(10,800 for six sweeps at ``N = 16``). The register ahead of the vectoring
subtraction costs one clock per step, ``S (N - 1)`` clocks per dwell. The sweep count is clamped to 2 to 8,
the range accepted at the descriptor push.

Interface behaviour
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - behaviour
   * - ``mat.ready``
     - high only when the unit is idle and its last results are released, the inverse of ``stat.stage_a_busy``
   * - ``mat.start``
     - accepted only while ``mat.ready`` is high, captures ``ctx``, ``exponent`` and ``zero`` and sets ``V = I``
   * - ``mat.valid``
     - the ``N(N+1)/2`` entries in the clocks after the start, one per clock, loaded as ``a_ij = a_ji = 16 m_ij``
   * - ``eig.done``
     - level, high from the end of the last sweep until the clock after ``release_results``
   * - ``eig.eig[i]``
     - final ``a_ii``, signed, 4 fraction bits, in original index order, and zero while ``done`` is low
   * - ``eig.ctx``, ``exponent``, ``zero``
     - as captured at the start, held until the next start
   * - ``rd_en``, ``rd_col``
     - ``rd_data`` holds the eigenvector of ``eig[rd_col]`` two clocks later
   * - ``rd_data[n]``
     - component ``n``, signed 26-bit, 24 fraction bits, rounded half up from 30
   * - ``release_results``
     - sampled while ``done`` is high, and the unit is idle from the next clock
   * - ``rst_ni`` low
     - discards a dwell in progress and held results, and the unit is idle and ready in the first clock after reset

A start while the unit is busy is a protocol error of the covariance unit, is
ignored, and is flagged by the checker.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - matrix words
     - signed 32-bit, 4 fraction bits below the mantissa LSB
   * - eigenvector words
     - signed 32-bit, 30 fraction bits
   * - vectoring datapath
     - signed 37-bit
   * - rotator datapath
     - signed 38-bit, 4 guard bits
   * - angle and residual
     - signed 32-bit radians, 30 fraction bits
   * - gain constant
     - unsigned 30 fraction bits

Eigenvalues stay below ``2^31`` because the trace of the loaded matrix is at
most ``16 N (2^23 - 1)``. A column norm, and so every pair, is bounded by the
largest eigenvalue.

Verification
------------

The testbench (``dv/unit/jacobi``) drives 200 random mantissa matrices per
build through the stream interface, reads every eigenvector through the read
port, and releases the results after a random delay. The matrices come from a
NumPy generator in five families: random positive semidefinite, low rank plus
noise, clustered eigenvalues, nearly diagonal, and all zero. Each has its
largest diagonal between ``2^22`` and ``2^23 - 1``, except the zero family.
Expected values come from ``scipy.linalg.eigh`` on the mantissa matrix.

The checks, with ``lambda_max`` the largest reference eigenvalue:

* every sorted eigenvalue field divided by 16 within ``2^-14 lambda_max``
* ``|V^T V - I| <= 2^-16`` element by element, from the 26-bit read port.
  The run also prints the largest absolute row sum of ``V^T V - I``, which
  bounds its 2-norm and enters the specification's guard derivation
  ("Guard").
* the sum of the eigenvalue fields divided by 16 within ``2^-18 lambda_max``
  of the mantissa trace
* the projector onto the top 1, 2 and 3 eigenvectors within ``2^-12`` of
  the reference projector, element by element, where the eigengap below the
  subspace is at least ``2^-8 lambda_max``, which makes the check immune to
  eigenvector signs
* the specification's subspace bound ("Subspace bound"): for every ``r`` from
  1 to ``N - 1`` whose gap ``w`` is at least ``2^-8 lambda_max``, the 2-norm
  of the difference between the projector onto the unit's ``r`` leading
  eigenvectors and that of the nearer of two references is at most
  ``b / (w - b)``, with ``b = 2^-14 lambda_max``. The references are the
  eigendecomposition of the generator and the model's float64 Jacobi solver
  at the run's sweep count, which the generator writes for five to nine
  sweeps. The testbench takes the 2-norm from a cyclic Jacobi routine of its
  own on the symmetric difference and prints the worst ratio to the bound and
  the worst backward error ``sin theta w / (1 + sin theta)`` that it implies
* an all-zero matrix returns zero eigenvalues and ``V = I``
* the same duration for every dwell of a run. The run repeats its last case
  with one more sweep and prints the clocks per step and the fixed part.
* the same eigenvalue fields and duration when that case runs once more and
  its results are released in the clock in which ``done`` rises.

With ``+reset_test`` the testbench first resets the unit in the load window,
in the middle of a sweep and in the result hold. The unit must be idle and
ready in the first clock after each reset, and the next dwell starts in that
clock. The same tests pass from a random two-state initial state of the unit.

A second testbench checks the rotator and the vectoring unit bit for bit
against a Python model of the iterations described above (Angle and Rotator),
with both units alone at the build's unit count. Each rotator run drives
11,520 pairs, one per clock, in batches of 48 under one table of direction
bits and bypass flags: full-range words, words of random magnitude, the
extreme words and pairs near the saturation limit. About 6% of the pairs
saturate an output. The vectoring unit gets 1,500 blocks, including equal
diagonals, zero and tiny off-diagonal entries and full-range words, and its
28 direction bits and bypass flag are compared after the step schedule's
timing. Note that the unit's own matrices never reach the saturation, because
every pair is bounded by the largest eigenvalue.

The checker ``fg_jacobi_chk`` asserts the duration formula on every dwell,
start only while ready, ``busy = ~ready``, ``done`` held until release and
ready after it, the entry stream inside the load window, results stable and
``A`` symmetric while held, and the read data two clocks after ``rd_en``. The
checker ``fg_jacobi_vect_chk`` of each vectoring unit asserts that the angle
is taken in exactly the clock after the last iteration, and that a block
starts only once the direction bits of the last one are all out.

The measured worst cases over 200 cases per row are:

.. list-table::
   :header-rows: 1

   * - build
     - sweeps
     - eigenvalue error
     - ``V^T V - I``
     - trace error
     - projector error
   * - large
     - 4
     - ``2^-14.2``
     - ``2^-21.1``
     - ``2^-21.1``
     - ``2^-7.5``
   * - large
     - 5
     - ``2^-17.1``
     - ``2^-21.1``
     - ``2^-20.8``
     - ``2^-11.3``
   * - large
     - 6
     - ``2^-22.0``
     - ``2^-22.9``
     - ``2^-20.8``
     - ``2^-17.1``
   * - small
     - 4
     - ``2^-15.9``
     - ``2^-21.3``
     - ``2^-22.0``
     - ``2^-11.1``
   * - small
     - 5
     - ``2^-23.1``
     - ``2^-23.0``
     - ``2^-22.0``
     - ``2^-16.1``
   * - small
     - 6
     - ``2^-23.7``
     - ``2^-23.1``
     - ``2^-22.0``
     - ``2^-17.9``

The rows of the manifest's tests (six sweeps in the large build, five and six
in the small) are from the 26-bit read port. The rows of four and five sweeps
in the large build and four in the small are from the earlier 24-bit port and
were not run again, so their ``V^T V - I`` column reads the coarser port. The
largest absolute row sum of ``V^T V - I`` at the 26-bit port is ``2^-20.7``
and ``2^-20.9`` at six and eight sweeps in the large build, and ``2^-21.3``,
``2^-21.5``, ``2^-21.3`` and ``2^-21.4`` at five to eight in the small build.

The subspace check of the manifest's tests gives these worst cases, all from
covariances with clustered eigenvalues except at six to eight sweeps in the
small build:

.. list-table::
   :header-rows: 1

   * - build
     - sweeps
     - largest ratio to the bound
     - largest implied backward error
   * - large
     - 6
     - 0.327
     - ``2^-15.6``
   * - large
     - 8 (50 cases)
     - 0.0040
     - ``2^-22.0``
   * - small
     - 5
     - 0.083
     - ``2^-17.6``
   * - small
     - 6, 7 and 8
     - 0.0028
     - ``2^-22.5``

Against the eigendecomposition alone the large build misses the bound at six
sweeps (about ``2^-13.6`` in a run of this testbench outside the make
targets), because six sweeps do not converge the eigenvectors of a cluster of
nearly equal eigenvalues. The float64 solver at the same sweep count follows
the unit's own path, which is why it is the second reference.

Two and three sweeps miss the eigenvalue target in both builds. Four sweeps
meet it on this set, at ``N = 16`` with almost no margin, and miss the
projector bound. We therefore state that six or more sweeps meet every check
at ``N = 16``, and five or more at ``N = 10``. The manifest runs six and eight
sweeps in the large build (200 and 50 cases) and five to eight in the small
one (200 cases each), one reset test and one CORDIC test per build. The whole set takes
under a minute.

Timing and area
---------------

The whole unit was synthesized through its wrapper (``fg_jacobi_wrap``) at
the large build for the slow corner of ASAP7 at 1,667 ps.

.. list-table::
   :header-rows: 1

   * - effort
     - cells
     - registers
     - area (square micrometres)
     - slack, estimate (ps)
     - slack, netlist (ps)
   * - high
     - 217,643
     - 42,295
     - 32,591
     - +9
     - -267
   * - medium
     - 228,572
     - 42,295
     - 33,278
     - +9
     - -323

At high effort the latest path by the estimate runs from the bypass flag of a
vectoring unit through the broadcast direction bits into a rotator stage.
At medium effort it is the vectoring subtraction from the registered diagonal
entries (``a_pp_q`` to ``diff_q``), followed by the first stage of the
rotation product with 26 ps to spare. The diagonal entries are registered in
the vectoring unit because the subtraction straight from the broadcast
storage registers missed the clock by 42 ps at medium effort.

Limits
------

* The error bounds are relative to the largest eigenvalue and assume a
  normalized matrix (largest diagonal at least ``2^22``). With exponent 0 and
  a small diagonal the absolute error of a few word LSB is unchanged, so the
  relative error grows.
* Four sweeps may meet the eigenvalue target for a given matrix but are not
  guaranteed to.
