Search sequencer (fg_valley)
============================

Design
------

The unit runs stage B of a dwell. It issues grid points to the steering and
spectrum pipeline, finds the valleys of the returned spectrum codes, issues
the merged valleys once more for their polarization states, and completes the
result record. A search dwell places its fine windows from a coarse pass, and
a track dwell places them on the seed table. When the profile asks for it, a
re-centre pass follows the fine pass and searches beyond the edge of each
fine window whose lowest point lies on an inner edge. The unit is split in
eight modules, connected by name:

* ``fg_valley`` captures the dwell, runs the schedule, issues the points and
  feeds the spectrum dump;
* ``fg_valley_plan`` forms the setup products and places the windows of every
  pass, including the re-centre trigger mask;
* ``fg_valley_scan`` holds the line buffers, the 3x3 valley test, the middle
  window minimum, the inner-edge minima of the fine windows, the coarse list
  and the candidate pool;
* ``fg_valley_min`` is a running minimum whose compares are registered ahead
  of its select;
* ``fg_valley_merge`` reads the pool into the accepted list;
* ``fg_valley_list`` is a sorted list of keys with shift insertion and
  optional removal of duplicate coordinates;
* ``fg_valley_seeds`` holds the seed table and the copy of it that a running
  track dwell uses;
* ``fg_valley_record`` collects the polarization states, counts the sources
  and assembles the record.

On ``sub.start`` the unit captures the grid profile, the automatic-count mode,
``DEPTH_THRESH``, ``MERGE_SEP``, ``sources_max``, the track bit and every
record field of the active bank, so the bank may change once ``sub.busy`` is
high. ``sub.busy`` and ``stat.stage_b_busy`` are high from the clock after the
start up to and including the clock of ``result.valid``. A start while busy is
ignored, and the checker flags it.

Each issued point carries a 16-bit tag on ``point.meta``, which the pipeline
returns unchanged. The tag is private to the unit:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - ``[15:14]``
     - pass (0 coarse, 1 middle, 2 fine, 3 polarization)
   * - ``[13:11]``
     - window of the pass, or the list entry of a polarization point
   * - ``[10]``
     - first point of the window
   * - ``[9]``
     - first point of a column
   * - ``[8]``
     - last point of the pass
   * - ``[7]``
     - point of a re-centre window (pass field 2)
   * - ``[6:0]``
     - row within the column

The tag is private except for the polarization pass. ``fg_polar`` takes the
pencil terms of the points whose pass field is 3 and returns one state per
point, in issue order, on ``fg_pol_if``.

Passes
------

The coarse pass runs column by column with elevation fast. A full-circle grid
issues the last column first and the first column again at the end
(``AZ_COUNT + 2`` columns), so every centre column sees both of its wrap
neighbours. An open grid issues ``AZ_COUNT`` columns.

After the coarse pass the unit places ``M_MAX`` windows, one a clock, around
the entries of the coarse list. An empty entry is centred on the first grid
point (``AZ_START``, ``EL_START``). For a window of size ``S`` at step ``s``
with ``h = floor(S/2) * s``:

* the first column is ``(az_c - h) mod 36000``;
* the lowest row is ``max(min(el_c - h, el_end - 2h), EL_START)``, where
  ``el_end = EL_START + (EL_COUNT - 1) EL_STEP``;
* the window touches the lower range edge when its lowest row is
  ``EL_START``, and the upper edge when it is ``el_end - 2h``.

The setup multiply is a shift-add over the seven bits of a window count, one
bit a setup clock, in six lanes. It forms ``(EL_COUNT - 1) EL_STEP``, ``h``
for the middle and fine sizes, ``MERGE_SEP * FINE_STEP``, ``(A - 2) s`` and
``(W - 1)/2 s`` for the re-centre window, where ``A = RECENTRE_ALONG``,
``W = RECENTRE_ACROSS`` and ``s = FINE_STEP``. The clocks after the last bit
add ``s`` to give ``(A - 1) s`` and form the lowest row of a window ending
on ``el_end`` for each window height. Points are issued one every
``SPEC_II`` clocks, and the windows of a pass run back to back. The middle
pass (``MID_SIZE > 0``) keeps the lowest point of each window by
(code, az, el), and the fine windows are then centred on those points.

Re-centre pass
--------------

While the fine pass runs, the scan keeps two running minima for the window
of each returned point. One takes the inner-edge points by (code, az, el),
with four bits naming the edges the point lies on, and the other the codes
of all other points. The first and last column are inner edges, and the
lowest and highest row are inner edges unless the plan marked them as the
range edge. The window's first point opens both minima. Each point is
registered once more before the minima, so every compare starts at a
register, and three clocks later the window's slot takes the edge point, its
edge bits and a hit bit (edge code strictly below the other code, and the
edge point not at elevation 9000). The last point of a window leaves its
result in the slot well inside the fine drain.

A running minimum in ``fg_valley_min`` compares each new key with the
minimum and with the key before it, and registers both results. The fold in
the next clock picks the compare with the key before when that key folded in
the previous clock and became the minimum, so the loop through the select is
a few gates and no compare sits in it. A key that does not compete enters as
all ones, and a restart without a competing key leaves the minimum at all
ones.

When ``RECENTRE_ALONG > 0`` the fine drain is followed by a plan of
``M_MAX + 5`` clocks. A window enters two stages ahead of the centre stage of
the fine plan:

* read: the window's hit bit, anded with its real bit (coarse entry valid or
  seed below ``C``), which is also written to the trigger mask, with the slot's
  edge point and the first column and lowest row of the fine window;
* select: the edge point and its edge for a triggered window (the lowest row
  before the highest row before the first column, so at a corner the
  elevation edge decides), or the fine window's first point on the lowest
  row for any other;
* centre: the offsets and the height of the orientation, ``(W - 1)/2 s`` back
  in azimuth and ``(A - 2) s`` or ``s`` down for a row edge, ``(A - 2) s`` or
  ``s`` back and ``(W - 1)/2 s`` down for a column edge;
* the lower corner, azimuth wrap and elevation shift, and the write, as for
  the other passes.

A window beyond a row edge is upright (``W`` columns of ``A`` rows) and one
beyond a column edge lies on its side (``A`` columns of ``W`` rows). The plan
stores the orientation of each window. The point generator loads the last
column and row of the next window with its corner, and the scan registers the
last column and row and the centre column of each returned point's window
from its tag bit and the orientation, so its inner-edge and zenith rules
follow the window. The pool takes a re-centre valley only when the trigger
bit of its window is set, and its tag holds the re-centre bit over the
window, for the checker. The merge starts in the last drain clock of the
re-centre pass.

Polarization pass
-----------------

After the merge the unit runs the polarization pass. In the first of two
plan clocks it copies the merged list into the window corners, with an empty
entry at the first grid point (``AZ_START``, ``EL_START``). The pass then
issues ``M_MAX`` single points, one every ``SPEC_II`` clocks, entry 0 first.
The pass field of their tag keeps their codes out of the scan, so the lists
and the merge stay as they are. The states arrive ``POL_LATENCY`` clocks after
their points and are kept in order of arrival. The record takes the states of
sources ``0`` to ``M - 1``, and the others are zero.

Track dwells
------------

The seed table holds up to ``M_MAX`` points (azimuth, elevation), a count
``C`` kept as a mask of the entries below it, and the sequence number of the
dwell that wrote it. Reset empties it with sequence number 0. It is written
in the clock of ``result.valid``, from the completed record itself:

.. list-table::
   :header-rows: 1

   * - completed record
     - table
   * - ``M >= 1``, search or track
     - sources ``0`` to ``M - 1``, ``C = M``, the record's sequence number
   * - search, ``M = 0``, none of the dead, zero and det G low flags
     - ``C = 0``, the record's sequence number
   * - any other
     - unchanged

Late, overrun and profile records are completed by other units and never
reach the table. A write stores all ``M_MAX`` coordinate pairs of the record,
so entries at and above ``C`` hold zeros.

A track dwell copies the table in the clock of its ``sub.start``, so the copy
and the write can never fall in one clock (the unit is idle at a start and
busy at a completion). A start can come in the clock after a completion at the
earliest, and its copy then already reads the written table. The copy places
the windows directly. Entry ``i < C`` keeps its seed, entries at and above
``C`` take seed 0, and an empty table puts every window on the first grid
point of the track dwell's own profile (``AZ_START``, ``EL_START``), as an
empty list entry of a search does.

A track dwell starts with the fine pass selected, so the setup is followed
by the window placement, and no coarse or middle point is issued. The windows
are placed by the same plan pipeline as a search with the seeds as centres,
so the columns wrap modulo 36000 and the rows shift at the edges of the
dwell's own elevation range. A seed outside that range gives a window on the
nearer edge. The pool takes the valleys of windows ``i < C`` only, through a
window mask that is registered from the copy for a track dwell and from the
coarse list for a search. Merge, count, polarization pass and record are
those of a search.

The record of a track dwell has flag 14 (track), flag 15 (seeds empty) when
the copy had ``C = 0``, and ``seed_seq`` from the copy. A search has neither
flag and ``seed_seq = 0``. A track dwell on an empty table always reports
``M = 0``.

Valley test
-----------

The scan registers each returned point and reads two line buffers of 64
codes, which hold the two previous columns. The point and the two buffered
codes of its row form a triple. The newest triple is the upper row of the
centre held one event earlier, whose own lower row is the triple before it,
so each returned point tests exactly one centre, one row and one column
behind it. The test compares the centre with its up to eight neighbours in
one clock:

* a neighbour with the smaller key must be strictly larger, one with the
  larger key larger or equal;
* in the coarse pass the key is the grid index, so across the seam of a
  full circle the left neighbours of column 0 have the larger key and the
  right neighbours of column ``AZ_COUNT - 1`` the smaller one;
* in a fine window the key is the point's column and row within the window;
* rows below the lowest and above the highest row, and the columns beside an
  open grid, are absent.

A fine-window centre on the first or last column is never tested. A centre on
the lowest or highest row is tested only when that window edge is the range
edge. A re-centre window is tested as a fine window, with its own last column
and row and its own centre column.

Every azimuth of the zenith row (elevation 9000) is the same direction, so the
row is a plateau. In the coarse pass the grid-index tie rule leaves one valley
on it. In a fine window a centre at elevation 9000 is compared with its three
neighbours in the row below only, and it is tested only in the window's centre
column, so a zenith emitter gives exactly one fine valley. The scan marks such
a triple when the row's elevation equals 9000 and masks the side and upper
neighbours.

After the last point of the coarse, fine and re-centre passes the scan
inserts virtual points. An open grid gets one column with no right
neighbours, so that its last column is tested, and every pass gets one more
point to test the top row of its last column.

Coarse valleys enter a list of ``M_MAX`` entries sorted by (code, grid
index). Fine valleys of the windows whose coarse entry is valid, and valleys
of triggered re-centre windows, enter a pool of ``4 M_MAX`` entries sorted by
(code, az, el) that drops a point whose coordinates are already listed. Each
pool entry also carries its window number and re-centre bit, which only the
checker reads, so synthesis removes them.

Merge
-----

The merge starts in the last drain clock of the fine pass, or of the
re-centre pass when it runs, and reads the pool
in order, one entry a clock, whether or not the entry is valid. A candidate
passes three registered stages:

* the signed differences of azimuth and elevation to every accepted entry
  and to the two candidates ahead of it;
* the comparison of each difference with the separation limits;
* the decision, which drops the candidate if an accepted entry is near, or
  if a candidate ahead is near and was accepted in one of the last two
  clocks, and otherwise appends it to the accepted list while that list
  holds fewer than ``M_MAX`` entries.

The candidates ahead are compared separately because their decisions are
not yet in the accepted list when the candidate leaves the read register.
The accepted list is filled in pool order, so it stays sorted by
(code, az, el).

The separation ``sep = MERGE_SEP * FINE_STEP`` is formed by the setup
multiply and limited to 65536, above every possible difference. At the merge
start the unit registers ``sep``, ``-sep``, ``36000 - sep`` and ``sep -
36000``. A raw azimuth difference ``d`` is near when ``-sep < d < sep``, or
``d > 36000 - sep``, or ``d < sep - 36000``, which is the rule
``min(|d|, 36000 - |d|) < sep`` without an absolute value. The elevation
difference is near when it lies strictly between ``-sep`` and ``sep``.
Two valleys that both lie at elevation 9000 are near whatever ``sep`` is,
including 0, because they are one direction. Fine windows that reach the
zenith each report the zenith valley at their own centre azimuth, and only the
first of these is accepted. The two elevation compares with 9000 are
registered beside the differences and join the limit stage as one more OR
term, so the merge keeps its stages.

In automatic mode the reported count ``M`` is the number of accepted
entries below ``DEPTH_THRESH``, and with a fixed count it is the number of
accepted entries, both limited to ``sources_max``. Sources ``M`` and above
are zero in the record.

Spectrum dump stream
--------------------

The unit feeds the spectrum dump of ``fg_dma`` through ``fg_dump_if``. It
pulses ``dump.start`` one clock after the clock of ``sub.start`` and holds
``dump.request`` (the descriptor's dump bit), ``dump.seq`` and
``dump.dwell_id`` until the next start. When the dump is requested, every
returned coarse point of the grid is sent one clock after its ``pval.valid``
as ``dump.valid`` with its code, so the codes leave in grid order at the
point rate. The column of a returned point is counted from the tag, and a
full circle drops its first issued column (the last grid column) and the
repeated first column. ``dump.last`` marks column ``AZ_COUNT - 1`` and row
``EL_COUNT - 1``. The stream has no backpressure and does not touch the
schedule, so the stage duration is the same with or without a dump.

Timing
------

The schedule has fixed steps, and no step waits for the data. A drain of
``PIPE_LATENCY + 7`` clocks follows every pass, the time from the last issued
point until the lists have taken its valley. An open grid adds ``EL_COUNT``
clocks to the coarse drain for its virtual column.

.. list-table::
   :header-rows: 1

   * - step
     - clocks
   * - start and setup
     - 10
   * - coarse pass
     - ``SPEC_II (AZ_COUNT + 2f) EL_COUNT``
   * - coarse drain
     - ``PIPE_LATENCY + 7 + (1 - f) EL_COUNT``
   * - window placement, each window pass
     - ``M_MAX + 3``
   * - middle pass and drain, if any
     - ``SPEC_II M_MAX MID_SIZE^2 + PIPE_LATENCY + 7``
   * - fine pass and drain
     - ``SPEC_II M_MAX FINE_SIZE^2 + PIPE_LATENCY + 7``
   * - re-centre plan, if any
     - ``M_MAX + 5``
   * - re-centre pass and drain, if any
     - ``SPEC_II M_MAX A W + PIPE_LATENCY + 7``
   * - merge
     - ``4 M_MAX + 3``
   * - polarization plan
     - 2
   * - polarization pass
     - ``SPEC_II M_MAX``
   * - wait for the last state
     - ``POL_LATENCY + 2 - SPEC_II``
   * - count and record
     - 3

Here ``f`` is 1 for a full-circle grid and 0 otherwise. With ``m`` 1 when the
middle pass runs and ``c`` 1 when the re-centre pass runs, ``result.valid`` is
high exactly

``T_B = 2 PIPE_LATENCY + 5 M_MAX + 33 + SPEC_II ((AZ_COUNT + 2f) EL_COUNT + M_MAX FINE_SIZE^2) + (1 - f) EL_COUNT + m (PIPE_LATENCY + M_MAX + 10 + SPEC_II M_MAX MID_SIZE^2) + c T_R + T_P``

clocks after the clock of ``sub.start``, with
``T_R = PIPE_LATENCY + M_MAX + 12 + SPEC_II M_MAX A W`` and
``T_P = SPEC_II (M_MAX - 1) + POL_LATENCY + 4``. The result is therefore
complete four clocks after the last state. ``PIPE_LATENCY`` is the number of
clocks from ``point.valid`` to ``pval.valid`` (63 in the large build and 67 in
the small build), and ``POL_LATENCY`` the number from ``point.valid`` to
``pol.valid`` (133 and 135). The top sets both from the package functions. The
large-build target profile (180 columns and 46 rows at 2 degrees, six 41 x 41
fine windows at 0.1 degree, no middle pass) takes 18,789 clocks without the
re-centre pass and 24,540 with it at the reset size of 45 x 21.

A track dwell skips the coarse pass, its drain and the middle pass, and goes
from the setup to the window placement. Its ``result.valid`` is high exactly

``T_B = PIPE_LATENCY + 5 M_MAX + 26 + SPEC_II M_MAX FINE_SIZE^2 + c T_R + T_P``

clocks after ``sub.start``, whatever the seed table holds. That is 10,347
clocks for six 41 x 41 windows in the large build, and 16,098 with the
re-centre pass at 45 x 21. The first polarization point is issued
``PIPE_LATENCY + 5 M_MAX + 26 + SPEC_II M_MAX FINE_SIZE^2 + c T_R`` clocks
after ``sub.start`` and reaches ``fg_polar`` ``POL_LATENCY - 80``
clocks later. With the smallest window (3 x 3) it arrives at clock 226 in the
large build and 217 in the small, so the per-dwell terms of
``fg_polar_setup``, which hold from clock 46, are ready 180 and 171 clocks
ahead of it.

Limits
------

* Window sizes are odd and at most 63, the depth of the line buffers.
* A window fits the elevation range, ``(S - 1) s <= (EL_COUNT - 1) EL_STEP``.
* ``h`` is below 36000.
* A re-centre window is odd in both sizes, from 3 to 63, and fits the
  elevation range in either orientation, so ``(A - 2) s`` and ``(W - 1)/2 s``
  are below 9000 and one wrap brings any first column into range.

A full circle of one or two columns is searched as well. Its wrap neighbours
are then its own columns, so with one column a point meets itself and is
never a valley.

Synthesis of the unit alone at the slow ASAP7 corner, with the re-centre
pass, meets 1.667 ns with 1 ps to spare in its estimate of the layout (50,539
cells, 7,629 square micrometres, with the seed table). Static timing of the
netlist reads -102 ps, on the pool insertion, where a 64-bit compare against every pool entry drives the
shift enables of 1,600 registers before placement buffers it. No path of the
inner-edge minima, the re-centre plan or the point generator is among the 200
worst endpoints. The window span, the top row of the window, the step sizes
and the last column and row of the running pass are registered off the pass
select, and the first coarse column is formed during setup from the captured
grid, so no path starts at the pass select or at the bank. The comparisons of
the valley test, the list and pool insertion and the middle minimum take one
clock each, and the merge takes one stage each for differences, limits and
decision. The running minima compare each half of a key in its own register
and join the halves in the fold. The line buffers are 4,096 register bits.

Layout of the unit at 1.667 ns routes every net with no router violation
(58,061 cells, 8,199 square micrometres). The worst setup slack is +150.6 ps
and the worst hold slack +46.8 ps at the slow corner, and +714.1 ps and
+17.9 ps at the fast corner. The RTL is proved equal to the synthesized
netlist, and that netlist to the routed one.

Verification
------------

The testbench (``dv/unit/valley``) replaces the steering and spectrum units
with a delay line of ``PIPE_LATENCY`` clocks that returns an integer test
spectrum, and the polarization unit with a delay line of ``POL_LATENCY``
clocks that returns, for every polarization point, a state formed from its
coordinates and list entry. The testbench runs with ``PIPE_LATENCY`` two
clocks below that of its build and ``POL_LATENCY`` equal to it. The spectrum is the lowest of several bowls, one per emitter, whose
azimuth width shrinks to zero at the zenith, plus an optional hashed ripple
that makes many small valleys. The same function in Python drives an
independent model of the search written from the rules of the
specification, including its own pool and merge, which gives
the expected record, the stage duration, the number of issued points, a
checksum over the issue order, and the count and checksum of the dump codes.
The testbench also compares every dump code with the test spectrum at the
grid point its position names, and checks the start, the dwell fields and a
single ``dump.last``. It checks the state of each reported source against
the state of that source's own coordinates and entry, and zero beyond ``M``.
Dwells ask for the dump at random, and the small full circles of the random
case always do.

The model also runs track dwells and keeps its own seed table across the
dwells of a case, by the rules of the specification, including the empty
table after a reset in mid-dwell. For a track dwell it gives the same
expected values, and its duration is checked against the specification's
track formula. After every dwell the testbench reads the seed count and
sequence number of the unit's table and compares them with the model's
table, and each record's ``seed_seq`` with the model's.

The testbench scrambles the bank while the stage runs, and the checker
``fg_valley_chk`` asserts the issue spacing, the pipeline latency, busy from
start to completion, one completion per start, the duration formula, the dump
start one clock after the stage start, and dump codes only while busy and
requested. For the merge it asserts that at most ``M_MAX`` entries are
accepted, that the accepted list ascends, that no two accepted entries lie
within the separation (computed again from the captured ``MERGE_SEP`` and
``FINE_STEP``) and no two both at the zenith, that the pool takes no valley once the merge reads it, and
that the merge has finished at completion. Every dwell issues exactly
``M_MAX`` fine windows. For the polarization pass it
asserts that a returned point of a merged entry has exactly that entry's
spectrum code, that every point names an entry below ``M_MAX``, that states
arrive only while busy, and that exactly ``M_MAX`` states have arrived at
completion. ``c_pol_empty`` covers a point issued for an empty entry.

For track dwells it asserts that no coarse or middle point is issued, the
track and seeds-empty flags and ``seed_seq`` against the table as it stood at
the start, ``M = 0`` on an empty table, and one duration for every track
dwell of one fine window size and one re-centre window area (``A W``, 0
without the pass). For the table it asserts a write only in a
completion clock and by the rule above, a copy exactly at the start of a track
dwell, never a write and a copy in one clock, the table content after a
write, no change without a write, and an empty table with sequence number 0
after reset. Cover points mark a track dwell on an empty table
(``c_track_empty``), with fewer seeds than ``M_MAX`` (``c_track_partial``),
one that keeps its seeds with ``M = 0`` (``c_track_coast``) and a search that
leaves the table unchanged (``c_table_kept``).

For the re-centre pass the checker keeps its own lowest inner-edge key and
lowest other code of every fine window from the returned points, by the rule
of the specification, and asserts at the first point of each re-centre window
that the window's trigger bit is exactly the rule (``a_trigger_rule``), that a
triggered window belongs to a real entry (``a_trigger_real``), that its edge
point is not at elevation 9000 (``a_trigger_zenith``) and is the point the
checker found (``a_trigger_point``). It asserts that the pool never holds a
valley of a re-centre window whose trigger bit is clear (``a_pool_triggered``)
and that a dwell issues ``M_MAX`` re-centre windows when the pass runs and
none otherwise (``a_recentre_windows``). Its duration formula has the term
``c T_R``. Cover points mark a trigger on the lowest row
(``c_recentre_low``), the highest row (``c_recentre_high``), the first column
(``c_recentre_first``) and the last column (``c_recentre_last``), an edge
point on a corner (``c_recentre_corner``), a triggered window whose columns
cross the 0/360 seam (``c_recentre_seam``), a triggered window shifted at a
range edge (``c_recentre_shift``) and a re-centre valley taken by the pool
(``c_recentre_valley``).

Cover points of the checker mark a coarse valley in the first or last
column of a full circle (``c_seam``), on the lowest and the highest row
(``c_el_low``, ``c_el_high``), two accepted entries from one fine window
(``c_cell_pair``), a candidate dropped for separation (``c_merge_drop``), a
valley offered to a full pool (``c_pool_overflow``), ``M_MAX`` accepted
entries (``c_merge_full``) and several entries accepted with ``MERGE_SEP =
0`` (``c_sep_zero``).

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``valley_small_corners``, ``valley_large_corners``
     - valley across the 0/360 seam; a valley exactly at the depth
       threshold; windows smaller than a coarse cell, whose lowest points lie
       on inner edges; valleys on the lowest and highest rows; a zenith emitter,
       alone and with a middle pass and a second emitter; two emitters in
       one coarse cell; fewer coarse valleys than ``M_MAX``; all-zero
       spectra in automatic and fixed mode; the middle pass; an open grid with
       valleys on its first column and in its last corner; a valley on the
       highest row with a deeper point on the lowest row two columns to its
       right; the target profile (large build)
   * - ``valley_small_random``, ``valley_large_random``
     - random emitters, ripple, grids, counts and thresholds; full circles
       of one and two columns and 3 x 3 fine windows; a pool whose top entries
       hold a duplicate point
   * - ``valley_small_reset``, ``valley_large_reset``
     - reset in mid-dwell, three clocks after start, one clock before
       completion, in each of the eleven clocks around the start of the
       fine flush, and in the plan clocks, the points and the wait of the
       polarization pass, each followed by a normal dwell
   * - ``valley_small_merge``, ``valley_large_merge``
     - two valleys of one emitter 2, 3 and 5 fine steps apart with a
       separation of six steps; two emitters exactly at the separation and
       one step inside it, in azimuth and in elevation; pairs across the
       0/360 seam inside and at the separation; ``MERGE_SEP`` 0 and 63; a
       separation above 65536, which is limited; a zenith emitter and a
       second emitter whose fine window also reaches the zenith at another
       azimuth, with a separation of four steps and with ``MERGE_SEP = 0``; a
       rippled spectrum with about 100 (small) and 1,000 (large) distinct fine
       valleys, which overflows the pool
   * - ``valley_small_track``, ``valley_large_track``
     - a track dwell after reset with an emitter in the discarded windows; two
       seeds, one across the 0/360 seam, with the emitters moved; coasting
       on the seeds, searches with the zero, dead and det G low flags that
       keep them, and a search that empties the table; seeds at the lower
       edge and the zenith, followed on their own profile, on a profile
       whose range starts above the lower seed and on a finer lattice, and
       back, where that emitter has left its window; ``M_MAX`` seeds with
       a fixed count; a track result with the dead flag and one source; one
       seed; 3 x 3 windows; a search with sources and the det G low flag;
       reset in a track dwell; random emitters drifting between a search and
       three track dwells
   * - ``valley_small_recentre``, ``valley_large_recentre``
     - an emitter beyond each of the four edges of its fine window and beyond
       a corner; all of them at once, with the pass on and off; the pass off
       with any ``RECENTRE_ACROSS``; windows across the 0/360 seam; windows
       shifted at the lowest row, beside a fine window on the lowest row and
       at the highest row; an edge minimum equal in code to the interior
       minimum and one code below it; the zenith plateau, an emitter just
       below the zenith and a rippled zenith row whose lowest point lies on a
       column edge; an all-zero spectrum; track dwells whose re-centre window
       finds the emitter again, and one whose seed is off the emitter by more
       than its window; a re-centre valley also found by another entry's fine
       window, and the target profile at the reset sizes (large build)
   * - ``valley_small_recentre_random``, ``valley_large_recentre_random``
     - random grids, spectra, counts and re-centre sizes, searches and track
       dwells
