Snapshot ingest (fg_ingest)
===========================

Design
------

The unit takes snapshot beats from ``s_axis``, drops beats that come too soon,
stamps every accepted beat with the 64-bit time counter and presents it to the
dwell sequencer on ``snap`` a fixed number of clocks later. It then calibrates
every presented beat and passes the calibrated samples on ``beat`` to the
coupling correction a fixed number of clocks after that. It has no backpressure and never stalls. All
outputs come from registers.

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

Calibration
-----------

The per-channel complex calibration (``fg_ingest_cal``) runs behind the
output stage. A committed coefficient set must switch exactly at the first beat
of the dwell that applies it, and whether a beat is that beat is decided only
in the clock it is presented. Until then the late check may still remove
descriptors ahead of it, a push may queue a descriptor that starts on it, a
``CFG_COMMIT`` may change the set and its profile bits, and a PPS load can
change its stamp up to the clock it is accepted. A switch decided earlier
would predict a decision that can still change, so the first product of a beat
is taken in the clock it is presented.

The dwell sequencer announces the start time of the queue head and
``cal.start_ready``, which is set when no dwell runs, the queue is not empty
and the head's profile passes the check in ``cfg.next_set``. Both come from
the sequencer's registers in the same clock. The unit compares the presented
stamp with the announced start time, and a match on a valid beat with
``cal.start_ready`` set switches the coefficients. This is exactly the beat on
which the sequencer starts a dwell, so:

* a head removed as late is no longer announced, and a head refused by the
  profile check is announced as not ready, so neither switches anything;
* the comparison uses the stamp the beat carries, also after a PPS load
  between the announcement and the beat;
* back to back, the running dwell clears its state with its last take, at least
  four clocks before the next dwell's first beat is presented;
* a commit in the clock of the start does not reach the set that is applied,
  in the sequencer or here.

The coefficients come from ``cfg.active_set``, which holds the set applied at
the last start. In the clock of a start it still shows the old set, so the
first operand of the start beat (the real part) is taken from
``cfg.next_set``. Later operands come from ``cfg.active_set``, which holds the
new set from the next clock. The operand registers also keep the wires from
the register block out of the multiplier paths.

The start beat of a dwell that applies an armed commit also claims the
coupling set (see the register unit note). ``cfg.set_armed`` shows that a
commit is armed, so the unit marks such a start as ``switch_now`` with
``cfg.set_armed`` set, and the mark travels in a shift register of
``CAL_LATENCY`` stages beside the calibration. It leaves as ``beat.load`` with
the calibrated start beat, so the coupling correction loads its active set
from the pending set exactly on the first beat of that dwell. A start without
an armed commit, a refused head and any beat outside a start carry no mark.

Per channel, ``re = sat16(floor((I cr - Q ci + 2^15) / 2^16))`` and
``im = sat16(floor((I ci + Q cr + 2^15) / 2^16))``. Each channel has one
18 x 16 multiplier, time-shared over the four clocks that separate two beats
at the closest, so the unit holds ``N`` multipliers. The multiply is split over
two register stages: the coefficient times two unsigned 6-bit chunks and the
signed top 4 bits of the sample, then the sum of the three. Products are
accumulated exactly in 35 bits, and the rounding constant is added with the
first product of each part.

.. list-table::
   :header-rows: 1

   * - clock after ``snap.valid``
     - step
   * - 0
     - samples and the operands of ``I cr`` registered
   * - 1
     - partial products of ``I cr``, operands of ``Q ci``
   * - 2
     - partial products of ``Q ci``, sum of ``I cr``, operands of ``I ci``
   * - 3
     - partial products of ``I ci``, sum of ``Q ci``, ``real = I cr + 2^15``,
       operands of ``Q cr``
   * - 4
     - partial products of ``Q cr``, sum of ``I ci``, ``real = real - Q ci``
   * - 5
     - sum of ``Q cr``, real part rounded and saturated, ``imag = I ci + 2^15``
   * - 6
     - ``imag = imag + Q cr``
   * - 7
     - imaginary part rounded and saturated, ``beat.valid``

Two beats are at least four clocks apart, so their steps never use a register
in the same clock. ``beat.saturated`` is set when either part of any channel
saturated. The calibration holds about 260 registers per channel, including
the operand registers.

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
   * - ``cal.start_ready``, ``cal.start_time``
     - from the sequencer: the head can start, and its start time
   * - ``beat.valid``, ``re``, ``im``, ``saturated``
     - the calibrated beat, ``CAL_LATENCY`` = 7 clocks after ``snap.valid``
   * - ``beat.load``
     - with ``beat.valid`` of a start beat whose start claimed a coupling set
   * - ``cfg.set_armed``
     - from the register block: a commit is armed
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
model, and proves that ``beat.load`` comes only with ``beat.valid``. In
simulation it checks that the coefficients switch in exactly the clocks in
which ``cfg.apply`` pulses, and that ``beat.load`` follows exactly the starts
with ``cfg.set_armed`` set, ``CAL_LATENCY`` clocks later.

The bound checker ``fg_ingest_cal_chk`` asserts that beats enter the
calibration at least four clocks apart, that the coefficients are constant over
the four products of a beat, that ``cfg.active_set`` changes only in the clock
after a switch, to the applied set, that every beat leaves exactly seven clocks
later, and that the calibrated samples and the saturation equal a reference
computed with whole 64-bit products.
