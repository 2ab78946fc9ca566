Real-valued transform (fg_rvt)
==============================

Design
------

The unit turns each taken snapshot into the real vector of the paper's
equation 17. For ``n < K``:

* ``y[n] = re[n] - re[n+K]``;
* ``y[K+n] = -(im[n] + im[n+K])``.

Both results are signed 18-bit. The negated sum needs the 18th bit, because
``-32768`` on both channels of a pair gives ``y[K+n] = +65536``. The
difference never exceeds 17 bits.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - clock after ``take.valid``
     - content
   * - 1
     - 17-bit pair differences and sums
   * - 2
     - sign extension and negation, ``vec`` registers

The latency is exactly two clocks. ``first``, ``last`` and ``bank`` travel
with the data, and the unit holds no other state. Data registers load only
with a valid snapshot and are not reset. The control bits are.

Verification
------------

The front-end testbench (see the dwell note) compares every ``vec`` output
with the golden model. The ``rvt_min`` test puts -32768 on both channels of a
pair and full-scale values of both signs on the next pair, in both builds.
