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
order with them.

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
   * - calibration 1 and 2
     - 2, 3
     - samples and tags carried unchanged
   * - output
     - 4
     - ``snap`` registers

The ingest latency from a beat on ``s_axis`` to ``snap.valid`` is therefore
exactly ``INGEST_LATENCY = 4`` clocks, for every beat and every configuration.
The dwell sequencer has the same value as a parameter and subtracts it to
report ``end_cycle``.

The two calibration stages are the place of the per-channel complex gain, which
is not built yet. They keep the latency that its two-stage multiply will need,
and the samples pass them unchanged. Overrange is ``tuser[1]`` until the
calibration adds its saturation.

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
   * - ``snap.valid``, ``re``, ``im``, ``time_stamp``
     - an accepted beat, ``INGEST_LATENCY`` clocks after the port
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
