Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the block as it stands, one line and a reason each. Tests that fail
and are listed here are named in ``dv/known_failures.txt`` so that ``make test``
reports them without failing.

Failing tests
-------------

* ``top_six_circular_strong_large`` and ``top_three_circular_strong``: at 25 to
  30 dB the valleys of the noise-form spectrum fall below one step of the
  spectrum code (2^-32 of P). A patch of points then reads 0, ties go to the
  lowest key, and the reported point moves to the patch's corner, 0.2 to 0.8
  degree from the float64 model. A spectrum code with an exponent, or a floor
  in the noise form, is needed.
* ``top_five_circular_large``: in automatic mode two circularly polarized
  emitters each leave two fine valleys 0.2 to 0.5 degree apart below
  ``DEPTH_THRESH``, so five emitters are reported as six and one is dropped.
  Merging only identical coordinates is not enough, and the merge needs a
  separation rule.

Coverage
--------

* The checker cover point ``release_at_done_c`` of the Jacobi unit is never
  hit, because no testbench releases the results in the clock in which
  ``done`` rises.
* Not reached by any test: the cap of ``r`` at ``2 M_MAX`` in automatic mode
  in the ranking unit, the output saturation of the Jacobi rotator, and the
  unit-circle and numerator clamps of the spectrum unit.
* ``frontend_decimation_small`` is left out of the coverage run. The
  ``s_eventually`` property of the dwell checker keeps one waiting process per
  queued clock in Verilator and makes the test take about ten minutes there.
* The top-level testbench binds only the top-level checker, so the unit
  assertions run in the unit tests only.

Formal
------

* The descriptor queue's properties (exactly once, push order, at most 16
  entries) are a bounded check of depth 8, not a proof. The k-induction step
  was still undecided after ten minutes.
* Progress (every queued descriptor eventually starts or is rejected), record
  and dump data, the AXI4 handshake rules and the large build are not proved.
  The running dwell's span is left free in the queue proof.
* Some proof properties have no concurrent counterpart in the bound checkers
  yet: the settled ``next_time`` of ingest, the per-sequence-number
  scoreboard of the queue, and the commit, retire, address and free-count
  properties of the record buffer.

Mutants that survive
--------------------

Eight of the 30 rows of the mutation table are not caught by their tests.
``dv/mutants/survivors.txt`` lists each with what is known of it. None has
been proved equivalent, and none is waived.

Not run
-------

* Layout (``make pnr``), equivalence of routed netlists and the gate-level
  start from X have not been set up or run. They are release steps and run
  outside the per-landing checks.
* Timing is known only from synthesis estimates per unit at the slow corner,
  with margins of a few picoseconds on several units (see
  ``doc/synthesis.rst``). ``fg_steer`` misses its estimate by 2 ps (``make
  synth``), in the 74-bit sum of the wide multiplier's second stage. No layout
  has confirmed 600 MHz.

Weaknesses
----------

* A descriptor's grid profile is checked at push against the set that a dwell
  starting then would use. A ``CFG_COMMIT`` between push and start can give the
  dwell a profile that was never checked.
* A window must fit the elevation range, ``(S - 1) step <= (EL_COUNT - 1)
  EL_STEP`` for both window passes. Software must keep to this rule, because
  the push checks do not test it.
* Inside a fine window, ties in spectrum code are broken by the window's own
  column and row. This differs from angle order only where a window crosses
  the 0/360-degree seam.
* The 2^-14 eigenvalue bound assumes a normalized matrix (largest diagonal of
  at least 2^22). With exponent 0 and small entries the relative error grows.
* Six sweeps meet the eigenvalue target in the large build and five in the
  small. With fewer sweeps the record's eigenvalues follow the specified
  Jacobi schedule, not ``scipy.linalg.eigh``.
* At high SNR the automatic count depends on ``NOISE_FLOOR``. With its reset
  value of 1 the noise eigenvalues are a few field LSB, and the count can
  follow rounding in the eigensolver. The tests use 2^16.
* In random low-SNR scenes the design and the model disagree on a source in
  about one dwell in ten, where two valleys have nearly equal codes. The
  200-dwell latency test therefore checks headers, eigenvalues and latency
  only.
* The dump FIFO's exact cut point is not tested (a FIFO one beat shorter goes
  unnoticed), and after a cut software cannot tell how many beats were
  written.
* A result commits in its own clock only if every older slot has committed.
  This holds because late and overrun completions come at least a stage
  duration earlier, and a bound assertion checks it, but the record buffer
  does not handle the other order.
* An overrun completion of the covariance unit that still waits when its
  bank overruns again (``overrun`` not ready for about 256 clocks) would be
  lost. A bound assertion catches it.
