Dwell sequencer (fg_dwell)
==========================

Design
------

The unit holds the descriptor queue, starts each dwell on exactly its
programmed snapshot, rejects descriptors that can no longer start on time,
marks the snapshots a dwell takes, and collects the dwell's flags and context
for the covariance unit. It works on the beat stream of ``snap`` and never
stalls it.

Queue
-----

The queue is 16 registered entries, each a ``desc_t`` with its sequence number,
in a circular buffer with three pointers:

* ``head`` to ``tail`` are live descriptors, in push order;
* ``drain`` to ``head`` are descriptors that have left the live queue, started
  or rejected, and a rejected one still waits for its late record to be taken.

A push is checked in the clock of ``push.valid``. The response, the sequence
number and ``slot.alloc`` follow one clock later, and the entry is live from
that clock. The checks, in order of priority:

.. list-table::
   :header-rows: 1

   * - response
     - condition
   * - ``PUSH_FULL``
     - 16 entries held (``tail - drain``), counted before the removals of that clock
   * - ``PUSH_NO_SLOT``
     - ``slot.free`` is low, or only one slot is free and the push of the
       previous clock is taking it
   * - ``PUSH_RANGE``
     - snapshots outside 64 to 65,536, decimation outside 1 to 256, sweeps
       outside 2 to 8, sources above ``M_MAX``, the track and dump bits both
       set, or the selected profile fails the profile check in
       ``cfg.next_set`` (``cfg.next_profile_ok``), the re-centre rule included
   * - ``PUSH_OK``
     - otherwise; ``resp_seq`` is the sequence number that ``slot.alloc`` takes

The sequence number is ``slot.next_seq``, plus one when the previous clock
accepted a push, because the record buffer counts that allocation only in the
clock of ``slot.alloc``. ``push.level`` reports the entries held. Note that a
rejected descriptor holds its entry until its late record is taken, so a full
response can come with fewer than 16 live descriptors while ``late.ready`` is
low.

Late check
----------

A descriptor can still start on time when its start time is at or after

``E = snap.next_time + span``

where ``span`` is the number of beats still to come up to the running dwell's
last take, and 0 between dwells. ``E`` is the stamp of the first beat on which
a new dwell could start, so a descriptor below it is late. This covers both a
start time that has passed and one that falls inside the running dwell.

The check runs in every clock as a three-stage pipeline:

.. list-table::
   :header-rows: 1

   * - stage
     - content
   * - 1
     - ``E``, a 64-bit add on its own
   * - 2
     - 16 comparisons of start time against ``E``
   * - 3
     - the run of late live entries from the head is counted, and ``head``
       moves past all of them in one clock
   * - 4
     - ``stat.late_event`` and ``stat.late_count``

A descriptor becomes late on the values of clock ``t`` and leaves the live
queue at the end of clock ``t + 2``. An entry written after stage 2 sampled the
queue is not counted in that run. The ingest pipeline presents each beat three
clocks after ``snap.next_time`` shows its stamp, so every late run ahead of an
on-time descriptor is gone before that descriptor's beat arrives, also after a
PPS load in the clock before the beat.

A late descriptor leaves at the earliest in the third clock after its push.
An on-time descriptor queued right behind it therefore starts on time only if
its beat is presented at least three clocks after that push.

``span`` is ``(L - 1) * D`` from the third clock after a start and counts down
on every beat. The product is formed from the captured descriptor as two 8 x 9
partial products and a sum, in the two clocks after the start, when no beat
can arrive. Until it is loaded the check uses ``span = 0``, which removes a
subset of what it removes once loaded. ``snap.next_time`` steps in the clock a
beat is presented and ``span`` one clock later, so the check uses ``span - 1``
in that clock.

Late and profile records
------------------------

The drain pointer walks the entries behind ``head`` one per clock. A started
entry is skipped. A rejected one is loaded into the output register of the late
port, ``error_record(ctx, 1 << FLAG_LATE)`` of kind ``CMPL_LATE`` with the
descriptor's sequence number, dwell ID, snapshot count and start time, and
``end_time = 0``. An entry refused by the profile check at its start carries a
profile mark and leaves the same way as ``error_record(ctx, 1 <<
FLAG_PROFILE)`` of kind ``CMPL_PROFILE``. The record is held until
``late.ready``. These records never delay a start, because the live queue has
already moved on.

Start and takes
---------------

With no dwell running, a beat whose stamp equals the head's start time starts
the dwell in the clock it is presented, if the head's profile passes the
profile check in ``cfg.next_set``. ``cfg.apply`` pulses in that clock, and the
unit keeps the descriptor and its sequence number. The selected grid profile,
the thresholds and the pointing angles are read from ``cfg.active_set``, which
holds the set applied at the start until the next start. ``cfg.start_seq``
shows the head's sequence number, which the register block keeps in
``COUPLE_SEQ`` when the start claims a coupling set.

The profile check (see the interface specification) is evaluated by the
register block when a set is written, including its 7 x 16 products, and
``cfg.next_profile_ok`` carries one bit per profile of the set a dwell starting
now would use. The start only selects the head's bit, so the decision keeps
its timing. A head whose bit is clear is refused on that beat instead: it
leaves the live queue in that clock, ``cfg.apply`` stays low, no pending set is
applied, the calibration does not switch, no coupling set is claimed and the
beat is taken by no dwell.
``stat.profile_event`` pulses one clock later, and the entry completes as a
profile record through the drain.

The dwell takes the start beat and then every ``D``-th presented beat,
counted with a phase counter, so a PPS load during the dwell does not change
which beats are taken. A dwell of ``L`` snapshots spans ``(L - 1) * D + 1``
beats. The next dwell can start on the beat right after the last take.

.. list-table::
   :header-rows: 1

   * - output
     - timing
   * - ``take.valid``, ``re``, ``im``
     - ``CAL_LATENCY + COUPLE_LATENCY + 1`` = 21 clocks after the beat is
       presented, calibrated and coupled
   * - ``take.first``
     - with the first take
   * - ``take.last``, ``closed.valid``
     - with the ``L``-th take
   * - ``take.bank``
     - constant over a dwell, toggled by every start; the first dwell after
       reset uses bank 0
   * - ``closed.ctx``
     - loaded with ``closed.valid`` and held until the next one

Flags and end of dwell
----------------------

From the start beat to the last take, inclusive, the unit collects:

* ``FLAG_GAP`` and ``FLAG_OVERRANGE`` from any presented beat, taken or not,
  where ``FLAG_OVERRANGE`` also comes from a saturation in the calibration or
  in the coupling correction;
* ``FLAG_RATE`` and ``FLAG_TIME_LOAD`` from the events of ``snap``, which the
  ingest pipeline keeps in order with the beats;
* ``FLAG_DEAD`` when some channel has ``max(|I|, |Q|) <= dead_floor`` on every
  take, tested on the received samples before calibration. The start beat is
  compared against the floor of ``cfg.next_set`` and later takes against that
  of ``cfg.active_set``.

When the last take is presented, the closing context is formed with the flags
so far, ``end_time`` (the stamp of the last take) and
``end_cycle = cfg.cycle - INGEST_LATENCY``, the value of ``cfg.cycle`` in the
clock the last take's beat was on ``s_axis``. It is parked in a register,
because the next dwell can start four clocks later, before the last take has
left the coupling correction. That dwell has at least 64 beats, so its own
last take comes long after the parked context has been read. ``closed.ctx`` is loaded from it in the clock the last
take leaves, with the saturation of the dwell's beats added, and
``closed.valid`` pulses with ``take.last``.

The context takes the whole grid profile of ``cfg.active_set`` into
``closed.ctx.grid``, the re-centre sizes ``recentre_along`` and
``recentre_across`` included, and the later stages pass it on unchanged to
stage B. The unit reads none of the grid fields itself.

A track dwell is sequenced and taken like any other. Its track bit only
travels in ``closed.ctx.desc`` to stage B, and the unit sets neither the track
nor the seeds-empty flag.

Calibration and coupling
------------------------

Every presented beat is calibrated in ingest (see the ingest note) and then
corrected for mutual coupling (see the coupling note). The unit announces the
head's start time and ``cal.start_ready``, which is ``start_now`` without the
stamp comparison, and ingest switches the coefficients on the presented beat
whose stamp matches. The marks of each beat (take, first, last, bank, and
whether it lies inside the dwell) wait ``MARK_DELAY = CAL_LATENCY +
COUPLE_LATENCY`` (20) clocks in a shift register for its coupled samples on
``cal``. ``cal.saturated`` covers both the calibration and the coupling
correction, and a saturation on any beat inside the dwell, taken or not, sets
``FLAG_OVERRANGE``. The saturation of a dwell is collected in the delayed
domain and restarted by the first mark, so a dwell that starts on the beat
after the previous one's last take keeps its own flag.

Fixed timing
------------

Nothing in the unit depends on data. Counted from the clock in which a dwell's
last snapshot is on ``s_axis``:

.. list-table::
   :header-rows: 1

   * - event
     - clocks
   * - ``snap.valid`` of the last beat
     - ``INGEST_LATENCY`` = 4
   * - ``beat.valid`` of the last beat, from ingest
     - ``INGEST_LATENCY + CAL_LATENCY`` = 11
   * - ``cal.valid`` of the last beat, from the coupling correction
     - ``INGEST_LATENCY + CAL_LATENCY + COUPLE_LATENCY`` = 24
   * - ``take.last`` and ``closed.valid``
     - 25
   * - ``vec.last`` at the transform output
     - 27

Verification
------------

The front-end testbench (``dv/unit/frontend``) drives ``fg_ingest``,
``fg_couple``, ``fg_dwell`` and ``fg_rvt`` together, with stubs for the
register block and the record buffer, in both builds. The stimulus writes the
pending coupling set on the unit's own port, only where the register block
would accept the write, and the stub's armed state claims it at a start. The register stub applies threshold and angle
writes at once and grid writes from the next clock, and follows the commit
rule of the configuration sets for the calibration coefficients and for grids
written to the working set only. It forms the profile bits with its own profile
check. A Python golden model written from the
interface specification (``gen_frontend.py``) produces the stimulus and the
expected push responses, calibrated, coupled and transformed takes with their
marks,
closed contexts, late and profile records, and rate-drop, time-load,
profile-event and start counts. The testbench compares them
in order, holds ``late.ready`` low at random, and ends with an empty queue.
Both checkers are bound in every run.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - ``exact_start``
     - three dwells start on their programmed stamps, decimation 1 to 3, the
       second a track dwell
   * - ``decimation``
     - dwells at decimation 1, 2, 7, 256 and 3, and one of 300 snapshots
   * - ``late_single``
     - one descriptor whose start has passed, then an on-time one
   * - ``late_four``
     - a running dwell, four descriptors inside it and an on-time one that
       starts on the beat after the last take
   * - ``late_pps``
     - sixteen queued descriptors made late together by a PPS load, a refused
       17th push, then a new dwell in the loaded time
   * - ``back_to_back``
     - seven dwells with no snapshot between them
   * - ``rate_drop``
     - beats one to three clocks after an accepted beat, in and out of dwells
   * - ``pps_beat``
     - a PPS load in the clock of a beat during a dwell, PPS while not armed,
       arm and PPS in one clock, arm then disarm, and a dwell that starts on a
       loaded stamp
   * - ``rvt_min``
     - -32768 on both channels of a pair (``y = +65536``) and full-scale
       values of both signs
   * - ``push_refusals``
     - every range refusal including track with dump, boundary values
       accepted (one of them a track dwell), no slot, two pushes on the last
       slot, full queue
   * - ``flags``
     - gap, overrange, a dead channel, a channel that exceeds the floor once,
       and a channel that is quiet on every take but loud on the beats between
   * - ``reset``
     - reset between dwells with a push and a beat in the first clock after
       it, and reset in the middle of a dwell with a beat inside the pipeline
   * - ``random``
     - random bursts, spacing, drops, PPS loads and pushes, about 60,000
       clocks, and after each burst's pushes a track dwell with a dump, which
       is refused as out of range
   * - ``cal_random``
     - 14 dwells back to back or apart at decimation 1 to 3, random sets near
       unit gain with some parts at the limits, commits at random points inside
       and between dwells, and amplitudes that saturate often or never
   * - ``cal_saturation``
     - values that just fit, exact halves for the rounding, and saturation on
       an untaken beat, outside any dwell, on the start beat, on the last
       take, on the imaginary part alone and at the negative limit
   * - ``cal_switch``
     - five dwells back to back: a set committed mid-dwell waits for the next
       start, a commit in the clock of a start waits for the following one, a
       commit one clock before a start replaces the pending set, and a commit
       in the clock of the last take applies at the next dwell
   * - ``cal_reset``
     - a pending set dropped by reset, after which a dwell runs at unit gain,
       and a reset in the middle of a calibrated dwell with beats inside the
       calibration
   * - ``couple_commit``
     - six dwells back to back, the first at the identity; a coupling matrix
       and a calibration set committed together reach the dwell after, a
       dwell with nothing committed keeps the loaded matrix, a matrix written
       after a load reaches a later dwell, and a strong matrix saturates one
       dwell at full scale while the dwell after it keeps its flag clear
   * - ``profile_commit``
     - a commit between push and start that puts the fine window one step
       outside the elevation range: a profile record, no start, the set stays
       pending and is applied by a dwell on the next beat; a push refused
       while that set is active; a refusal in the clock of a commit that would
       make the profile valid, and a dwell pushed while its first beat is
       inside ingest that takes the new set
   * - ``profile_window``
     - fine and middle windows that fit exactly and one step or one size more,
       products up to 63 x 65,535, at push and at start, and at push an
       azimuth product of 36000 and 36001, ``AZ_START`` 35999 and 36000,
       ``AZ_STEP`` 0, an elevation top of 9000 and 9001 and ``FINE_STEP`` 0

The bound checker ``fg_dwell_chk`` asserts, each as a single clocked
expression where it can be proved:

* entries are written and consumed in consecutive sequence order, and late
  records leave in increasing order;
* a dwell starts or is refused only when none runs, only on a stamp equal to
  the head's start time, and never in a clock that removes late entries;
* a head on its own beat with no dwell running starts if its profile bit is
  set and is refused otherwise, ``cfg.apply`` pulses only on a start, and
  ``stat.profile_event`` follows a refusal by one clock;
* a record on the late port is a late record or a profile record, with the
  matching flag;
* ``cal.valid`` follows every ``snap.valid`` by exactly ``MARK_DELAY`` (20)
  clocks;
* no last take is marked while another still waits for its coupled beat, so
  the parked closing context is never overwritten;
* exactly one take per selected beat, with ``first`` and ``last`` where an
  independent phase model puts them, and ``L`` takes per dwell;
* ``closed.valid`` with the last take, and the closed start and end times
  equal the stamps of the first and last takes;
* the queue pointers stay in bounds, the response follows the push by one
  clock, and ``slot.alloc`` comes with an accepted response and its sequence
  number;
* no accepted push has both the track and the dump bit.

A late record is held until it is taken. In simulation a head that is late by
the rule of the specification, with its start time below ``snap.next_time``
plus the beats still to come in the running dwell (from an independent model
of the takes), must leave the live queue within five clocks: three for the
stages of the late check and two for the clocks after a start in which the new
dwell's span is not yet loaded. With the start assertion above, every head
whose beat has come therefore leaves the queue within a bounded time. A head
whose start time has not come yet can wait without limit.
