Record unit (fg_dma)
====================

Design
------

The unit owns the record buffer, commits slots in sequence order and writes
committed records to the ring with an AXI4 write master. Four sequence
pointers, each a full 32-bit sequence number, describe every slot. A slot is
the low five bits of its sequence number.

.. list-table::
   :header-rows: 1

   * - pointer
     - meaning
   * - alloc
     - next sequence number to reserve (``slot.next_seq``)
   * - commit
     - next slot to commit
   * - issue
     - next record whose address phase is sent (``RING_ISSUE``)
   * - head
     - next record to retire on a write response (``RING_HEAD``)

The order alloc >= commit >= issue >= head always holds, and at most 32
sequence numbers lie between head and alloc. ``slot.free_count`` is a
register that counts ``32 - (alloc - head)``. A reservation and a retire in
the same clock leave it unchanged, and a push always sees the count as it was
before that clock's retire.

Completions and commit
----------------------

The result port is always ready. The late, overrun_a and overrun_b ports are
served in round-robin order in every clock without a result, so the buffer
takes exactly one completion per clock. The record buffer has one
``fg_ram_1r1w`` of 32 x 128 bits per beat, so a completion writes its whole
formatted record in its own clock. The dwell ID and the error qualifier of each
slot are also kept in registers, together with one complete bit per slot.

The commit pointer advances by at most one per clock. A completion for the
slot at the commit pointer commits in its own clock without setting its
complete bit. Otherwise the bit is set and the slot commits when the pointer
reaches it. ``res_strobe_o``, ``res_dwell_id_o``, ``res_error_o`` and the
``stat.commit`` group are registered, so they appear one clock after the
commit. A result therefore strobes exactly one clock after its completion.
This relies on every older slot having committed before the result arrives,
which holds because a result follows the last late or overrun completion of an
older slot by at least a stage duration. The bound checker asserts it.

The latency of a result is measured in the clock of its strobe as
``cfg.cycle - record.end_cycle``. It is registered and reported on
``stat.latency`` with ``stat.latency_valid`` one clock after the strobe.
``stat.overrun_event`` pulses one clock after an overrun completion is taken.

Write master
------------

A committed record is issued while ``cfg.ring_enable`` is set, fewer than four
bursts are outstanding and ``(issue - RING_TAIL) >> RING_LOG2_SIZE`` is zero.
The address is ``RING_BASE + ((issue mod 2^RING_LOG2_SIZE) << 8)``, formed by
a 32-bit add on bits 39 to 8. ``awvalid`` and the address are registered and
held until ``awready``. After a handshake the next address can follow two
clocks later, which is more than enough because every burst takes at least
``B`` data clocks.

Beats are read from the record buffer only for bursts whose address handshake
is done, so write data never leads its address. A read returns one clock later
into a two-entry FIFO that drives ``wvalid``, ``wdata`` and ``wlast``. A read
is started when the FIFO, counting the read in flight and the beat leaving in
that clock, has room, which gives one beat per clock with ``wready`` high and
stable outputs under backpressure. ``bready`` is high out of reset. Each
response advances head and frees a slot. SLVERR and DECERR still retire the
record and pulse ``stat.bus_error`` one clock later with the response, the
burst address (kept for the four outstanding bursts) and the dwell ID.

The spectrum dump bursts are not built yet. They will be issued ahead of their
record on the same channels, and the unit does not read ``cfg.dump_base`` or
``cfg.dump_stride`` until then.

In reset ``awvalid``, ``wvalid``, ``bready`` and ``res_strobe_o`` are gated
low by ``rst_ni`` itself, so no transfer can start in the clock that reset is
first seen.

Timing
------

The unit adds a fixed delay to the record path that depends on nothing else.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - clocks
   * - result completion (``result.valid``)
     - ``res_strobe_o``
     - 1
   * - result completion
     - ``stat.latency_valid``
     - 2
   * - commit
     - earliest ``awvalid``
     - 2
   * - address handshake
     - earliest ``wvalid``
     - 3

So the term of the block latency that belongs to this unit is
``T_dma = 1`` clock, from the clock in which the result completes to
``res_strobe_o``, in both builds. The records written to memory follow
whenever the ring has room and do not enter the latency.

Synthesis of the large build at the slow ASAP7 corner meets the 1.667 ns
clock with the record buffer built from registers. The widest paths are the
32-bit issue check and the address add.

Verification
------------

The testbench in ``dv/unit/dma`` replaces the dwell sequencer and the stage
units with models, and connects an AXI4 memory slave with random ``awready``
and ``wready``, random response delays and programmable SLVERR and DECERR.
Slots are reserved at random, the three held ports complete them out of order,
and a result completes once every older slot has committed. Software is
modelled by a process that reads each retired record from memory, compares it
with an image built from the record table of the interface specification, and
advances ``RING_TAIL`` after a random delay.

Every test checks commits in order with the right dwell ID and qualifier, the
result strobe one clock after completion, the latency value, the address of
every burst, that no ring index is written twice before software frees it,
that no burst is issued beyond the ring size, the bus error report, and that
every reserved slot is committed, written, retired and checked.

.. list-table::
   :header-rows: 1

   * - test
     - what differs
   * - ``dma_small_basic``, ``dma_large_basic``
     - ring of 2^16, moderate backpressure
   * - ``dma_small_ring1``
     - ring of one record, slow tail
   * - ``dma_large_ring4``
     - ring of four, very slow tail, completions in most clocks
   * - ``dma_large_ring_hold``
     - ring of four, tail frozen until 32 records wait, so the buffer fills
       and reservations stop
   * - ``dma_small_bus_error``
     - 30% of bursts answered with SLVERR or DECERR
   * - ``dma_large_burst``
     - completions and reservations in consecutive clocks, no backpressure
   * - ``dma_large_slow_bus``
     - ``awready`` 10%, ``wready`` 20%, responses up to 100 clocks late
   * - ``dma_small_ring_en``
     - ``CTRL.RING_EN`` toggled during traffic
   * - ``dma_small_reset``, ``dma_large_reset``
     - reset in mid-traffic, then a reservation in the first clock after reset

The bound checker ``fg_dma_chk`` asserts the AXI4 rules (stable address and
data under backpressure, the burst attributes, ``wlast`` on beat ``B - 1``, no
data before its address, at most four outstanding bursts), no completion of a
free or complete slot, no slot committed twice, the result commit in its own
clock, the pointer order and the ring window at issue.
