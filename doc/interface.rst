Filigree-DOA interface specification
====================================

Filigree-DOA locates up to six emitters (three in the small build) in azimuth
and elevation from the snapshots of a centrosymmetric circular array of dipoles.
It estimates with real-valued polarization MUSIC over a fixed-point Jacobi
eigendecomposition and writes one record per dwell to a ring in memory. This
note specifies what is seen at the ports and registers, and the arithmetic that
a reference model must reproduce. Unit internals are described in the unit notes.

The algorithm follows "FPGA Implementation of DOA Estimation Method Based on
Polarization Sensitive Array" (sections 2 and 3). Where that paper is ambiguous
this note decides.

Builds
------

One RTL serves two builds, selected by the parameters of ``fg_doa``. The
wrappers ``fg_doa_small`` and ``fg_doa_large`` fix them.

.. list-table::
   :header-rows: 1

   * - parameter
     - small
     - large
   * - elements ``N`` (``K = N/2`` centrosymmetric pairs)
     - 10
     - 16
   * - maximum sources ``M_MAX``
     - 3
     - 6
   * - covariance MACs ``COV_MACS``
     - 14
     - 34
   * - clocks per grid point ``SPEC_II``
     - 2
     - 1
   * - record beats ``B``
     - 10
     - 13
   * - re-centre window at reset, ``RECENTRE_ALONG x RECENTRE_ACROSS``
     - 33 x 5
     - 63 x 7

There is one clock, ``clk_i`` (600 MHz in the reference flow), and one
synchronous active-low reset, ``rst_ni``. Every port is in this domain.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - snapshot beat valid; there is no ``tready``
   * - ``s_axis_tdata_i``
     - in
     - 32N
     - channel ``n`` in bits ``[32n+31:32n]``: I in the low half, Q in the high half, both signed
   * - ``s_axis_tuser_i``
     - in
     - 2
     - bit 0 gap, bit 1 overrange, reported by the downconverter for this beat
   * - ``pps_i``
     - in
     - 1
     - single-clock pulse that loads the armed pending time
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data: ``awvalid awready awaddr wvalid wready wdata wstrb bvalid bready bresp arvalid arready araddr rvalid rready rdata rresp``
   * - ``m_axi_*``
     - 
     - 
     - AXI4 write master, 40-bit address, 128-bit data: ``awvalid awready awaddr awlen awsize awburst awcache awprot wvalid wready wdata wstrb wlast bvalid bready bresp``
   * - ``irq_o``
     - out
     - 1
     - level, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``res_strobe_o``
     - out
     - 1
     - high for one clock per committed record, so commits in consecutive clocks give consecutive high clocks
   * - ``res_dwell_id_o``
     - out
     - 16
     - dwell ID of the committing record, valid with the strobe
   * - ``res_error_o``
     - out
     - 1
     - the committing record is a late, overrun or profile record

The master uses no ID signals. All writes carry ID 0, so responses return in
issue order. The master has no read channels.

Normal operation
----------------

Software programs the grid profiles, the pointing angles and the thresholds,
writes ``CFG_COMMIT``, sets up the ring and sets ``CTRL.RING_EN``. It then
pushes dwell descriptors. A descriptor names its first snapshot by timestamp.
The block starts the dwell on exactly that snapshot, accumulates the
covariance over the dwell's snapshots, and hands it to the eigen stage (stage
A) and then to the search stage (stage B). Each stage has a fixed duration that
depends only on configuration, so the record commits a fixed number of clocks
after the dwell's last snapshot. Records are written to the ring in dwell
order, and software frees them by advancing ``RING_TAIL``.

Snapshot input
~~~~~~~~~~~~~~

A beat is accepted when at least four clocks have passed since the previous
accepted beat. The first beat after reset is always accepted. A beat that comes
sooner is dropped. It is not a snapshot, takes no timestamp, increments
``CNT_RATE_DROP``, sets ``ERROR.RATE`` and ``IRQ_STATUS.RATE``, and sets the
rate flag of the dwell that is running, if any.

The time counter holds the timestamp of the next accepted beat. It starts at 0
after reset and steps at the end of the clock in which a beat is accepted.
Timestamps are counted in snapshots.

``PPS_TIME`` holds a pending time. Writing ``PPS_ARM.ARM`` arms it and writing
``PPS_ARM.DISARM`` disarms it. A ``pps_i`` pulse while armed loads the counter
and disarms. If a beat is accepted in the same clock, that beat carries the
pending time and the counter becomes pending + 1. Otherwise the counter becomes
the pending time. A ``pps_i`` pulse while not armed has no effect. A running
dwell keeps counting its snapshots across a load, reports the true timestamp of
its last snapshot and gets the time-load flag.

Descriptors
~~~~~~~~~~~

A descriptor is staged in ``DESC_*`` and pushed by a write to ``DESC_PUSH``.
The staging registers keep their values, so a series of similar dwells needs
only the changed fields and a push.

.. list-table::
   :header-rows: 1

   * - field
     - range
     - meaning
   * - start time
     - 64 bits
     - timestamp of the dwell's first snapshot
   * - snapshots ``L``
     - 64 to 65,536
     - snapshots the dwell takes
   * - decimation ``D``
     - 1 to 256
     - the dwell takes every ``D``-th accepted beat from its first, so it spans ``(L - 1) D + 1`` beats and ends on its last taken beat
   * - radius ``rho``
     - unsigned, 4 integer and 12 fraction bits
     - array radius in wavelengths
   * - profile
     - 0 to 3
     - grid profile; it must be valid (see "Valid profiles")
   * - sources
     - 0 to ``M_MAX``
     - 0 is automatic, otherwise the fixed source count
   * - sweeps
     - 2 to 8
     - Jacobi sweeps
   * - dump
     - 0 or 1
     - request the coarse-spectrum dump (see "Spectrum dump")
   * - export
     - 0 or 1
     - request the covariance export (see "Covariance export")
   * - track
     - 0 or 1
     - a track dwell, whose fine windows are placed on the seeds of earlier
       results (see "Track dwells"), never with the dump bit
   * - dwell ID
     - 16 bits
     - software's tag, returned on ``res_dwell_id_o`` and in the record

A profile is valid when all of the following hold. The products and sums are
exact.

* ``AZ_COUNT >= 1``, ``AZ_STEP >= 1``, ``AZ_START <= 35999`` and
  ``AZ_COUNT * AZ_STEP <= 36000``, so the coarse grid never overlaps itself.
* ``1 <= EL_COUNT <= 64``, ``EL_STEP >= 1`` when ``EL_COUNT > 1``, and
  ``EL_START + (EL_COUNT - 1) EL_STEP <= 9000``.
* ``FINE_SIZE`` is odd from 3 to 63, ``FINE_STEP >= 1``, and the window fits
  the elevation range: ``(FINE_SIZE - 1) FINE_STEP <= (EL_COUNT - 1) EL_STEP``.
* ``MID_SIZE`` is 0, or odd from 3 to 63 with ``MID_STEP >= 1`` and
  ``(MID_SIZE - 1) MID_STEP <= (EL_COUNT - 1) EL_STEP``.
* ``RECENTRE_ALONG`` is 0, or ``RECENTRE_ALONG`` and ``RECENTRE_ACROSS`` are
  both odd from 3 to 63 and the re-centre window fits the elevation range in
  either orientation: ``(max(RECENTRE_ALONG, RECENTRE_ACROSS) - 1) FINE_STEP
  <= (EL_COUNT - 1) EL_STEP``. With ``RECENTRE_ALONG = 0`` the value of
  ``RECENTRE_ACROSS`` does not matter.

A push is refused, and enters nothing, when the queue already holds 16
descriptors (response full), when all 32 record slots are reserved (no slot), or
when a field is out of range (range). A descriptor with both the track and the
dump bit is out of range, because a track dwell has no coarse pass to dump. A refused push increments
``CNT_PUSH_REFUSED`` and sets the matching ``ERROR`` bit and
``IRQ_STATUS.PUSH``. An accepted push reserves the next sequence number and its
record slot. ``DESC_PUSH`` reads back the response of the last push, and
``PUSH_SEQ`` the sequence number of the last accepted one. The response is
readable from the clock after the write response.

Start and late rejection
~~~~~~~~~~~~~~~~~~~~~~~~

Every queued descriptor is compared in every clock with the stamp of the next
beat to reach the dwell sequencer, plus the beats still to come in the running
dwell. A descriptor whose start time is below that sum can no longer start on
time and is late. This includes a descriptor whose start falls inside the
running dwell, which is rejected as soon as it is queued behind it. Late
descriptors ahead of the first on-time descriptor are removed together, three
clocks after the end of the clock in which the stamp that makes them late
becomes the stamp of the next beat to reach the sequencer. For a beat accepted
in clock ``c`` that is the end of ``c + 3``, one clock before the beat reaches
the sequencer, so the removal comes in ``c + 6``. For a PPS load in clock
``p`` it is the end of ``p``, when the counter steps, so the removal comes in
``p + 3``, or in ``c + 6`` if a beat accepted in ``c`` before the load is still
on its way to the sequencer, whichever is later. Either is before the next
beat can reach the sequencer.
They complete as late records, so a run of late descriptors never delays an
on-time start behind them. When no dwell is running
and the head's start time equals the stamp of an accepted beat, the dwell
starts on that beat. The next dwell can start on the beat right after the
previous dwell's last. A descriptor pushed behind a late one starts on time if
its first beat arrives at least three clocks after the push.

Removed late descriptors keep their queue entries until their late records
leave the queue for the record buffer, one at a time. The first leaves in the
clock after the removal and each later one when the record path takes the one
before it, which takes ``B`` clocks a record (see "Error record clocks"). A
run of 16 late records therefore frees its entries over about ``16 B`` clocks.
A started descriptor frees its entry at the end of the clock after its start
(five clocks after its first beat's acceptance), or later while removed late
descriptors ahead of it still hold theirs. ``LEVELS`` counts the entries in
use, and a push that finds 16 entries in use is refused as full.

At its start a dwell captures its descriptor, its grid profile, the pointing
angles, the thresholds and the floors, and the calibration. Register writes
never affect a dwell that has started.

A dwell starts in the clock in which its first beat reaches the sequencer,
four clocks after the beat is accepted on ``s_axis``. A register write takes
effect at the end of the clock after the later of its address and data
handshakes, and its response is valid one clock after that. A write of
``PPS_ARM`` changes the armed state one clock later, at the end of the second
clock after that handshake, so a ``pps_i`` in that clock still sees the old
armed state. A ``CFG_COMMIT`` whose later handshake is at most two clocks
after the first beat's acceptance therefore applies to that dwell, and one
that comes later waits for the next start.

The push checks the profile against the configuration set that a dwell
starting then would use. A ``CFG_COMMIT`` between the push and the start can
change that set, so the profile is checked again on the beat on which the dwell
would start, against the set that the dwell would use (the pending set if one
is armed, otherwise the active set). A dwell whose profile is not valid there
does not start. It completes as a profile record (flag 11), in the same clock
in which a valid dwell would have started, applies no pending set and switches
no calibration. It increments ``CNT_PROFILE`` and sets ``ERROR.PROFILE`` and
``IRQ_STATUS.PROFILE``. The beat is not taken by any dwell. Its queue entry is
held, and counted in ``LEVELS``, until the profile record is written to the
record buffer, as for a late record.

Configuration sets
~~~~~~~~~~~~~~~~~~

The calibration coefficients, pointing angles, grid profiles, thresholds and
floors are written into a working set. A write of ``CFG_COMMIT`` copies the
whole working set into a pending set and arms it. The next dwell start applies
the pending set in full and disarms it. A dwell therefore uses one complete set,
old or new, even when software updates the set while dwells run back to back.
Registers of the working set read back the working value.

The coupling coefficients (see "Coupling correction") are armed by the same
``CFG_COMMIT`` but are not copied. Software writes them straight into the
pending coupling set, and the commit freezes that set instead. A start that
applies an armed set claims the coupling set with it, and the coupling set is
loaded into the active coupling set when that dwell's first beat reaches the
correction. From the commit until that load, a write of a coupling
coefficient is refused with SLVERR and changes nothing. A new calibration and
a new coupling matrix therefore always reach the same dwell.

A write of ``CFG_COMMIT`` with bit 1 set and bit 0 clear cancels: it disarms a
commit that no start has claimed and leaves the pending set unapplied. A
cancel with nothing armed, or after a start has claimed the set, has no
effect, and the claimed coupling set is still loaded. A write with both bits
set arms.

``COUPLE_STATUS`` shows whether a commit is armed and whether a claimed
coupling set is waiting for its load, and ``COUPLE_SEQ`` holds the sequence
number of the dwell that last claimed a set.

Record path
~~~~~~~~~~~

Every accepted descriptor completes its slot exactly once, as a result, a late
record or an overrun record. Slots commit in sequence order, at most one per
clock. A commit pulses ``res_strobe_o`` with the dwell ID and the error
qualifier. A result commits in the clock it completes.

A committed record is written to ring index ``seq mod 2^RING_LOG2_SIZE`` at
``RING_BASE + index * 256`` as one INCR burst of ``B`` beats of 16 bytes. Its
address phase is issued only while ``CTRL.RING_EN`` is set and
``seq - RING_TAIL < 2^RING_LOG2_SIZE``, so an unread record is never
overwritten. The record retires when its write response arrives, which advances
``RING_HEAD`` and frees its slot. While the ring is full, committed records are
held in the record buffer, and up to 16 queued descriptors and four dwells in
flight are never lost.

The issue check takes ``seq - RING_TAIL`` modulo 2^32, so a ``RING_TAIL``
written beyond ``RING_ISSUE`` looks like a full ring. Every record then waits until software writes a
tail within the ring size behind ``RING_ISSUE``, and the records are held, not
dropped. The dump check below takes the same difference with the dwell's own
sequence number.

A write response of SLVERR or DECERR still retires the record. The first such
response while ``ERROR.BUS`` is clear captures its address and dwell ID in
``BUS_ERR_*``. Every one increments ``CNT_BUS_ERR`` and sets ``ERROR.BUS`` and
``IRQ_STATUS.BUS``.

Spectrum dump
~~~~~~~~~~~~~

A descriptor with the dump bit set asks for the spectrum codes of its coarse
pass. They are written to the dump slot that has the record's ring index, at

``DUMP_BASE + (seq mod 2^RING_LOG2_SIZE) * DUMP_STRIDE``

(modulo 2^40). The slot holds ``AZ_COUNT x EL_COUNT`` 32-bit codes in grid
order, azimuth index major and elevation fast. The code of column ``i``
(azimuth ``AZ_START + i * AZ_STEP``) and row ``j`` is at byte offset
``4 (i * EL_COUNT + j)``. The wrap columns that the coarse pass of a full
circle issues twice are written once. Four codes fill a 16-byte beat, the
first in bits ``[31:0]``, and the unused codes of the last beat are zero.

``DUMP_STRIDE`` must be a multiple of 4,096 of at least
``4,096 * ceil(AZ_COUNT * EL_COUNT / 1,024)`` bytes for every grid that is
dumped, and the dump slots must not overlap the ring. Other values give
overlapping writes. Bits ``[11:0]`` of the stride and of ``DUMP_BASE`` are
zero, so every slot starts on a 4 KB boundary. A slot is written by INCR
bursts of up to 16 beats that each start on a 256-byte boundary, so no burst
crosses 4 KB.

The dump is written only when, as the dwell's coarse pass starts (one clock
after its stage B start), ``CTRL.RING_EN`` is set, ``seq - RING_TAIL <
2^RING_LOG2_SIZE``, ``RING_ISSUE - RING_TAIL <= 2^RING_LOG2_SIZE`` and the
last write response of every earlier dump came at least two clocks before.
Both differences are taken modulo 2^32. A ``RING_TAIL`` write in that clock is
not yet seen. The second term keeps a tail written beyond ``RING_ISSUE`` from
letting a dump overwrite the slot of a held record. Otherwise nothing is written and the record gets the dump-cut flag. A
dump therefore never overwrites a slot whose record software has not freed.

The spectrum pipeline does not wait for the bus. The codes are queued in a FIFO
of 64 beats, and a beat that finds it full ends the dump. The beats queued
before it are still written, so the slot holds the first whole beats of the
grid and keeps its old contents beyond them, and the record gets the dump-cut
flag. With one code per clock the FIFO covers a bus stall of about 256 clocks.

The record's dump-beats field holds the number of dump beats that were written
to the slot, whole beats from the start of the grid. It is 0 when no dump was
requested or the dump was not written, and the full count
``ceil(AZ_COUNT EL_COUNT / 4)`` when the dump was not cut. The beats of a
dump burst answered with SLVERR or DECERR count as written. Late, overrun and
profile records never carry the dump-cut flag and always have a dump-beats
field of 0, even when their descriptor asked for a dump, because no spectrum
exists for them.

The cut point is exact. When ``m_axi_awready`` stays low from the dwell's
stage B start until after its last coarse code, a dump that is written holds
exactly ``min(64, ceil(AZ_COUNT EL_COUNT / 4))`` beats, and the record's
dump-beats field reads that count.

Dump bursts share the write channels with records and exports under the
rules of "Write master". The record of a dwell is issued only after the last
write response of its dump, so a record in the ring means that its dump is complete
in memory. A SLVERR or DECERR on a dump burst is captured, counted and
signalled like one on a record, with the burst's address and the dwell's ID.
It retires nothing and sets no record flag. The dump never moves
``res_strobe_o``. Only the record's write to memory waits for it.

Covariance export
~~~~~~~~~~~~~~~~~

A descriptor with the export bit set asks for the exact covariance of its
dwell, so that a fusion centre can rebuild the block's mantissas or sum the
covariances of several dwells. The export is written to the export slot that
has the record's ring index, at

``EXPORT_BASE + (seq mod 2^RING_LOG2_SIZE) * EXPORT_STRIDE``

(modulo 2^40), as ``X`` beats of 128 bits, little-endian, with unused bits
zero. ``X = 2 + ceil(N(N+1)/4)`` is 70 in the large build and 30 in the small.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - ``[31:0]``
     - sequence number
   * - 0
     - ``[47:32]``
     - dwell ID
   * - 0
     - ``[63:48]``
     - flags: bits 2 to 7 as in the record (gap, overrange, time load, rate,
       dead, zero), the others zero
   * - 0
     - ``[77:72]``
     - covariance exponent ``e``
   * - 0
     - ``[96:80]``
     - snapshots ``L``
   * - 1
     - ``[63:0]``
     - start time
   * - 1
     - ``[127:64]``
     - end time
   * - ``2 + k/2``
     - ``64(k%2)`` up
     - entry ``k < N(N+1)/2``: ``R_ij`` sign-extended to 64 bits

The entries are the accumulators of "Real-valued transform and covariance"
before rounding, in row-major order of the upper triangle, so entry ``k``
runs over ``(i, j) = (0, 0), (0, 1), ..., (0, N-1), (1, 1), ...`` with
``i <= j``. In the small build the upper half of the last beat is zero. The
header carries the exponent and the zero flag that stage A took, so
``round_e(R_ij)`` of the entries are the mantissas of the eigen stage. They
equal the record's fields, except in the overrun record of a dwell refused at
stage B, which carries neither.

``EXPORT_STRIDE`` must be a multiple of 4,096, which always holds an export,
and the export slots must not overlap the ring or the dump slots. Other values
give overlapping writes. Bits ``[11:0]`` of the stride and of ``EXPORT_BASE``
are zero. The slot address is formed from ``EXPORT_BASE`` and
``EXPORT_STRIDE`` as held in the clock of the take and ``RING_LOG2_SIZE`` as
held in the clock before it, so software changes none of them while dwells
that ask for an export run. A slot is written by INCR bursts of up to 16 beats in address order,
each starting on a 256-byte boundary (five bursts of 16, 16, 16, 16 and 6
beats in the large build, two of 16 and 14 in the small).

The export is decided in the clock in which stage A takes the dwell's
covariance bank, the take, which comes ``T_front - 3`` clocks after the
dwell's last beat on ``s_axis`` (39 clocks in both builds). The handoff of
"Latency" follows three clocks later. A dwell that stage A refuses has no
export. For a dwell that stage A takes and whose descriptor asked for an
export, the export is written only when all of the following hold for the
register values held two clocks before the take:

* ``CTRL.RING_EN`` is set;
* ``seq - RING_TAIL < 2^RING_LOG2_SIZE``;
* ``RING_ISSUE - RING_TAIL <= 2^RING_LOG2_SIZE``;
* the export buffer is empty, that is the last write response of the
  previous export came at least three clocks before the take.

The differences are taken modulo 2^32. The check works on copies of these
registers that the record writer loads two clocks before the take. A
``RING_TAIL`` write that takes effect at the end of one of the two clocks
before the take is therefore not seen, and one that takes effect at the end of
the third clock before the take is seen. When the check fails nothing is written to the slot, the
record gets the export-skipped flag and ``CNT_EXPORT_SKIP`` increments. So an
export never overwrites a slot whose record software has not freed, and a tail
written beyond ``RING_ISSUE`` holds every export back like every record.

The covariance stream does not wait for the bus. The export buffer holds a whole
export, so once an export is accepted it is always written whole. It is
written while stage A runs and drains long before the next handoff on a bus
that is not stalled. An export that is still draining at the next take
makes that dwell's export skipped.

The record of a dwell whose export was accepted is issued only after the last
write response of its export, so a record in the ring means that its export is
complete in memory. A SLVERR or DECERR on an export burst is captured, counted
and signalled like one on a record, with the burst's address and the dwell's
ID, and sets the record's export-error flag, because the slot may then hold
words of an older dwell. Such a burst retires nothing.

A dwell refused at stage B has its export decided at its take like a
result. Its overrun record carries the export-skipped or export-error flag
that its result would have carried, and is issued only after the export's last
write response, so an overrun record without either flag names a complete
export. Late, profile and stage A overrun records never carry an export flag
and have no export, even when their descriptor asked for one, and
``CNT_EXPORT_SKIP`` does not count them. Nothing in the export path changes the
latency of a result.

Track dwells
~~~~~~~~~~~~

A track dwell follows the emitters that earlier dwells found, at a higher rate
than a search gives. It runs no coarse and no middle pass. Its fine windows
are placed on the seeds, the sources of the last result that found any, and
everything else (re-centre pass, merge, source count, polarization pass,
record) is as for a search dwell.

The block keeps one seed table: up to ``M_MAX`` points (azimuth, elevation),
their count ``C`` (0 to ``M_MAX``) and the sequence number of the dwell they
came from. Stage B runs one dwell at a time in sequence order, and the table
changes only when a dwell completes there:

.. list-table::
   :header-rows: 1

   * - completion
     - seed table
   * - a result with ``M >= 1``, search or track
     - its ``M`` sources in record order, ``C = M``, its sequence number
   * - a search result with ``M = 0`` and none of the dead, zero and
       det G low flags
     - emptied: ``C = 0``, its sequence number
   * - a track result with ``M = 0``, or any result with ``M = 0`` and one of
       those flags
     - unchanged
   * - late, overrun and profile records
     - unchanged
   * - reset
     - emptied: ``C = 0``, sequence number 0

A track that loses its emitters therefore coasts on the last seeds, and a
search that finds nothing ends it. The table is written in the clock in which
the result completes (the clock before its ``res_strobe_o``). A track dwell
takes a copy of the table at its stage B start, which by the stage rules of
"Latency" comes at least two clocks after the completion of the dwell ahead
of it, so it always sees that dwell's write.

A track dwell runs ``M_MAX`` fine windows of its own profile's
``FINE_SIZE`` at ``FINE_STEP``. Window ``i < C`` is centred on seed ``i``: its
columns lie at the seed's azimuth plus multiples of ``FINE_STEP``, wrapped
modulo 36000, and its rows follow the rule of "Search" with the seed's
elevation as the centre ``c``, so the window keeps the seed's lattice unless
it is shifted to stay inside the elevation range. The seeds need not lie on
the coarse grid, and the seed dwell may have used another profile. Windows
``i >= C`` run over the same points as window 0 and their valleys are
discarded, as are those of list entries without a valley in a search. With
``C = 0`` every window is centred on the profile's first grid point
(``AZ_START``, ``EL_START``) and discarded, and the dwell completes in the same time
with ``M = 0`` and the empty-table flag. A track dwell with ``C >= 1`` whose
windows hold no source below the depth threshold completes with ``M = 0``
and no further flag.

The record of a track dwell has the track flag and carries the sequence number
of the table it used, so every estimate names the dwell that placed its
windows as well as its own snapshots.

A window reaches ``(FINE_SIZE - 1)/2 FINE_STEP`` from its seed in elevation,
less on the side where it is shifted at the edge of the elevation range, and
``(FINE_SIZE - 1)/2 FINE_STEP`` in azimuth, which is
``(FINE_SIZE - 1)/2 FINE_STEP cos(el)`` across the line of sight. An emitter
that moves further between the seed dwell and the track dwell leaves its
window. With 41 points at 0.2 degree the reach is 4 degrees in elevation and
4 degrees times ``cos(el)`` across, 0.14 degree at elevation 88 degrees, so
near the zenith a track holds only a slow emitter, and software renews such
tracks with search dwells.

Register map
------------

Registers are 32 bits at byte addresses, and the two low address bits are
ignored. Byte strobes are honoured. A read or
write of an address not in the table gets SLVERR, and a write of a read-only
register is ignored with OKAY. Fields not listed read as zero.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``BUILD``
     - RO
     - build
     - ``[7:0]`` N, ``[11:8]`` M_MAX, ``[31:16]`` 0x4647
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` RING_EN
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` dwell running, ``[1]`` stage A busy, ``[2]`` stage B busy, ``[3]`` PPS armed, ``[4]`` configuration set pending
   * - 0x00C
     - ``ERROR``
     - W1C
     - 0
     - ``[0]`` PUSH_FULL, ``[1]`` PUSH_NO_SLOT, ``[2]`` PUSH_RANGE, ``[3]`` LATE, ``[4]`` OVERRUN, ``[5]`` BUS, ``[6]`` RATE, ``[7]`` PROFILE
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` RECORD (a record retired), ``[1]`` LATE, ``[2]`` OVERRUN, ``[3]`` BUS, ``[4]`` PUSH (a push was refused), ``[5]`` RATE, ``[6]`` PROFILE (a dwell was refused at start)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x018
     - ``LATENCY``
     - RO
     - 0
     - clocks from the last snapshot's beat on ``s_axis`` to ``res_strobe_o`` of the most recent result
   * - 0x020
     - ``DESC_START_LO``
     - RW
     - 0
     - start time ``[31:0]``
   * - 0x024
     - ``DESC_START_HI``
     - RW
     - 0
     - start time ``[63:32]``
   * - 0x028
     - ``DESC_SNAPSHOTS``
     - RW
     - 0
     - ``[16:0]`` L
   * - 0x02C
     - ``DESC_DECIM``
     - RW
     - 0
     - ``[8:0]`` D
   * - 0x030
     - ``DESC_RHO``
     - RW
     - 0
     - ``[15:0]`` rho
   * - 0x034
     - ``DESC_MODE``
     - RW
     - 0
     - ``[1:0]`` profile, ``[6:4]`` sources, ``[11:8]`` sweeps, ``[16]`` dump, ``[17]`` export, ``[18]`` track
   * - 0x038
     - ``DESC_ID``
     - RW
     - 0
     - ``[15:0]`` dwell ID
   * - 0x03C
     - ``DESC_PUSH``
     - WO, RO
     - 0
     - write: push the staged descriptor; read: ``[2:0]`` last response (0 accepted, 1 full, 2 no slot, 3 range), ``[8]`` a push has completed since reset
   * - 0x040
     - ``PUSH_SEQ``
     - RO
     - 0
     - sequence number of the last accepted push
   * - 0x044
     - ``LEVELS``
     - RO
     - 0x200000
     - ``[4:0]`` descriptors queued, ``[21:16]`` free record slots
   * - 0x050
     - ``TIME_LO``
     - RO
     - 0
     - time counter ``[31:0]``; the read latches ``[63:32]`` of the same value into ``TIME_HI``
   * - 0x054
     - ``TIME_HI``
     - RO
     - 0
     - upper half latched by the last ``TIME_LO`` read
   * - 0x058
     - ``PPS_TIME_LO``
     - RW
     - 0
     - pending time ``[31:0]``
   * - 0x05C
     - ``PPS_TIME_HI``
     - RW
     - 0
     - pending time ``[63:32]``
   * - 0x060
     - ``PPS_ARM``
     - RW
     - 0
     - write: ``[0]`` arm, ``[1]`` disarm; read: ``[0]`` armed
   * - 0x070
     - ``AUTO_THRESH``
     - RW, set
     - 0x0400
     - ``[15:0]`` multiple of the noise mean, 8 fraction bits
   * - 0x074
     - ``NOISE_FLOOR``
     - RW, set
     - 0x10000
     - floor of the noise mean, in eigenvalue field units
   * - 0x078
     - ``SIGNAL_FLOOR``
     - RW, set
     - 1
     - floor of the largest diagonal per snapshot, in y units squared
   * - 0x07C
     - ``DEAD_FLOOR``
     - RW, set
     - 0
     - ``[15:0]`` a channel whose ``max(|I|,|Q|)`` never exceeds this over a dwell is dead
   * - 0x080
     - ``DEPTH_THRESH``
     - RW, set
     - 0x98000000
     - spectrum code below which a valley counts as a source in automatic mode (reset: P = 2^-8)
   * - 0x084
     - ``COUNT_RULE``
     - RW, set
     - 0
     - ``[0]`` 1 limits the source count against the mean of the ``N - M_MAX`` smallest eigenvalues
   * - 0x088
     - ``CFG_COMMIT``
     - RW
     - 0
     - write ``[0]`` = 1: arm the working set; write ``[1]`` = 1 with ``[0]`` = 0: cancel an unclaimed commit; read ``[0]``: a set is pending
   * - 0x08C
     - ``MERGE_SEP``
     - RW, set
     - 24
     - ``[5:0]`` merge separation in fine steps (see "Search")
   * - 0x090
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base ``[31:8]`` in ``[31:8]``; ``[7:0]`` read as zero
   * - 0x094
     - ``RING_BASE_HI``
     - RW
     - 0
     - ``[7:0]`` ring base ``[39:32]``
   * - 0x098
     - ``RING_LOG2_SIZE``
     - RW
     - 0
     - ``[4:0]`` log2 of the ring size in records, 0 to 16
   * - 0x09C
     - ``RING_HEAD``
     - RO
     - 0
     - sequence number of the next record to retire
   * - 0x0A0
     - ``RING_TAIL``
     - RW
     - 0
     - sequence number of the oldest record software has not freed
   * - 0x0A4
     - ``RING_ISSUE``
     - RO
     - 0
     - sequence number of the next record to be issued, advanced at the end of
       the clock of a record burst's address handshake (dump and export bursts
       leave it)
   * - 0x0A8
     - ``DUMP_BASE_LO``
     - RW
     - 0
     - dump base ``[31:12]`` in ``[31:12]``
   * - 0x0AC
     - ``DUMP_BASE_HI``
     - RW
     - 0
     - ``[7:0]`` dump base ``[39:32]``
   * - 0x0B0
     - ``DUMP_STRIDE``
     - RW
     - 0
     - bytes between dump slots, a multiple of 4,096
   * - 0x0B4
     - ``EXPORT_BASE_LO``
     - RW
     - 0
     - export base ``[31:12]`` in ``[31:12]``
   * - 0x0B8
     - ``EXPORT_BASE_HI``
     - RW
     - 0
     - ``[7:0]`` export base ``[39:32]``
   * - 0x0BC
     - ``EXPORT_STRIDE``
     - RW
     - 0
     - bytes between export slots, a multiple of 4,096
   * - 0x0C0
     - ``BUS_ERR_ADDR_LO``
     - RO
     - 0
     - captured burst address ``[31:0]``
   * - 0x0C4
     - ``BUS_ERR_ADDR_HI``
     - RO
     - 0
     - ``[7:0]`` captured burst address ``[39:32]``
   * - 0x0C8
     - ``BUS_ERR_INFO``
     - RO
     - 0
     - ``[15:0]`` dwell ID, ``[17:16]`` response
   * - 0x0D0
     - ``CNT_PUSH_REFUSED``
     - RC
     - 0
     - refused pushes
   * - 0x0D4
     - ``CNT_LATE``
     - RC
     - 0
     - late records
   * - 0x0D8
     - ``CNT_OVERRUN``
     - RC
     - 0
     - overrun records
   * - 0x0DC
     - ``CNT_RATE_DROP``
     - RC
     - 0
     - dropped beats
   * - 0x0E0
     - ``CNT_RECORDS``
     - RC
     - 0
     - committed records
   * - 0x0E4
     - ``CNT_BUS_ERR``
     - RC
     - 0
     - error responses
   * - 0x0E8
     - ``CNT_PROFILE``
     - RC
     - 0
     - profile records
   * - 0x0EC
     - ``CNT_EXPORT_SKIP``
     - RC
     - 0
     - exports asked for and not written
   * - 0x0F0
     - ``POL_RATIO``
     - RW, set
     - 0x4000
     - ``[15:0]`` largest ``mu1 / mu2`` of a determined polarization, 16 fraction bits (reset 0.25)
   * - 0x0F4
     - ``POL_EL_MIN``
     - RW, set
     - 500
     - ``[15:0]`` lowest elevation of a determined polarization, in 0.01 degree (reset 5 degrees)
   * - 0x0F8
     - ``COUPLE_STATUS``
     - RO
     - 0
     - ``[0]`` a commit is armed, ``[1]`` a claimed coupling set is not yet loaded, ``[2]`` coupling writes are refused (``[0]`` or ``[1]``), ``[8]`` a start has claimed a set since reset
   * - 0x0FC
     - ``COUPLE_SEQ``
     - RO
     - 0
     - sequence number of the dwell that last claimed a set
   * - 0x100 + 0x20p
     - ``AZ_START[p]``
     - RW, set
     - 0
     - ``[15:0]`` first coarse azimuth
   * - 0x104 + 0x20p
     - ``AZ_STEP[p]``
     - RW, set
     - 0
     - ``[15:0]`` coarse azimuth step
   * - 0x108 + 0x20p
     - ``AZ_COUNT[p]``
     - RW, set
     - 0
     - ``[9:0]`` coarse azimuth columns
   * - 0x10C + 0x20p
     - ``EL_START[p]``
     - RW, set
     - 0
     - ``[15:0]`` first coarse elevation
   * - 0x110 + 0x20p
     - ``EL_STEP[p]``
     - RW, set
     - 0
     - ``[15:0]`` coarse elevation step
   * - 0x114 + 0x20p
     - ``EL_COUNT[p]``
     - RW, set
     - 0
     - ``[6:0]`` coarse elevation rows, at most 64
   * - 0x118 + 0x20p
     - ``FINE[p]``
     - RW, set
     - 0
     - ``[15:0]`` fine step, ``[22:16]`` fine window size (odd)
   * - 0x11C + 0x20p
     - ``MID[p]``
     - RW, set
     - 0
     - ``[15:0]`` middle step, ``[22:16]`` middle window size (0 skips the middle pass)
   * - 0x180 + 4p
     - ``RECENTRE[p]``
     - RW, set
     - build
     - ``[6:0]`` ``RECENTRE_ALONG`` (0 skips the re-centre pass), ``[22:16]`` ``RECENTRE_ACROSS``; reset values in "Builds"
   * - 0x200 + 4k
     - ``ALPHA[k]``
     - RW, set
     - 0
     - ``[15:0]`` pointing angle of element ``k < K``
   * - 0x300 + 8n
     - ``CAL_RE[n]``
     - RW, set
     - 0x10000
     - ``[17:0]`` real part of the calibration of channel ``n < N``
   * - 0x304 + 8n
     - ``CAL_IM[n]``
     - RW, set
     - 0
     - ``[17:0]`` imaginary part
   * - 0x800 + 8(N m + n)
     - ``COUPLE_RE[m][n]``
     - RW, coupling
     - 0x10000 for ``m = n``, else 0
     - ``[17:0]`` real part of ``c_mn``, pending set
   * - 0x804 + 8(N m + n)
     - ``COUPLE_IM[m][n]``
     - RW, coupling
     - 0
     - ``[17:0]`` imaginary part of ``c_mn``, pending set

Access ``RC`` reads the counter, and a write of any value clears it. Counters
wrap at 2^32. "set" marks a register of the configuration set, and "coupling"
one of the pending coupling set. Addresses of the elements beyond ``K`` or
``N`` in the small build are unmapped. The coupling window fills 0x800 to
0xFFF in the large build. In the small build it ends at 0xB1F, and reads and
writes from 0xB20 to 0xFFF get SLVERR.

A read samples its register in the clock after its address handshake. For a
dwell whose first and last beats are accepted in clocks ``a`` and ``l``, with
its handoff in ``H = l + T_front``, its stage B start in ``S = H + T_A`` and
its result's strobe in ``R`` (see "Latency"), a read sampled in clock ``k``
sees these ``STATUS`` bits set for it:

.. list-table::
   :header-rows: 1

   * - bit
     - set for ``k`` in
   * - 0, dwell running
     - ``a + 5`` to ``l + 4``
   * - 1, stage A busy
     - ``H + 1`` to ``S - D_A - 4``
   * - 2, stage B busy
     - ``S + 1`` to ``R - 1``

A dwell that a stage refuses sets no busy bit of that stage. When the next
dwell's first beat follows in ``l + 4``, bit 0 is clear for the four clocks
from ``l + 5`` to ``l + 8``.

Records
-------

A record is ``B`` beats of 128 bits, little-endian, with unused bits zero.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - ``[31:0]``
     - sequence number
   * - 0
     - ``[47:32]``
     - dwell ID
   * - 0
     - ``[63:48]``
     - flags
   * - 0
     - ``[67:64]``
     - source count ``M``
   * - 0
     - ``[71:68]``
     - subspace dimension ``r``
   * - 0
     - ``[77:72]``
     - covariance exponent ``e``
   * - 0
     - ``[96:80]``
     - snapshots ``L``
   * - 0
     - ``[127:112]``
     - dump beats written (see "Spectrum dump")
   * - 1
     - ``[63:0]``
     - start time, the stamp of the first snapshot
   * - 1
     - ``[127:64]``
     - end time, the stamp of the last snapshot (0 in a late record)
   * - ``2 + j/2``
     - ``64(j%2)`` up
     - source ``j < M_MAX``: ``[15:0]`` azimuth, ``[31:16]`` elevation, ``[63:32]`` spectrum code
   * - ``2 + ceil(M_MAX/2) + k/4``
     - ``32(k%4)`` up
     - eigenvalue ``k < N``, descending, signed, 4 fraction bits at exponent ``e``
   * - ``2 + ceil(M_MAX/2) + ceil(N/4) + j/2``
     - ``64(j%2)`` up
     - polarization of source ``j < M_MAX``: ``[15:0]`` tilt, ``[18:16]`` marks,
       ``[47:32]`` ``mu1`` code, ``[63:48]`` ``mu2`` code (see "Polarization state")
   * - ``B - 1``
     - ``[31:0]``
     - seed sequence number of a track dwell (see "Track dwells"), 0 otherwise

Sources ``j < M`` are in ascending spectrum code, and the others are zero,
including their polarization fields. An eigenvalue is ``field * 2^(e-4)`` in
units of ``y`` squared summed over the dwell.

.. list-table::
   :header-rows: 1

   * - polarization bits
     - name
     - content
   * - ``[15:0]``
     - tilt
     - ``tau`` in 0.01 degree, 0 to 17999 (0 horizontal, 9000 vertical), 0 when any mark is set
   * - 16
     - ratio mark
     - ``mu1 > POL_RATIO 2^-16 mu2``
   * - 17
     - spread mark
     - ``mu2 - mu1 < F_pol``
   * - 18
     - elevation mark
     - the source's elevation is below ``POL_EL_MIN``, or is 0
   * - ``[31:19]``
     - 
     - zero
   * - ``[47:32]``
     - ``mu1`` code
     - the smaller pencil eigenvalue
   * - ``[63:48]``
     - ``mu2`` code
     - the larger pencil eigenvalue

A source with any mark set has an undetermined polarization. Its eigenvalue
codes are still reported.

.. list-table::
   :header-rows: 1

   * - flag bit
     - name
     - set when
   * - 0
     - late
     - the dwell's start time passed before it could start
   * - 1
     - overrun
     - a stage handoff found the next stage busy
   * - 2
     - gap
     - a beat of the dwell had ``tuser[0]``
   * - 3
     - overrange
     - a beat of the dwell had ``tuser[1]`` or saturated in calibration
   * - 4
     - time load
     - the counter was loaded from PPS during the dwell, including a load that gives the dwell's first beat its stamp
   * - 5
     - rate
     - a beat was dropped for spacing during the dwell
   * - 6
     - dead
     - a channel was dead for the whole dwell
   * - 7
     - zero
     - the largest diagonal was below ``SIGNAL_FLOOR * L``
   * - 8
     - dump cut
     - the spectrum dump was cut short or not written
   * - 9
     - det G low
     - ``det G0 < 1/16`` for the pointing angles
   * - 10
     - noise form
     - the spectrum used the noise subspace (``r > K``)
   * - 11
     - profile
     - the dwell's profile was not valid in its configuration set at its start
   * - 12
     - export skipped
     - the covariance export was asked for and not written
   * - 13
     - export error
     - a burst of the covariance export had a SLVERR or DECERR response
   * - 14
     - track
     - the result is of a track dwell
   * - 15
     - seeds empty
     - a track dwell found the seed table empty

The gap and overrange flags look at every accepted beat from the dwell's first
snapshot to its last, taken or not, including a saturation in calibration or
in the coupling correction. The dead-channel test looks at the received
samples of the beats that the dwell takes.

Late, overrun and profile records carry the sequence number, dwell ID, flags,
``L`` and the start time. An overrun record also carries the end time. Their
other fields are zero, and they never carry the track or seeds-empty flag.
``res_error_o`` is set for all three. The flags of an overrun record are the
overrun flag and its dwell's gap, overrange, time-load, rate and dead flags,
with the export flags of a stage B overrun. It never carries the zero, dump
cut, det G low or noise-form flag.

Arithmetic
----------

Angles
~~~~~~

Angles are unsigned 16-bit integers in units of 0.01 degree. Azimuth runs from
0 to 35999, counterclockwise from the x axis, and elevation from 0 (the array
plane) to 9000 (zenith). The grid steps of the requirements are exact in this
unit.

Array and signal model
~~~~~~~~~~~~~~~~~~~~~~

Element ``n`` sits at angle ``phi_n = 360 n / N`` degrees on a circle of radius
``rho`` wavelengths, with a dipole pointing at ``alpha_n`` in the array plane.
Element ``n + K`` is the mirror of element ``n`` and its dipole points opposite,
``alpha_(n+K) = alpha_n + 180`` degrees. Software programs ``alpha_n`` for
``n < K``. For an emitter at ``(az, el)`` the phase of element ``n`` is
``psi_n = 2 pi rho cos(el) cos(az - phi_n)``, and the element's snapshot is
``exp(-j psi_n) b_n^T E`` with ``b_n = [cos alpha_n, sin alpha_n]`` and ``E``
the emitter's field in the array plane (the paper's equations 2 and 3).

Calibration
~~~~~~~~~~~

Channel ``n`` has the complex coefficient ``cr + j ci`` from ``CAL_RE[n]`` and
``CAL_IM[n]``, two signed 18-bit values with 16 fraction bits (reset 1.0 and
0). A beat with ``I`` and ``Q`` on channel ``n`` is calibrated to

* ``re = sat16(floor((I cr - Q ci + 2^15) / 2^16))``;
* ``im = sat16(floor((I ci + Q cr + 2^15) / 2^16))``.

The products and sums are exact, the rounding is half up (-1.5 becomes -1),
and ``sat16`` limits the result to -32,768 to 32,767. A beat on which either
part of any channel saturates counts as overrange, as if ``tuser[1]`` were set.
The transform below uses the calibrated values as ``Re x`` and ``Im x``.

Every beat of a dwell, taken or not, is calibrated with the coefficients of
that dwell's configuration set, so a committed set takes effect exactly at the
first beat of the next dwell that starts. Beats between dwells use the set of
the last dwell started. The dead-channel test looks at the received samples,
before calibration and coupling correction.

Coupling correction
~~~~~~~~~~~~~~~~~~~

The elements of a compact circular array couple, so each channel carries part
of its neighbours' fields. The calibrated beat ``x`` is corrected by a full
complex ``N x N`` matrix ``C`` before the transform, ``x' = C x``. Calibration
undoes the receivers and coupling acts between the antennas, so calibration
comes first.

The coefficient ``c_mn = cr + j ci`` is held in ``COUPLE_RE[m][n]`` and
``COUPLE_IM[m][n]``, two signed 18-bit values with 16 fraction bits. With the
calibrated values ``re_n`` and ``im_n`` of the beat, output channel ``m`` is

* ``re'_m = sat16(floor((sum_n (cr_mn re_n - ci_mn im_n) + 2^15) / 2^16))``;
* ``im'_m = sat16(floor((sum_n (cr_mn im_n + ci_mn re_n) + 2^15) / 2^16))``,

with exact products and sums over ``n = 0 .. N-1`` and the rounding and
``sat16`` of calibration. A beat on which either part of any output channel
saturates counts as overrange, as a calibration saturation does. The
transform uses ``re'`` and ``im'`` as ``Re x`` and ``Im x``, so the
covariance, its exponent, the export and every later result are those of the
corrected beats. The reset set is the identity (``COUPLE_RE[m][m] = 1.0``,
every other coefficient 0), which passes every beat unchanged.

The correction holds two sets. Software writes the pending set, and reads of
the window return it. The beats use the active set. When the first beat of a
dwell whose start claimed a set reaches the correction, the active set is
loaded from the pending set in one clock, and that beat and every later one
use it until the next load. Every beat of a dwell therefore uses one complete
set, and beats between dwells use the set of the last load.

Counted from the clock ``a`` in which a dwell's first beat is accepted on
``s_axis``, the dwell starts in ``a + 4``, the first beat reaches the
correction and the set is loaded at the end of ``a + 11``, and the freeze
ends at the end of ``a + 12``. A coupling write that takes effect in
``a + 12`` or earlier is refused, and one that takes effect in ``a + 13`` or
later is accepted when no commit is armed then. A second commit before the
load arms again and keeps the freeze. The refused writes left the pending
set as it was, so a later start that claims it loads the same coefficients
once more.

A coupling write takes effect, or is refused, at the end of the clock after
the later of its handshakes, as any register write does, and its response
comes one clock later. A refused write gets SLVERR even when it has no byte
strobes. A read of the window answers ``COUPLE_READ_LATENCY`` (2) clocks later
than a read of another register, and the register block takes no new read
address until it has answered. An unmapped address in the window answers at
the timing of other registers. The correction adds
``COUPLE_LATENCY = 13`` clocks to the front end in both builds, whatever the
set, so no latency depends on it.

Real-valued transform and covariance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For ``n < K``, ``y_n = Re x_n - Re x_(n+K)`` and
``y_(K+n) = -(Im x_n + Im x_(n+K))``, signed 18-bit (the paper's equation 17).
``y_(K+n)`` reaches +65,536 when both inputs are -32,768.

The covariance is ``R = sum y y^T`` over the dwell's ``L`` snapshots, exact in
signed 50 bits (the paper's equation 21, not divided by ``L``). Let ``d`` be the
largest diagonal entry. The exponent ``e`` is the smallest integer ``e >= 0``
for which ``round_e(d) <= 2^23 - 1``, where ``round_0(v) = v`` and
``round_e(v) = floor((v + 2^(e-1)) / 2^e)`` for ``e > 0``. The mantissas are
``m_ij = round_e(R_ij)``, signed 24-bit. Because ``|R_ij| <= d`` for a sum of
outer products, no mantissa overflows. An all-zero matrix has ``e = 0``. The
dwell is flagged zero when ``d < SIGNAL_FLOOR * L``.

Eigendecomposition
~~~~~~~~~~~~~~~~~~

The Jacobi unit works on ``a_ij = 16 m_ij`` in signed 32 bits. Each rotation on
a pair ``p < q`` applies ``A <- R^T A R`` and ``V <- V R``, where ``R`` is the
identity except ``R_pp = R_qq = cos t``, ``R_pq = sin t``, ``R_qp = -sin t``.
The angle zeroes the pair's off-diagonal element:
``2t = atan(2 a_pq / (a_qq - a_pp))`` with ``|t| <= pi/4``. When
``a_qq = a_pp`` the sign rule gives ``t = (pi/4) sign(a_pq)``, and ``t = 0``
when ``a_pq = 0``. A sweep is ``N - 1`` steps of ``N/2`` disjoint pairs in the
round-robin order of the paper's Table 1. The dwell's sweep count is fixed, with
no early exit.

The model is held to ``scipy.linalg.eigh`` of ``m``: every eigenvalue field,
divided by 16, within ``2^-14`` of the largest eigenvalue. Six sweeps meet this
in both builds, and five in the small build (see the known issues). With fewer
sweeps every field is within ``2^-14`` of the largest eigenvalue of a float64
Jacobi solver of the same schedule at the dwell's sweep count.

Source count and subspace
~~~~~~~~~~~~~~~~~~~~~~~~~

Eigenvalues are sorted in descending order by comparison counts, ties going to
the lower original index. Let ``NN = N - 2 M_MAX`` (4 in both builds), ``S``
the sum of the ``NN`` smallest eigenvalue fields and
``S' = max(S, NN * NOISE_FLOOR)``. Then ``q`` is the number of eigenvalue
fields ``lambda`` with ``256 NN lambda > AUTO_THRESH * S'``. With
``COUNT_RULE = 1``, ``q_c`` is computed in the same way over the ``N - M_MAX``
smallest. Otherwise ``q_c = q``.

The noise mean is taken over ``N - 2 M_MAX`` eigenvalues because every
elliptically polarized emitter spans two real dimensions after the transform. A
mean over ``N - M_MAX`` would include signal eigenvalues when ``M_MAX``
elliptical emitters are present.

The largest eigenvalue field of a normalized covariance lies between 2^26 and
2^31. The reset ``NOISE_FLOOR`` of 2^16 field units lies far above the
eigensolver's rounding (about ``2^-22`` of the largest eigenvalue with the
sweep counts that meet the eigenvalue bound), so noise eigenvalues that round
to a few units never count as signal. With the reset ``AUTO_THRESH`` it limits
the automatic count to eigenvalues above 2^18 field units, which is about 39 dB
below full scale. Software that needs a wider range programs a smaller floor.

A dwell whose pointing angles give ``det G0 < 1/16`` (flag 9, for example the
reset value of every ``ALPHA``, which makes all dipoles parallel) cannot
separate the two polarization components, and its spectrum has no meaning. It
completes in fixed time as a no-source record, like a zero or dead dwell.

.. list-table::
   :header-rows: 1

   * - mode
     - limit of the source count
     - subspace dimension ``r``
   * - automatic (sources = 0)
     - ``min(q_c, M_MAX)``
     - ``min(q, 2 M_MAX)``
   * - fixed count ``Mf``
     - ``Mf``
     - ``q`` clamped to ``[Mf, 2 Mf]``
   * - zero, dead or det G low flag
     - 0
     - 0

With ``r <= K`` the spectrum uses the ``r`` signal eigenvectors (signal form).
With ``r > K`` it uses the ``N - r`` noise eigenvectors (noise form, flag 10).

The cosine and sine of each pointing angle ``alpha_n`` are rounded half up to
17 fraction bits and saturated to ``+-(2^17 - 1)``, which gives ``t_n``. Their
products ``cos^2``, ``cos sin`` and ``sin^2`` are the ``g`` terms of element
``n``, rounded half up to 21 fraction bits, and their sums over ``n`` form
``G0``.

Each column ``v`` is read from the eigensolver with 24 fraction bits, rounded
half up from the eigensolver's own words, and folded with the pointing terms
into four values per element: ``v_n cos alpha_n``, ``v_n sin alpha_n``,
``v_(K+n) cos alpha_n`` and ``v_(K+n) sin alpha_n``. The product ``p`` of an
entry and a pointing term is exact, with 41 fraction bits. It is scaled by the
guard to ``p - floor(2^-19 p)``, which is ``(1 - eps) p`` with ``eps = 2^-19``
to within one LSB of the product, and then rounded half up to 24 fraction bits.
The guard keeps ``G - H`` positive semidefinite (see "Spectrum").

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - fraction bits
   * - eigenvector entry as read
     - 26
     - 24
   * - pointing cosine and sine ``t_n``
     - 18
     - 17
   * - ``g`` terms
     - 22
     - 21
   * - folded column values ``X``
     - 25
     - 24

Spectrum
~~~~~~~~

The spectrum ratio ``det(D^T Pn D) / det(D^T D)`` does not change when ``D`` is
multiplied on the right by an invertible 2x2 matrix. We therefore drop the
paper's polarization factor (its equation 2) and use the ``N x 2`` matrix ``D``
with row ``n`` equal to ``c_n b_n^T`` and row ``K + n`` equal to
``s_n b_n^T``, where ``c_n = cos psi_n`` and ``s_n = sin psi_n`` (``n < K``).
This gives the paper's spectrum wherever the paper's form is defined, and has no
singularity at ``el = 0``. The model checks the equivalence.

Per grid point, with ``c_n`` and ``s_n`` rounded to 17 fraction bits and
saturated to ``+-(2^17 - 1)``, and ``X`` the folded columns:

* ``W = X^T D`` (``K x 2``), ``H = W^T W``;
* ``G = sum_n (c_n^2 + s_n^2) g_n`` from the same rounded values and the ``g``
  terms ``g_n`` as 2x2 matrices;
* ``num = det(G - H)`` in the signal form or ``det(H)`` in the noise form,
  clamped at 0;
* ``P = num / det G0``, with ``G0 = sum_n g_n`` formed once per dwell;
* the spectrum code of ``P`` (below).

The spectrum code is a 32-bit floating-point value that orders as an unsigned
integer. Bits ``[31:24]`` hold the exponent ``E`` and bits ``[23:0]`` the
fraction ``F``. Code 0 means ``P = 0`` exactly. Any other code has ``E >= 1``
and stands for ``P = 2^(E - 160) (1 + F 2^-24)``. The fraction is truncated
toward zero from the value that the pipeline computes. The exponent spans
``2^-159`` to ``2^96``. This covers every nonzero ``P`` of the signal form and
never saturates, but in the noise form ``P`` can fall just below ``2^-159``
(the unit note of the spectrum gives the derivation). A nonzero ``P`` whose
exponent ``E`` would be below 1 is given the smallest nonzero code,
``0x01000000``. A nonzero ``P`` thus never gets code 0, and a larger ``P``
never gets a smaller code. The accuracy bound below does not hold for such a
point. Comparisons of codes (the valley test, the lists,
``DEPTH_THRESH``) are unsigned integer comparisons.

The decoded code ``P_hw`` is held to a float64 evaluation ``P_ref`` with the
same folded columns and exact ``c_n`` and ``s_n`` (and the rounded ``g`` terms
of ``G``) by

``|P_hw - P_ref| <= 2^-16 P_ref + (1 + 2^-16) (T + F) / det G0``.

Write ``z = (c, s)`` and each entry of the determinant's matrix ``A`` (``G - H``
in the signal form, ``H`` in the noise form) as ``A_ij = z^T S_ij z``. With
``delta = 2^-17`` (one LSB of ``c_n`` and ``s_n``),
``d_ij = 2 delta |S_ij z|_1 + delta^2 sum|S_ij|``, the rounding term is
``T = |A_00| d_11 + |A_11| d_00 + 2 |A_01| d_01 + d_00 d_11 + d_01^2``. With
``t = |A_00| + |A_11| + |A_01| + d_00 + d_11 + d_01``, the arithmetic floor is
``F = 2^-32 t^2`` in the noise form and ``F = 2^-32 t^2 + 2^-33 t`` in the
signal form.

Guard
^^^^^

In the signal form a rounding that made ``G - H`` indefinite could drive
``num`` to zero far from any emitter, so the columns carry the guard ``eps``.
Exact orthonormal columns folded without rounding would give ``|W x| <= |D x|``
and ``x^T G x = |D x|^2`` for every 2-vector ``x``, since ``D`` is built from
the same ``t_n`` as ``X``. We bound three departures from this, with ``r <= K``
columns and ``y = D x``:

* The eigenvector read rounds every entry by up to ``2^-25``. This error is
  multiplied by ``t_n`` like the entry itself, so it acts on ``y``, and its
  matrix has a norm of at most ``nu = sqrt(N r) 2^-25``.
* The fold moves every folded value by up to ``delta = 2^-25 + 2^-41`` (half an
  LSB, and the floor of the scaled product). This error does not lie along
  ``t_n``, so it acts on ``x``. With ``c_n`` and ``s_n`` within one LSB of
  the cosine and sine, ``c_n^2 + s_n^2`` lies within ``2^-15`` of 1, so a term
  of ``W x`` moves by at most ``delta |z|_1 |x|_1 <= 2 K delta sqrt(1 + 2^-15) |x|``,
  and the ``r`` terms together by at most ``beta |x|`` with
  ``beta = 2 K delta sqrt(r (1 + 2^-15))``.
* Every ``g`` term is off its exact product by up to ``2^-22``, and a 2x2
  error with entries that small has no eigenvalue below ``-2^-21``. This
  gives ``x^T G x >= |y|^2 - gamma |x|^2`` with
  ``gamma = (1 + 2^-15) K 2^-21``.

Then ``|W x| <= (1 - eps + nu) |y| + beta |x|``, and with ``mu`` the smallest
eigenvalue of ``D^T D``, at least ``(1 - 2^-15) (lambda_min(G0) - gamma)``, so
that ``|x|^2 <= |y|^2 / mu``, ``G - H`` is positive semidefinite whenever

``1 - (1 - eps + nu)^2 >= 2 (1 + nu) beta / sqrt(mu) + (beta^2 + gamma) / mu``.

For pointing angles spread evenly over 180 degrees, ``G0`` is close to
``(K/2) I``, and with ``r = K`` the smallest ``eps`` that meets this is
``2^-19.36`` in the large build and ``2^-19.78`` in the small build. The guard
``2^-19`` meets it down to ``lambda_min(G0) = 2.60`` (large) and ``1.12``
(small).

The bound so far takes the eigensolver's own columns as orthonormal. A
departure ``||V||_2 - 1`` of the columns as read adds to ``nu`` one for one,
and at ``(K/2) I`` the guard leaves room for ``2^-21.2`` in the large build and
``2^-20.3`` in the small build. The Jacobi unit's testbench measures the
largest absolute row sum of ``V^T V - I`` over its 200 random covariances at
the read port, which bounds the 2-norm of ``V^T V - I``. It is ``2^-20.75`` at
six sweeps in the large build and ``2^-21.33`` at five in the small build
(tests ``jacobi_large_6`` and ``jacobi_small_5`` of ``make test``), so
``||V||_2 - 1`` is at most ``2^-21.75`` and ``2^-22.33``. This includes the
read's own rounding, which ``nu`` already counts. With these departures in
``nu`` the bound becomes ``2^-19.11`` (large) and ``2^-19.55`` (small), and
the guard ``2^-19`` holds down to ``lambda_min(G0) = 3.42`` (large) and
``1.29`` (small). Pointing angles with a smaller ``lambda_min(G0)`` are not
covered, and their signal-form spectrum can then read 0 at a deep valley.

The guard puts a floor under the signal form. At a source whose real
dimensions are all in the subspace, ``G - H`` is about ``o G0`` with
``o = 2 eps - eps^2``, so ``P`` is at least about ``o^2 = 2^-36``
(``1.5 10^-11``). Where the float64 valley of such an emitter lies below
that, the floor, not the emitter, decides where the minimum falls along a long
valley.

The floor study of the reference model (``dv/model/floor_study.py``, see the
reference model note, "Floor study") compares the fixed-point model with the
float64 model for 132 emitters at each SNR and dwell length over both builds,
at elevations from 2 to 60 degrees. Each entry gives the emitters within one
fine step and the largest error in fine steps. The middle column is an earlier
design with the eigenvector read at 22 fraction bits, a 23-bit fold, ``g``
terms at 19 fraction bits and the guard ``2^-17``, as measured. It left five emitters at 10 degrees
elevation or below more than one fine step off. The last column is the
present design.

.. list-table::
   :header-rows: 1

   * - SNR, snapshots
     - 18-bit fold, guard ``2^-13``
     - 23-bit fold, guard ``2^-17``
     - this fold, guard ``2^-19``
   * - 25 dB, 1,024
     - 123, 3
     - 132, 1
     - 132, 0
   * - 25 dB, 8,192
     - 126, 2
     - 132, 1
     - 132, 1
   * - 35 dB, 1,024
     - 121, 10
     - 132, 1
     - 132, 1
   * - 35 dB, 8,192
     - 123, 7
     - 129, 6
     - 132, 1
   * - 45 dB, 1,024
     - 125, 14
     - 130, 10
     - 132, 1
   * - 45 dB, 8,192
     - 131, 2
     - 132, 1
     - 132, 1

Subspace bound
~~~~~~~~~~~~~~

The spectrum bound holds for the model's own folded columns. The block's
columns come from its own fixed-point eigensolver, which rounds differently
and, at the sweep counts that meet the eigenvalue bound, has not always
converged the eigenvectors. Spectrum codes (see "Search") and the pencil of
"Polarization state" are therefore held to reference subspaces with the
following allowance, which is one rule for both.

* A reference is the model's subspace of dimension ``r``, folded as above,
  either from ``scipy.linalg.eigh`` of ``m`` or from a float64 Jacobi solver
  of the block's schedule at the dwell's sweep count. At six sweeps or more a
  value passes when it lies within its bound of either reference. Below six
  sweeps the Jacobi solver's subspace is the only reference.
* Let ``b`` be the eigenvalue bound (``2^-14`` of the largest eigenvalue
  field, plus one LSB of the field) and ``w = lambda_r - lambda_(r+1)`` the
  gap at ``r`` between a reference's sorted eigenvalue fields, the smaller of
  the two references' gaps where both apply. The eigensolver's backward error
  is held to ``b`` as well, so by the sin-theta theorem of Davis and Kahan the
  block's subspace lies within an angle ``theta`` of a reference's with
  ``sin theta <= omega = b / (w - b)``.
* Every folded value may also differ by up to ``2^-22``, for the eigenvector
  read and the columns' departure from orthonormal. Every term ``W_jk`` of
  ``W`` is then off by up to ``x = 2^-22 |z|_1``, which adds
  ``sum_j (x (|W_ji| + |W_jk|) + x^2)`` to ``d_ik``.
* The turn is bounded in the frame of the eigenvectors ``e_0`` and ``e_1`` of
  ``A``, in which ``A`` is diagonal. ``A = D^T Pn D`` in both forms, so with
  ``n_k = |Pn D e_k| = sqrt(e_k^T A e_k)`` and
  ``p_k = sqrt(e_k^T G0 e_k - n_k^2)`` the entry ``kl`` of ``A`` in that frame
  moves by at most ``u_kl = omega^2 (p_k p_l + n_k n_l) + omega (p_k n_l + n_k p_l)``.
  At a valley ``n_k`` is small in one direction, so the change there is of
  second order in ``omega``. The ``d_ij`` are moved into the same frame through
  the absolute values of the rotation, ``u_kl`` is added to them, and ``T`` is
  formed there, because ``det A`` does not depend on the frame. ``t`` also
  gains ``u_00 + u_11 + u_01``.
* Where ``w`` is below ``2^-8`` of the largest eigenvalue the subspace is not
  held. This includes every case in which eigenvalues on both sides of ``r``
  lie within twice the bound, where any subspace spanned within that cluster is
  as good as the reference. There the spectrum codes, the positions that rest
  on them, ``mu1``, ``mu2`` and the tilt are not held. At ``w = 2^-8`` of the
  largest eigenvalue ``omega`` is about ``2^-6``.

The Jacobi unit's testbench checks the allowance for every ``r`` whose gap is
held, on its 200 random covariances per build (``make test``, tests
``jacobi_large_6`` and ``jacobi_small_5``). Against the nearer reference the
largest backward error it implies is ``2^-15.6`` of the largest eigenvalue
at six sweeps in the large build and ``2^-17.6`` at five in the small one,
both from covariances with clustered eigenvalues. Against
``scipy.linalg.eigh`` alone the large build misses the bound at six sweeps,
because six sweeps do not converge the eigenvectors of a cluster (see the
Jacobi unit note).

Search
~~~~~~

A grid profile gives a coarse grid of ``AZ_COUNT x EL_COUNT`` points. The grid
is a full circle when ``AZ_STEP * AZ_COUNT = 36000``. The coarse pass runs
azimuth-major with elevation fast.

A point is a valley when its pair (code, key) is strictly smaller than that of
each of its up to eight neighbours, with ``key = az_index * EL_COUNT +
el_index``. A full-circle grid wraps in azimuth. Elevation edges, and the
azimuth edges of a grid that is not a full circle, are one-sided. The lowest
``M_MAX`` coarse valleys by (code, key) are kept.

When ``MID_SIZE > 0``, a middle pass runs a ``MID_SIZE x MID_SIZE`` window at
``MID_STEP`` around each of the ``M_MAX`` coarse entries, and the lowest point
of each window by (code, az, el) becomes the centre of that entry's fine window.
Otherwise the fine window is centred on the coarse valley. The middle pass
catches emitters whose valley is skewed so far that a fine window centred on
the coarse valley would not contain it (low elevation, linear polarization at
45 degrees to the bearing).

The fine pass runs ``M_MAX`` windows of ``FINE_SIZE x FINE_SIZE`` points
at ``FINE_STEP``, one per list entry, whether or not the entry holds a valley,
so the duration never depends on the data. A window of size ``S`` and step
``s`` around a centre at elevation ``c`` has its lowest row at
``max(EL_START, min(c - (S - 1)/2 s, EL_START + (EL_COUNT - 1) EL_STEP - (S - 1) s))``,
so it is shifted to stay inside the elevation range. It wraps in azimuth modulo
36000. Within a window the
valley rule applies, and a point on a window edge is never a valley unless that
edge is the elevation range's own edge. The first and last column of a
window, and its lowest and highest row unless that row is the elevation
range's own edge, are its inner edges.

Re-centre pass
^^^^^^^^^^^^^^

Near the array plane the valley of an emitter is long in elevation and
skewed, so the fine window of a coarse valley can end short of the emitter.
Its lowest point then lies on an inner edge and the window gives no valley
there. When ``RECENTRE_ALONG > 0`` a re-centre pass follows the fine pass,
with exactly ``M_MAX`` windows on the fine lattice at ``FINE_STEP``, so that
the search follows the valley out of the window.

Fine window ``i`` triggers its re-centre window when all of the following
hold. Let ``E`` be the lowest point of the window's inner edges by
(code, az, el).

* The window belongs to a real entry: a coarse list entry that holds a valley
  in a search, ``i < C`` in a track dwell.
* The code of ``E`` is strictly below the code of every point of the window
  that is not on an inner edge. ``E`` is then the window's lowest point.
* ``E`` is not at elevation 9000. The zenith row is a plateau whose lowest
  key lies on an edge.

A triggered window is placed beyond the edge that holds ``E``, with ``E`` one
row or column inside it. It is ``RECENTRE_ALONG`` points long away from the
fine window and ``RECENTRE_ACROSS`` points wide, centred across on ``E``.
When ``E`` lies on two inner edges (a corner), the elevation edge decides. A
corner whose row is the elevation range's own edge lies on one inner edge,
its column. ``E`` is chosen with the azimuth as issued, wrapped modulo 36000,
so in a window across the seam azimuth 10 ranks below azimuth 35990. With
``A = RECENTRE_ALONG``, ``W = RECENTRE_ACROSS`` and ``s = FINE_STEP``:

.. list-table::
   :header-rows: 1

   * - edge of ``E``
     - columns
     - first column
     - rows
     - lowest row before the shift
   * - lowest row
     - ``W``
     - ``az_E - (W - 1)/2 s``
     - ``A``
     - ``el_E - (A - 2) s``
   * - highest row
     - ``W``
     - ``az_E - (W - 1)/2 s``
     - ``A``
     - ``el_E - s``
   * - first column
     - ``A``
     - ``az_E - (A - 2) s``
     - ``W``
     - ``el_E - (W - 1)/2 s``
   * - last column
     - ``A``
     - ``az_E - s``
     - ``W``
     - ``el_E - (W - 1)/2 s``

Columns wrap modulo 36000. The lowest row is shifted into the elevation range
by the rule of the fine pass for a window of that many rows, so a window near
a range edge may hold ``E`` further inside. The pass issues the ``M_MAX``
windows in entry order, each column by column from its first column with
elevation fast, as the fine pass does. The valley rule within a re-centre
window is that of a fine window, inner edges and the zenith rule included,
with the window's own columns and rows as the key. Both sizes are odd, and
the zenith rule takes the middle one of the window's columns. Windows that are not
triggered are placed as for an ``E`` on the lowest row at the first point
of fine window ``i`` (its first column and lowest row), and their valleys are
discarded, so the pass always takes the same time. Only the valleys of
triggered windows join the candidate pool. A re-centre window that gives no
valley adds nothing.

The reset sizes (see "Builds") are the smallest that hold the largest offset
of the emitter from its fine window that the reference model measured at the
conditions below, within the latency target of the large build.

We measured single emitters of the reference paper's polarization at 113
random azimuths below 6 degrees elevation, at 30 dB and 2,048 snapshots, on
the small build's paper grid and in the large build's target configuration.
An emitter counts as lost when the reported source is more than 3 degrees
from it. Without the pass 49 of 113 are lost in each build, and none at the
reset sizes. In the 100 dwells of the paper-accuracy test the float64 model
reports a sidelobe in place of the emitter in 12 dwells without the pass and
in none with it, and the fixed-point model stays within one fine step of the
float64 model in all 100. The emitter's valley lay up to 30 fine steps beyond
the edge of its fine window in the small build and up to 60 in the large
build, in both cases from a lowest row near 6 degrees down to the horizon, and
at most 1 and 2 fine steps across. This gives 33 x 5 and 63 x 7. The latency
target of the large build's target configuration is 36,000 clocks with the
coupling correction's 13 clocks in the front end, and this leaves
``RECENTRE_ALONG x RECENTRE_ACROSS <= 1,006``. At the reset sizes the pass adds
``T_R = 2,727`` clocks, and ``T = 32,610``.

Merge
^^^^^

The fine valleys of the windows of real entries, and the valleys of the
triggered re-centre windows, are merged in two steps, so two emitters inside
one coarse cell can both be reported and one emitter is reported once:

* A candidate pool keeps the lowest ``4 M_MAX`` of these valleys by
  (code, az, el), with duplicate coordinates removed.
* The pool is read in that order. A candidate is accepted unless an accepted
  valley lies within the separation, and at most ``M_MAX`` are accepted. With
  ``sep = MERGE_SEP * FINE_STEP``, two valleys are within the separation when
  ``d_az < sep`` and ``|el_1 - el_2| < sep``, where
  ``d_az = min(|az_1 - az_2|, 36000 - |az_1 - az_2|)``. Two valleys that both
  lie at elevation 9000 are always within the separation, whatever
  ``MERGE_SEP``, because they are one direction.

``MERGE_SEP = 0`` accepts every distinct pool entry up to ``M_MAX``, except
a second zenith valley. Two emitters closer than the separation in both azimuth
and elevation are reported as one. The separation is measured in azimuth and
elevation angle, not on the sphere, so near the zenith a fixed azimuth
separation spans a smaller true angle. The merge takes the same number of
clocks whatever the data. The accepted valleys, in ascending (code, az, el),
are the merged list below.

The reset value of 24 fine steps is chosen so that one emitter is reported
once. Noise can split the valley of one emitter into several fine valleys.
They lie within two fine steps of each other in azimuth, but the valley of a
circular array is long in elevation, and below about 8 degrees elevation they
can be up to 17 fine steps apart in the small build at the 0.2-degree step of
the reference paper's scenario and 22 steps apart in the large build at a
0.1-degree step.

At the paper's conditions (small build, 20 dB, 100 snapshots) the array, not
the merge, limits the resolution. Two emitters of equal power with the
paper's polarization, at one elevation between 10 and 30 degrees, are both
reported in at least 98 of 100 trials at 25 to 40 degrees apart in azimuth,
with the reset value as with ``MERGE_SEP = 0``. At a higher SNR or with more
snapshots the array can resolve emitters closer than 24 fine steps, and
software that needs this programs a smaller value.

Every azimuth at elevation 9000 (zenith) is the same direction, so the zenith
row of a grid is a plateau. The coarse rule leaves one valley on it, the point
with the lowest key. In a fine window a point at elevation 9000 is compared
only with its three neighbours in the row below, and only a point in the
window's centre column can be a valley there. A zenith emitter therefore gives
exactly one fine valley, reported at elevation 9000 and the azimuth of its
window's centre column.

In automatic mode ``M`` is the number of merged valleys whose code is below
``DEPTH_THRESH``, at most the limit of the source count. With a fixed count,
``M`` is the smaller of the limit and the number of merged valleys. A single
circularly polarized emitter gives ``q = 2`` but only one valley below the depth
threshold, so it is reported once.

The model is held to: azimuth and elevation of each reported source within one
fine step of the float64 model's estimate, the source count equal, and the
spectrum codes within the spectrum bound.

The block is held to the model within the model's bounds: the eigenvalue bound
for ``q`` and ``q_c``, and for codes the spectrum bound with the allowance of
"Subspace bound". A count is open when moving every eigenvalue field by the
bound changes ``q`` or ``q_c``. Each such count gives a subspace of its own,
with its own code range at every point. Rather than list the outcomes that
these ranges allow, we test conditions on the block's own record, whose cost
grows with the grid points and the sources. The record passes when the
following hold for one subspace whose dimension equals its ``r``.

* Every reported source lies on a point of a window that the plan can place,
  its code lies in that point's own range, and it can be a valley of that
  window. It is not on an inner edge, it keeps the zenith rule, and its code
  is not above the high end of any neighbour's range in that window (on an
  equal code its key must be the lower).
* The sources are in ascending (code, az, el), and no two of them are within
  the separation.
* In automatic mode every reported code is below ``DEPTH_THRESH`` and ``M`` is
  at most the limit of the source count. With a fixed count ``M`` is at most
  the limit, and a smaller ``M`` is held by the next condition.
* Every valley that certainly exists in a window that certainly runs is
  reported, unless a reported source whose code can be lower is within the
  separation of it, or ``M`` is the limit and every reported code can be lower,
  or in automatic mode its code can be at or above ``DEPTH_THRESH``, or
  ``4 M_MAX`` valleys that certainly exist are certainly lower.
* A zero, dead or det G low record has ``M = 0`` and ``r = 0``, and a track
  dwell with ``C = 0`` has ``M = 0``.
* Every reported source meets the bounds of "Polarization state" at its own
  point, with the references and the allowance of "Subspace bound", and the
  fields of the sources beyond ``M`` are zero.

The plan can place a fine window on any coarse point that can be a valley and
that fewer than ``M_MAX`` certain coarse valleys lie certainly below, or with
the middle pass on any point of its middle window whose low end is at or
below the lowest high end of that window. It can place a re-centre window on
every ``E`` that the ranges allow for such a fine window: where the code range
of the minimum over the inner edges overlaps that of the minimum over the
other points, ``E`` may be any inner-edge point whose low end is below both
the edge minimum's high end and the other points' lowest high end. A track
dwell places its windows on the seeds ``i < C``. A point can be a valley when
its low end is at or below the high end of every neighbour.

A valley certainly exists in a connected set of points that lies off the
window's inner edges and below a zenith row when the low end of every point
around the set is above the lowest high end within it, because the lowest
point of the set is then below all its neighbours. Its code lies between the
lowest low end and the lowest high end of the set. A coarse valley certainly
exists in the same way, and it is certainly a list entry when the possible
coarse valleys outside its set whose low end is at or below that high end hold
fewer than ``M_MAX`` valleys. Two valleys never touch, so a block of 2 x 2
points holds one at most. A window certainly runs when it is the fine window
of a seed ``i < C``, or the fine window of such an entry, where the set of
fine points must lie off the inner edges of every window that any point of
the entry's set (or of its middle windows) places. A re-centre window
certainly runs when its fine window is the only one that its entry can place
and the ranges leave its trigger and ``E`` no choice.

Below six sweeps the Jacobi solver's subspaces alone give the code ranges, the
positions are held to them, and the codes themselves are not held (a reported
source is taken at the low end of its point's range wherever a condition
compares its code). Below the fewest sweeps at which that solver meets the
eigenvalue bound, only the elevation mark and the polarization rules that
need no reference are held.

Where "Subspace bound" does not hold the subspace, no code range applies, and
only the conditions that need none are held: the count and its limit, the
depth threshold in automatic mode, the order and the separation of the
sources, the zero fields beyond ``M``, the elevation mark, and the marks that
the ``mu`` codes force.

The conditions are necessary, not sufficient, and each is tested on its own.
The wrong records that they can pass are listed in the reference model's note
(section "Acceptance").

Polarization state
~~~~~~~~~~~~~~~~~~

After the merge the block issues the ``M_MAX`` entries of the merged list once
more, in list order, as single points (the polarization pass). Every entry is
issued whatever ``M`` is, so the pass has a fixed length. A point gives the
same spectrum code as its merged valley, because the subspace and the point are
the same. At each point the block solves the 2x2 pencil ``(Q, G0)``, where
``Q`` is the spectrum's ``A`` at the point (``G - H`` in the signal form, ``H``
in the noise form) and ``G0`` is the dwell's Gram matrix from the ``g`` terms.
For a linearly polarized emitter ``Q g = 0`` at its direction, with ``g`` the
emitter's field in the array plane, so the pencil's null vector gives the
polarization.

The polarization frame of a direction ``(az, el)`` has the unit vectors

* ``u_H = (-sin az, cos az, 0)`` (horizontal);
* ``u_V = (sin el cos az, sin el sin az, -cos el)`` (vertical),

with ``x`` towards azimuth 0 and ``z`` towards the zenith. ``u_H x u_V`` is the
direction of propagation. A field ``E_H u_H + E_V u_V`` reaches the array plane
as ``Xi (E_H, E_V)`` with

``Xi = [[-sin az, sin el cos az], [cos az, sin el sin az]]``,

which is the polarization factor of the reference paper's equation 2 with the
elevation measured from the array plane. The tilt ``tau`` is the angle of the
field line from ``u_H`` towards ``u_V``, modulo 180 degrees. Seen from the
array looking at the emitter, ``u_H`` points left and ``u_V`` down, so ``tau``
counts counterclockwise from the horizontal and 45 degrees rises to the right.
At the zenith the frame is that of the reported azimuth,
``u_H = (-sin az, cos az, 0)`` and ``u_V = (cos az, sin az, 0)``.

Estimate
^^^^^^^^

Let ``lambda1 <= lambda2`` be the eigenvalues of ``G0^-1 Q`` and ``x`` an
eigenvector of ``lambda1``. The block reports

* ``mu1 = lambda1 - o`` and ``mu2 = lambda2 - o``, where ``o = 2 eps - eps^2``
  (``eps = 2^-19``, the guard) in the signal form and ``o = 0`` in the noise form. The
  column scale ``1 - eps`` adds ``o G0`` to ``Q`` in the signal form, and the
  offset removes it from both eigenvalues.
* ``p = (sin el (-sin az x0 + cos az x1), cos az x0 + sin az x1)``, which is
  ``Xi^-1 x`` times ``sin el``, and ``tau = atan2(p_V, p_H)`` reduced to
  ``[0, 180)`` degrees and rounded to the nearest 0.01 degree (18000 reads as
  0).

``az`` and ``el`` are the reported source's own angles. In the signal form
``mu1`` is near 0 and ``mu2`` near 1 for a source whose one real dimension is
in the subspace, and both are near 0 when both dimensions are.

For a linear emitter with the reference paper's polarization vector
``(cos gamma, sin gamma e^(j eta))`` in the ``(u_H, u_V)`` frame (its equation
9), ``eta`` is 0 or 180 degrees and

* ``tau = gamma`` when ``eta = 0``, and ``tau = 180 - gamma`` when ``eta = 180``
  (``0 <= gamma <= 90``);
* conversely ``gamma = min(tau, 180 - tau)``, with ``eta = 0`` for
  ``tau < 90`` and ``eta = 180`` for ``tau > 90``.

Elliptical emitters
^^^^^^^^^^^^^^^^^^^

The real-valued transform keeps the real part of ``h s(t)``, which spans
``Re h`` and ``Im h``. An emitter with ``(gamma, eta)`` and one with
``(gamma, -eta)`` therefore give the same covariance, and the handedness of an
elliptical emitter cannot be recovered.

When only the stronger real dimension of an elliptical emitter is in the
subspace, the null vector follows the component that dominates as the array
sees it, which is not the major axis. The dipoles see the vertical field
scaled by ``sin el``, so at low elevation that component leans towards the
horizontal. With ``C = Re h Re h^T + Im h Im h^T``, ``S = diag(1, sin el)`` and
pointing angles that give ``G0`` proportional to the identity, the noise-free
tilt is the angle of ``S^-1 f``, where ``f`` is the eigenvector of the larger
eigenvalue of ``S C S``. For example ``(gamma, eta) = (45, 45)`` at elevation
10 degrees reads 35.7 degrees against a major axis of 45, and ``(60, 60)``
reads 42.8 against 69.6. The tilt is the major axis only for a linear emitter
or at the zenith.

When both real dimensions are in the subspace, ``Q`` is close to zero at the
source and ``mu1`` and ``mu2`` are residuals of the subspace estimate, larger
along the weaker dimension. The null vector then still follows the major axis,
with more noise. At high SNR and long dwells the spread ``mu2 - mu1`` falls to
the rounding of the folded columns and the ``g`` terms, and the source is
marked (below).

Marks
^^^^^

A source ``j < M`` gets each mark whose rule holds, independently of the
others:

* ratio mark: ``mu1 > POL_RATIO 2^-16 mu2``, compared by multiplication. The
  emitter is then far from linear.
* spread mark: ``mu2 - mu1 < F_pol``, with
  ``F_pol = 2^-20 K (g00 + g11) / det G0`` from the ``g`` terms of ``G0``.
  Below it the tilt is rounding noise. Pointing angles spread evenly over 180
  degrees give ``G0`` close to ``(K/2) I`` and ``F_pol`` close to ``2^-18`` in
  both builds.
* elevation mark: the source's elevation is below ``POL_EL_MIN``, or is 0,
  where ``Xi`` is singular and the vertical field cannot be seen.

A marked source has ``tau = 0``. The rules use the block's own ``mu1`` and
``mu2`` before coding.

The floor ``F_pol`` covers the two roundings that give a spread at a source
whose real dimensions are all in the subspace, where ``Q`` is close to
``o G0`` and the offset removes ``o``:

* The ``g`` terms are off their exact products by up to ``2^-22``, so ``G0``
  differs from the Gram matrix of the ``t_n`` that the fold uses by a fixed
  2x2 matrix with entries of at most ``K 2^-22``. Its whitened spread is at
  most ``2 sqrt(2) K 2^-22 / lambda_min(G0)``, which is below
  ``2^-20.5 K tr(G0^-1)`` because ``tr(G0^-1) >= 1 / lambda_min(G0)``.
* The fold rounds every column value to 24 fraction bits, and the eigenvector
  read every entry to the same 24. These errors are independent and uniform
  within half an LSB (``2^-25``), so the vector ``(q'00 - q'11, 2 q'01)`` of
  the whitened pencil ``q' = G0^-1/2 Q G0^-1/2``, whose length is the spread,
  moves by about ``sigma = 2^-24 sqrt(2 K tr(G0^-1) / 3)`` in each of its two
  components. For ``G0 = (K/2) I`` that is about ``2^-23.3``.

The first takes at most ``2^-0.5`` of ``F_pol = 2^-20 K tr(G0^-1)``, and the
remaining ``0.29 F_pol`` (``2^-19.8`` for ``G0 = (K/2) I``) is about 11 times
``sigma``, so a spread made of rounding alone stays below the floor. The
noise form has smaller errors at a source and uses the same floor.

Eigenvalue codes
^^^^^^^^^^^^^^^^

``mu1`` and ``mu2`` are reported as 16-bit codes that order as unsigned
integers. Bits ``[15:10]`` hold the exponent ``E`` and bits ``[9:0]`` the
fraction ``F``. Code 0 means a value below ``2^-62``, including every value at
or below 0. Any other code stands for ``2^(E - 63) (1 + F 2^-10)``, with the
fraction truncated toward zero, and values of 2 or more read as 0xFFFF.

Accuracy
^^^^^^^^

The block is held to a float64 evaluation of the rules above at the block's
reported point, with the folded columns of a reference of "Subspace bound",
exact ``c_n`` and ``s_n`` (so that ``G = G0`` in the signal form) and ``G0``
from the ``g`` terms, which gives ``mu1_ref``, ``mu2_ref``, the spread
``s_ref = mu2_ref - mu1_ref`` and ``tau_ref``. With ``d_ij`` and ``t`` the
terms of the spectrum bound at the point, with every folded value off by up to
``2^-22`` as for the codes, and ``u_kl`` the turn of "Subspace bound" in the
frame of ``A``, let

* ``E_ij = d_ij + 2^-20 t``;
* ``e = (sqrt(E00^2 + E11^2 + 2 E01^2) + sqrt(u00^2 + u11^2 + 2 u01^2)) / lambda_min(G0) + 2^-60``;
* ``kappa = sqrt(lambda_max(G0) / lambda_min(G0)) / sin el``.

Then:

* ``mu1`` and ``mu2`` before coding are within ``e`` of ``mu1_ref`` and
  ``mu2_ref``, and the spread within ``2 e`` of ``s_ref``. A decoded code
  ``D`` of a value whose reference is ``mu_ref`` lies in
  ``[max(0, mu_ref - e) (1 - 2^-10) - 2^-62, max(0, mu_ref + e)]``.
* The tilt of a source that the block reports as determined is within
  ``min(90, (90/pi) kappa asin(min(1, 2 e / s_ref))) + 0.02`` degrees of
  ``tau_ref``, measured the short way round modulo 180 degrees.

The ratio mark is open when some ``mu1`` and ``mu2`` within ``e`` of their
references satisfy its rule and others do not, and the spread mark is open
when ``|s_ref - F_pol| <= 2 e``. The model accepts either value of an open
mark. The elevation mark is exact. Where the model's count is open, each count
gives its own pencil. A source passes with either reference of "Subspace
bound", and where that section does not hold the subspace, ``mu1``, ``mu2``,
the tilt and the ratio and spread marks are held only to each other, as the
codes force the marks.

Latency
-------

The latency from the beat of a dwell's last snapshot on ``s_axis`` to
``res_strobe_o`` of its result depends only on the build, the dwell's sweep
count ``S`` and its grid profile:

``T = T_front + T_A + T_B + 1``

.. list-table::
   :header-rows: 1

   * - term
     - span
     - clocks
   * - ``T_front``
     - last beat to the covariance handoff (ingest 4, calibration 7, coupling
       13, dwell 1, transform 2, covariance ``11 + ceil(log2 N)``)
     - 42 in both builds
   * - ``T_A``
     - handoff to the start of stage B (Jacobi, then ranking)
     - ``N(N+1)/2 + S (N-1)(N+98) + 1 + 72K + 78``
   * - ``T_B``
     - start of stage B to the completed result
     - see below
   * - 1
     - completion to ``res_strobe_o``
     - 1

With ``PL = 56 + 4 (SPEC_II - 1) + ceil(log2 N) + ceil(log2 K)`` (63 in the large
build, 67 in the small), ``f = 1`` for a full-circle grid, ``m = 1`` when the
middle pass runs and ``c = 1`` when the re-centre pass runs
(``RECENTRE_ALONG > 0``), and with the re-centre term
``T_R = PL + M_MAX + 12 + SPEC_II M_MAX RECENTRE_ALONG RECENTRE_ACROSS``,

``T_B = 2 PL + 5 M_MAX + 33 + SPEC_II ((AZ_COUNT + 2f) EL_COUNT + M_MAX FINE_SIZE^2)
+ (1 - f) EL_COUNT + m (PL + M_MAX + 10 + SPEC_II M_MAX MID_SIZE^2) + c T_R + T_P``.

``T_P`` is the polarization pass (see "Polarization state"). Its ``M_MAX``
points follow the merge one every ``SPEC_II`` clocks, and each point's
polarization state is complete ``PP = PL + 72 - 2 SPEC_II`` clocks after the
point is issued (135 in the small build, 133 in the large). Hence

``T_P = SPEC_II (M_MAX - 1) + PP + 4``

which is 143 clocks in the small build and 142 in the large.

A track dwell runs no coarse and no middle pass and has no pipeline fill ahead
of its fine windows, so for a track dwell

``T_B = PL + 5 M_MAX + 26 + SPEC_II M_MAX FINE_SIZE^2 + c T_R + T_P``.

In the large build's target configuration (six sweeps, azimuth 0 to 358 degrees
and elevation 0 to 90 degrees at 2 degrees, six 41x41 fine windows, no middle
pass, the re-centre pass at its reset size of 63 x 7) this gives
``T_front = 42``, ``T_A = 11,051``, ``T_R = 2,727`` and ``T_B = 21,516``, so
``T = 32,610`` clocks. A track dwell of the same configuration has
``T_B = 13,074`` and ``T = 24,168``. With the re-centre pass off the same
configuration gives ``T = 29,883``, and a track dwell ``T = 21,441``. ``LATENCY`` reads ``T`` for the most recent result. No
stage ever waits: a handoff that finds the next stage busy ends the dwell with
an overrun record. Late, overrun and profile records are not at a fixed
latency from their dwell's beats. Their commit clocks are given under "Error
record clocks" below.

A dwell's handoff comes ``T_front`` clocks after its last beat and its stage B
start ``T_A`` clocks after its handoff, each with the dwell's own terms. Which
stage is busy then follows from these clocks alone:

* Stage A takes a handoff that comes at least ``T_A - D_A`` clocks after the
  handoff of the last dwell it took, with that dwell's ``T_A`` and
  ``D_A = max(8, 75 - 3K) - 2`` (58 in the small build, 49 in the large). The
  Jacobi unit is free once ranking has read its results, ``D_A`` clocks
  before the end of ``T_A``.
* Stage B takes a dwell whose stage B start comes at least ``T_B + 2`` clocks
  after the stage B start of the last dwell it took, with that dwell's
  ``T_B``.

A handoff one clock earlier than either bound ends the dwell with an overrun
record.

A track dwell that follows a search dwell is bounded by the search dwell's
longer ``T_B``. In the target configuration its stage B start must come at
least 21,518 clocks after that of the search dwell, and with the same sweep
count so must its last beat after the search dwell's last beat. A track dwell
of 4,096 snapshots at decimation 1 therefore needs its first beat at least
5,138 clocks after the search dwell's last beat, and one that follows with no
gap needs at least 5,380 snapshots. Track dwells that follow track dwells are
bounded by stage A (``T_A - D_A = 11,002`` clocks) and stage B (13,076
clocks), so track dwells of 4,096 snapshots (16,384 clocks) run back to back. A dwell that stage A refuses never reaches stage B, and the next dwell
is measured against the last dwell each stage took.

Error record clocks
~~~~~~~~~~~~~~~~~~~

The record buffer writes one beat a clock. A result never waits: it is written
in the ``B`` clocks from its strobe. A late, overrun or profile record is
written one beat in each free clock, and the free clocks are all clocks except
the clock before a result's strobe and the ``B`` clocks in which that result is
written. The record starts in the first free clock at or after both the clock
in which it is ready and the clock after the last beat of the late, overrun or
profile record before it. Its strobe comes in the clock after its last beat is
written, or in the clock after the strobe of the slot before it, whichever is
later. When several such records are ready at the clock in which one can
start, the order in which they are written is free, and their strobes still
come in sequence order.

.. list-table::
   :header-rows: 1

   * - record
     - ready in the clock
     - strobe with nothing else being written
   * - late
     - two clocks after the removal of the late descriptors
     - ``B + 2`` clocks after the removal
   * - profile
     - two clocks after the clock in which its dwell would have started
     - ``B + 2`` clocks after that clock
   * - overrun at stage A
     - one clock before the refused handoff
     - ``B - 1`` clocks after the refused handoff
   * - overrun at stage B
     - one clock after the refused stage B start
     - ``B + 1`` clocks after the refused stage B start

A dwell refused at stage A always has the dwell ahead of it still open, so its
strobe comes in the clock after that dwell's strobe. A dwell refused at stage B
one clock before the stage B bound meets the result ahead of it on the record
path. That result's strobe comes at ``R``, so the overrun strobe comes at
``max(S + B + 1, R + 2B)``, with ``S`` the refused stage B start.

Events that meet
----------------

.. list-table::
   :header-rows: 1

   * - events in one clock
     - outcome
   * - ``pps_i`` and an accepted beat
     - the beat carries the pending time, the counter becomes pending + 1
   * - ``pps_i`` and a write of ``PPS_TIME``
     - the load uses the value before the write
   * - ``pps_i`` and a write of ``PPS_ARM``
     - the pulse acts on the armed state before the write
   * - a push and a removal from a full queue
     - the push is refused: the queue is full as seen before that clock's removals
   * - a push and the last free slot retiring
     - the push sees the slot count before the retire
   * - hardware set and W1C of one ``ERROR`` or ``IRQ_STATUS`` bit
     - the bit stays set
   * - a write of ``RING_TAIL`` and a retire
     - both act; the issue check uses the new tail from the next clock
   * - a write of ``RING_TAIL`` and an export check
     - the export check sees the tail held two clocks before the take
   * - a ``TIME_LO`` read and a counter step
     - both halves come from the value before the step
   * - a write and a read of one register
     - the read returns the value before the write
   * - a counter read and its increment
     - the read returns the value before the increment
   * - ``CFG_COMMIT`` and a dwell start
     - the dwell uses the set that was pending before the write and claims that coupling set; the new set waits for the next start
   * - a ``CFG_COMMIT`` cancel and a dwell start
     - the start claims the armed set; the cancel finds nothing armed
   * - ``CFG_COMMIT`` and a claimed coupling set not yet loaded
     - the commit arms; the claimed set is loaded as planned, and writes stay refused until a start claims the new commit and its set is loaded
   * - a coupling write and a ``CFG_COMMIT``
     - writes take effect one at a time in the order of their handshakes, so a coupling write before the commit is in the armed set and one after it is refused
   * - a coupling write and the load of a claimed set
     - the write is refused; the first write accepted takes effect in the clock after the freeze ends
   * - a counter write (clear) and its event
     - the counter reads as the event's count, usually 1
   * - ``PPS_ARM`` written with both bits set
     - disarms only
   * - a write with no byte strobes
     - nothing happens, including no push, arm, commit or clear

Reset
-----

From the first clock edge at which ``rst_ni`` is low, and for as long as it
stays low, no port accepts a transfer: ``awready``, ``wready`` and
``arready`` are low, ``bvalid`` and ``rvalid`` are low, snapshot beats and
``pps_i`` are ignored, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low,
``irq_o`` and ``res_strobe_o`` are low. Reset returns every queue, counter,
pointer, register and configuration set to its reset value and discards dwells
in flight and unwritten records. The block has one clock domain, so this is
the only reset. An AXI4-Lite access may start in the first clock after
``rst_ni`` rises.

``rst_ni`` is the ARESETn of ``s_axil`` and ``m_axi``, so the register master
and the write slave are reset with the block. A slave that kept a write
response owed from before the reset would otherwise deliver it to a write
master that no longer expects it.

Write master
------------

Every burst is INCR with ``awsize = 4`` (16 bytes), ``awcache = 0b0011`` and
``awprot = 0``, and writes all strobes. A record burst has ``awlen = B - 1``
and a dump or export burst ``awlen`` 0 to 15. Ring slots are 256-byte aligned
and dump and export bursts start on 256-byte boundaries, so no burst crosses a
4 KB boundary. Up to four bursts may be outstanding, of which at most two are
export bursts. Write data follows the address order, a burst's data is never
sent before its address is issued, and responses return in address order.

One address is issued at a time. A record is ready when it is written to the
record buffer, ``CTRL.RING_EN`` is set, the ring check above passes and no
dump or export of its dwell is still being written. A result is written in the
``B`` clocks from its strobe, so with the rest met it is ready from ``R + B``,
with ``R`` the clock of its strobe, and ``m_axi_awvalid`` can rise for it in
``R + B + 1``. A late, overrun or profile record is written before its strobe,
is ready from ``R``, and can be addressed from ``R + 1``. Among the bursts ready
when an address can be issued, a dump burst goes first, then an export burst,
then a record. The exception is a record that was ready when the last address
was issued for a dump or export burst: it goes next. So at most one dump or
export burst is issued while a record is ready, and a ready record waits at
the address channel only for that burst and for a free one of the four
outstanding places. Its data then follows the data of at most the three
bursts still outstanding ahead of it.
