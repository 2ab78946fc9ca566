Coverage
========

Measurement
-----------

Line and branch coverage is measured in Verilator 5, because the simulator
counts neither. ``make coverage`` runs ``dv/coverage/run_coverage.py``, which
builds every testbench top once with::

   verilator --binary --timing --coverage-line --coverage-user --assert

and runs every line of the unit manifests (``dv/unit/*/tests.txt``) and of the
top-level manifest (``dv/top/tests.txt``) against that binary, with the
test's generator run first, exactly as the test runner does. A test counts
only when it passes by the runner's rule, and only passing tests contribute
data. The per-test files are rewritten so that every build names a source file
by its path in the repository, merged with ``verilator_coverage --write``, and
annotated with ``verilator_coverage --annotate`` (``build/coverage/annotated``,
with ``rtl.info`` beside it for lcov). Builds and tests run in parallel on all
cores.

Verilator's line coverage counts statement blocks, and it counts each arm of
every ``if``, ``case`` item and conditional operator as a branch point. We
report those two kinds as lines and branches. A source point counts once,
however many instances and builds contain it, and it is hit when any instance
in any test hit it. Note what this does not measure:

* continuous assignments have no points, and neither does code that no build
  elaborates (a generate branch for other parameters);
* toggle and expression coverage are not collected;
* an ``if`` arm that ends in a ``return`` from a function reads zero in
  Verilator 5.052, so such an arm needs an exclusion (one today).

The figures cover ``rtl/`` only. The bound checkers (``*_chk.sv``) and the
generated steering table are left out, and so are the points listed in
``dv/coverage/exclusions.txt``.

Checks
------

The run ends with ``N passed, N failed`` and exits non-zero on any failure.

* Each unit (a folder under ``rtl/``) is one check, ``coverage_<unit>``: at
  least 90% of its lines and at least 90% of its branches, the
  specification's figure. The total is one more check, ``coverage_total``.
* The cover points of each unit (cover properties of its checker, and
  covergroups or cover properties of its testbench) are one check,
  ``coverage_<unit>_covers``, which needs every point hit at least once.
* A miss whose check name is listed in ``dv/known_failures.txt`` is reported
  as known and does not fail the run. A test listed there by its own name is
  treated the same way.
* A build that fails, any other test that fails, a missing file, an unparsed
  line of a coverage file or of the exclusions, and an exclusion that matches
  no point are failures.

``build/coverage/report.txt`` holds the figures per unit and per file, the
cover points with their hit counts, every exclusion with the points it
removed, every point not hit, excluded points that were hit anyway, and the
time of each build and test. ``--only NAME`` runs a subset, and ``--reuse``
reports again on the data of the last run, which is quick when only the
exclusions changed.

Exclusions
----------

An exclusion names a file, a selector and a point kind, then its reason. The
selector is ``*``, a line range or a quoted piece of the line's text, which
keeps the entry valid while the file changes around it. The kind can be
narrowed to one point label as the report prints it (``branch/cond_else``).

.. list-table::
   :header-rows: 1

   * - file
     - points
     - reason
   * - ``fg_steer_table_pkg.sv``
     - all
     - generated constant table, its functions run only at elaboration
   * - ``fg_cov.sv``
     - else arm of the range guard in ``entry_row`` and ``entry_col``
     - called only for entries below ``ENTRIES``
   * - ``fg_jacobi.sv``
     - ``N > 2`` guard in ``source_of``
     - ``N`` is 10 or 16
   * - ``fg_jacobi.sv``
     - saturation of the eigenvector read
     - unit-norm columns never reach the +-2 range of the read format
   * - ``fg_jacobi_vect.sv``
     - zero arm of the arctangent table
     - the iteration index stays below ``THETA_FRAC``
   * - ``fg_jacobi_ctrl.sv``
     - ``default`` of the state case
     - all four values of the two-bit state are listed
   * - ``fg_valley_scan.sv``
     - saturation of the column position
     - a pass has at most ``az_count + 2`` columns
   * - ``fg_ingest_cal_lane.sv``
     - ``if`` arm of ``limit``
     - ends in a ``return``, which Verilator does not count

Results
-------

The figures below were measured by ``dv/coverage/run_coverage.py``, the
command behind ``make coverage``. It ended with ``17 passed, 1 failed``, the
miss being the Jacobi cover point listed under Not covered.

Every unit and top-level test was run except ``frontend_decimation_small``.
Under Verilator that test takes about ten minutes instead of seconds, because
the queue progress property of the dwell checker (``s_eventually``) keeps one
waiting process for every clock in which a descriptor is queued. Without it
the front-end units still reach every line and branch. ``dv/coverage/left_out.txt`` lists
it, and ``--all`` runs it. A test contributes only when it passes, so the
three top-level tests listed as known failures, which failed here too, added
nothing.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - top-level tests alone (lines, branches)
   * - common
     - 1/1, 100%
     - 4/4, 100%
     - 100%, 100%
   * - cov
     - 42/42, 100%
     - 56/56, 100%
     - 100%, 96.4%
   * - csr
     - 104/104, 100%
     - 116/116, 100%
     - 100%, 100%
   * - dma
     - 66/66, 100%
     - 132/132, 100%
     - 100%, 98.5%
   * - dwell
     - 66/66, 100%
     - 89/89, 100%
     - 100%, 97.8%
   * - ingest
     - 16/16, 100%
     - 28/28, 100%
     - 100%, 100%
   * - jacobi
     - 83/84, 98.8%
     - 83/84, 98.8%
     - 98.8%, 96.4%
   * - rank
     - 112/112, 100%
     - 115/116, 99.1%
     - 93.8%, 98.3%
   * - rvt
     - 6/6, 100%
     - 10/10, 100%
     - 100%, 100%
   * - spec
     - 59/62, 95.2%
     - 68/68, 100%
     - 93.5%, 100%
   * - steer
     - 31/31, 100%
     - 4/4, 100%
     - 100%, 100%
   * - valley
     - 74/74, 100%
     - 141/141, 100%
     - 100%, 99.3%
   * - total
     - 660/664, 99.4%
     - 846/848, 99.8%
     - 98.2%, 98.6%

The testbenches hold no covergroups. The cover properties of the bound
checkers are reached by the unit tests, because the top-level testbench binds
only the port checker.

.. list-table::
   :header-rows: 1

   * - unit
     - cover point
     - hits
   * - cov
     - ``c_refuse_both``, ``c_start``
     - 1354, 54
   * - dma
     - ``c_dump_overflow``, ``c_dump_hold``, ``c_dump_interleave``
     - 135, 64602, 148
   * - jacobi
     - ``release_at_done_c``, ``back_to_back_c``
     - 0, 1080
   * - rank
     - ``c_overrun``, ``c_noise_form``
     - 4, 14
   * - valley
     - ``c_dump``, ``c_sources``, ``c_middle``, ``c_open``
     - 38, 33, 7, 8

The run of 131 tests (48 of them top-level) took about six minutes on eight
cores that other jobs shared, most of it in the two top-level builds.

Not covered
-----------

* ``fg_jacobi_rot.sv``: saturation of a rotated word at either end of the
  32-bit Jacobi range. No test reaches it. Only a matrix near the top of the
  normalized range can push a rotated value that far.
* ``fg_rank.sv``: the cap of the subspace dimension ``r`` at ``2 M_MAX`` in
  automatic mode. No test has more than ``2 M_MAX`` eigenvalues above the
  threshold in automatic mode. It is reachable (a low ``auto_thresh`` on a
  noise-only dwell) and wants a test.
* ``fg_spec.sv``: the clamp of the unit-circle error ``c^2 + s^2 - 1`` at
  its 20-bit limit, and the clamp of the numerator at the top of its range.
  No test reaches either.
* The Jacobi checker's cover point ``release_at_done_c`` (results released in
  the clock in which ``done`` rises) is not hit, because no testbench releases
  that early.
