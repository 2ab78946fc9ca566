Top-level testbench
===================

Design
------

The top-level testbench drives the block only through its ports, the way
software and the surrounding system see it. It is module-based SystemVerilog
with bus-functional models and runs in the simulator and in Verilator
(``--timing``). Two tops choose the build: ``fg_tb_small`` and
``fg_tb_large`` each instantiate ``fg_tb`` with the build's ``N`` and
``M_MAX``, and ``fg_tb`` instantiates the matching wrapper. The file list is
``dv/tb/fg_tb.f``. It also brings in ``fg_doa_chk``, which is bound to
``fg_doa`` and checks the port protocols, and the checker of every unit
(``rtl/*/fg_*_chk.sv``), each bound to its unit by its own file, so that the
unit assertions and cover points run under top-level traffic. The unit
checkers take their disable term from ``fg_reset_chk``, which is high from the
first reset edge through the clock after the last one. In that clock a
register is sampled at its reset value while ``$past``, ``$rose`` and
``$stable`` still return its value from before the reset, and a reset may be a
single clock. Checks of one clock ahead are written as ``$past(a) |-> b``
where a bus or handshake may start in the first clock after reset, so that it
is still checked there.

A test is a command file, ``script.txt``, that a Python generator writes into
the test's work folder together with the snapshot stimulus and the expected
records. The testbench reads the folder from ``+work=``. The generators call
the reference model in ``dv/model`` for every expected record, so no expected
value comes from the design. ``gen_registers.py``, ``gen_dwells.py``,
``gen_emitters.py``, ``gen_ring.py``, ``gen_handoff.py``, ``gen_commits.py``, ``gen_polar.py``, ``gen_track.py``, ``gen_recentre.py``, ``gen_floor.py``, ``gen_couple.py``, ``gen_reset_one.py`` and ``gen_long.py`` in ``dv/top`` choose what to write by
the name of the work folder, which the test runner sets to the test name.

Components
----------

.. list-table::
   :header-rows: 1

   * - file
     - module
     - job
   * - ``fg_tb.sv``
     - ``fg_tb``
     - clock, reset, the block, the ring reader, the command interpreter and the watchdog
   * - ``fg_tb_axil.sv``
     - ``fg_tb_axil``
     - AXI4-Lite master: ``write``, ``read``, ``read_check``, random delays, a bus lock
   * - ``fg_tb_axi_mem.sv``
     - ``fg_tb_axi_mem``
     - AXI4 write-only memory with random ready and response delays or a fixed response latency, error responses by burst or address, and the monitor of the ring, dump and export areas
   * - ``fg_tb_snap.sv``
     - ``fg_tb_snap``
     - snapshot source replaying a stimulus file, and the PPS driver
   * - ``fg_tb_records.sv``
     - ``fg_tb_records``
     - record checker, result strobe checker and latency monitor
   * - ``fg_doa_chk.sv``
     - ``fg_doa_chk``
     - concurrent assertions at the ports, bound to ``fg_doa``

Reset lasts a random 5 to 24 clocks at the start. With ``+scramble_reset``
every input toggles randomly while reset is low. Drivers change their outputs
after a rising edge and the monitors sample at the rising edge, so every model
sees the values that the block samples.

Writes in one time step
~~~~~~~~~~~~~~~~~~~~~~~

A driver process that waits on the clock must write each driven signal at
most once in a time step. Two nonblocking writes to one variable in one time
step, for example a valid dropped after a beat and raised again for the next
beat before the clock, are ordered by the language, but the coverage build's
simulator lost the second of them in the polarization testbench. Clocked
processes without a wait inside, such as the memory models, are not affected.

We read the drivers of the cov, csr and dma unit testbenches for the pattern,
that is ``tb_fg_cov.sv``, ``tb_fg_csr.sv``, ``fg_axil_master.sv``,
``tb_fg_dma.sv``, ``tb_fg_dma_export.sv``, ``fg_dma_harness.sv`` and
``fg_axi_mem_model.sv``:

* ``tb_fg_dma_export.sv`` dropped ``alloc`` at the end of each reservation
  and raised it again for the next one in the same time step, in every case
  with two reservations in a row. A reservation that another follows now keeps
  ``alloc`` raised. The large build's export cases passed in the coverage
  build's simulator before this change as well, so the instance had not
  shown there.
* ``tb_fg_cov.sv`` dropped the beat strobes after every beat, which a beat
  spacing of 1 would have raised again in the same time step, and a reset of
  0 clocks would have lowered and raised reset in one. The generator writes
  neither. The strobes now drop only ahead of a clock without a beat, a reset
  of 0 clocks stops the test, and so do two hold lines in one clock.
* ``fg_axil_master.sv`` dropped a request on reset or on a time-out and
  returned at once, so that a request started right after it would have
  written the same valid again. No test starts one there. The task now
  returns one clock after the drop.
* ``tb_fg_csr.sv``, ``tb_fg_dma.sv``, ``fg_dma_harness.sv`` and
  ``fg_axi_mem_model.sv`` drive from clocked processes without a wait, or
  leave a clock between two writes of a signal, and were left as they are.

Stimulus and commands
---------------------

A stimulus file has one beat a line: the clocks since the previous beat (at
least 1, decimal), then ``tuser`` and ``tdata`` in hex. The first line of a file counts
from the clock in which the ``stream`` command runs. Gaps, overrange flags and
beats closer than four clocks are written into the file by the generator. The
source counts every beat it drives, from zero after each reset, and records
the clock of each one. A PPS pulse is scheduled by beat number and offset, so
it can fall in the clock of a beat.

.. list-table::
   :header-rows: 1

   * - command
     - arguments
     - action
   * - ``wr``, ``wrx``
     - address, data [, strobes, response]
     - register write, the response is checked (OKAY for ``wr``)
   * - ``rd``, ``rdx``
     - address, value, mask [, response]
     - register read, compared under the mask
   * - ``rdp``
     - address
     - register read, printed
   * - ``poll``
     - address, value, mask, clocks
     - read a register until it matches under the mask, failing if it does not within that many clocks
   * - ``ring``
     - base, log2 of the size, tail
     - ring registers, and the same ring for the memory monitor and the reader
   * - ``dump``
     - base, stride
     - dump registers, and the same dump area for the memory monitor
   * - ``check_dump``
     - seq, file
     - compare the dump slot of a record with a file of code ranges
   * - ``export``
     - base, stride
     - export registers, and the same export area for the memory monitor
   * - ``exports``
     - file
     - expected covariance exports, one line per dwell
   * - ``export_count``
     - count
     - check how many exports were compared as written, and print the open ones
   * - ``check_bus_error``
     -
     - compare ``BUS_ERR_*`` with the first error response the memory model sent
   * - ``tail``
     - sequence number
     - move the ring reader to that record and write ``RING_TAIL``
   * - ``bus_mark``, ``bus_quiet``, ``ring_quiet``
     -
     - mark the write channels' handshake counts, then check that no address or data beat, or no record burst, went out since the mark
   * - ``reader``
     - on, delay, poll
     - ring reader on or off, clocks per record before it is freed, clocks between head polls
   * - ``stream``
     - file
     - start a stimulus file in the background
   * - ``wait_stream``, ``wait``
     - [clocks]
     - wait for the stimulus to end, or for a number of clocks
   * - ``wait_strobes``, ``wait_records``
     - count
     - wait for that many result strobes, or records checked in memory
   * - ``pps_beat``, ``pps``
     - [beat, offset]
     - PPS pulse at a clock after a beat, or at once
   * - ``reset``
     - clocks, scramble
     - reset in mid-traffic; the next command starts in the first clock after it
   * - ``bp``
     - AW, W, B
     - percentages of clocks with ready low, and of responses delayed
   * - ``err``, ``err_addr``
     - burst or address, response
     - SLVERR or DECERR on the burst with that number, or once on the next burst that starts at that address
   * - ``blat``
     - clocks
     - every write response sampled that many clocks after the last data beat of its burst (1 is the next clock), or the random delays of ``bp`` for 0
   * - ``expect``
     - file
     - expected records, in sequence order
   * - ``irq``, ``latency``
     - [level]
     - check ``irq_o``, or check ``LATENCY`` against the last measured latency
   * - ``limit``, ``misses``
     - clocks, count
     - watchdog limit, and the number of sources allowed outside the angle tolerance
   * - ``strobe_at``
     - seq, ``beat`` or ``strobe``, line or seq, low, high
     - window of a strobe's clock, counted from a beat's clock or from an earlier strobe
   * - ``strobe_order``
     - seq, line, clocks, group, order
     - exact clock of a strobe after a beat, for one write order of a group
   * - ``strobe_clocks``
     -
     - check every window given so far
   * - ``commit_at``, ``tail_at``
     - line, clocks, offsets [, tail]
     - ``CFG_COMMIT`` with its address and data handshakes at offsets from the clock of a stimulus line, given as clocks after the stream's launch, or a ``RING_TAIL`` write with both handshakes at one offset. A handshake off its clock fails the test, including one delayed while another access holds the bus, because the clocks are counted from the call. ``tail_at`` moves neither the reader's tail nor the memory monitor
   * - ``wr_at``, ``rd_at``
     - line, clocks, offsets, address, data or expected value [, mask], response
     - any register write, or a read, with its handshakes at offsets from the clock of a stimulus line as for ``commit_at``, and its response (and read data under the mask) checked

The software model is split between the generator and the testbench. The
generator writes the register sequences (grid profiles, pointing angles,
thresholds, ``CFG_COMMIT``, descriptor pushes with their response and
``PUSH_SEQ``). The ring reader in ``fg_tb`` polls ``RING_HEAD``, reads each new
record from the memory model, hands it to the checker, waits its delay, frees
the slot in the memory monitor and then writes ``RING_TAIL``. A descriptor
whose ``push_at`` line lies inside the stimulus splits the stimulus there. The
testbench plays the first part, pushes, and plays the rest, and the first beat
after a split comes at least four clocks after the pause, so the pause does not
change which beats are accepted.

Checks
------

The record checker compares every record read from the ring with the next
expected record, exactly once and in order:

* sequence number, dwell ID, flags, ``L``, start and end time and the exponent
  exactly;
* every eigenvalue field within the model's tolerance, ``2^-14`` of the largest
  eigenvalue plus one;
* zero polarization fields beyond ``M``;
* the seed sequence number in beat ``B - 1`` exactly;
* every bit that no field covers is zero;
* the dump-beat count against the dump slot in memory (below).

``B`` is taken from ``fg_pkg::record_beats`` in the testbench, the record
checker and ``fg_doa_chk``.

The counts, sources and polarization fields of a result are not compared in
the simulation. The model's own record is only one of the records that the
specification's bounds allow, and near the array plane, with the re-centre
pass, the list of all of them grew past what the model can search. We check
them after the run instead, with the acceptance conditions of the reference
model (``dv/model/fg_accept.py``, see the model note, "Acceptance"), applied
to the record that the block wrote:

* the record checker writes every record it reads to ``records.txt`` in the
  work folder, one line per record with the sequence number and the ``B``
  beats in hex, beat 0 first, and a line ``reset`` at every reset;
* the generator writes ``contexts.pkl``, with the number of records the
  testbench must read after its last reset and the acceptance context of
  every result whose counts and sources the test checks, by sequence number.
  Such a result has bit 7 of its checks set in the expected file, and the
  record checker leaves its ``M``, ``r``, sources and polarization fields
  alone;
* after a simulation that passed, ``run_tests.py`` runs
  ``dv/top/check_records.py`` on the work folder whenever it finds the
  context file. It decodes the records read after the last reset and checks
  ``M``, ``r``, the sources and their polarization fields of each with the
  conditions, a track result on the seeds of the block's own record that its
  seed field names. It prints one line per problem and a closing line with
  the records read, the results checked and the problems into ``sim.log``.

The test fails on any problem, on a count of records other than expected, on
a missing or unparsed ``records.txt`` and on a crash or time-out of the
script. The mutation runs call the same runner, so they run the same check,
and the coverage run leaves it out, because it only gathers coverage. The
conditions are necessary, not sufficient. The model note lists the wrong
records that they can pass under "Acceptance", and the known issues point to
that list.

A test can also hold the sources of a result to a reference of its own, in
the same script. The emitter scenes of ``gen_emitters.py`` and
``top_recentre_elevations`` hold each source to the float64 model's estimate,
within the angle tolerance and with its code in the range of the
specification's spectrum around that point, wherever the block reports the
model's own count and ``r`` with a source within the angle tolerance of each
of the model's own points. A record that departs further from the model's
own and passes the conditions shows a decision that the bounds leave open,
so the script prints it and holds it to the conditions alone.
``long_paper_accuracy`` holds every result to the float64 estimate with any
code and allows two sources to miss it, which the script prints. A
polarization test holds the polarization of every reported source to its
emitter. The context file carries the emitters and what they require, and
the script forms the model's reference at the block's own point and ``r``
(see "Tests").

With ``+probe_points`` a probe bound into the block (``fg_tb_probe``) writes
``probe_points.txt``: every point that stage B hands to the valley unit (pass,
window, re-centre bit, row, azimuth, elevation and code), every stage B start
and every result. ``dv/top/probe_check.py`` holds each logged code to the
model's code range at its point and runs the specification's search on the
block's own codes, so that a record which a check refuses can be traced to the
block, the specification or the check. The probe is off by default and changes
nothing in a run.

The memory model notes every dump beat written to a slot since the slot was
last freed. The record's dump-beat count must equal the number of beats
found there, and they must be exactly beats 0 up to the count less one, each
written once. A record without a dump must find its slot untouched. Each
expected record also says how its count is judged:

* exact: the count is the model's, the whole grid when a dump was requested
  and 0 otherwise;
* cut allowed: the count is at most the whole grid, and the dump-cut flag is
  set exactly when it is less (for random traffic, where the ring state at the
  coarse pass is not predicted);
* cut required: the flag is set and the count is less than the whole grid.

With the address channel held low from before a dwell's coarse pass until
after its last code, the record path writes exactly ``min(G, 64)`` beats of a
grid of ``G`` beats. ``top_dump_cut`` expects that count, so a FIFO one beat
shorter or longer fails it.

Late, overrun and profile records are compared in the same way as results,
with their other fields zero, source and polarization fields included.

``res_strobe_o`` is compared with the same list. Every clock with the strobe
high is one commit, so commits in consecutive clocks count separately. Each
must carry the next record's dwell ID, and ``res_error_o`` must be set exactly
for late, overrun and profile records. For a result, the latency is the clock
of its strobe minus the clock of the beat of its last snapshot (the model gives
the beat). All results of one configuration (sweep count and grid profile
values) must have the same latency, and the ``latency`` command compares
``LATENCY`` with the latency of the last result.

The commit-clock and handoff tests also hold every strobe to one clock. The
generator takes the cause of each record from the specification: the start
beat of a refused profile, the removal of late descriptors after a PPS load,
and for results and overruns the handoff and stage B start of the model's
stage timing. ``record_strobes`` in the model then lays the records on the
record path in sequence order by the rule of the error record clocks, with an
error record paused in the clock before a result's strobe and while that
result is written. Records that wait together may be written in any order, so
each of them gets one exact window for every order (``strobe_order``), and the
group passes when all its strobes fit one order. A case that the rule leaves
open, such as an error record that would strobe after the result behind it,
stops the generator. In the tests that play several parts, the record path must
be idle in the model's clocks before each part starts, so the pauses between
parts change no window.

The memory model refuses a burst outside the ring, off a slot boundary, or to a
slot that software has not freed since it was last written, and checks the
burst attributes, full strobes and ``wlast``. A slot is freed before the
``RING_TAIL`` write that frees it is issued, so the check never runs ahead of
what the block can know. The model holds its readies and ``bvalid`` low in
every clock of a reset. A dump burst must lie in the dump slot of a record
whose ring slot is free, have at most 16 beats and start on a 256-byte
boundary, and a record must not be issued while a dump burst of its slot
waits for its response. The expected dump is a range for every code, the
specification's spectrum bound around the model's spectrum from both of its
eigensolvers, and the unused codes of the last beat must be zero.

A burst that lands in an export slot (``EXPORT_BASE + s EXPORT_STRIDE`` modulo
2^40, for ``s`` below the ring size, with the stride as its extent) must start
on a 256-byte boundary, have at most 16 beats and end within the slot's ``X``
beats. It must not go to a slot whose record software has not freed. At most
two export bursts may wait for their responses at any time, and a record burst
must not be issued while an export burst of its slot waits for its response.
``check_bus_error`` accepts a first error on a record, dump or export burst.
The dwell ID of an export burst comes from the header of its slot.

Every record read from the ring also has its covariance export checked,
before the reader frees the slot. The memory model keeps, for each export slot,
the sequence number of the last header (beat 0) written there since reset and
which beats of the slot were written after it. The ``exports`` file has one line
per dwell that asks for an export: the sequence number in hex, a mode, and the
``X`` beats of the export as 32 hex digits each. The mode says how the record's
export-skipped flag (bit 12) is judged:

* written (0): the flag is clear;
* either (1): the flag may be set or clear (for a decision the test does not
  place exactly);
* skipped (2): the flag is set.

With the flag clear, the slot must hold a header of the record's sequence
number written since reset, every beat of the slot must have been written after
it, and each beat must equal the line. With the flag set, the slot must not
hold such a header. A record whose sequence number has no line must have flags
12 and 13 clear and must not find its header in the slot. Flags 12 and 13 are
also compared through the expected records as every other flag. ``export_count``
fails unless exactly the given number of written lines were checked, and prints
how the open lines went. A line whose record was never read fails at the end of
the test. A reset drops the loaded lines and the counts with the expected
records, and clears the headers.

Track records
~~~~~~~~~~~~~

The estimate of a track dwell depends on the seeds, which are the sources of
an earlier record, and the block's sources may differ from the model's within
its bounds. Every expected line ends with the seed sequence number, a seed
count ``C`` and ``M_MAX`` seed pairs (unused pairs 0). A count of 0xFF marks a
search or error record, whose seed field must equal the line's (0). For a
track result the generator gives the ``C`` seeds that the model assumed, in
record order.

The checker keeps the seed table as the block's own results leave it, by the
table rules of the specification's "Track dwells": a result with ``M >= 1``
puts its sequence number in the table, a search result with ``M = 0`` and none
of the dead, zero and det G low flags empties it, and reset empties it with
sequence number 0. A track record must carry that sequence number in its seed
field, and its empty-table flag must be set exactly when the table is empty.
Its other exact fields do not depend on the seeds. The check after the run
takes the seeds from the block's record that the seed field names (none when
no record of that number was read since reset), so every track result is
checked in full. Where these seeds are not the ones the model assumed, the
checker prints so, and it fails a track record whose counts and sources it
would have to compare itself. At the end it prints how many track records it
read since the last reset and how many of them had the model's seeds.

A line of kind bit 11 after a record gives true emitter positions: a count,
an azimuth and an elevation tolerance, and the positions. Every position
must have a reported source of that record within both tolerances (azimuth
modulo 36000), and the checker prints one line per truth line.

Some expectations need care:

* Where the model finds a count or a reported valley close to its threshold,
  the generator prints the decision, and the check after the run accepts
  either side.
* Below six sweeps the specification holds the eigenvalues to a float64
  Jacobi solver of the block's schedule at the dwell's sweep count, so such a
  result comes from the model run with that solver: eigenvalues under the
  same tolerance, and the context of the check after the run from the same
  solver. The specification bounds no spectrum code there, so the codes of
  such a result are not held. Its polarization is held to the pencil of the
  same Jacobi subspace with the subspace allowance, and below four sweeps
  (small build) or five (large) only to the elevation mark, the zero fields
  and the marks that its own codes force.
* The check after the run prints how many results it checked and how many of
  them had a gap at ``r`` below ``2^-8`` of the largest eigenvalue, where the
  specification holds no code, position, ``mu`` or tilt.
* The emitter scenes of ``gen_emitters.py`` hold every source to the float64
  model's estimate (the accuracy run's float64 model), with the code range of
  the specification's spectrum around that point and its subspace allowance,
  or any code where it does not hold the subspace, besides the check after
  the run, where the block keeps near the model's own record (above). The
  coupling and floor scenes hold codes the same way.
* The polarization claims against the emitters' own tilts take the subspace
  allowance into the model's tilt arc, and make no claim where the
  specification does not hold the subspace.
  ``top_five_circular_large`` counts valleys of
  the float64 model closer than one degree to a deeper one as the same
  emitter, and expects one source per emitter. In ``top_skewed_valley`` the dwell without a
  middle pass misses the emitter, and the float64 model run on the same
  profile misses it in the same way, so that record is left to the check
  after the run.
* Stage durations are not taken from the design. A test whose outcome depends
  on them (an overrun) uses rough durations from the unit notes and keeps a
  margin of about 2,000 clocks on either side of every decision.
* The testbench cannot set the block's registers, so a random start state is
  an option of the simulator. ``+scramble_reset`` drives random inputs during
  the first reset instead.

Cover points
~~~~~~~~~~~~

The corner cases of the requirements are concurrent cover properties, so
that the coverage report of the simulator shows each hit. The generator tags
an expected result from the model and the grid, and the record checker fires
the cover point one clock after a tagged record passed every check of the
simulation. The tags come from the model's own record, and the counts and
sources are checked only after the run, so a cover point can fire on a
record that then fails that check, which fails its test.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
     - hit by
   * - ``c_one_cell_pair``
     - two reported sources closer than one coarse step in azimuth and in elevation
     - ``top_one_cell``
   * - ``c_seam_valley``
     - a source on a full-circle grid within one coarse step of azimuth 0
     - ``top_seam``
   * - ``c_el_edge_valley``
     - a source on the lowest or highest elevation of the grid
     - ``top_el_edge``
   * - ``c_all_zero_input``
     - a result with the zero flag, exponent 0, no source and all eigenvalues 0
     - ``top_all_zero``
   * - ``c_dead_channel``
     - a result with the dead flag
     - ``top_dead_channel``
   * - ``c_profile_record``
     - a profile record
     - ``top_profile_start``
   * - ``c_dump_whole``, ``c_dump_cut``
     - a dump written whole, and one cut or not written
     - ``top_dump``, ``top_dump_cut``
   * - ``c_export_written``, ``c_export_skipped``
     - an export written and matched, and one skipped
     - ``top_export_basic``, ``top_export_ring_full``
   * - ``c_export_error``
     - a record with the export-error flag
     - ``top_export_bus_error``
   * - ``c_export_dump``
     - an export written for a dwell whose record has dump beats
     - ``top_export_tail_ahead``
   * - ``c_export_overrun``
     - an export written for an overrun record
     - ``top_export_back_to_back``
   * - ``c_track_callable``
     - a track record that passed the checks of the simulation
     - ``top_track_follow``
   * - ``c_track_partial``
     - the same with ``C < M_MAX``, so that some windows are discarded
     - ``top_track_follow``
   * - ``c_seeds_empty``
     - a record with the seeds-empty flag
     - ``top_track_empty``
   * - ``c_truth_near``
     - a record whose truth lines all passed
     - ``top_track_follow``
   * - ``c_ring_full_commit``, ``c_ring_full_result``
     - a commit, and a result commit, while the ring holds ``2^RING_LOG2_SIZE``
       unfreed records, seen from ``res_strobe_o`` and the register writes
     - ``top_ring_full``, ``top_dump_cut``

The last two are in ``fg_doa_chk``, which follows ``RING_TAIL`` and
``RING_LOG2_SIZE`` through the register port and counts commits.

``fg_doa_chk`` holds the port assertions:

* AXI4-Lite and AXI4: valid and payload stable until ready, responses only for
  accepted requests, known responses;
* record bursts: ``awlen = B - 1`` (a dump or export burst up to 15, on a
  256-byte boundary), ``awsize = 4``, INCR, ``awcache = 0b0011``,
  ``awprot = 0``, 16-byte alignment, no 4 KB crossing, full strobes, ``wlast``
  on the last beat of each burst, data never ahead of its address, at most four
  bursts outstanding;
* reset: no handshake on any channel at an edge with ``rst_ni`` low, every
  ready and valid output, ``irq_o`` and ``res_strobe_o`` low from the second
  clock of reset (a reset of one clock has none), control outputs known once
  reset has been seen;
* ``res_dwell_id_o`` and ``res_error_o`` known with the strobe.

Every antecedent that sits behind ``disable iff (!rst_ni)`` also holds the
sampled ``rst_ni``. The disable condition reads ``rst_ni`` already high at the
edge that releases it, which for a reset of one clock is its only edge. With the
sampled term, an attempt that starts at a reset edge passes vacuously, and one
that started earlier is disabled when ``rst_ni`` falls. None of them looks back
past the clock of its attempt, so nothing is compared across a reset of any
length. The shared ``fg_reset_chk`` term of the unit checkers is not used here,
because it would also cut the first clock after reset, in which a register
access may start and must already be held stable.

With ``+trace`` the interpreter prints every command with its clock.

A watchdog ends a test that runs past its clock limit, which the generator
sets from the stimulus length and a budget of 60,000 clocks for each small
result (90,000 large). Every wait command also gives up after two million
clocks. A test passes when it prints ``TEST PASSED``, with no ``TB_ERROR``
line and no failed assertion.

Run order and shared work
-------------------------

The runners start the longest work first. ``dv/test_costs.txt`` holds the CPU
seconds that each test took in the simulator and under coverage, each coverage
build and each formal task. A job missing from it counts as an hour, so a new
test starts early. The table changes only the order of a run, never a result,
and ``make ci RECORD=1`` writes the figures of a run back into it.

Each testbench top is compiled once per run. The cheapest test of a top and
option set compiles it into ``build/test/shared``, and the other tests of that
top start once it has finished and reuse the compile. The folder is emptied at
the start of every run, and each simulation runs on one thread. The coverage
run still builds each top once, and compiles Verilator's runtime objects once
from an empty top, which every build then copies.

``make ci`` runs lint and elab, then formal, mutants, test and coverage side by
side. The four steps take their jobs from make's job slots, one per core
(``CI_JOBS``), so a 2-core machine never runs more than two jobs at a time. In
this run each test's generator runs once, into ``build/ci/stimulus``, and the
simulator run, the coverage run and any mutant of that test copy its files and
output. The generators run with one numeric-library thread. The four step logs
are printed in the order formal, mutants, test, coverage once all have
finished.

Tests
-----

Run one test with ``python3 dv/run_tests.py --only NAME`` and ``SIM`` set as
in the top-level ``Makefile``. The default suite is ``dv/top/tests.txt``.

The polarization tests (``gen_polar.py``) use one grid profile and sweep count
each and compare ``LATENCY`` with the specification's formula at the end. The
tolerances against the emitters are the tests' own choice, a few times the
model's spread over seeds. The generator stops when the model's own point of a
source misses its emitter, so a failure of the tolerance is never hidden in a
neighbouring point. The check after the run forms the model's reference at
the point and ``r`` that the block reports, for each subspace that the
model allows, and the source passes when one of them holds it to the
emitter. A source that the block reports at a neighbour where the model is
off the emitter (a near-linear emitter's tilt moves by up to 15 degrees one
fine step from its direction) is held to the acceptance conditions only.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``top_reg_access``, ``top_reg_access_large``
     - reset value of every register, read-write fields with unlisted bits read as zero, byte strobes, writes to read-only registers, RC and W1C, a refused push, ``irq_o``, PPS arm, ``CFG_COMMIT`` pending
   * - ``top_reg_unmapped``, ``top_reg_unmapped_large``
     - SLVERR on every unmapped word address, read and write, with random bus delays, and no register changed by them
   * - ``top_reg_first_access``
     - a read and a write in the first clock after reset, reset values after a reset that follows writes, random inputs during reset
   * - ``top_reg_access``, ``top_reg_unmapped`` (coupling)
     - the coupling window reads the identity at reset in both builds, its coefficients take byte strobes on bits 7:0, 15:8 and 17:16, a commit freezes it (SLVERR, value kept) until a cancel, and ``CFG_COMMIT`` written with both bits arms; the small build's 0xB20 to 0xFFF answer SLVERR, and the large build's window reaches 0xFFC
   * - ``top_late_records``, ``top_late_records_large``
     - 16 late descriptors of varied fields, ring of four, slow tail, backpressure, in the record layout of each build
   * - ``top_paper``
     - the reference paper's scenario (section 4) on three dwells
   * - ``top_two_emitters``, ``top_three_emitters``
     - two emitters in automatic mode, three with a fixed count
   * - ``top_circular_linear``
     - a circular and a linear emitter with a fixed count of 2
   * - ``top_pair_minimum``
     - -32768 in I and Q of both elements of a pair, seen through the exponent and the eigenvalues
   * - ``top_all_zero``, ``top_dead_channel``
     - no-source records in fixed and automatic mode, at the latency of a normal dwell of the same configuration
   * - ``top_back_to_back``
     - three dwells of 4,096 snapshots, each starting on the beat after the previous one's last
   * - ``top_late_one``
     - a descriptor that is late when pushed, between two on-time dwells
   * - ``top_late_four``
     - four late descriptors ahead of an on-time one that starts back to back; their strobes follow the first result in consecutive clocks
   * - ``top_pps_late``
     - a PPS load in the clock of a beat makes 16 queued descriptors late while one dwell accumulates and one is in the eigen or search stage
   * - ``top_pps_late_three``
     - a PPS load makes 16 queued descriptors late while three dwells are in flight, one in the search stage, one in the eigen stage and one accumulating (stage durations from the specification's latency formula, every decision at least 2,000 clocks clear)
   * - ``top_overrun``
     - a dwell whose handoff finds the search stage busy and one that finds the eigen stage busy, between two results that must stay exact
   * - ``top_sequencing``
     - decimation, a late push, a dropped beat and a gap flagged in their dwell, a PPS load, and overruns of dwells ending close together
   * - ``top_high_snr``
     - automatic count at 60 dB, with the noise floor holding the noise mean
   * - ``top_seam``, ``top_el_edge``
     - a valley across the 0/360 degree seam, and one on the elevation edge
   * - ``top_one_cell``
     - two emitters inside one coarse cell
   * - ``top_middle_pass``, ``top_sector``
     - the middle pass, and a grid that is not a full circle
   * - ``top_push_refused``
     - pushes refused for no free slot (32 records held behind a full ring) and for a full queue, then a PPS load that makes 16 queued descriptors late
   * - ``top_config_sets``
     - a set committed while a dwell runs takes effect at the next start, and working-set writes without a commit reach no dwell (each dwell is checked against the model run with its own set, and the latency tells the grids apart)
   * - ``top_config_back_to_back``
     - five back-to-back dwells while the calibration of every channel and grid profile 0 are rewritten twice, each time across a dwell boundary with the commit in the later dwell, so every dwell must use one whole set (a single channel taken from the wrong set moves the eigenvalues by a thousand times their tolerance)
   * - ``top_dump``
     - coarse spectrum dumps of a full-circle grid and of one whose last beat is part full, beside a dwell without a dump
   * - ``top_count_rule``
     - the automatic count limited against the mean of the ``N - M_MAX`` smallest eigenvalues
   * - ``top_calibration``
     - a complex gain and phase on every channel and one beat that saturates in calibration; the model gets beats calibrated by the generator from the specification's rounding rule
   * - ``top_ring_slow``
     - ring of four, slow tail and random backpressure on AW, W and B
   * - ``top_ring_full``
     - 16 records with the reader stopped: four written, the rest held, then all read in order
   * - ``top_bus_error``
     - SLVERR and DECERR responses, the captured address and ID, the counter, ``ERROR.BUS`` and ``irq_o``
   * - ``top_reset_traffic``
     - random inputs during the first reset, a reset in the middle of a dwell, an access in the first clock after it, then a clean dwell
   * - ``top_reset_one_clock``, ``top_reset_one_clock_large``
     - resets of exactly one clock under four dwells of 64 snapshots and two sweeps, spaced by the stage A bound, on a short profile (6 x 4 coarse points at 10 degrees, three fine points at 1 degree, no re-centre pass). Points 4 to 28 clocks into the first step of each sweep and into the last step of the second dwell's Jacobi run catch its vectoring part-way through a pair, and points from 60 clocks after the take to 310 clocks after the strobe of the first dwell catch its export still owed responses, or with the address channel held shut, and its record held. Registers are read from the first clock after each reset, and a clean dwell then has its record, export and dump checked. The check after the run covers only the last of these dwells, so the earlier ones are held to the model's own count and sources, which the generator keeps clear of every threshold
   * - ``top_reset_one_sweep``, ``top_reset_one_sweep_large``
     - the same traffic and checks, with one-clock resets at the edges of every phase of the second dwell and at three clocks drawn from a fixed seed inside each: its beats, the front end, the export writes, the load window, the Jacobi steps, ranking, the search, the coarse codes and dump, the polarization pass and the record write and burst. Meanwhile the first dwell is searched and written and the third accumulates
   * - ``top_large_target``
     - the large build in the target configuration, one dwell, latency printed
   * - ``top_six_circular_large``, ``top_three_circular``
     - six circular emitters in the large build and three in the small one, automatic and with a fixed count of ``M_MAX``, counted against the mean of the ``N - 2 M_MAX`` smallest eigenvalues (``r`` is 11 and 6, noise form); every source within one fine step of the float64 model
   * - ``top_six_circular_strong_large``, ``top_three_circular_strong``
     - the same scenes at 25 and 30 dB, where the noise-form valleys fall below one step of the spectrum code
   * - ``top_one_circular``, ``top_three_circular_auto_large``
     - automatic count with one circular emitter at 40 dB (one source, although ``q = 2``) and with three circular emitters in the large build (three sources)
   * - ``top_five_circular_large``
     - five circular emitters in the large build in automatic mode, where two emitters each give two fine valleys less than half a degree apart: five sources expected, one per emitter at the float64 model's deepest valley
   * - ``top_skewed_valley``
     - a linear emitter polarized at 45 degrees, at azimuth 91 and elevation 9 degrees, on radial dipoles, with 41x41 fine windows at 0.1 degree: found with a 21x21 middle pass at 0.5 degree, and missed without one, as by the float64 model
   * - ``top_horizon_horizontal``
     - a horizontally polarized emitter at elevation 5 degrees on radial dipoles, ``rho = 0.5``, 8,192 snapshots at 30 dB, fixed count 1, 0.2 degree fine step
   * - ``top_random_traffic``, ``top_random_traffic_large``
     - random traffic on a fixed seed (below)
   * - ``top_profile_start``, ``top_profile_start_large``
     - fine and middle windows that span the elevation range exactly run, windows one step past it (0.01 degree of step, or two points of size) are refused at push, and a commit between push and start that makes either window one step too wide gives a profile record, leaves the set pending and takes no beat (a descriptor with the same start is late, one on the next beat starts with the pending set)
   * - ``top_dump_cut``, ``top_dump_cut_large``
     - a whole dump, a dump cut by a write stall the testbench holds from before the coarse pass until long after it (exactly 64 beats written), a dump not written because the ring of one record is full, and whole dumps into reused slots
   * - ``top_ring_full_large``, ``top_bus_error_large``, ``top_reset_traffic_large``, ``top_random_init_large``
     - the tests of the same name on the large build (the random start runs ``top_late_one``)
   * - ``top_overrun_large``
     - an overrun at each handoff, placed by the specification's stage durations at least 1,000 clocks clear of each decision
   * - ``top_snr_sweep``, ``top_snr_sweep_large``, ``top_snr_sweep_noise``, ``top_snr_sweep_noise_large``
     - the signal and the noise form at 20, 30, 40 and 50 dB, fixed and automatic count, every source within one fine step of the float64 model
   * - ``top_merge_separation``
     - two emitters one fine step beyond the merge separation (both reported) and one step inside it (one reported)
   * - ``top_reset_thresholds``, ``top_reset_thresholds_large``
     - automatic count with ``NOISE_FLOOR``, ``DEPTH_THRESH`` and ``MERGE_SEP`` at their reset values
   * - ``top_floor_sweep``, ``top_floor_sweep_large``
     - single emitters at 3 to 60 degrees elevation and, in the large build, the four emitters of ``top_reset_thresholds_large``, at 25, 35 and 45 dB with 1,024 and 8,192 snapshots, every source held to the float64 model within one fine step whatever record the block reports
   * - ``top_cal_pps_running``, ``top_cal_late_head``, ``top_cal_commit_race``
     - calibration sets around a PPS load inside a running dwell, a late head with the next descriptor on the loaded beat, and a commit a few clocks before and after a dwell's first beat
   * - ``top_zenith_two_windows``
     - a zenith emitter and a second one near the zenith, whose fine windows both reach the zenith row: the zenith emitter is reported once
   * - ``top_alpha_reset``
     - pointing angles at reset: a no-source record with flag 9 at the normal latency
   * - ``top_profile_ranges``, ``top_profile_ranges_large``
     - pushes just inside and just outside every range rule of a profile, and commits that make a profile invalid between push and start
   * - ``top_ring_tail_ahead``, ``top_ring_tail_ahead_large``, ``top_ring_tail_ahead_wide``
     - ``RING_TAIL`` written beyond ``RING_ISSUE`` while records complete (tails that a signed or narrower difference would let through): no write goes out, the running dwell's dump is not written, a tail one short of the ring size releases one record and a valid tail the rest in order; ``_wide`` on a ring of 2^16 records
   * - ``top_ring_tail_dump``, ``top_ring_tail_dump_large``
     - a tail beyond ``RING_ISSUE`` equal to the running dwell's sequence number: no record burst goes out, and that dwell's dump is written whole
   * - ``top_dump_bus_error``, ``top_dump_bus_error_large``
     - SLVERR and DECERR on dump bursts (one part-filled) and on a record burst: full dump-beat count, no cut flag, the bus-error registers, counter and interrupt; a dump cut at 64 beats with errors on two of its bursts still reads 64
   * - ``top_latency_seq60_large``
     - random dwell 60 of ``long_large_latency`` replayed alone: six emitters at 28 dB, one of them on a shallow azimuth ridge near elevation 76 degrees, where the block may report one valley where the model finds two
   * - ``top_commit_boundary``
     - the later handshake of ``CFG_COMMIT`` from three clocks before to three clocks after the last clock that still reaches a dwell, one offset per dwell, and four dwells with the two handshakes in different clocks; the testbench checks that each handshake landed on its planned clock
   * - ``top_couple_commit_boundary`` (+ ``_large``)
     - a new calibration and coupling set committed with the later handshake at the last clock that reaches a dwell, one clock later and with the handshakes apart; a commit that misses stays armed, keeps the window frozen and is claimed by the next dwell. In this and the next six rows every export is checked bit-exact, and the generator checks that it differs from the export under each other coupling set of the test
   * - ``top_couple_commit_running`` (+ ``_large``)
     - a set written and committed while a dwell runs reaches only the next dwell, and coupling writes without a commit reach no dwell
   * - ``top_couple_frozen_writes`` (+ ``_large``)
     - coupling writes while armed and while a claimed set waits are refused and read back unchanged; a write that takes effect 12 clocks after the first beat is refused and one at 13 is taken; ``COUPLE_STATUS`` read at set clocks; a second commit before the load keeps the freeze until the next dwell claims it
   * - ``top_couple_cancel`` (+ ``_large``)
     - a cancel before a claim (old sets used, writes taken again), after a claim (no effect), in the clock of the start (the start claims) and one clock earlier (disarmed)
   * - ``top_couple_profile_start`` (+ ``_large``)
     - a start refused for its profile claims nothing, before and after the first claim since reset, and the next valid start claims
   * - ``top_couple_alternate`` (+ ``_large``)
     - six back-to-back dwells on two coupling sets in turn, each set written and committed inside the dwell before, with ``COUPLE_SEQ`` read after each claim
   * - ``top_couple_reset`` (+ ``_large``)
     - accesses to the window, ``COUPLE_STATUS`` and ``CFG_COMMIT`` in the first clock after reset, then a reset while a dwell runs with one set active and another pending: the window reads the identity and the next dwell's export is that of the identity
   * - ``top_error_clocks``, ``top_error_clocks_large``
     - exact strobe clocks of profile records on consecutive beats, of late records of PPS loads in the clock of a beat and in the clock before the next, of late records held behind an open result, and of overruns at each stage behind the result ahead
   * - ``top_late_load_phase``
     - exact strobe clocks of late records of PPS loads one and two clocks after a beat, against one in the clock of a beat
   * - ``top_overrun_clocks``, ``top_overrun_clocks_large``
     - a stage B start one clock before the bound, whose overrun meets the result ahead on the record path (strobe ``2B`` after that result's), and a handoff one clock before the stage A bound (strobe in the clock after the open dwell ahead); placed by the handoff tests' plan, with every handoff and slack compared with the model's stage clocks
   * - ``top_overrun_pause``, ``top_overrun_pause_large``
     - stage B starts from 2 to ``B + 3`` clocks before the bound, whose overruns are ready from the clock of the result ahead's strobe back to ``B + 1`` clocks before it, so that the result's write falls at every point of theirs, then late records of PPS loads and profile records ready at such clocks behind a short dwell's result (two late records waiting together once). Every strobe is held to its exact clock. The handoffs are placed by the handoff tests' plan, in parts of up to six refusals, and compared with the model's stage clocks
   * - ``top_handoff_stage_a``, ``top_handoff_stage_a_large``
     - dwells with different sweep counts whose handoffs come exactly ``T_A - D_A`` clocks after the last dwell stage A took (taken) and one clock earlier (overrun), on short grids so that stage B never decides; a follow-up dwell after each decision overruns only if the stage had taken the dwell before it; every strobe at its exact clock
   * - ``top_handoff_stage_b``, ``top_handoff_stage_b_large``
     - the same for stage B, with stage B starts ``T_B + 2`` and ``T_B + 1`` clocks after the last dwell it took, on two long grid profiles
   * - ``top_error_dump``, ``top_error_dump_large``
     - overrun (one held behind a full ring), late and profile records of descriptors that ask for a dump: no cut flag, 0 dump beats and an untouched slot
   * - ``top_polar_tilts``, ``top_polar_tilts_large``
     - linear emitters at tilts 0, 30, 45, 90, 135 and 170 degrees, three to a dwell at elevations 30 and 60 degrees and one to a dwell at 85 degrees, each held to the model and to its own tilt within 1 degree; a 15x15 middle pass at 1 degree, because near the zenith a linear emitter's coarse valleys can lie 6 degrees to either side of it in azimuth
   * - ``top_polar_low``, ``top_polar_low_large``
     - the same tilts at elevation 5 degrees, 40 dB and 4,096 snapshots, 41x41 fine windows, ``MERGE_SEP`` 10 and ``POL_EL_MIN`` 3 degrees, within 3 degrees of the emitters
   * - ``top_polar_zenith``, ``top_polar_zenith_large``
     - one linear emitter at the zenith per dwell at each tilt, held to its tilt in the frame of the reported azimuth
   * - ``top_polar_mixed``, ``top_polar_mixed_large``
     - ``M_MAX`` linear emitters of different tilts and elevations in one dwell, signal form
   * - ``top_polar_noise``, ``top_polar_noise_large``
     - three (small) and five (large) linear emitters of different tilts in one dwell in the noise form, with ``AUTO_THRESH`` 0 so that ``r = 2 M_MAX``
   * - ``top_polar_ellipses``, ``top_polar_ellipses_large``
     - the reference paper's polarization (45, 15) at 20 dB and 100 snapshots against its major axis, and a near-linear emitter (30, 6) at 30 dB and 8,192 snapshots against its tilt, both within 6 degrees
   * - ``top_polar_bias``, ``top_polar_bias_large``
     - (45, 45) at elevation 10 degrees with ``NOISE_FLOOR`` set so that ``r = 1``: the tilt of the dominant component (35.7 degrees) within 6 degrees, not the major axis
   * - ``top_polar_marks``, ``top_polar_marks_large``
     - a circular and a strongly elliptical emitter at 40 dB and 8,192 snapshots, whose marks the bounds leave open and which are held to their own codes, and a linear emitter at elevation 2 degrees with the elevation mark

The re-centre tests (``gen_recentre.py``) find the fine window that triggers
from the model's own codes, with the model's trigger rule, and print the edge
that holds ``E`` and the re-centre window it gives for every window of every
result. Where a test aims at an edge, the generator takes the first emitter of
a short list near a coarse point whose own window triggers on that edge, whose
re-centre window holds it and whose lowest merged valley is its own, so the
cases follow the reset sizes. Most of them run on a copy of the target profile
with a fine window of seven points at 0.2 degree, which ends 0.6 degree from
its coarse valley, so an emitter about 0.9 degree away lies beyond it.

A source counts as near its emitter within three fine steps in azimuth and the
merge separation (24 fine steps) in elevation. Noise splits one valley into
fine valleys up to two fine steps apart in azimuth, and the lattice adds one.
Near the array plane the valley is long in elevation, and the merge takes
valleys within the separation for one emitter. A lost emitter is reported
from a sidelobe tens of degrees away, or from the next coarse cell, so the
azimuth bound alone tells a found emitter from a lost one. Every result also
reads ``LATENCY`` at the specification's figure, which the generator holds to
the model's latency with the pass off plus ``T_R``.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``top_recentre_elevations``, ``top_recentre_elevations_large``
     - one emitter per dwell at elevations 1, 3 and 5 degrees and eight azimuths on the target profile at the reset sizes, 25 dB, every source within one fine step of the float64 model and near its emitter; a float64 source that misses its emitter is printed and its truth line kept, so the simulation fails on it too
   * - ``top_recentre_edges``, ``top_recentre_edges_large``
     - emitters beyond the seven-point window's lowest row, highest row, first column and last column, and beyond two corners, each found by the re-centre window of the window that misses it
   * - ``top_recentre_seam``, ``top_recentre_seam_large``
     - re-centre windows across the 0/360 degree seam placed beyond a row and beyond a column, and re-centre windows shifted into the elevation range at its top (0 to 30 degrees) and at its bottom (a low emitter on the target profile)
   * - ``top_recentre_two_windows``, ``top_recentre_two_windows_large``
     - a low emitter whose valley lies in one window and in a re-centre window, reported once in automatic mode
   * - ``top_recentre_zenith``, ``top_recentre_zenith_large``
     - a search on a zenith emitter, a track dwell on its zenith seed whose window triggers nothing and reports the source at its centre column, and an all-zero dwell at the same latency
   * - ``top_recentre_sizes``, ``top_recentre_sizes_large``
     - re-centre sizes at and past every bound at the push (even, 1, 65, 127, 0 across with the pass on, past the elevation range in either orientation), any ``RECENTRE_ACROSS`` taken with the pass off, then two commits between push and start that make a queued profile invalid, each giving a profile record with a valid dwell on the next beat
   * - ``top_recentre_off``, ``top_recentre_off_large``
     - ``RECENTRE_ALONG = 0`` with a nonzero ``RECENTRE_ACROSS`` beside the same stimulus with the pass on, on the target and the seven-point profile: the latency of the release without the pass, and at least one result that the pass changes
   * - ``top_recentre_track``, ``top_recentre_track_large``
     - track dwells behind a search on two emitters while one moves one and a half window reaches in azimuth between dwells, each time followed by its re-centre window

The coupling tests (``gen_couple.py``) program a coupling set with the rest of
the configuration, writing only the coefficients that differ from the pending
set after polling ``COUPLE_STATUS`` for the end of any freeze. The generator
plans the saturation of every dwell of the export test with the model's
calibration and coupling arithmetic and stops if the beats of a dwell do not
give it. In the array test the coupling matrix is symmetric and circulant,
with neighbours at -10 dB and the next elements at -22 dB, and is applied to
the float field before quantization. The corrected dwells are held to the
float64 model of the same field without coupling, and the generator prints the
float64 estimate of the coupled field without correction beside it, which is
the bias that the correction removes.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``top_couple_export``, ``top_couple_export_large``
     - six dwells with exports over two random full complex coupling sets (the second with the two end codes of 18 bits in one coefficient) and random calibration, random full-scale beats; every covariance word through the export, and the overrange flag on exactly the dwells with a beat that saturates in coupling only, in calibration only, in both, or in coupling on a beat that a dwell of decimation 2 does not take, with a coupling saturation after each dwell's last take; the pending set read back, ``COUPLE_SEQ`` and ``COUPLE_STATUS`` at the end
   * - ``top_couple_array``, ``top_couple_array_large``
     - one and two emitters (small), two and three (large) at 20 dB and 1,024 snapshots on a coupled ring, first with the identity set, then with the quantized inverse of the coupling matrix committed; every corrected source within one fine step of the float64 model of the uncoupled array and within 1 degree of its emitter

Random traffic
~~~~~~~~~~~~~~

``gen_random.py`` plans 60 dwells (80 in the large build) from a fixed
seed, in episodes of one to four dwells. Each draws:

* a configuration set for the episode (random grid profiles over the legal
  range, full circle or sector, up to 64 elevation rows, windows up to the
  range, with and without a middle pass, pointing angles, thresholds and
  calibration), committed ahead of its pushes;
* descriptors with ``L`` from 64 to 2,048, decimation from 1 to 256 (above
  16 on dwells that span at most 16,384 beats), automatic count or a fixed
  count from 1 to ``M_MAX`` on scenes of up to ``M_MAX`` emitters, 2 to 8
  sweeps, dump on or off;
* gaps between dwells: back to back, short enough to overrun, or idle;
* pushes at the episode start or inside the previous dwell, pushes that are
  late when queued, pushes refused by the profile check, and commits between
  push and start that make a profile invalid;
* PPS loads on an idle beat ahead of an episode (backward and forward, some
  above 2^32), and forward loads inside an episode that make the dwells pushed
  ahead of them late;
* all-zero and dead-channel dwells, gaps, overrange, and beats dropped for
  spacing;
* write backpressure, reader speed, reads of ``TIME_LO`` and ``TIME_HI`` at a
  pause, and register reads and writes while the stream plays.

The first set and every new set of an episode also carry a coupling set,
drawn by a generator of its own:

* a full complex set, with the diagonal of magnitude 0.8 to 1.2 within 20
  degrees of zero phase, every other coefficient of magnitude 0.005 to 0.3 at
  any phase, and now and then one real part at an end of the 18-bit range;
* a near-identity set, every part within 512 units of the identity's;
* the identity, or the pending set kept.

Some episodes also commit a copy of their set at a push inside a dwell, with a
coupling set that the next dwell claims. We follow the freeze of the
specification with the model's own starts. Where a start has claimed the
commit ahead, the coefficients that differ from the pending set are written in
the pause before the commit, or while the stream ahead of it plays, at least 24
clocks after the claiming start's first beat. A commit inside a dwell writes
only while the stream plays, and only as many coefficients as fit at 24 clocks
each, so that its pause keeps the planned length. Where no start has claimed
the commit ahead, the commit is still armed, so up to three writes of the drawn
set must get SLVERR and read back the pending value, and the new set keeps the
pending coupling set. Each set thus carries the coupling set that is pending
when it is committed, and the model runs every dwell with the set it claimed.
Before the writes ``COUPLE_STATUS`` must show the armed and refused bits as
planned, no set waiting for its load and the claimed bit, and ``COUPLE_SEQ``
the sequence number of the last dwell that claimed. Both are read again at the
end, with five entries of the window.

The handoff plan leaves coupling writes out of the pauses it counts. They come
only at an episode start, whose first beat is placed after every stage is idle
for any set committed so far, or while the stream plays, so a longer pause
there changes no decision. Nothing in the run checks that the writes made
while the stream plays end before it does. In a run of the large build's fixed
seed with ``+trace`` a coupling write took 3 to 8 clocks, and the last write of
each stream came at least 108 clocks before its end. The generator prints how
the commits carried their sets, how many results ran with a coupled set, and
how many dwells only the coupling correction flagged as overrange.

Three dwells of each build are directed: one of 65,536 snapshots (the
specification's maximum ``L``) at decimation 1, and two of 64 or 80 snapshots
at decimation 256 and 200 (180 in the large build). A directed dwell is pushed
at the start of its episode, and its episode gets no PPS load inside it and no
commit that invalidates a profile, so it always runs to a result. The
generator prints the results by ``L``, decimation and source count into the
log. It fails when no result has 65,536 snapshots, when a source count from
automatic to ``M_MAX`` has no result, or when fewer than three results have
decimation above 16 or none has 256. The seeds give:

.. list-table::
   :header-rows: 1

   * - build
     - results
     - ``L`` = 65,536
     - decimations above 16
     - automatic, then fixed 1 to ``M_MAX``
     - coupling writes in a pause, while streaming, refused
     - results with a coupled set
   * - small
     - 46 of 73 records
     - 1
     - 37, 115, 200, 256
     - 26, 5, 8, 7
     - 7, 2, 0
     - 40
   * - large
     - 59 of 91 records
     - 1
     - 164, 180, 187, 197, 256
     - 37, 2, 7, 4, 2, 3, 4
     - 7, 6, 3
     - 51

Four bursts get SLVERR or DECERR. The ring has four records (eight in the
large build), and the reader's delay per record changes during the run. Every
record is checked in order against the model, with its timestamps and latency
group, and at the end every counter, ``ERROR``, ``IRQ_STATUS``, ``irq_o`` and
the bus-error capture.

The dump cut is allowed and held against memory, because whether a dump is
written depends on the ring at its coarse pass. Stage durations come from the
specification's latency formula, and the pauses of the testbench are counted
into the handoff. A dwell whose handoff falls within 2,500 clocks of a busy
stage's end is moved later until none does. Gap, overrange and calibration
saturation are also put on beats inside a decimated dwell's span that it does
not take, and on beats between dwells, so some dwells are flagged only by beats
they skip. Overrun records, and late records pushed behind an open dwell, must
strobe in the clock after the record before them.

The long measurements are in ``dv/top/tests_long.txt`` (``make test-long``):

.. list-table::
   :header-rows: 1

   * - test
     - measures
   * - ``long_large_latency``
     - 200 dwells of random content in the target configuration, one latency for all, which ``LATENCY`` must read at the formula's figure (the generator stops above 36,000 clocks), counts, sources and polarization checked after the run on every dwell (at least 180 must be checked)
   * - ``long_large_back_to_back``
     - 20 back-to-back dwells of 8,192 snapshots, no lost snapshot or record
   * - ``long_paper_accuracy``
     - 100 trials of the paper's scenario, at most two sources outside one fine step, misses printed
