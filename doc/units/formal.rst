Formal proofs
=============

We check four properties of the block by model checking: the snapshot ingest
never skips or double-counts a snapshot, the descriptor queue lets every
accepted descriptor leave exactly once and in push order, a queued descriptor
starts or is rejected within a number of snapshots set by its start time, and
the record buffer commits, issues and retires every record exactly once and
in sequence order without overwriting an unread ring slot. All harnesses use
the small build (``N = 10``, ``M_MAX = 3``), except the record buffer's cover
task, which runs at six elements and one source (a record of seven beats
since the seed beat of track mode). At the small build's nine beats, as they
were then, its last statement, a retired record, lay beyond depth 24, which it
did not reach in 753 s of a loaded machine. At seven beats it is reached at
step 20, and the task takes 253 s. The record buffer's
proof stays at the small build.

The ingest and record buffer proofs use the widths, the queue depth (16) and
the record slots (32) of the shared package. The queue and progress proofs
use a small size, a copy of the package with these values changed:

.. list-table::
   :header-rows: 1

   * - value
     - design
     - small size
   * - ``QUEUE_DEPTH``
     - 16
     - 4
   * - ``SLOTS``, ``SLOT_W``
     - 32, 5
     - 8, 3
   * - ``SEQ_W``
     - 32
     - 8
   * - ``TIME_W``
     - 64
     - 16

Every other value, and all of the sequencer's logic, is that of the design.
Nothing in the queue depends on these sizes beyond the widths of its pointers
and counters. At the design size the same harness passes a bounded check of
depth 8, and the induction step stayed undecided (see "What is not proved").

Each job file in ``dv/formal`` reads a harness module that instantiates the
unit, drives every input from free variables under stated environment rules
and adds ghost state. The proof properties are written as immediate
assertions or as clocked assertions of one expression, which is what the
proof front end takes. The bound checkers that run in simulation are read
with the unit, so their single-expression properties are proved as they
stand. A proof property that only the harness states has a concurrent
counterpart in a bound checker, listed with each unit below.

Running
-------

``dv/formal/run_formal.py`` runs every task of every job file in
``dv/formal`` and prints one line per task and a closing count. A task
passes only when its engine reports a pass and its model holds at least one
assertion, or, for a cover task, when every cover statement of the model was
reached. A failure, an undecided induction step, a time-out (600 s a task)
or a missing tool or file fails the task, and the script then exits
non-zero. The line of a passing task says what was shown:

* "proved by k-induction of depth K" for a proof,
* "hold for D clocks from reset (bounded, not a proof)" for a bounded check,
* "reached within depth D" for a cover task,

followed by "at the small size" where the task reads the small package. The
script writes the small package into the build folder from the package of
the tree under test and stops if one of the values is not found there.
``--rev REV`` takes ``rtl/`` from a git revision instead of the work tree,
``--only NAME`` selects a job or task and ``--jobs`` sets how many tasks run
at once (all cores by default). Products go to ``build/formal``.

.. list-table::
   :header-rows: 1

   * - task
     - kind
     - result
   * - ``ingest_prove``
     - k-induction, depth 12
     - proved
   * - ``ingest_cover``
     - reachability, depth 24
     - 3 of 3 reached
   * - ``dwell_prove``
     - k-induction, depth 5, small size
     - proved
   * - ``dwell_progress``
     - k-induction, depth 5, small size, short dwells
     - proved
   * - ``dwell_bmc``
     - bounded check, depth 8
     - no failure within 8 clocks of reset (not a proof)
   * - ``dwell_cover``
     - reachability, depth 40
     - 4 of 4 reached
   * - ``dwell_progress_cover``
     - reachability, depth 24, small size, short dwells
     - 6 of 6 reached
   * - ``dma_prove``
     - k-induction, depth 6
     - proved
   * - ``dma_cover``
     - reachability, depth 24
     - 5 of 5 reached

The whole set takes about three and a half minutes with three tasks at a
time, most of it in the two record buffer tasks. Each dwell task takes under
a minute and a half.

Every job has a cover task, so that an environment rule that rules out the
traffic of interest shows up as an unreached cover statement rather than as
a vacuous proof.

Snapshot ingest
---------------

The harness drives the snapshot port, ``pps_i``, the time port and the start
announcement of the sequencer freely, including reset at any clock. The
calibration products feed nothing the properties look at, so they are
removed from the model, and the calibration checker is not read. All properties of the two ingest checkers are
proved by k-induction:

* every accepted beat is presented exactly once, after the ingest latency,
  with the stamp of the time counter model (``a_no_skip_no_double``,
  ``a_stamp_model``);
* stamps of consecutive presented beats differ by one unless a PPS load came
  between them (``a_stamp_step``);
* a beat less than four clocks after the previous accepted one is never
  accepted or presented (``a_no_skip_no_double``, ``a_beat_spacing``);
* the counter, the armed state, the flags and the events follow the model;
* ``snap.next_time`` holds the stamp of a beat for the three clocks before
  the beat is presented (``a_next_time_settled`` of ``fg_ingest_time_chk``),
  which the queue proofs assume.

The step rule looks back over any number of idle clocks, so the harness adds
one strengthening assertion (``a_coming_stamp``) that ties the last presented
stamp to the next one the model will present.

Descriptor queue
----------------

The harness drives the snapshot stream of the sequencer directly, under the
two rules that the ingest proof establishes (beats at least four clocks
apart, ``snap.next_time`` settled for three clocks). Calibrated beats return
seven clocks after each presented beat with free samples, and the profile
bits of the next set are free. The record buffer is
replaced by its slot rule: sequence numbers are handed out in order, and a
number still held by an uncompleted descriptor is never handed out again.
Late records may be refused for any number of clocks.

An arbitrary sequence number, fixed for the run, is tracked through the
queue. Because the number is arbitrary, what the harness proves for it holds
for every accepted push:

* it is accepted only when not already in use, and it leaves the live queue
  (start, late rejection or refusal by the profile check) at most once and
  only one way;
* while accepted and not left, it is in the live part of the queue;
* a rejected or refused descriptor waits in the queue or in the late
  register until its one late or profile record is taken, and a started one
  yields at most one closed context;
* nothing else ever carries its number.

Order is proved by ``a_written_in_order`` and ``a_consumed_in_order`` of the
dwell checker (starts and rejections take consecutive numbers from the head),
and by ``a_head_next``, ``a_late_in_push_order`` (each late record is younger
than the previous one) and ``a_closed_last_started`` of the queue checker
``fg_dwell_queue_chk``. ``a_queue_bounds`` and ``a_queue_limit`` keep the
queue at ``QUEUE_DEPTH`` entries or fewer. The take and closing properties of
the dwell checker are proved in the same task.

The induction closes at depth 5 with these strengthening invariants:

* pointers and occupancy: ``tail - head <= tail - drain <= QUEUE_DEPTH``;
* every held entry carries the number its distance from the tail gives, and
  no live entry has a late mark or a descriptor out of range;
* the late register, the running dwell and the closing dwell are older than
  every queued entry, and the late register is tracked by the ages of the
  queue checker;
* every late mark equals the comparison of its entry's start time with the
  bound of two clocks earlier, and in a clock where a beat may start a dwell
  that bound is the beat's stamp or 0 after reset;
* the response and allocation registers and a held late record match the
  dwell checker's history;
* the marks that wait for the calibrated beats, the phase model and the take
  counts of the running and closing dwells match the dwell checker's delay
  lines.

The span of the running dwell, ``(L - 1) * D``, is cut free in this task,
because relating it to the descriptor asks the solver to prove a multiplier
equal to its split form. The only fact the queue relies on, a zero span while
no dwell runs, is assumed. The progress task below proves it.

Two dwell checker properties are left out because they are false for legal
traffic. ``a_late_in_order`` requires consecutive late records to be less
than half the sequence space apart, and ``a_closed_seq_started`` requires the
closing dwell to be fewer than 32 numbers behind the last consumed
descriptor. Any number of dwells can start between two late records, and a
long dwell can see any number of late pushes rejected, because every late
record frees its slot. The queue checker states the order itself instead.

The simulation counterpart of the tracked number is the scoreboard of
``fg_dwell_queue_chk``, which keeps one row per number in use and asserts
the same rules for all of them at once (``a_accept_fresh``,
``a_start_once``, ``a_reject_once``, ``a_one_way``, ``a_late_once``,
``a_close_once``, ``a_queued``, ``a_late_waiting``). It is left out of the
proofs, where the tracked number stands for it.

Progress
--------

A descriptor can start only on the beat stamped with its start time, and
only after the running dwell's last take. The late check removes it as soon
as that beat can no longer come, so the wait is set by the start time alone:

* a head that has been in the queue for two clocks is never late at a beat
  presented while no dwell runs, that is, its start time is at or above the
  beat's stamp (``a_head_on_time``);
* without a PPS load, a head that is at the head when the beat stamped ``s``
  is presented leaves the live queue, by its start, a refusal or late
  rejection, no later than the beat stamped with its start time ``S``, so
  it sees at most ``S - s`` further beats (``a_head_wait``);
* a head that has been in the queue for two clocks, seen at a beat presented
  six or more clocks after the running dwell started, has a start time at or
  above the stamp of the beat after that dwell's last take
  (``a_head_after_running``). One that falls inside the running dwell is
  therefore rejected before that beat, as soon as the late check sees the
  span.

``a_head_on_time`` is proved in ``dwell_prove`` with every other queue
property. ``a_head_wait`` and ``a_head_after_running`` need the real span,
so ``dwell_progress`` keeps the span logic of the design and adds invariants
that tie the span to the running dwell's remaining takes and phase and to the
clocks since its start. To keep the products simple for the solvers, this
task restricts the environment:

* no PPS load, so stamps count up by one per beat, and the time does not
  wrap;
* dwells of at most 66 snapshots with decimation 1 or 2.

This leaves out dwells longer than 66 snapshots or with decimation above 2,
where the span is the same count with larger products, and PPS loads. In
simulation ``a_head_wait`` restarts its count at every PPS load. The progress
cover task shows a dwell that starts after its head waited two beats and a
late rejection while a dwell runs.

Record buffer
-------------

The harness completes every reserved sequence number exactly once on one of
the four completion ports, with its dwell ID equal to the low bits of the
number, so that ``res_dwell_id_o`` shows which record commits. Completions
come in any order, results included, and results are at least a record's
beat count apart. Waiting completions hold their record until taken. The write slave
answers in order, one response per burst whose last beat has been taken, with
random backpressure on every channel. Ring base and size are fixed for a run,
and software moves the tail forward, never past the head. The bulk ports of
the write engine are cut free, so dump and export bursts may take the address
channel at any time, and the export source may hold any sequence number for
any time. The covariance export's own port is tied idle.

The properties are:

* commits come in sequence order, each only after its completion, with the
  error qualifier of that completion (``a_commit_in_order``,
  ``a_commit_completed``, ``a_commit_error``);
* a record burst is issued only after its commit and after its data are
  written, in sequence order, at ``RING_BASE + (seq mod size) * 256``
  (``a_issue_committed``, ``a_issue_written``, ``a_issue_address``,
  ``RING_ISSUE`` equal to the issue count);
* a record is issued only while its sequence number minus the tail is below
  the ring size, so no unread slot is overwritten (``a_issue_room``);
* no record is issued while the export source holds its sequence number
  (``a_issue_export_held``);
* a record retires only after it was issued, in order, and ``RING_HEAD``
  counts the retirements (``a_retire_issued``, ``a_head_port``);
* at most 32 numbers are reserved and the free count matches
  (``a_reserved_bound``, ``a_free_count``).

What is not proved
------------------

* The queue and progress properties at the design size (a queue of 16, 32
  record slots, 64-bit time and 32-bit sequence numbers). The bounded check
  at the design size reaches depth 8 in the regular run, and a single longer
  run found no failure in 13 clocks before it was stopped at ten minutes. Two attempts at the induction step at
  the design size stayed undecided: depth 6 after ten minutes, and the
  harness with the invariants above at depth 5, stopped after eleven minutes
  with the last step still open. An undecided step is not a pass.
* Progress with longer dwells, decimation above 2 or PPS loads (see above).
* The dead-channel and saturation flags and the calibration products.
* The data of records, of the dump and of the export, the export's
  acceptance and bursts, and the AXI4 handshake rules of the write master,
  which the bound checkers cover in simulation. The cover task also reaches a
  record issued in its turn after a bulk burst (``c_record_turn``).
* The large build. The queue, the slots and the widths are the same in both
  builds. Only the element count differs, and the proofs do not depend on
  it.
