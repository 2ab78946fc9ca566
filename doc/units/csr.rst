Register unit (fg_csr)
======================

Design
------

The unit is the AXI4-Lite slave of the register map in the interface
specification. It holds the descriptor staging registers, the three
configuration sets, the ring, dump and export settings, the PPS pending time, the
error and interrupt status, the counters and the free-running cycle count
``cfg.cycle``, and it decodes the coupling window, whose coefficients are
stored in the coupling correction. Registers are word-addressed, and the two
low address bits are ignored.

The unit is split over three files. ``fg_csr`` holds the bus channels, the
registers outside the configuration sets, the status, the counters and the
read multiplexer. ``fg_csr_sets`` holds the working, pending and active sets
and takes the same one-clock register write as the rest of the unit. The
package ``fg_csr_pkg`` holds the address map and the byte-lane functions that
both modules use.

Bus timing
----------

The slave serves one write and one read at a time, and they run independently.
The address and data of a write are taken in either order or together, and are
held until both are there. The readies are registered, are low in reset and
rise in the second clock after reset ends. A request presented in the first
clock after reset is therefore taken one clock later. The readies stay low from
the handshake until the response has been taken. All outputs that open or
answer a transfer are also gated by ``rst_ni``, so nothing is taken or
answered in the clock that reset is first seen.

Let clock ``h`` be the clock in which the last of the address and data
handshakes of a write occurs, or the address handshake of a read.

.. list-table::
   :header-rows: 1

   * - access
     - register update
     - response valid
   * - write
     - end of ``h + 1``
     - ``h + 2``
   * - write of ``DESC_PUSH`` with a byte strobe
     - ``push.valid`` in ``h + 2``, answer captured at the end of ``h + 3``
     - ``h + 4``
   * - write of ``DESC_PUSH`` with no byte strobe
     - nothing pushed
     - ``h + 2``
   * - read
     - data sampled in ``h + 1``
     - ``h + 2``
   * - write of the coupling window
     - ``couple.write`` in ``h + 1``, stored at its end
     - ``h + 2``
   * - read of the coupling window
     - ``couple.read`` in ``h + 1``, answer captured at the end of ``h + 3``
     - ``h + 4``

A write and a read taken in the same clock are both performed in ``h + 1``, so
the read returns the value before the write. This holds for the coupling
window too, because the correction samples its pending set in the clock of the
read pulse and only answers ``COUPLE_READ_LATENCY`` clocks later. The read
channel stays busy until that answer has been taken. The write response of a
push is
held back until the queue has answered, so a read that starts after the write
response always sees the new ``DESC_PUSH`` and ``PUSH_SEQ``.

Registers
---------

Byte strobes apply to every writable register. A write with no strobe set
changes nothing, and in particular does not push, arm, commit or clear. The
following details are not fixed by the register map and are decided here.

.. list-table::
   :header-rows: 1

   * - register
     - behaviour
   * - ``PPS_ARM``
     - ``time_port.arm`` or ``time_port.disarm`` pulses in ``h + 2``. A write
       with both bits set disarms only.
   * - ``CFG_COMMIT``
     - bit 0 written as 1 copies the working set into the pending set and arms
       it at the end of ``h + 1``, whatever bit 1 holds. Bit 1 with bit 0
       clear disarms at the end of ``h + 1``, unless a start in that clock
       has already claimed the set.
   * - coupling window
     - a write while refused gets SLVERR, also without strobes, and sends no
       pulse. A write with no strobe while accepted gets OKAY and sends no
       pulse. A window address at or beyond ``N * N`` coefficients gets SLVERR
       at the timing of an ordinary read or write.
   * - ``RING_LOG2_SIZE``
     - stores five bits. Values above 16 are outside the specification and
       are passed to the record unit unchanged.
   * - ``RING_BASE_LO``, ``DUMP_BASE_LO``, ``DUMP_STRIDE``, ``EXPORT_BASE_LO``,
       ``EXPORT_STRIDE``
     - the bits below the alignment are not stored and read as zero
   * - ``DESC_MODE``
     - bit 16 is the dump request, bit 17 the export request
       (``desc.cov_export``) and bit 18 the track bit (``desc.track``). They
       are staged and pushed like the other fields. The register accepts
       track with dump, and the queue refuses that push as out of range.
   * - counters
     - a write with any strobe clears the counter. An event in the clock of
       the clear is counted, so the counter reads 1 (or the late count)
       afterwards.
   * - ``TIME_LO``
     - both halves of ``time_port.now`` are sampled in ``h + 1``. The upper
       half is kept for ``TIME_HI``.
   * - ``RECENTRE[p]``
     - a register of the configuration set like the other profile registers.
       Only ``[6:0]`` and ``[22:16]`` are stored. The reset value is given by
       the parameters ``RECENTRE_ALONG_RESET`` and ``RECENTRE_ACROSS_RESET``
       of ``fg_csr``, which ``fg_doa`` takes from the build wrappers
       ``fg_doa_small`` and ``fg_doa_large``. The unit's own default of 0 is
       used only by the synthesis wrapper of the unit.

``ERROR`` and ``IRQ_STATUS`` are write-one-to-clear with the hardware set
taking priority in the same clock. The events that set them are the push
answers (full, no slot and range), ``stat.late_event``,
``stat.overrun_event``, ``stat.bus_error``, ``stat.rate_drop`` and
``stat.profile_event``.
``IRQ_STATUS.RECORD`` is set when ``stat.ring_head`` moves, which is seen on
its low bit because the head advances by at most one per clock. ``irq_o`` is
the registered OR of ``IRQ_STATUS & IRQ_ENABLE``, one clock after the status.
``CNT_LATE`` adds ``stat.late_count`` on each ``stat.late_event``,
``CNT_PROFILE`` counts ``stat.profile_event``, ``CNT_RECORDS`` counts
``stat.commit`` and ``CNT_EXPORT_SKIP`` counts ``stat.export_skip``. The eight
counters sit 4 bytes apart from ``CNT_PUSH_REFUSED``. A skipped export sets no
``ERROR`` or ``IRQ_STATUS`` bit.

``cfg.export_base`` and ``cfg.export_stride`` carry the export registers to
the record unit with bits ``[11:0]`` zero, like the dump settings.

``BUS_ERR_*`` capture the response, address and dwell ID of a bus error only
when ``ERROR.BUS`` was clear before that clock.

Configuration sets
------------------

Software writes the working set. ``cfg.next_set`` is the pending set while it
is armed and the active set otherwise. On ``cfg.apply`` the active set takes
``cfg.next_set`` and the pending set disarms, unless ``CFG_COMMIT`` is written
in that same clock. Then the dwell starts with the set that was pending (or
active) before the write, and the new set is pending for the next start.

``POL_RATIO`` and ``POL_EL_MIN`` are thresholds of the set like
``DEPTH_THRESH``. They travel with the other thresholds in the dwell context
(``ctx.thresh``), which the dwell captures at its start and carries to stage
B, where ``fg_polar`` reads them.

The full-circle flag of each grid profile, ``AZ_STEP * AZ_COUNT == 36000``, is
formed from the working set with a 16 x 10 product split over two register
stages (two 16 x 5 products, then their sum and the compare). It settles two
clocks after a grid write. Writes are at least three clocks apart, so a
``CFG_COMMIT`` always copies a settled flag.

The profile check of the interface specification is formed the same way, one
bit per profile. The first stage registers the range checks of the counts,
steps, starts and window sizes, the room ``9000 - EL_START`` and five 7 x 16
products: ``(FINE_SIZE - 1) FINE_STEP``, ``(MID_SIZE - 1) MID_STEP``,
``(RECENTRE_ALONG - 1) FINE_STEP``, ``(RECENTRE_ACROSS - 1) FINE_STEP`` and
``(EL_COUNT - 1) EL_STEP``. For an odd size ``size - 1`` is the size with bit 0
cleared, and an even size fails the range check anyway. The re-centre window
must fit in either orientation, so we compare both of its spans with the
elevation span rather than form the larger size first, which keeps a compare
and a multiplexer out of the first stage. Both spans pass exactly when the
span of the larger size does. With ``RECENTRE_ALONG = 0`` the re-centre terms
are ignored. The second stage
compares the window spans and the elevation span against the room, compares
the azimuth product of the full-circle flag with 36000, and registers the bit.
The azimuth add and compare has the depth of the full-circle compare beside
it. ``EL_STEP >= 1`` has no term of its own, because a fine window with
``FINE_STEP >= 1`` fits only an elevation span of 2 or more. The bits are
copied into the pending set on a commit and into the active set on
``cfg.apply``, like the sets themselves, and ``cfg.next_profile_ok`` shows the
bits of ``cfg.next_set``. The queue reads only these bits, at a push and at a
start.

Coupling claim
--------------

The coupling coefficients are not copied by a commit. ``cfg.set_armed`` shows
the armed state to ingest and the sequencer. A start (``cfg.apply``) while a
commit is armed claims the coupling set: the claim is set, ``COUPLE_SEQ``
takes ``cfg.start_seq`` and ``COUPLE_STATUS[8]`` is set until reset. The claim
is cleared by ``couple.loaded``, which the correction pulses in the clock
after it loaded the set on the start beat. A claim and a load in the same
clock would belong to two dwells, so the claim wins. Coupling writes are
refused while a commit is armed or a claim waits for its load.

Counted from the clock ``a`` in which the start beat is accepted on
``s_axis``, the clocks as built are these.

.. list-table::
   :header-rows: 1

   * - clock
     - event
   * - ``a + 4``
     - ``cfg.apply`` with ``cfg.set_armed``, the claim is set at the end
   * - ``a + 11``
     - ``beat.load`` with the start beat, the active set loaded at the end
   * - ``a + 12``
     - ``couple.loaded``, the claim cleared at the end
   * - ``a + 13``
     - the first clock in which a coupling write takes effect, if no commit
       is armed

Calibration entries beyond ``N`` and pointing angles beyond ``K`` are tied to
zero in every set, so the small build carries no registers for them, and
their addresses answer SLVERR.

Timing
------

The unit takes no part in the record latency. Its own fixed delays are those
of the bus timing table. ``cfg.cycle`` counts every clock from the end of
reset, so the cycle numbers of the other units and the latency register share
one time base.

Synthesis of the large build at the slow ASAP7 corner (``make synth-csr``,
with track mode) meets the 1.667 ns clock by the estimate. Its latest path
runs from the working copy of a configuration set into the middle window's
span register of the grid check (see the synthesis note).

Verification
------------

The testbench in ``dv/unit/csr`` drives the unit through the bus tasks of
``fg_axil_master.sv``, which can send address or data first with random or
fixed gaps and delay ``bready`` and ``rready``. Models of the other units answer pushes
in the next clock and follow the PPS pulses. The expected values come from a
register table written from the register map of the interface specification.

* Reset value of every register, and after a reset in the middle of a write.
* Access type of every register: read-write with its writable bits, read-only
  writes ignored with OKAY, counters cleared by a write.
* SLVERR and zero data for unmapped addresses, including the elements beyond
  ``N`` and ``K`` of the small build.
* Byte strobes, and a write without strobes.
* Write-one-to-clear, and a hardware set in the exact clock of its clear,
  including ``ERROR.PROFILE`` and ``IRQ_STATUS.PROFILE``.
* Interrupt enable and ``irq_o``, the latency and bus error capture.
* Counters, and an event in the clock of the clear, including
  ``CNT_PROFILE`` and ``CNT_EXPORT_SKIP``. A skip event sets no error bit.
* Export base and stride on ``cfg`` with their low bits clear, read back
  beside the dump registers, and the ``DESC_MODE`` export bit alone, by its
  own byte lane, and on the pushed descriptor.
* The ``DESC_MODE`` track bit alone, by its own byte lane, with the dump bit
  and cleared, on the pushed descriptor. A track push with dump answered as
  out of range counts in ``CNT_PUSH_REFUSED`` and sets ``ERROR.PUSH_RANGE``,
  and a track push alone is answered with its sequence number.
* Descriptor push: the staged fields, every answer, ``PUSH_SEQ`` and the
  push error bits.
* PPS arm and disarm pulses.
* Writes whose data is taken three clocks before the address, right after a
  write of ``DESC_ID`` or ``PPS_TIME_LO``: a push and a write of
  ``DESC_START_LO`` after ``DESC_ID``, and a write of ``PPS_TIME_HI`` after
  ``PPS_TIME_LO``. The earlier register keeps its value, and the push carries
  the staged dwell ID.
* The pending time on ``time_port`` in the second clock after the handshake
  of a ``PPS_TIME_LO`` write, the first clock in which a PPS pulse must load
  the new value.
* Coherent time read across a carry of the low half.
* Configuration sets: commit and apply, and a commit in the clock of an apply
  with and without a set already pending. ``MERGE_SEP``, ``POL_RATIO`` and
  ``POL_EL_MIN`` are read back from the working set and compared in the
  pending and active sets.
* Profile bits against the testbench's own profile check, over 24 rounds of
  grids whose azimuth, elevation and window steps are the largest that fit or
  smaller, with one term at a time moved to its edge or one past it, and with
  exact fits and sizes and row counts out of range.
* Each range of the profile check one value inside and one outside its edge:
  ``AZ_COUNT * AZ_STEP`` of 36000 and 36001 (and 35805 and 36828 at 1023
  columns), ``AZ_STEP`` 1 and 0, ``AZ_START`` 35999 and 36000, an elevation
  top of 9000 and 9001, ``EL_STEP`` 2, 1 and 0 on two rows, ``FINE_STEP`` and
  ``MID_STEP`` 1 and 0, and the middle window at its fit and one step over.
* The re-centre rule at each of its bounds: ``RECENTRE_ALONG = 0`` with any
  ``RECENTRE_ACROSS``, sizes 1, 65, 127 and even sizes refused in each field,
  3 and 63 taken, ``RECENTRE_ACROSS = 0`` refused when the pass is on, and
  the window at its fit in each orientation and one over, once by the fine
  step and once by the elevation span. The random profile rounds also draw
  re-centre sizes that fit, sit at the fit, or are one past it.
* Reset value of ``RECENTRE[p]`` in each build, read back of the working value
  with the reserved bits written at random, byte strobes, and the two fields
  in the pending and active sets through commit and apply.
* A read and a write of one register taken in the same clock, and the response
  delays of the table above.
* The coupling window against the correction itself: random writes with random
  strobes read back, a read and a write of one coefficient taken in the same
  clock, and the read answering two clocks later than other reads.
* Commit, cancel, a cancel with nothing armed and a write of both bits, with
  ``COUPLE_STATUS``, ``COUPLE_SEQ``, ``CFG_COMMIT`` and ``STATUS`` read at
  each step. Coupling writes while armed or claimed get SLVERR, send no pulse
  and leave the coefficient unchanged, also without strobes.
* A claim whose load is held back: a cancel then has no effect, a commit over
  it keeps the freeze through its load and the next claim.
* A cancel and a commit in the clock of a start, with and without a set armed.
* A coupling write swept against the load, which is refused when it takes
  effect in the clock of ``couple.loaded`` and accepted one clock later.
* Reset with a claim waiting, which clears the claim, ``COUPLE_SEQ`` and the
  window, and in the small build SLVERR for every address from 0xB20 to 0xFFF.
* An access in the first clock after reset ends.

``csr_small_all`` and ``csr_large_all`` run everything with address and data
together, and ``csr_large_random`` with random ordering and delays. The
testbench holds the real coupling correction and feeds it the load mark
``CAL_LATENCY`` clocks after each claiming start, as ingest does, and keeps
starts far enough apart that each claim is loaded before the next, as dwells
of at least 64 beats do in the block. The bound
checker ``fg_csr_chk`` asserts the AXI4-Lite handshake rules, one response
per request, closed channels in reset, a one-clock push answered in the next
clock, that arm and disarm never pulse together, that bits ``[11:0]`` of the
export base and stride are zero, and that
``cfg.next_profile_ok`` always equals the profile check of ``cfg.next_set``
computed with whole products. It also asserts that a claim is set by every
start with a commit armed and by nothing else, that it ends only with
``couple.loaded``, that ``couple.loaded`` comes only while a claim waits, that
no coupling write pulse is sent while a commit is armed or a claim waits, and
that the write and read indices stay below ``N * N``.
