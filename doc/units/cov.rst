Covariance unit (fg_cov)
========================

Design
------

The unit accumulates the upper triangle of ``R = sum y y^T`` over a dwell and
hands a block-floating copy of it to the Jacobi unit. The ``N(N+1)/2`` entries
(55 small, 136 large) are numbered in row-major order, ``(0,0), (0,1) ..
(N-1,N-1)``. MAC ``m`` owns entries ``4m`` to ``4m+3`` and computes one of them
in each clock of the four-clock snapshot interval, so ``COV_MACS`` MACs (14
small, 34 large) cover the triangle. The last slot of the small build has no
entry and multiplies zeros.

Each MAC has four pipeline stages:

* operand select from the captured snapshot and the first half of an 18 x 18
  signed multiply (``a * b[8:0]`` and ``a * b[17:9]``);
* the sum of the two partial products, 36 bits;
* the low 25 bits of the accumulator, with the carry registered;
* the high 25 bits, adding the sign-extended upper product and the carry.

No adder in the MAC is wider than 27 bits. An entry receives its next product
four clocks later, so the split accumulator has no hazard. The first snapshot
of a dwell writes the product instead of adding it, so a bank is never cleared.

There are two accumulator banks, selected by ``vec.bank``. One dwell
accumulates while the previous one is normalized and streamed. Accumulators,
banks and the partial products are registers (2 x 4 x 50 bits per MAC).

Normalization
-------------

After the last snapshot the unit finds ``d = max R_ii`` with a registered
compare tree of ``ceil(log2 N)`` levels. Each compare is split into a 25-bit
and a 24-bit half. In the decision clock it registers:

* the coarse exponent ``e0 = max(b - 23, 0)``, where ``b`` is the bit length
  of ``d`` (a priority encoder);
* the zero flag, ``d < SIGNAL_FLOOR * L``. The product is formed from the
  captured context in two stages as two 16 x 17 partial products and a 33-bit
  sum.

In the next clock the exponent becomes ``e = e0 + 1`` when ``e0 > 0`` and bits
``e0 - 1`` to ``e0 + 22`` of ``d`` are all ones, because only then does
rounding carry ``round_e0(d)`` up to ``2^23``. Otherwise ``e = e0``.

The stream reads one entry per clock in row-major order. A mantissa is
``(R >>> e) + R[e-1]`` (round half up, the added bit is 0 for ``e = 0``), which
is computed as a 50-bit arithmetic shift of ``{R, 0}`` followed by a 24-bit
increment in the next stage.

Handoff and timing
------------------

Let clock 0 be the clock in which ``vec.valid`` and ``vec.last`` are high.

.. list-table::
   :header-rows: 1

   * - clock
     - event
   * - 7
     - last accumulator write
   * - 8 to 7 + ceil(log2 N)
     - compare tree
   * - ``D = 8 + ceil(log2 N)``
     - decision: ``mat.ready`` is sampled, exponent and zero flag registered
   * - ``D + 3``
     - ``mat.start``, with ``mat.ctx``, ``mat.exponent`` and ``mat.zero``
   * - ``D + 4`` to ``D + 3 + N(N+1)/2``
     - ``mat.valid``, one entry per clock

Both builds have ``ceil(log2 N) = 4``, so the fixed delays are:

.. list-table::
   :header-rows: 1

   * - build
     - ``vec.last`` to decision
     - ``vec.last`` to ``mat.start``
     - ``vec.last`` to the last entry
   * - small (N = 10)
     - 12
     - 15
     - 70
   * - large (N = 16)
     - 12
     - 15
     - 151

These clocks count from the ``vec.last`` beat at the unit's input. That beat
comes 14 clocks after the last snapshot's beat on ``s_axis`` (4 in the ingest
pipeline, 7 in the calibration, 1 in the dwell unit and 2 in the transform),
so the front term of the block latency, from that beat to ``mat.start``, is 29
clocks in both builds.

With ``mat.ready`` high in the decision clock the bank is streamed. With it
low, the bank is released at once and an overrun completion,
``error_record(ctx, 1 << FLAG_OVERRUN)`` of kind ``CMPL_OVERRUN``, is pushed
into the overrun queue (see below) in the decision clock.

``mat.ctx``, ``mat.exponent`` and ``mat.zero`` are loaded in the clock before
``mat.start`` and held until the next start. The context is captured when
``closed.valid`` pulses, which the dwell unit does two clocks ahead of
``vec.last``.

Covariance export tap
---------------------

The ``cov_export`` port (``fg_export_if.src``) shows the raw accumulators of
every dwell that stage A takes, for the export writer in the record unit. It
listens to the normalization stream and drives nothing back, so ``mat`` keeps
every clock of the table above and no result moves.

With clock 0 again at ``vec.last`` and ``D`` the decision clock:

.. list-table::
   :header-rows: 1

   * - clock
     - from the take
     - from the last beat on ``s_axis``
     - signal
   * - ``D - 1``
     - -1
     - 25
     - ``ahead`` with ``ahead_seq`` and ``ahead_request``
   * - ``D``
     - 0
     - 26
     - ``take``, which is ``decide & mat.ready``
   * - ``D + 2``
     - 2
     - 28
     - ``header_valid`` with the header fields
   * - ``D + 3``
     - 3
     - 29
     - first ``entry_valid``, in the clock of ``mat.start``
   * - ``D + 2 + N(N+1)/2``
     - ``2 + N(N+1)/2``
     - 83 small, 164 large
     - last entry, with ``entry_last``

``ahead`` comes in the clock before every decision, taken or refused, so a
refused dwell shows ``ahead`` and no ``take``. ``ahead_request`` is the
descriptor's export bit. Both ``ahead_seq`` and the header come from the
context register, which already holds the closing dwell because
``closed.valid`` pulses before ``vec.last``. The next ``closed.valid`` is a
whole dwell later, well after the header.

The header fields are driven straight from the context, exponent and zero
registers and are valid only in the ``header_valid`` clock. The sink must
capture them there. They are:

* ``seq``, ``dwell_id``, ``snapshots``, ``start_time`` and ``end_time`` of the
  context;
* ``flags`` with the gap, overrange, time load, rate and dead bits of the
  context and the zero bit ORed with this unit's zero decision, as the ranking
  unit forms it for the record, and every other bit clear;
* ``exponent``, the ``e`` that stage A receives.

The entries are the 50-bit signed accumulators in row-major upper-triangle
order, one a clock without a gap. They are taken from the read multiplexer of
the mantissa stream into a register of their own, so the port starts at a
flop and the barrel shifter keeps its load. ``take`` is the only port signal
that is not a register output, because it is the AND of the decision register
and ``mat.ready``.

Overrun queue
-------------

The overrun completions of this unit and of the ranking unit wait in a queue
of the same design (``fg_overrun_queue``), one instance in each unit. A push
stores the fields that ``error_record`` sets (sequence number, dwell ID,
flags, snapshot count, start and end time, end cycle), 241 bits, in a
``fg_ram_1r1w`` of 32 x 241 bits (six ``fakeregfile_32x46`` macros). The
result fields are zero on the port.

The queue has one entry per record slot (``SLOTS``), because every waiting
completion holds a reserved slot. So no completion is lost, however long
``overrun.ready`` stays low and however often a dwell is refused meanwhile.

The head of the queue is the RAM's read register. It is loaded from the
oldest entry when the port is empty or its completion is taken, and holds
still while ``overrun.valid`` is high. An entry is read only from the clock
after its write, because a register-file macro returns an undefined word for
a read of the word being written. So the port follows one rule:

* a completion pushed in clock ``t`` is offered from clock ``t + 2``, or from
  the clock after the completion ahead of it is taken, whichever is later.

Back-to-back completions therefore go out in consecutive clocks, always in
push order. A reset discards the completions that wait.

The queue's checker (``fg_overrun_queue_chk``) asserts:

* room for every push, counting the completion on the port;
* that every completion pushed and not yet taken is counted behind the head
  or shown on the port;
* the rule above, clock for clock;
* that the head holds still until it is taken and carries ``CMPL_OVERRUN``
  and ``FLAG_OVERRUN``;
* that the completions leave in push order, each with the record of its own
  push;
* no completion in the clock after reset.

It covers a push while a completion waits, two waiting completions, a push
while two wait and a push that fills the queue.

Operating limits
----------------

The unit relies on three properties of its inputs, each checked by an
assertion:

* beats are at least four clocks apart;
* ``closed.valid`` pulses after the previous ``vec.last`` and before or with
  the next one;
* consecutive ``vec.last`` beats are more than ``D + 4 + N(N+1)/2`` clocks
  apart. The shortest dwell (64 snapshots) ends 256 clocks after the previous
  one, so a bank has always been streamed before its next dwell writes it.

Verification
------------

The testbench (``dv/unit/cov``) runs both builds. A Python generator writes
snapshot vectors and the expected covariance, exponent, mantissas and zero flag,
computed with Python integers directly from the rules above, and the raw
accumulators that the export tap must show. The testbench
drives ``vec`` and ``closed`` with the dwell unit's timing, models
``mat.ready`` as a Jacobi unit that is busy for a while after each start,
holds ``overrun.ready`` low at random, and compares every stream bit for bit.
It also checks ``mat.ctx``, the overrun record, and the start latency. On the
export tap it checks ``ahead`` 11 clocks after ``vec.last`` with the sequence
number and export bit of the closing dwell, a ``take`` exactly for the
accepted dwells one clock later, ``mat.start`` three clocks after the take,
the header two clocks after the take against the context it drove and the
generator's exponent and zero flag, and every entry bit for bit against the
generator's accumulators, with its clock and ``entry_last``.

.. list-table::
   :header-rows: 1

   * - case
     - content
   * - random
     - ten dwells of 64 to 160 snapshots at scales that give exponents from 0
       to about 26, random beat spacing, the zero flag on both sides of
       ``d = SIGNAL_FLOOR * L``, one refused handoff
   * - extreme
     - full scale with ``L = 64`` and ``L = 65536`` (``d = 2^48``, ``e = 26``),
       -32768 on both channels of every pair (``y = +65536``), all-zero dwells
       with and without a floor, ``d`` at ``2^23 - 1``, ``2^23``,
       ``2^24 - 2``, ``2^24 - 1`` (the rounding carry) and ``2^25 - 1``, and
       mantissa ties of both signs
   * - overrun
     - back-to-back dwells with ``mat.ready`` low, both banks waiting on a held
       ``overrun.ready``, then served in order
   * - overrun_queue
     - ``overrun.ready`` held low while 32 dwells are refused, so each bank
       is refused 16 times and the queue fills, then served in order
   * - reset
     - reset in the middle of a dwell and while an overrun completion waits,
       then dwells that start from reset

The bound checker (``fg_cov_chk``) asserts the fixed handoff delay, one start
per accepted bank and none without a decision, a push into the overrun queue
for exactly the refused decisions, the stream length, and the input limits
above. For the export tap it asserts:

* ``ahead`` exactly one clock before every decision and at no other time;
* ``take`` equal to the decision with ``mat.ready``, only after ``ahead``,
  and three clocks before ``mat.start``;
* ``header_valid`` exactly two clocks after each take, followed by the first
  entry;
* exactly ``N(N+1)/2`` contiguous entries after each header, counted by the
  checker's own counter, with ``entry_last`` on the last;
* no header or entry without a take, no take while an export is still on the
  tap, and nothing on the tap after reset;
* no ``closed.valid`` from ``vec.last`` until the header.

It covers a refusal, a start, a refused ``ahead`` and a last entry. The queue's own checker is bound as
well (see "Overrun queue").
