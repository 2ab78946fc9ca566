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
data. The per-test files are merged with ``verilator_coverage --write`` into
``build/coverage/merged.dat``, which ``verilator_coverage --annotate`` can show
against the source. Builds and tests run in parallel on all cores. A build is
stopped after an hour, and a test after 900 s unless its manifest line sets
its own limit.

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

* Each unit (a folder under ``rtl/``) is one check: at least 90% of its lines
  and at least 90% of its branches, the specification's figure. The total is
  one more check.
* The cover points of each unit (cover properties of its checker, and
  covergroups or cover properties of its testbench) are one check, which
  needs every point hit at least once.
* A test listed by its own name in ``dv/known_failures.txt`` is reported as
  known and does not fail the run, as in the test runner.
* A missing tool, a build that fails or runs out of time, any other test that
  fails, an unparsed line of a coverage file or of the exclusions, a merged
  file without line, branch or cover points, and an exclusion that matches no
  point are failures.

Ahead of the tables, the run prints every point that is still not hit after
the exclusions (``not hit:``, with its file, line, column, kind and label).

Exclusions
----------

An exclusion names a file, a selector and a point kind, then its reason. The
selector is ``*``, a line range or a quoted piece of the line's text, which
keeps the entry valid while the file changes around it. The kind can be
narrowed to one point label as the ``not hit:`` lines print it
(``branch/cond_else``).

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

The figures below were measured by ``make coverage``
(``dv/coverage/run_coverage.py``) inside ``make ci`` on a clean clone, which
ended with ``21 passed, 0 failed`` after 1,038 s on eight cores shared with
the other steps of the run. Every unit and top-level test of
``dv/unit/*/tests.txt`` and ``dv/top/tests.txt`` was run, and every one
passed except ``top_reset_thresholds_large``, a listed known failure. The
long measurements of ``tests_long.txt`` are not part of the coverage run.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - common
     - 9/9, 100%
     - 21/22, 95.5%
   * - cov
     - 43/43, 100%
     - 46/46, 100%
   * - csr
     - 118/118, 100%
     - 134/134, 100%
   * - dma
     - 124/124, 100%
     - 236/236, 100%
   * - dwell
     - 49/49, 100%
     - 76/76, 100%
   * - ingest
     - 35/35, 100%
     - 41/41, 100%
   * - jacobi
     - 92/92, 100%
     - 96/96, 100%
   * - polar
     - 102/104, 98.1%
     - 70/72, 97.2%
   * - rank
     - 112/112, 100%
     - 116/116, 100%
   * - rvt
     - 6/6, 100%
     - 10/10, 100%
   * - spec
     - 78/78, 100%
     - 76/76, 100%
   * - steer
     - 31/31, 100%
     - 4/4, 100%
   * - valley
     - 147/147, 100%
     - 215/215, 100%
   * - total
     - 946/948, 99.8%
     - 1141/1144, 99.7%

Every cover point of the bound checkers and of the top-level testbench was
hit: common 4 of 4, cov 4 of 4, dma 8 of 8, jacobi 2 of 2, rank 3 of 3,
valley 25 of 25 and top 19 of 19. The top-level points include the corner
cases of the test plan: two emitters in one coarse cell
(``c_one_cell_pair``), a valley on the 0/360-degree seam (``c_seam_valley``),
a valley on an elevation edge (``c_el_edge_valley``), all-zero input
(``c_all_zero_input``), a dead channel (``c_dead_channel``), and a ring full
while dwells arrive (``c_ring_full_commit`` and ``c_ring_full_result``), and
those of the covariance export and of track mode (``c_export_*``,
``c_track_*``, ``c_seeds_empty``, ``c_truth_near``). Every unit checker is
bound in the top-level testbench of both builds.

Not covered
-----------

* ``fakeregfile_model.sv``: the unknown read of a word written in the same
  clock. Every caller avoids that read.
* ``fg_polar.sv``: the saturated eigenvalue code (a value of 2 or more) and
  the clamp of a lifted eigenvalue below the fixed-point range. Neither value
  occurs for the pencils of the tests, whose whitened eigenvalues lie near 0
  and 1.
* ``fg_polar.sv``: a rounded tilt of exactly 18000, which reads as 0. The
  tests reach no tilt that rounds to 180.00 degrees from below.
* ``fg_polar_setup.sv``: the arm in which the back-mapping words need no
  shift. No set of pointing angles in the tests reaches it.
