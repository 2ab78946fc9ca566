Reference model
===============

The reference model (``dv/model/fg_model.py``) is a transaction-level Python
model of the whole block, written from the interface specification. It turns a
snapshot stream, a list of descriptors and a configuration set into the
records the block must write, in sequence order. The top-level tests take
their expected records from it.

Design
------

The model follows the data path of the block, one function per stage:

* ``run_ingest`` replays the stream clock by clock: the four-clock spacing rule,
  the time counter, the PPS arm, disarm and load, and the stamp of every
  accepted beat.
* ``run_dwells`` queues the descriptors, compares every queued start time with
  the time counter plus the beats still to come in the running dwell, rejects
  late descriptors, starts dwells on the exact beat, applies the decimation,
  calibrates the snapshots with the dwell's coefficients (``calibrate``),
  corrects them with the dwell's coupling set (``couple``) and collects the
  dwell flags.
* ``real_transform``, ``covariance`` and ``normalize`` give ``y``, the exact
  50-bit covariance, the exponent, the 24-bit mantissas and the zero flag.
* ``eigen``, ``rank`` and ``fold`` give the eigenvalue fields, the sorted order,
  ``q``, the source limit, ``r``, the form, the folded 25-bit columns, the
  pointing-angle terms and the reciprocal of ``det G0``.
* ``spectrum``, ``pcode``, ``run_search`` and ``process_result`` evaluate the
  spectrum and its code, run the coarse, middle, fine and re-centre passes and
  the merge, and build the expected record.
* ``record_outcomes`` lists the other outcomes that the bounds allow (see
  "Acceptance").
* ``pencil``, ``polar_refs`` and ``polar_table`` give the polarization state of
  a source at any point, and what the bounds allow there (see "Polarization
  state").
* ``recentre_sizes`` gives a profile's re-centre sizes (see "Re-centre
  pass").
* ``latency_terms`` gives the terms of the specification's latency, and
  ``stage_timing`` the stage durations that ``run_case`` uses to predict
  overruns. A track dwell's stage B duration is in one function
  (``track_stage_b``).
* The export of a dwell (header and exact accumulators, beat by beat) comes
  from the same covariance and exponent, for every result and stage B overrun
  whose descriptor asked for one.
* The seed table is updated in sequence order by the model's own results, and
  a track dwell's windows are placed on the seeds of the model's seed-dwell
  result. Each expected track record lists those seeds, so that the testbench
  can check them against the block's own record of the seed dwell.

A case has one configuration set, or one per descriptor in push order when a
test changes the set between dwells.

Coupling correction
~~~~~~~~~~~~~~~~~~~

The coupling set of a configuration (``Config.couple``) is an ``N x N`` list
of ``(real, imaginary)`` codes with 16 fraction bits, and ``None`` stands for
the identity of reset. ``front_end`` calibrates the received beats and then
applies ``couple``, which forms every output channel from exact int64 products
and sums, rounds half up and saturates as calibration does. Each term is below
``2^35``, so int64 holds every sum. A beat is overrange when either step
saturates on any channel.

The model gives each dwell the coupling set of its own configuration. In the
block a set reaches the beats only through a commit that a start claims, so a
test that changes the coupling set commits it with the rest of the
configuration and gives the model one configuration per descriptor. The tests
write only the coefficients that differ from the pending set
(``couple_writes``).

Everything up to and including the mantissas and the zero flag is integer
arithmetic and bit-exact. The eigendecomposition is ``scipy.linalg.eigh`` of
the mantissa matrix, and the search runs on a float64 spectrum, so the values
after that point come with bounds.

The spectrum has three modes:

.. list-table::
   :header-rows: 1

   * - mode
     - columns
     - ``c_n``, ``s_n``
     - ``G``
     - use
   * - ``ref``
     - folded, 24 fraction bits
     - exact
     - ``G0`` from the pointing terms
     - expected records (the specification's ``P_ref``)
   * - ``fixed``
     - folded, 24 fraction bits
     - rounded to 17 fraction bits
     - per point from the rounded values
     - stand-in for the block in the accuracy run
   * - ``float``
     - unrounded eigenvectors
     - exact
     - exact ``G0``
     - the float64 model

The ``ref`` and ``fixed`` modes use the spectrum code for the search, so ties
are broken by key exactly as in the block. The ``float`` mode searches on ``P``
itself.

We also keep a float64 Jacobi solver (``jacobi_float``) that runs the round-robin
schedule of the pair groups for a given sweep count. It is used to state which
sweep counts meet the eigenvalue target and to widen the depth bounds of the
expected records, and it never replaces ``eigh`` for the expected eigenvalues.

Signal model
~~~~~~~~~~~~

``synthesize`` builds snapshots from emitters with azimuth, elevation,
polarization ``(gamma, eta)`` and power. The response of element ``n`` is
``exp(-j psi_n) b_n^T Xi h``, with ``Xi`` the polarization factor of the
reference paper's equation 2 in the convention of the specification
(``Xi = [[-sin az, sin el cos az], [cos az, sin el sin az]]``) and
``h = [cos gamma, sin gamma e^(j eta)]``. Source symbols and noise are complex
Gaussian, and the SNR is the emitter power over the noise power of one channel.
Samples are rounded half up and saturated to signed 16 bits, and a saturated
snapshot carries the overrange bit in ``tuser``.

Stage and record path clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Given stage durations, ``run_case`` applies the specification's stage rules
to every dwell that reaches the handoff and keeps the clocks it used in
``Expected.stages``, in the clocks of the model's stream (``line_clocks``).
Late and profile records have none, because their cause is a PPS load or a
dwell start that the test places.

.. list-table::
   :header-rows: 1

   * - key
     - value
   * - ``handoff``
     - clock of the covariance handoff, ``T_front`` after the last beat
   * - ``start``
     - clock of the stage B start, ``T_A`` after the handoff
   * - ``slack_a``, ``slack_b``
     - clocks by which the handoff clears the stage A bound and the stage B start clears the stage B bound, ``None`` while that stage has taken no dwell
   * - ``refused``
     - ``a`` or ``b`` for an overrun, ``None`` for a result
   * - ``strobe``
     - clock of a result's strobe, ``T_B + 1`` after the stage B start

``record_strobes`` turns a stretch of the record path into strobe clocks. It
takes the slots in sequence order, a result with its strobe clock or a late,
overrun or profile record with the clock in which it is ready (``ERROR_READY``
gives that clock from the cause). Error records are written one at a time,
``B`` beats each, from the later of their ready clock and the clock after the
last beat of the error record before. They pause in the clock before a
result's strobe and in the ``B`` clocks in which the result is written. An
error record strobes in the clock after its last beat, or in the clock after
the strobe of the slot before it if that is later. Records that are ready at
the first free clock in which one can start may be written in any order, also
when they became ready in different clocks of one pause, so the function returns the set of
strobe vectors over all these orders. It raises ``ValueError`` for the two
cases that the rule leaves open, results whose writes overlap and a slot that
would strobe after the result behind it.

With a result whose strobe comes at ``R``, an error record behind it strobes
as follows (``B`` is 9 in the small build and 12 in the large one):

.. list-table::
   :header-rows: 1

   * - ready
     - beats before the pause
     - strobe
   * - ``R - B - 1`` or earlier
     - ``B``
     - ``R + 1``
   * - ``R - k``, ``2 <= k <= B``
     - ``k - 1``
     - ``R + 2B + 1 - k``
   * - ``R - 1`` to ``R + B``
     - 0
     - ``R + 2B``

Bounds
------

.. list-table::
   :header-rows: 1

   * - quantity
     - held to
   * - timestamps, sequence numbers, flags, ``L``, exponent
     - exact
   * - ``M``, ``r``
     - exact, or another outcome that the bounds allow (see "Acceptance")
   * - eigenvalue fields
     - ``2^-14`` of the largest, plus one LSB for the field rounding
   * - azimuth and elevation of a source
     - one fine step of the model's estimate (azimuth modulo 36000), or of a
       further point of the source's cluster
   * - spectrum code of a source
     - the code range of the 3x3 fine neighbourhood of its estimate, for both
       eigensolvers, with the specification's subspace allowance
   * - polarization of a source
     - the specification's polarization bounds at the point the block reported

The code range of a point is set by ``spectrum_bound``. The block's ``P`` may
differ from the model's ``ref`` value by ``SPECTRUM_RELATIVE`` of ``P``, plus
``(T + F) / det G0``.
``T`` is the effect of ``c_n`` and ``s_n`` off by up to ``STEER_ERROR`` (one
LSB, ``2^-17``) on the terms ``A_ij = z^T S_ij z`` of ``A`` (``G - H`` or
``H``), and ``F`` the floor of the arithmetic, ``FLOOR_SQUARE t^2`` plus
``FLOOR_LINEAR t`` in the signal form, with ``t`` the sum of the terms and
their errors (``spectrum_absolute``). The constants are the specification's:
a relative ``2^-16`` and floors of ``2^-32`` and ``2^-33``.

That bound holds for the model's own folded columns. The block's columns come
from its own eigensolver, so ``code_ranges`` adds the specification's subspace
allowance ("Subspace bound"). Every folded value may be off by
``COLUMN_ERROR`` (``2^-22``), which enters the errors of the terms of ``A`` in
the same form as ``T``, and the subspace may be turned by an angle whose sine
is at most ``omega = b / (w - b)`` (``subspace_turn``, with ``b`` the
eigenvalue bound and ``w`` the gap at ``r``). ``turned_terms`` bounds the
turn in the frame of ``A``'s own eigenvectors, where a valley's change is of
second order, and ``spectrum_absolute`` forms ``T`` in that frame.
``reference_turn`` takes the larger ``omega`` of the converged and the Jacobi
solver's eigenvalues, and gives ``None`` where either gap is below ``2^-8`` of
the largest eigenvalue, where the subspace is not held.

``COLUMN_ERROR`` rests on measurement, not on a derivation. With the 25-bit
fold half an LSB (``2^-25``) left one ``mu2`` code of
``top_polar_noise_large`` a code outside its range before the turn was
bounded, and the Jacobi testbench puts the block's departure of ``V^T V``
from the identity at about ``2^-23`` per element. The turn is derived from the
eigenvalue bound. The self-test ``test_turned_subspace_stays_in_its_range``
turns the model's own subspace by ``2^-12``, ``2^-8`` and ``2^-6`` radians in
both forms and finds every ``P`` and pencil eigenvalue of the turned subspace
inside the allowance, and some ``P`` outside the range without it.

``code_ranges`` turns the interval into codes. The code truncates, so the
range runs from the code of the lowest value to the code of the highest.

Sources are matched by their angles, not by their order, because two sources
of almost equal depth may come out in either order.

Polarization state
------------------

``pencil`` evaluates the pencil of the specification at a list of points in
float64: ``Q`` from the same quadratic forms as the spectrum bound (the
spectrum's ``A`` with exact ``c_n`` and ``s_n``), ``G0`` from the ``g`` terms,
the eigenvalues of the whitened pencil less the column-scale offset, the tilt
of the null vector through ``Xi^-1``, and the bound ``e``. The terms ``d_ij``
and ``t`` come from ``spectrum_terms`` with ``COLUMN_ERROR``, as for the codes,
and the turn's ``u_kl`` from ``turned_terms``.
``polar_refs`` turns this into a ``PolarRef`` per point:

* the model's own marks, and the marks that are open (the ratio mark when the
  box of ``mu1`` and ``mu2`` within ``e`` holds values on both sides of its
  rule, the spread mark when ``|s_ref - F_pol| <= 2e``);
* the arc of tilts allowed for a determined source, ``tau_ref`` plus or minus
  the specification's tilt bound, in 0.01 degree;
* the ranges of ``mu1`` and ``mu2`` codes whose value lies in the
  specification's interval (``mucode_range``).

``process_result`` gives every reported source its own field (``polar``: tilt,
marks and codes at the model's point) and builds ``polar_table`` for the
points of every outcome and their further points, each with its neighbours
within the angle tolerance. Every count and column order that
``subspace_variants`` leaves open gives its own pencil, keyed by ``r``, and
two variants with the same ``r`` are united. A result below six sweeps takes
the pencil of its Jacobi subspace at its own sweep count, like the rest of its
fields. Below the fewest sweeps that meet the eigenvalue target (four in the
small build, five in the large one) the table has no reference, and only the
elevation mark and the rules that need none are held.

The block's marks must also agree with its own codes. ``coded_marks`` gives
the ratio and spread marks that hold for every value a pair of codes can
stand for, and ``polar_problems`` fails a field that contradicts them. This
rule applies where the bound leaves a mark open. With the 18-bit fold this
was always the case for the spread mark at a deep valley, because ``e``
(about ``8 10^-5``) was larger than ``F_pol / 2``. With the 23-bit fold ``e``
at the valley of a circular emitter was about ``3 10^-6`` (30 dB, 8,192
snapshots, both builds), against an ``F_pol`` of about ``1.5 10^-5``. The
25-bit fold and ``F_pol`` of about ``4 10^-6`` have not been measured this
way.

For the tests, ``true_tilt`` gives the tilt of a linear emitter in the frame of
any point (at the zenith the frame of the reported azimuth),
``major_axis_tilt`` the major axis of an emitter's ellipse, and
``dominant_tilt`` the specification's noise-free tilt of an elliptical emitter
with only its stronger dimension in the subspace.

The latency's polarization pass ``T_P`` is ``polar_pass``, and
``latency_terms`` adds it to stage B.

Acceptance
----------

Where a decision of the model is within its bounds, a correct block may decide
either way. ``dv/model/fg_accept.py`` therefore judges the block's own record
by conditions rather than by a list of outcomes, so its cost grows with the
grid points and the sources and never with the number of open decisions.
``result_context`` gathers what one result needs (grid, descriptor,
thresholds, subspaces), and ``check_result`` returns the problems of a decoded
record, an empty list when it passes. Counts, ``r``, sources and polarization
fields are judged here. Header, flags, eigenvalues, latency and dump stay with
the testbench's checker.

The subspaces are those of ``subspace_variants``: every count that the
eigenvalue bound leaves open, each with the turn of its two references
(``reference_turn``). Unlike the model's lister, a count that changes the
spectrum form is kept, and an automatic count that may leave ``r = 0`` is
searched as well. A swap of the columns at ``r`` needs a gap within twice the
bound, where the subspace is not held, so the lister's swapped orders add
nothing and are dropped. The record passes when, for one subspace with the
record's ``r``, every condition of the specification's "Merge" section holds.
Where the subspace is not held only the conditions that need no code range are
judged, as the specification's "Search" section lists them. As built:

* Code ranges come from ``code_ranges`` over the model's eigensolver and its
  Jacobi solver at the dwell's sweep count, with the subspace's turn, once per
  lattice point (the ``Ranges`` cache). The coarse grid and all fine windows are evaluated in
  one call each. A re-centre window is evaluated only where it certainly
  runs, and otherwise only at the points that a reported source needs.
* The coarse grid gives the possible entries, every point that can be a valley
  and that fewer than ``M_MAX`` sure coarse valleys lie certainly below. Each
  entry places its fine window, or with the middle pass one fine window per
  point of its middle window that can be the lowest. Each fine window places
  a re-centre window on every ``E`` of ``recentre_choices``
  (``plan_windows``).
* A source passes the placement rule in any of these windows where its point
  is off the inner edges, keeps the zenith rule, holds the source's code in its
  own range, and has no neighbour whose high end is below that code (on an
  equal code the source's key must be the lower).
* ``certain_regions`` finds the sets that certainly hold a valley. Around a
  possible valley of high end ``h`` it takes the connected points with a low
  end at or below ``h`` (8-connected, across the seam on a full-circle coarse
  grid) and keeps the set when none of its points is on an inner edge or in a
  zenith row. The lowest point of such a set is below every point around it.
* A coarse set is certainly an entry when the possible coarse valleys outside
  it with a low end at or below its high end hold fewer than ``M_MAX`` valleys
  (``valley_bound``, one per block of 2 x 2 points, the least over the four
  alignments of the blocks). Its fine sets are those of the first window it
  may place that lie off the inner edges of every other window it may place.
  A track dwell's windows on the seeds ``i < C`` certainly run. A re-centre window certainly runs when its fine
  window is the only one of its entry and ``recentre_choices`` gives one ``E``
  and a sure trigger.
* A certain set with no reported source in it is excused by a reported source
  within the separation of any of its points whose code is at or below the
  set's high end, by ``M`` at the limit with every reported code at or below
  that high end, in automatic mode by a high end at or above
  ``DEPTH_THRESH``, or by ``4 M_MAX`` disjoint certain sets whose high ends are
  below its low end.
* Polarization is judged by ``polar_refs`` and ``polar_problems`` at each
  reported point, with the subspace's turn, and with the reference of the
  converged subspace united with that of the model's Jacobi solver at the
  dwell's sweep count (``unite``), as the specification's "Subspace bound"
  allows either.

Below six sweeps the whole result follows the Jacobi solver at the dwell's
sweep count, as the testbench's expected records do. Its subspaces alone set
the code ranges, the reported codes are not held to them, and a reported
source counts with the low end of its point wherever a rule compares its code.
Below four sweeps in the small build and five in the large one the
polarization has no reference, and only the elevation mark, the marks that the
codes force, a zero tilt on a marked source and the zero bits are held.

The self-tests (``make test``, ``model_accept``) time one record of the large
build's target configuration (180 x 46 coarse points, six 41 x 41 fine
windows, re-centre windows of 63 x 7) in four cases and fail above 30 s. The
slowest is five emitters near the zenith, where every fine window allows many
placements of ``E``. The seconds of each case are in the test's log.

The conditions are necessary, not sufficient. These wrong records can pass:

* Sources drawn from windows that cannot all run together, for example from
  more than ``M_MAX`` coarse entries, or from two middle-pass centres of one
  entry. Each source is placed on its own.
* A source whose code is consistent with its own point's range but not with
  the codes of the other reported sources, because each source and each
  neighbour range are tested on their own.
* A source anywhere in a set of points that can be valleys, with a code within
  the range of its new point. At a deep valley such a set spans several fine
  steps, and near the array plane or along a ridge many more.
* A dropped or replaced valley that is not certain: a valley of a coarse entry
  that may not be in the list, of a window near whose inner edge the set of
  low points reaches, of a re-centre window whose trigger or ``E`` is open, or
  of a middle pass with more than one possible centre. With noise alone, or
  where many coarse valleys have overlapping ranges, nothing may be certain,
  and then any ``M`` up to the limit passes.
* A certain valley left out although the reported source within its
  separation, or the limit, would in fact have come after it in the merge,
  because a code that can be lower is enough to excuse it.
* Below six sweeps, any code at a point that can be a valley of the Jacobi
  solver's ranges, in the right order. Below four sweeps in the small build
  and five in the large one, any tilt, ratio and spread mark and ``mu``
  codes that agree with each other.
* Where the gap at ``r`` is below ``2^-8`` of the largest eigenvalue, any
  source at any point with any code, in the right order and separation, and
  any tilt, ratio and spread mark and ``mu`` codes that agree with each other.
  In ``long_large_latency`` this is 59 of the 200 results by the model's own
  eigenvalues. Their positions are held only where a test holds them to the
  float64 model or the truth on its own.
* Within the allowance, a code or a pencil eigenvalue of a subspace turned by
  up to ``omega``. At a small gap ``omega`` reaches ``2^-6``, and a valley's
  code range then spans several fine steps of points that can be valleys.
* A track record whose windows follow a wrong seed record of the block, since
  the seeds are taken from the block's own record of the seed dwell.
* Any header, flag, eigenvalue or timing field. The noise-form flag is not
  matched with the subspace that passed.

Two kinds of correct record can be refused. A certain valley that ``4 M_MAX``
lower valleys push out of the candidate pool is excused only when those
valleys are certain themselves. Below six sweeps the positions are held to the
ranges of the model's Jacobi solver, which the specification does not bound.

The case generator fails on a case with a record that is not callable, and
lists the others that have margins (``middle_pass`` has one, an order of
two valleys).

Files
-----

``dv/model/gen_cases.py`` writes every committed case into ``dv/tests/cases``
from fixed seeds. ``fg_model.py CASE --out DIR`` writes one case, including the
larger ones that are only generated at test time. Each case has these files,
all in hexadecimal unless stated:

.. list-table::
   :header-rows: 1

   * - file
     - one line per
     - content
   * - ``CASE.stream.txt``
     - beat
     - clocks since the previous line (decimal, at least 1), ``tuser``, ``tdata``
       with channel ``N-1`` first
   * - ``CASE.regs.txt``
     - testbench command
     - register writes of the configuration set and ``CFG_COMMIT``, the
       descriptor pushes, the PPS arm and ``pps_beat LINE OFFSET``, for a case
       whose descriptors are all pushed before the stream
   * - ``CASE.expect.txt``
     - record, in sequence order
     - ``kind seq id flags flag_mask M r e L start end last_line group checks
       angle_tol eig_tol``, then ``az el depth_low depth_high`` per source slot, then
       ``N`` eigenvalue fields, then ``tilt marks mu1 mu2`` per source slot
   * - ``CASE.cov.txt``
     - covariance entry
     - after a ``seq e zero`` line per result, the 50-bit entry and its 24-bit
       mantissa in stream order
   * - ``CASE.cfg.txt``
     - field
     - the configuration set by name
   * - ``CASE.desc.txt``
     - descriptor
     - ``push_at id start L D rho profile sources sweeps dump``

``last_line`` is the stream line of the dwell's last snapshot, for the latency.
``group`` is equal for results of one profile and sweep count, whose latency
must be equal. ``checks`` selects the header, counts, sources, eigenvalues,
latency and zero fields (bits 0 to 5).

``accuracy.py --write-eigen`` writes ``eigen_random_small.txt`` and
``eigen_random_large.txt``, 200 normalized covariances each from random
emitters, radii and SNRs. A line holds the mantissas in stream order, the
expected eigenvalue fields in descending order and the tolerance.

Cases
-----

.. list-table::
   :header-rows: 1

   * - case
     - build
     - content
   * - ``paper_small``
     - small
     - the reference paper's scenario (section 4.1): 20 dB, 100 snapshots,
       polarization (45, 15), 2 and 0.2 degree steps, elevation 0 to 30
   * - ``two_emitters``, ``three_emitters``
     - small
     - automatic count, and a fixed count of 3
   * - ``circular_linear``
     - small
     - a circular and a linear emitter with a fixed count of 2 (``r = 3``)
   * - ``pair_minimum``
     - small
     - -32768 in I and Q of both elements of pair 0 in two snapshots
   * - ``calibration``
     - small
     - channel gain and phase errors of up to 30 percent and 34 degrees, undone
       by the programmed coefficients
   * - ``all_zero``, ``dead_channel``
     - small
     - each with a fixed count and in automatic mode, no-source records
   * - ``high_snr_auto``
     - small
     - 60 dB with automatic count, where the noise floor decides
   * - ``seam_valley``, ``seam_last_column``
     - small
     - a coarse valley in the first azimuth column (fine valley at 359.6
       degrees), and one in the last column (358 degrees)
   * - ``el_edge_valley``
     - small
     - a valley at elevation 0
   * - ``one_cell_pair``
     - small
     - two emitters inside one 2-degree cell, both reported
   * - ``middle_pass``, ``sector_grid``
     - small
     - a 4-degree grid with a middle pass, and a grid that is not a full circle
   * - ``sequencing``
     - small
     - decimation, a gap, a dropped beat, a descriptor that falls inside a
       running dwell, back-to-back starts and a PPS load that makes a
       descriptor late
   * - ``overrun``
     - small
     - a dwell that ends while stage A is busy, one that ends while stage B is
       busy, and a result after both
   * - ``large_target``
     - large
     - the target configuration (180 x 46 coarse, six 41x41 windows, six
       sweeps), four emitters
   * - ``large_back_to_back``
     - large
     - 20 back-to-back dwells of 8,192 snapshots, generated at test time

Dwells of one case that are not back to back are separated by idle clocks
(20,000 in the small build, 40,000 in the large one), longer than either stage,
and back-to-back dwells of ``sequencing`` last 3,000 snapshots. ``run_case``
predicts overrun records when it is given the stage durations
(``StageTiming``). For the small build with grid profile 0 and five sweeps we
take stage B from the search unit's duration formula (8,650 clocks, plus the
re-centre pass at its reset size) and stage A
as the rest of the latency (5,300 clocks), and every overrun decision of the
``overrun`` case is at least 1,000 clocks clear of them (``gen_cases.TIMING``).

Accuracy runs
-------------

``accuracy.py`` runs 100 fixed-seed trials of the reference paper's scenario
with random bearings in the search range and compares the first source of a
fixed-point estimate with the float64 model. With ``--records FILE`` the
estimate comes from the records of a simulation instead (one record per line,
either the ``B`` beats of the record in memory, beat 0 first, or a packed
``record_t``), and ``--write-stimulus DIR`` writes the matching stream. Misses
are printed.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - fixed-point stand-in, ``G`` per point
     - 100 of 100 within one fine step
   * - the same with ``G`` held at ``G0`` (``--constant-g``)
     - 92 of 100, all misses in elevation below 9 degrees

``accuracy.py --eigen`` gives the worst eigenvalue error of the Jacobi
schedule over 200 random covariances, as a fraction of the largest eigenvalue.
Rotations are in float64, so these are the schedule's own limits, and a
fixed-point datapath adds its rounding on top.

.. list-table::
   :header-rows: 1

   * - sweeps
     - small build
     - large build
   * - 3
     - 2^-7.6
     - 2^-7.3
   * - 4
     - 2^-14.8
     - 2^-11.9
   * - 5
     - 2^-17.6
     - 2^-15.1
   * - 6
     - 2^-17.6
     - 2^-16.3

Four sweeps in the small build and five in the large one are the fewest that
meet ``2^-14``. The committed small-build cases use at least five sweeps,
except the all-zero case.

Merge study
-----------

``merge_study.py`` sets the reset ``MERGE_SEP``. Each trial synthesizes one
emitter at a random azimuth and elevation from a fixed seed, runs stage A and
the search with the cases' grids (0.2-degree fine step in the small build,
0.1 degree in the large one), and keeps the fine valleys within 8 degrees of
the emitter whose code is below the reset ``DEPTH_THRESH``. The distance of a
trial is the largest one from the deepest of these valleys to another, in
fine steps and measured as the merge measures it. The emitter counts as
reported twice when the merged list holds two of its valleys. An automatic
count reports both whenever ``q_c`` allows it, which holds for a circular
emitter and for any emitter beside others. The cases cover linear
polarization at 0, 30, 45, 60 and 90 degrees, circular, and three elliptical
polarizations, at 10, 20, 30 and 40 dB with 1,024 snapshots, plus the
reference paper's scenario. The low-elevation cases hold four of these
polarizations between 0 and 8 degrees elevation. The whole run takes about 20
minutes of CPU on three processes.

.. list-table::
   :header-rows: 1

   * - cases
     - build
     - elevation
     - trials
     - largest distance
     - reported twice at 4
     - reported twice at 24
   * - paper's scenario, 100 snapshots
     - small
     - 0 to 30
     - 600
     - 16
     - 1.5%
     - 0
   * - nine polarizations
     - small
     - 0 to 30
     - 2,880
     - 17
     - 1.8%
     - 0
   * - four polarizations, low
     - small
     - 0 to 8
     - 960
     - 16
     - 5.8%
     - 0
   * - nine polarizations
     - large
     - 0 to 80
     - 864
     - 22
     - 0.9%
     - 0
   * - four polarizations, low
     - large
     - 0 to 8
     - 400
     - 22
     - 9.0%
     - 0

In every trial the valleys of one emitter lay within two fine steps of each
other in azimuth. The distance is in elevation, along the valley of the
circular array, and 66 of the 68 splits at four fine steps in the full
elevation ranges were below 8 degrees elevation. Near the horizon the lowest
row of the grid is a valley of its own, so one emitter often leaves one valley
there and another about 3 degrees higher. The separation must exceed 22 steps,
and we chose 24. It also merges the valleys 0.8 and 1.6 degrees apart that one
circular emitter at 160 degrees azimuth and 15 degrees elevation leaves at
20 dB beside two others in ``top_snr_sweep_noise``, which needs at least 9
steps.

With ``--resolution`` the script places two emitters of equal power with the
paper's polarization at one elevation, a given distance apart in azimuth, and
counts the trials in which each has a source of its own (within half the
distance in azimuth and 3 degrees in elevation) with a fixed count of two.

.. list-table::
   :header-rows: 1

   * - conditions
     - distance (degrees)
     - ``MERGE_SEP = 0``
     - ``MERGE_SEP = 24``
   * - 20 dB, 100 snapshots, elevation 10 to 30 degrees
     - 10, 15, 20, 25, 30, 40, 60
     - 32, 80, 96, 98, 100, 98, 92
     - 32, 86, 96, 98, 100, 98, 92
   * - 20 dB, 100 snapshots, elevation 0 to 30 degrees
     - 10, 15, 20, 25, 30, 40, 60
     - 45, 77, 88, 90, 87, 77, 75
     - 47, 78, 90, 90, 87, 77, 79
   * - 40 dB, 1,024 snapshots, elevation 0 to 30 degrees
     - 2.6, 3.4, 4.2, 5, 6
     - 7, 7, 9, 11, 13
     - 0, 0, 0, 12, 13

At the paper's conditions the array limits the resolution, and the reset value
moves the counts by a few trials at most. At 40 dB the reset value merges the
few pairs closer than 4.8 degrees that the array resolves, nearly all of them
below 10 degrees elevation.

Re-centre pass
--------------

``Grid.recentre_along`` and ``Grid.recentre_across`` are ``None`` unless a
case sets them, and ``None`` stands for the build's reset value
(``Build.recentre_along``, ``Build.recentre_across``). ``recentre_sizes``
resolves them, and ``profile_valid`` and ``check_descriptor`` need the build
for it. ``register_writes`` and the case's ``cfg.txt`` hold ``RECENTRE[p]``
only for a profile that sets either field, so a case at the reset sizes
programs nothing. Note that a grid whose elevation span is shorter than the
reset window is not a valid profile, and such a case sets
``recentre_along = 0``. ``recentre_pass`` gives ``c T_R``, and
``latency_terms`` and ``track_stage_b`` add it.

``run_search`` runs the pass after each fine window, in the search of
expected records, in the float64 model and in the searches of the acceptance
rule alike. ``recentre_trigger`` finds ``E`` by (code, az, el) over
``inner_edges`` and applies the three conditions, ``recentre_lattice`` places
the window and shifts its rows, and ``scan_window`` applies the valley rule of
a fine window to it. The valleys of a triggered window go into the same
candidates as the fine valleys, once per point. Windows that do not trigger
are not evaluated, because their valleys are discarded and their placement is
not seen at the ports.

``recentre_study.py`` set the reset sizes. It synthesizes single emitters of
the paper's polarization (45, 15) at random azimuths and elevations below 6
degrees, at 30 dB and 2,048 snapshots, on the small build's paper grid and in
the large build's target configuration, and runs stage A and the search with
the pass off and at the given sizes. An emitter is lost when the first merged
valley lies more than 3 degrees from it. For every fine window that triggers
with the pass off, the script opens a probe window of 127 x 63 points placed
by the same rule, takes the lowest valley within 3 degrees of the emitter,
and finds the smallest sizes whose window holds it off its inner edges. It
also runs the 100 dwells of ``long_paper_accuracy`` through the float64
model, and with ``--fixed`` through the fixed-point stand-in. The default run
takes under a minute on three processes.

.. list-table::
   :header-rows: 1

   * - trials
     - build
     - lost without the pass
     - lost at reset
     - largest offset along, across
     - sizes needed
   * - 113, seed 8191
     - small
     - 49
     - 0
     - 30, 1
     - 33 x 5
   * - 113, seed 8191
     - large
     - 49
     - 0
     - 60, 2
     - 63 x 7
   * - 339, seed 9001
     - small
     - 155
     - 0
     - 30, 1
     - 33 x 5
   * - 339, seed 9001
     - large
     - 125
     - 0
     - 60, 2
     - 63 x 7
   * - 339, seed 8191, random polarization
     - small
     - 114
     - 2
     - 30, 1
     - 33 x 5
   * - 339, seed 8191, random polarization
     - large
     - 111
     - 1
     - 60, 2
     - 63 x 7
   * - 100 paper dwells, float64 model
     - small
     - 12
     - 0
     - 15, 1
     - 19 x 5

The largest along offsets come from a fine window whose lowest row is near 6
degrees and a valley on the horizon row, so the along sizes follow from the
6-degree bound of the loss and the fine step (30 steps of 0.2 degree, 60 of
0.1 degree). The large build's 63 is also the largest size the field allows.
Emitters of random polarization take a gamma between 0 and 90 degrees and an
eta of 0, 15, 45 or 90 degrees. The three that stay lost there are reported
at the right azimuth but more than 3 degrees off in elevation, all with a
gamma above 79 degrees, and the probe finds no valley within 3 degrees of
them either. At the reset sizes the fixed-point stand-in is
within one fine step of the float64 model in all 100 paper dwells.

Floor study
-----------

``floor_study.py`` set the width of the folded columns and the guard. Each
trial synthesizes emitters at 1,500 counts, runs stage A with the Jacobi
schedule at six sweeps and the search in automatic mode on a grid of the whole
sphere (the large build's target grid, and in the small build 2 degrees
coarse and 0.2 degree fine from 0 to 90 degrees elevation), once with the
float64 model and once in ``fixed`` mode for each fold. An emitter's error is
the distance, in fine steps, from the float64 model's valley nearest the
emitter to the nearest source of the fixed-point search, and an emitter whose
float64 valley lies more than 3 degrees away is not counted (none was). The
single emitters lie at elevations 2 to 20 degrees in steps of 2 and 30 to 60
in steps of 5, three random azimuths each, with the polarizations (60, 15),
(45, 15), (45, 90) and (30, 0) in turn. The groups are the emitters of the
reset-threshold tests of each build (four in the large build, two in the
small), on five seeds. Every SNR and dwell length thus has 132 emitters over
both builds. The run takes about 12 minutes of CPU on three processes
(``FG_MODEL_JOBS`` sets fewer), and ``--misses`` lists every emitter more than
one fine step off.

The study ran in two attempts. The first kept the 22 fraction bits of the
eigenvector read and varied the fold (``--variants fold``). The second widened
the read, the fold and the ``g`` terms together (``--variants port``), and the
chosen design is the second attempt's 24-bit read (``--variants chosen``).

For every width of the first attempt the guard is the largest power of two that
meets the bound of the specification's "Guard" in both builds, with the guard
applied to the product and the ``g`` terms at 19 fraction bits. The first column is the
18-bit fold of earlier releases (guard ``2^-13`` on the eigenvector, ``g``
terms at 17 fraction bits). The last two columns have guards that are not
derived and show where the floor still decides. Each entry is the number of
the 132 emitters within one fine step, and the largest error in fine steps.

.. list-table::
   :header-rows: 1

   * - SNR, snapshots
     - 18-bit fold
     - 19 bits, ``2^-15``
     - 21 bits, ``2^-16``
     - 22 bits, ``2^-17``
     - 22 bits, ``2^-16``
     - 22 bits, ``2^-18``
   * - 25 dB, 1,024
     - 123, 3
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 0
   * - 25 dB, 8,192
     - 126, 2
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 1
   * - 35 dB, 1,024
     - 121, 10
     - 128, 4
     - 130, 2
     - 132, 1
     - 130, 2
     - 132, 1
   * - 35 dB, 8,192
     - 123, 7
     - 127, 7
     - 127, 7
     - 129, 6
     - 128, 7
     - 131, 6
   * - 45 dB, 1,024
     - 125, 14
     - 129, 11
     - 130, 10
     - 130, 10
     - 130, 10
     - 132, 1
   * - 45 dB, 8,192
     - 131, 2
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 1
     - 132, 1

The derived guards are ``2^-13`` at 17 fraction bits, ``2^-14`` at 18,
``2^-15`` at 19, and ``2^-16`` at 20 and 21. A width of 19 bits is the
narrowest that puts every emitter at 25 dB within one fine step, and 22 bits
with ``2^-17`` the only derived fold that does so at 35 dB with 1,024
snapshots as well, so the first attempt took it. At 22 bits the fold's
rounding, the ``g`` terms and the eigenvector read take about ``2^-18.5``,
``2^-19`` and ``2^-19.5`` of the bound in the large build, so a guard of
``2^-18`` would need all three to be finer.

At 22 bits and ``2^-17`` five emitters stay more than one fine step off, all
at 6 degrees elevation or below except one of the reset-threshold group:

.. list-table::
   :header-rows: 1

   * - build
     - SNR, snapshots
     - emitter (az, el)
     - float64 valley
     - error (fine steps)
     - guard that brings it within one step
   * - small
     - 35 dB, 8,192
     - (123.06, 6.00), (45, 15)
     - (123.00, 5.80)
     - 2
     - ``2^-18``
   * - large
     - 35 dB, 8,192
     - (15.26, 4.00), (60, 15)
     - (15.30, 4.30)
     - 6
     - ``2^-19``
   * - large
     - 35 dB, 8,192
     - (230.00, 10.00), (60, 15), with the reset-threshold group
     - (230.00, 10.00)
     - 2
     - ``2^-18``
   * - large
     - 45 dB, 1,024
     - (120.89, 2.00), (45, 90)
     - (120.90, 2.10)
     - 2
     - ``2^-18``
   * - large
     - 45 dB, 1,024
     - (15.26, 4.00), (60, 15)
     - (15.30, 4.30)
     - 10
     - ``2^-18``

Their float64 valleys lie near or below the floor of about ``2^-32`` along
valleys that are long in elevation. A guard of ``2^-18`` or ``2^-19`` is not
reached by the bound while the eigenvector read has 22 fraction bits.

The second attempt reads the eigenvectors with 24 fraction bits (26-bit
words), folds them to 25-bit columns with 24 fraction bits and rounds the
``g`` terms to 21 fraction bits. The bound is then ``2^-19.36`` (large) and
``2^-19.78`` (small), so the derived guard is ``2^-19``, and the floor falls
to about ``2^-36``. In the table below the first column is the first
attempt's 23-bit fold as measured above, and the second the chosen design.

.. list-table::
   :header-rows: 1

   * - SNR, snapshots
     - 23-bit fold, read at 22 fraction bits, ``2^-17``
     - 25-bit fold, read at 24 fraction bits, ``2^-19``
   * - 25 dB, 1,024
     - 132, 1
     - 132, 0
   * - 25 dB, 8,192
     - 132, 1
     - 132, 1
   * - 35 dB, 1,024
     - 132, 1
     - 132, 1
   * - 35 dB, 8,192
     - 129, 6
     - 132, 1
   * - 45 dB, 1,024
     - 130, 10
     - 132, 1
   * - 45 dB, 8,192
     - 132, 1
     - 132, 1

Every emitter of the chosen design is within one fine step of the float64
model, the five misses of the first attempt included. The bound takes the
eigensolver's columns as orthonormal, and the specification's "Guard" gives
the measured departure of the Jacobi unit's own columns and what it leaves of
the guard's range.

Self-tests
----------

``dv/model/test_model.py`` (pytest) covers:

* the transform and covariance on hand cases, the full-scale pair, the exponent
  at its boundaries, rounding half up of negative mantissas and the exact zero
  product;
* the calibration rounding and saturation, and a case that needs it;
* the coupling correction: the identity set is exact, a two-channel case is
  worked by hand, either part saturates, a sum of parts in range saturates,
  the correction follows calibration, its saturation sets the overrange flag
  while the dead-channel test sees the received samples, the covariance and
  export come from the corrected beats, and the window writes leave out the
  coefficients that already hold their value;
* the spacing rule, PPS loads with and without a beat, the armed state at the
  clock of the pulse, and disarm;
* decimation, back-to-back starts, late rejection (together, inside a running
  dwell, after a backward load) and the dwell flags;
* the pair schedule against the reference paper's Table 1, every pair once per
  sweep, and six sweeps against ``eigh``;
* the ranking order, the strict count threshold, the noise floor, the fixed
  clamps, the noise form and ``COUNT_RULE``;
* the fold rounding and scale, and the det G low flag;
* the specification's spectrum against the reference paper's form with its
  polarization factor, in the signal and noise forms, for elevations from 3 to
  89 degrees;
* the code ranges holding the ``ref`` and ``fixed`` codes, and their width
  away from a valley;
* the spectrum code on hand values (zero, 1.0, 1.5, ``2^-8``, the smallest
  and largest codes), truncation and round trip, and unsigned order;
* the model's reset values of the thresholds and the latency of the target
  configuration;
* the seam, the elevation edges, plateaus, sectors, window edges, duplicate
  removal, the middle pass and two valleys in one coarse cell;
* the re-centre pass: a trigger on each of the four edges with its lattice and
  the valley beyond, the pass off, a corner, the shift into the elevation
  range, a zenith ``E``, flat and all-zero spectra, untriggered windows, a
  track dwell, the sizes and their profile check, ``RECENTRE[p]`` written only
  when set, and open triggers and placements within code ranges;
* the merge on hand pools: the strict separation in azimuth and elevation, the
  pool read in order, the seam, ``MERGE_SEP = 0`` and a pool filled by one
  cluster of valleys, which keeps a valley of another emitter out;
* the acceptance rule: merge orders of overlapping ranges, an absent valley
  that is not sure, the depth threshold and the comparison against other
  outcomes and further points;
* the record path clocks: error records on an idle path, ready together, ready
  from ``B + 1`` clocks before a result's strobe to the strobe, written across
  two results' pauses, and the cases that the rule leaves open;
* the record and file formats, a configuration set per descriptor, and both
  accuracy runs;
* the eigenvalue codes on hand values, truncation and their ranges; the tilt
  of a linear emitter at every tilt of the tests and at the zenith in the frame
  of another azimuth; the specification's examples of the dominant tilt; a
  linear emitter's tilt and codes, the marks of a circular emitter and of a
  low one; the table around a source, open marks and arcs across 0; the
  polarization pass and the record beats of both builds;
* that the committed stimulus is what the generator writes.

The whole suite takes about a minute.

Limits
------

The accuracy target compares the block with the float64 model, not with the
emitters. In 25 of the 100 trials of the paper's scenario the float64 model
itself is more than one degree from the emitter. Every one of these emitters is
below 13 degrees elevation, where a planar array determines elevation poorly,
and most of the estimates sit on the upper elevation edge of the grid. The
array of the cases (radius 0.75 wavelengths, dipoles 45 degrees from radial) is
our choice, because the reference paper gives neither.

The eigenvalue bound is ``2^-14`` of the largest field, and the largest field is
between ``2^26`` and ``N 2^27`` after normalization, so a correct design may
differ from the model by several thousand LSB in every noise eigenvalue. At
high SNR the noise mean then decides nothing, and ``q`` is only reproducible
when ``NOISE_FLOOR`` is well above the bound. Its reset value and the cases'
value are ``2^16``.

With the floating code, deep valleys keep their order and their shape, so the
zero-code patches of the earlier fixed-point code are gone. What remains is
the width of the bound. Near a flat valley (low elevation, or an emitter
whose valley is stretched along a ridge) neighbouring fine points differ by
less than the bound, and the block's valley may lie several fine steps from
the model's along the ridge. The clusters of the acceptance rule cover this,
at the price of accepting any point of the ridge. With fixed counts above the
number of emitters the extra sources are valleys of the noise, whose order the
bounds cannot fix, and such records are usually not callable. The random
dwells of ``long_large_latency`` therefore keep fixed counts at or below the
number of emitters and SNRs of 20 to 40 dB, and the generator fails when fewer
than 180 of the 200 results are callable.

The reset ``MERGE_SEP`` of 24 covers the largest split of the merge study (22
steps) by a margin of one step only, and a 41-point fine window of the large
build can hold two valleys of one emitter up to 39 steps apart. Two emitters
of equal power below 10 degrees elevation are often not both reported at the
paper's conditions at any distance, because one emitter's valleys along the
horizon take both sources, or a fine window centred on the coarse valley of a
ridge holds no valley at all.

For a simulation of the block, ``accuracy_case`` returns the stream of the 100
trials and expected records whose source 0 is the float64 model's estimate,
with any spectrum code allowed, so the testbench's record checker counts the
misses directly.

Interpretations
---------------

Where the specification leaves room, the model decides as follows:

* The gap and overrange flags come from every accepted beat from the dwell's
  first take to its last, taken or not, and so does a saturation in
  calibration or in the coupling correction. Those beats are corrected with
  the dwell's own sets. The dead-channel test looks at the received samples of
  the beats the dwell takes.
* Inside a fine window the key that breaks ties in the valley rule is the window
  coordinate, ``az_offset * SIZE + el_offset``, counted from the window's first
  azimuth and lowest elevation.
* A PPS load in the clock of the dwell's first beat does not set the time-load
  flag. A load in the clock of any later beat up to the last does.
* The pair schedule is the fixed position permutation. It reproduces Table 1 of
  the reference paper except that step 5 lists pair (5, 4) where the
  permutation gives (4, 5). The orientation matters only for the sign rule.
* A ``P`` of ``2^96`` or more gets the largest code. The specification says
  the datapath never forms such values, and no case reaches them. The smallest
  nonzero code for a nonzero ``P`` below ``2^-159`` is the specification's own
  rule.
* A fine valley found by two windows enters the candidate pool once, with the
  code it has in both.
* ``1/det G0`` is ``floor(2^s / det G0)`` with its MSB set. With the
  ``g`` terms at 21 fraction bits, ``det G0`` of the cases' pointing angles is
  ``2^-17.4`` (small build) and ``2^-18.2`` (large build) of its value away
  from that of the exact cosines and sines.
