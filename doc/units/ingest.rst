Snapshot ingest (fg_ingest)
===========================

Design
------

The unit takes snapshot beats from ``s_axis``, drops beats that come too soon,
stamps every accepted beat with the 64-bit time counter and presents it to the
dwell sequencer on ``snap`` a fixed number of clocks later. It has no
backpressure and never stalls. All outputs come from registers.

A down counter holds the clocks until the next beat may be accepted. It is
loaded with 3 on an accept and counts down to 0, so beats four clocks apart are
all accepted, and the first beat after reset always is. A beat that comes
sooner is dropped. It takes no stamp, and a rate-drop event travels down the
pipeline in its place.

Time counter
------------

The counter holds the stamp of the next beat to be accepted at the port. It
starts at 0 after reset and increments on every accepted beat.

* ``time_port.arm`` sets the armed state and ``time_port.disarm`` clears it.
  The next state is ``arm | (armed & ~pps_i & ~disarm)``, so an arm in the
  same clock as ``pps_i`` or ``disarm`` wins.
* ``pps_i`` while armed loads the counter from ``time_port.pending``. A beat
  accepted in the same clock carries ``pending`` and the counter becomes
  ``pending + 1``. Otherwise it becomes ``pending``.
* ``pps_i`` while not armed does nothing.

``time_port.now`` is the counter itself. The load produces a time-load event
that travels down the pipeline with the beats, so the sequencer sees it in
order with them. Both ``counter + 1`` and ``pending + 1`` are formed ahead of
the selection, so ``pps_i`` and the beat valid only steer the last
multiplexer in front of the counter.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - clock after the beat
     - content
   * - port
     - 1
     - acceptance, stamp, ``tuser`` flags, PPS load, rate-drop and time-load events
   * - hold 1 and 2
     - 2, 3
     - samples and tags carried unchanged
   * - output
     - 4
     - ``snap`` registers

The ingest latency from a beat on ``s_axis`` to ``snap.valid`` is therefore
exactly ``INGEST_LATENCY = 4`` clocks, for every beat and every configuration.
The dwell sequencer has the same value as a parameter and subtracts it to
report ``end_cycle``.

The two hold stages do no arithmetic. They keep each beat inside for the three
clocks that the late check needs (see below), and ``snap`` presents the
received samples with ``snap.overrange = tuser[1]``.

Placement of the calibration
----------------------------

The per-channel complex calibration does not sit in this unit. It runs in the
dwell sequencer, behind the start decision (``fg_dwell_cal``, see the dwell
note), for the following reason.

A committed coefficient set must switch exactly at the first beat of the dwell
that applies it. Whether a beat is that first beat is known only when it
reaches the sequencer. Until then the late check may still remove descriptors
ahead of it, a descriptor may be pushed that starts on it, and a PPS load can
change its stamp up to the clock in which it is accepted. An announcement from
the sequencer to ingest would have to come before the first product of the
beat. It would predict a decision that can still change, and a dwell pushed
while its first beat is in flight would start with the wrong set. Behind the
decision none of this arises. ``cfg.apply`` pulses in the clock of the start,
and the calibration takes the start beat's coefficients from the set being
applied.

The cost is a longer front end. The take now leaves the sequencer eight clocks
after ``snap.valid`` instead of one, a fixed seven clocks more, for every beat
and every configuration. ``INGEST_LATENCY`` keeps its meaning and its value of
4, because the late check still needs the same time inside this unit.

Next stamp
----------

``snap.next_time`` is the stamp of the oldest beat still inside the pipeline,
or the counter when the pipeline holds none. It is therefore the stamp of the
next beat that ``snap`` will present, and it moves in the clock a beat is
presented. Because a beat spends three clocks inside before it is presented,
the sequencer always has three clocks to retire late descriptors against a new
value, also after a PPS load one clock ahead of a beat. The unit refuses to
elaborate with a shorter pipeline.

``time_port.now`` leads ``snap.next_time`` by up to three clocks while a beat is
inside the pipeline. Software reads the counter, the sequencer the stamp of the
coming beat.

Ports
-----

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``snap.valid``, ``time_stamp``
     - an accepted beat, ``INGEST_LATENCY`` clocks after the port
   * - ``snap.re``, ``snap.im``
     - the received samples, not calibrated
   * - ``snap.gap``, ``snap.overrange``
     - ``tuser[0]`` and ``tuser[1]`` of that beat
   * - ``snap.rate_drop``, ``stat.rate_drop``
     - one pulse per dropped beat, ``INGEST_LATENCY`` clocks after it
   * - ``snap.time_load``
     - one pulse per PPS load, ``INGEST_LATENCY`` clocks after it
   * - ``snap.next_time``
     - stamp of the next beat to be presented
   * - ``time_port.now``, ``time_port.armed``
     - the counter and the armed state

Verification
------------

The unit is tested with the dwell sequencer and the transform in the front-end
testbench (``dv/unit/frontend``, see the dwell note). The bound checker
``fg_ingest_chk`` models the port rules on its own and asserts, each as a
single clocked expression:

* every accepted beat is presented exactly once, after the latency, with the
  model's stamp, and no other beat is presented;
* consecutive stamps differ by one unless a time load came between them;
* presented beats are at least four clocks apart;
* ``time_port.now`` and ``time_port.armed`` equal the model;
* a presented beat carries the ``snap.next_time`` of the clock before.

It also checks the flags and the rate-drop and time-load pulses against the
model.
