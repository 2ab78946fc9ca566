Formal proofs
=============

We check three properties of the block by model checking, at the small build
(``N = 10``, ``M_MAX = 3``) and with the real widths of the shared package: the
snapshot ingest never skips or double-counts a snapshot, the descriptor queue
lets every accepted descriptor leave exactly once and in push order, and the
record buffer commits, issues and retires every record exactly once and in
sequence order without overwriting an unread ring slot. The queue depth (16),
the record slots (32) and the sequence and time widths are those of the
design. The ingest and record buffer properties are proved by k-induction.
The queue properties are a bounded check of depth 8.

Each job file in ``dv/formal`` reads a harness module that instantiates the unit,
drives every input from free variables under stated environment rules and
adds ghost state. The proof properties are written as immediate assertions or
as clocked assertions of one expression, which is what the proof front end
takes. The same bound checker that runs in simulation is read with the unit,
so its single-expression properties are checked as they stand.

Running
-------

``dv/formal/run_formal.py`` runs every task of every job file in
``dv/formal``, eight at a time, and prints one line per task and a closing
count. It exits non-zero when any task fails, and a proof that ends
undecided counts as a failure. ``--rev REV`` takes ``rtl/`` from a git
revision instead of the work tree, and ``--only NAME`` selects a job or task.
Products go to ``build/formal``.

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
   * - ``dwell_bmc``
     - bounded check, depth 8
     - no failure within 8 clocks of reset (not a proof)
   * - ``dwell_cover``
     - reachability, depth 40
     - 4 of 4 reached
   * - ``dma_prove``
     - k-induction, depth 6
     - proved
   * - ``dma_cover``
     - reachability, depth 16
     - 3 of 3 reached

The whole set takes about three minutes on eight cores, most of it in
``dma_prove``.

Every job has a cover task, so that an environment rule that rules out the
traffic of interest shows up as an unreached cover statement rather than as
a vacuous proof.

Snapshot ingest
---------------

The harness drives the snapshot port, ``pps_i`` and the time port freely,
including reset at any clock. All properties of the ingest checker are
proved by k-induction:

* every accepted beat is presented exactly once, after the ingest latency,
  with the stamp of the time counter model (``a_no_skip_no_double``,
  ``a_stamp_model``);
* stamps of consecutive presented beats differ by one unless a PPS load came
  between them (``a_stamp_step``);
* a beat less than four clocks after the previous accepted one is never
  accepted or presented (``a_no_skip_no_double``, ``a_beat_spacing``);
* the counter, the armed state, the flags and the events follow the model.

The step rule looks back over any number of idle clocks, so the harness adds
one strengthening assertion (``a_coming_stamp``) that ties the last presented
stamp to the next one the model will present. The harness also proves that
``snap.next_time`` holds the stamp of a beat for the three clocks before the
beat is presented (``a_next_time_settled``), which the queue check assumes.

Descriptor queue
----------------

The harness drives the snapshot stream of the sequencer directly, under the
two rules that the ingest proof establishes (beats at least four clocks
apart, ``snap.next_time`` settled for three clocks). The record buffer is
replaced by its slot rule: sequence numbers are handed out in order, and a
number still held by an uncompleted descriptor is never handed out again
within 32. Late records may be refused for any number of clocks.

An arbitrary sequence number, fixed for the run, is tracked through the
queue. For that number the harness proves:

* it is accepted only when not already in use, and it leaves the queue (start
  or late rejection) at most once and never both ways;
* while accepted and not left, it is in the live part of the queue;
* a rejected descriptor waits in the queue or in the late register until its
  one late record is taken, and a started one yields at most one closed
  context;
* nothing else ever carries its number.

Because the number is arbitrary, this holds for every accepted push, once
the check becomes a proof.

Order is
proved by the checker's ``a_written_in_order`` and ``a_consumed_in_order``
(starts and rejections take consecutive numbers from the head), by
``a_late_in_push_order`` (each late record is younger than the previous one)
and by ``a_closed_last_started``. ``a_queue_bounds`` and ``a_queue_limit``
keep the queue at 16 entries or fewer.

The span of the running dwell, ``(L - 1) * D``, is cut free in this job,
because relating it to the descriptor asks the solver to prove a multiplier
equal to its split form. The only fact the queue relies on, a zero span while
no dwell runs, is assumed. It is covered in simulation by the checker's
``a_start_without_removal`` and is not proved formally.

The queue result is a bounded check of depth 8, not a proof. The harness
carries the invariants that k-induction needs (consecutive numbers in the
queue, no late mark on a live entry, the ages of the late register and of the
running and closing dwells, the take counts in flight through the
calibration), and every induction counterexample found on the way was an
unreachable state that one of them now excludes. The last induction step at
depth 6 was still undecided after ten minutes, so the task runs the bounded
check, which also checks those invariants from reset.

Two checker properties are left out of the check because they are false for
legal traffic. ``a_late_in_order`` bounds the step between consecutive late
records by the queue depth, but any number of started dwells can come between
two late records. ``a_closed_seq_started`` bounds the distance from the last
consumed descriptor to the closing dwell by the queue depth, but up to 31 late
pushes can be rejected during one dwell. The harness proves the order itself
instead.

Record buffer
-------------

The harness completes every reserved sequence number exactly once on one of
the four completion ports, with its dwell ID equal to the low bits of the
number, so that ``res_dwell_id_o`` shows which record commits. A result is
always the oldest uncommitted record, as the interface specification
requires. Waiting completions hold their record until taken. The write slave
answers in order, one response per burst whose last beat has been taken, with
random backpressure on every channel. Ring base and size are fixed for a run,
and software moves the tail forward, never past the head. The dump path is
cut free, so dump bursts may take the address channel at any time.

The properties are:

* commits come in sequence order, each only after its completion, with the
  error qualifier of that completion (``a_commit_in_order``,
  ``a_commit_completed``, ``a_commit_error``);
* a record burst is issued only after its commit, in sequence order, at
  ``RING_BASE + (seq mod size) * 256`` (``a_issue_committed``,
  ``a_issue_address``, ``RING_ISSUE`` equal to the issue count);
* a record is issued only while its sequence number minus the tail is below
  the ring size, so no unread slot is overwritten (``a_issue_room``);
* a record retires only after it was issued, in order, and ``RING_HEAD``
  counts the retirements (``a_retire_issued``, ``a_head_port``);
* at most 32 numbers are reserved and the free count matches
  (``a_reserved_bound``, ``a_free_count``).

What is not proved
------------------

* The queue properties beyond 8 clocks from reset (see above).
* Progress. A descriptor whose start time never comes stays queued, so the
  queue proof is one of safety only, and the checker's progress property
  runs in simulation.
* The span of the running dwell (see above), the dead-channel and saturation
  flags, and the calibration products.
* The data of records and of the dump, and the AXI4 handshake rules of the
  write master, which the bound checker covers in simulation.
* The large build. The queue, the slots and the widths are the same in both
  builds. Only the element count differs, and the proofs do not depend on
  it.
