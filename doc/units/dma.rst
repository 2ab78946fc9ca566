Record unit (fg_dma)
====================

Design
------

The unit owns the record buffer, commits slots in sequence order and writes
committed records to the ring with an AXI4 write master. The same master
writes the coarse spectrum and the covariance of a dwell that asks for them.
The top module ``fg_dma`` only connects its submodules.

.. list-table::
   :header-rows: 1

   * - submodule
     - contents
   * - ``fg_dma_records``
     - slot reservation, completion intake and staging, the record buffer,
       the bulk sources' notes, in-order commit, the commit strobe, the
       latency and the overrun event
   * - ``fg_dma_dump``
     - packing, beat FIFO and burst planning of the spectrum dump
   * - ``fg_dma_export``
     - acceptance check, export buffer and burst planning of the covariance
       export
   * - ``fg_dma_slot_addr``
     - shift-add multiply of a slot address, then the address of each
       256-byte burst block and its ready flag, one instance in the dump and
       one in the export
   * - ``fg_dma_writer``
     - ring mask and issue, burst arbitration, burst queues, response and
       retire
   * - ``fg_dma_wdata``
     - write data reader and its output FIFO, inside ``fg_dma_writer``
   * - ``fg_dma_status``
     - capture of the last bus error

``fg_dma_records`` hands committed records to the write engine through
``fg_record_if``. The engine sees only what the buffer exports there and no
internal of the buffer.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``commit_seq``
     - buffer to engine
     - the commit pointer, read by the checkers only
   * - ``written_seq``
     - buffer to engine
     - records below it are committed and all their beats are in the buffer
   * - ``head_id``
     - buffer to engine
     - dwell ID of the oldest record not yet retired
   * - ``read``, ``read_beat``, ``read_slot``
     - engine to buffer
     - read of one record beat
   * - ``read_data``
     - buffer to engine
     - the beat, one clock after ``read``, with the notes merged into beat 0
       of a result
   * - ``retire``
     - engine to buffer
     - the oldest issued record has its response

Every other writer of bursts is a bulk source on an ``fg_bulk_if`` (see
"Bulk sources"). The same array of bulk ports also reaches the buffer, which
reads only the sources' record notes from it. The spectrum dump is bulk
source 0 and the covariance export bulk source 1.

Four sequence pointers, each a full 32-bit sequence number, describe every
slot. A slot is the low five bits of its sequence number.

.. list-table::
   :header-rows: 1

   * - pointer
     - meaning
     - kept in
   * - alloc
     - next sequence number to reserve (``slot.next_seq``)
     - ``fg_dma_records``
   * - commit
     - next slot to commit
     - ``fg_dma_records``
   * - issue
     - next record whose address phase is sent (``RING_ISSUE``)
     - ``fg_dma_writer``
   * - head
     - next record to retire on a write response (``RING_HEAD``)
     - ``fg_dma_writer``

The order alloc >= commit >= issue >= head always holds, and at most 32
sequence numbers lie between head and alloc. ``slot.free_count`` is a
register that counts ``32 - (alloc - head)``. A reservation and a retire in
the same clock leave it unchanged, and a push always sees the count as it was
before that clock's retire.

Completions and commit
----------------------

The record buffer is one ``fg_ram_1r1w`` of ``32 B`` words of 128 bits, so
the RAM wrapper places it in platform register files (see "RAM macros"). Beat
``b`` of slot ``s`` is at word ``32 b + s``, the beat number above the slot
bits. The dwell ID and the error qualifier of each slot are kept in registers,
together with one complete bit per slot.

The result port is always ready. A result is formatted into a staging
register in the clock it completes and written one beat a clock in the next
``B`` clocks. Results come from stage B, whose shortest duration is far longer
than ``B`` clocks, so a result never finds the staging register busy. The
bound checker asserts this, and the unit testbench keeps results at least
``B`` clocks apart.

The late, overrun_a and overrun_b ports are served one at a time in
round-robin order. The chosen port is locked, its record is written one beat a
clock straight from the port, which its source holds until ready, and
``ready`` is raised in the clock of the last beat. The port is paused while a
result completes or its staged beats are written, because the staged result
owns the memory's write port. A held completion therefore takes ``B`` clocks
at the least, and a port can wait for the other two and for results in
between. This is the backpressure that keeps removed late descriptors in the
queue until their records are written. Late, overrun and profile records
carry 0 in the dump-beats field and in the seed number, whatever the port
delivers there.

Both paths format a record with the same function. The seed number of a
track result (``record.seed_seq``) goes into ``[31:0]`` of beat ``B - 1``,
the last beat, which holds nothing else. The track and seeds-empty flags come
with the result's own flags from stage B, and the unit passes them through.

The buffer takes at most one completion a clock, a result or the last beat of
a held record. Completions may come in any order. The commit pointer advances
by at most one per clock. The slot at the pointer commits when it completes in
that clock, without setting its complete bit, or when its complete bit is set.
So slots that completed ahead of an older one wait with their bits set and
then commit one a clock, in sequence order. ``res_strobe_o``,
``res_dwell_id_o``, ``res_error_o`` and ``stat.commit`` are registered, so
they appear one clock after the commit. The error qualifier is set for every
completion of a held port: late and profile records (the late port, kinds
``CMPL_LATE`` and ``CMPL_PROFILE``) and overrun records.

A result commits in the clock it completes when every older slot has
committed, and so strobes exactly one clock after its completion. This holds
because a result follows the last late or overrun completion of an older slot
by at least a stage duration, and the bound checker asserts it. A result that
arrived earlier would still commit, in order, but later, and its latency
would be reported two clocks after its completion instead of after its
strobe.

The latency of a result is measured in the clock of its strobe as
``cfg.cycle - record.end_cycle``. The end cycle is registered as the result
completes, and the latency is taken in the next clock, which is the clock of
the strobe because the result commits as it completes. The latency is
registered and reported on ``stat.latency`` with ``stat.latency_valid`` one
clock after the strobe, and the bound checker asserts that it follows the
strobe of every result and of nothing else.
``stat.overrun_event`` pulses one clock after an overrun completion is taken.

Write master
------------

A record is ready while ``cfg.ring_enable`` is set,
``(issue - RING_TAIL) >> RING_LOG2_SIZE`` is zero, it lies below
``written_seq`` and no bulk source holds its sequence number. One address is
registered at a time, and only while fewer than four bursts are outstanding.
The dump goes first, then the export, then a ready record, except that a
record that was ready when the last bulk address was registered goes next.
The writer keeps that turn in a register (``record_next_q``), set when a bulk
burst is taken while a record is ready. While it is set the bulk grant is
off, so the grant and the address select depend on registers only and the
ring check from the tail port still ends at the enable of the address
registers. A turn that finds the record no longer ready (ring disabled, tail
written back) lapses after one clock. The address is
``RING_BASE + ((issue mod 2^RING_LOG2_SIZE) << 8)``, formed by a 32-bit add on
bits 39 to 8. The index mask is decoded from ``RING_LOG2_SIZE`` into a
register, so a size write takes effect one clock later. ``awvalid``, the
address, the length and the burst's source are registered and held until
``awready``. After a handshake the next address can follow two clocks later.

Every address handshake pushes the burst into two queues of four entries. The
data queue holds its source and last beat, and the reader works through it in
order, so write data never leads its address. Record beats are read from the
record buffer and bulk beats from their source. A read returns one clock later
into a two-entry FIFO that drives ``wvalid``, ``wdata`` and ``wlast``. A read
is started when the FIFO, counting the read in flight and the beat leaving in
that clock, has room, which gives one beat per clock with ``wready`` high and
stable outputs under backpressure. The response queue holds the source, the
address and, for a bulk burst, the dwell ID. The dwell ID of a record's
response is ``head_id``. ``bready`` is low in reset and in the first clock
after it, and high from the second clock on, like the register slave's
readies. A record response advances head and frees a slot, and a bulk
response goes back to its own source. SLVERR and DECERR still retire a record, and on either, whatever the
source, ``fg_dma_status`` pulses ``stat.bus_error`` one clock later with the
response, the burst address and the dwell ID.

Bulk sources
------------

A bulk source offers bursts of at most 16 beats, none across a 4 KB boundary,
and streams their beats on request. ``fg_dma_writer`` takes an array of
``fg_bulk_if``, one per source, sized by ``BULK_SOURCES``. Sources are served
in index order ahead of records, except for the record turn above, and the
burst queues tag each burst with source 0 for a record and ``k + 1`` for bulk
source ``k``.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``valid``, ``addr``, ``len``, ``id``
     - source to engine
     - burst offered, held stable until taken
   * - ``take``
     - engine to source
     - the burst is claimed, in the clock its address is registered
   * - ``read``
     - engine to source
     - next beat of the claimed bursts, in order, only after their address
       handshake
   * - ``data``
     - source to engine
     - the beat, one clock after ``read``
   * - ``response``, ``error``
     - engine to source
     - response to the source's oldest burst without one, and SLVERR or
       DECERR on it
   * - ``hold``, ``hold_seq``
     - source to engine
     - the record of ``hold_seq`` is not issued while ``hold`` is set
   * - ``note_valid``, ``note_seq``, ``note_flags``, ``note_count``
     - source to buffer
     - flags and a count for the record of ``note_seq`` (see "Notes")

A source keeps its own count of bursts in flight from ``take`` and
``response`` if it needs a limit below the engine's four, and keeps its own
error state from ``error``. Adding a source takes its instance, one more
element of the ``fg_bulk_if`` array and its position in the priority order.
The dump is source 0 and does not read ``error``, because its errors are
reported through the bus error status only. The export is source 1, limits
itself to two bursts in flight and turns ``error`` into a record flag.

The port has no stall on ``data``. Once a burst is taken, the engine reads its
beats whenever the write data FIFO has room, up to one a clock, and expects
each beat one clock after its ``read``. A source must therefore raise
``valid`` only when every beat of the burst is already available to it.

Notes
-----

A source adds flags and a count to a record through its note. It raises
``note_valid`` for one clock with the record's sequence number whenever it has
something to add, and can do so any number of times from the reservation of
the number until the record is issued. The buffer keeps one note per slot in
registers, cleared when the slot is reserved. Each note ORs its flags into the
slot's flags and replaces the slot's count. The count is taken only from the
source named by the ``COUNT_SOURCE`` parameter, the dump, and the other
sources' counts are ignored.

The buffer keeps only the flags in the ``NOTE_FLAGS`` mask, today
``FLAG_DUMP_CUT``, ``FLAG_EXPORT_SKIP`` and ``FLAG_EXPORT_ERROR``, so a slot
holds three flag bits and a 16-bit count. A flag that a new source sets must
be added to the mask. The note registers have a synchronous reset, because
the equivalence proof of the unit against its netlist does not decide
without it.

The note is merged as the writer reads beat 0 of any record. The slot's note
is registered beside the RAM read and ORed into the beat as it returns, the
flags into ``[63:48]`` and the count into the dump-beats field
``[127:112]``, which the staging register leaves zero. The count is merged
into results only. The flags are merged into every record, because the
overrun record of a dwell refused at stage B carries its export flags. Late,
profile and stage A overrun records never receive a note: the dump notes only
dwells whose coarse pass started and the export only dwells that stage A
took. ``fg_dma_records_chk`` asserts this.

A record is read only after it is issued, and the issue waits while a source
holds the number, so the hold is what makes a note final. A source that
notes a record after its result completes must hold that record until its
last note has been sent. This is the case for a flag that reports the
source's own write responses, which can arrive long after the result. Every
slot keeps its own note, so a source can release one number and hold the next
while the earlier record still waits for room in the ring. The bound checkers
assert that a note targets a reserved number that is not yet issued.

Spectrum dump
-------------

``fg_valley`` sends ``dump.start`` one clock after the stage B start, with the
dwell's sequence number, dwell ID and dump request, and then the coarse codes
in grid order with ``dump.last`` on the final one. ``fg_dma_dump`` accepts a
requested dump when ``cfg.ring_enable`` is set, ``(seq - RING_TAIL) >>
RING_LOG2_SIZE`` is zero, ``RING_ISSUE - RING_TAIL`` is at most the ring size
and the previous dump has ended. A dump that is requested and not accepted
sets the cut flag at once.

The issue term holds when ``RING_ISSUE`` equals ``RING_TAIL`` or when
``RING_ISSUE + ~RING_TAIL``, the difference less one, has no bit above the
index bits. The adder has no carry in and the equal compare of the two
registers runs beside it, so the term is no deeper than the slot term beside
it and does not lengthen the path from the tail port into the acceptance. It
must be taken in the clock of ``dump.start``, so it cannot be registered
without moving the clock the interface specification gives.

The dump and export checks once accepted any difference below twice the ring
size. A dwell's own number is never behind ``RING_ISSUE``, because its record
is not yet issued, so a difference above the ring size already fails the slot
term, and the exact issue term changes no decision at the ports. It follows
the rule of the interface specification so that the term is right on its own.
Before the change the latest netlist path of the unit ran through the export's
issue subtraction into its check register (-28.6 ps by ``make synth-dma``),
and after it the unit reads +3.7 ps, on a path of the writer (see the
synthesis note, "Units changed since the release").

On acceptance ``fg_dma_slot_addr`` forms the slot's page number
``DUMP_BASE[39:12] + (seq mod 2^RING_LOG2_SIZE) * DUMP_STRIDE[31:12]`` by
shift-add in 17 clocks. The 28-bit sum is kept as two 14-bit halves with a
registered carry between them, so no adder is wider than 15 bits. Bursts
wait for the address, which is ready long before the first code arrives from
the pipeline.

Codes are packed four to a beat, the first in the low lanes. The last beat of
a grid is padded with zero codes. A beat is written into a FIFO of 64 beats,
a ``fg_ram_1r1w`` of 64 x 128 bits. A beat that finds the FIFO full ends the
stream for the dwell and sets the cut flag. The beats already queued are still
written, so the slot holds a prefix of whole beats. The unit counts the beats
queued since the last ``dump.start`` and gives the count in its note.

Beats leave the FIFO only for a dump burst whose address handshake is done,
and the packing register holds at most a partial beat. So with ``awready``
held low from the dwell's ``dump.start`` until after its last code, an
accepted dump of ``G = ceil(AZ_COUNT EL_COUNT / 4)`` beats writes exactly
``min(G, 64)`` beats, and the dump is cut when ``G > 64``. With ``awready``
free and only ``wready`` held low, the two-entry write data FIFO takes up to
two more beats, so the count depends on what else the bus carries.

A counter of queued beats not yet claimed by a burst offers a burst of 16
beats as soon as it holds them, and the remainder, up to 16 beats, once the
stream has ended. The burst is claimed in the clock its address is registered,
which advances the block address by 256 bytes. Every burst but the last of a
dump is 16 beats long, so each starts on a 256-byte boundary and none crosses
a 4 KB boundary of the 4 KB aligned slot.

The dump ends when the stream has ended, every queued beat is claimed and the
last claimed burst has its response. Its sequence number is held against the
issue pointer until then, so the dwell's record is issued only after its
dump is complete in memory.

An accepted dump sends its note in the clock after its stream ends, with the
cut flag and the beat count. The stream ends at least a clock before the dump
does, so the note falls inside the hold. A refused dump sends a note with the
cut flag and a zero count in the clock after its start. It has no hold, but
its result completes a whole stage later. A dump that was not requested sends
no note, so its record keeps the cleared note of its slot, no cut flag and 0
beats.

In reset ``awvalid``, ``wvalid``, ``bready`` and ``res_strobe_o`` are gated
low by ``rst_ni`` itself, so no transfer can start in the clock that reset is
first seen.

Covariance export
-----------------

``fg_cov`` announces a possible handoff to stage A with ``ahead``,
``ahead_seq`` and ``ahead_request`` one clock before it, and raises ``take``
in the clock stage A takes the covariance. After the take comes one header
clock, then the ``N(N+1)/2`` accumulators of the upper triangle in row-major
order, one a clock with no gap.

Acceptance
~~~~~~~~~~

``fg_dma_export`` loads copies of ``RING_TAIL`` and ``CTRL.RING_EN`` in every
clock, and with them the difference less one ``RING_ISSUE + ~RING_TAIL`` and
whether ``RING_ISSUE`` equals ``RING_TAIL``. Both are formed ahead of their
copies, so the issue term starts from registers. In the clock of ``ahead``
(``T - 1`` for a take at ``T``) the copies hold the values of clock ``T - 2``,
and the check is evaluated from them with the writer's registered mask and
registered:

* the enable copy is set;
* ``(ahead_seq - tail copy) >> RING_LOG2_SIZE`` is zero;
* the equal copy is set, or the difference copy has no bit above the index
  bits, which together mean that ``RING_ISSUE - RING_TAIL`` is at most the
  ring size;
* the buffer is idle.

At the take the export is accepted when ``ahead_request`` and the registered
check hold. A take that was asked for and fails the check sends a note with
``FLAG_EXPORT_SKIP`` and pulses ``stat.export_skip`` one clock later. A take
without a request, and an ``ahead`` without a take, do nothing.

The buffer counts as busy from an accepted take until its last response
(``busy_q``, set in the clock after the take and cleared in the clock after
the last response). The idle term in the clock of ``ahead`` is the negation
of an accept in that clock, of ``busy_q`` and of ``busy_q`` delayed by one
clock. With the last response in clock ``R``, ``busy_q`` is clear from
``R + 1`` and its delayed copy from ``R + 2``, so the term at ``T - 1`` is
true exactly when ``R <= T - 3``. A take two clocks after the last response
is refused and one three clocks after it is accepted, which the unit
testbench checks.

Buffer
~~~~~~

The export buffer is an ``fg_ram_1r1w`` of ``export_beats(N)`` words of 128
bits (70 large, 30 small) that holds one whole export. Its single write port
is enough because the stream never offers two beats in a clock:

* the header clock writes beat 0 and keeps the two times in a register;
* the clock of entry 0 writes beat 1 from that register, since entry 0 only
  fills the low half of beat 2;
* every odd entry writes beat ``2 + k/2`` with the previous entry in the low
  half, and a last entry of even index (small build) writes its beat with a
  zero upper half.

Beat 0 takes the layout of the package's ``export_header_t``. Entries are
sign-extended from 50 to 64 bits. The header flags keep bits 2 to 7
(``EXPORT_HEADER_FLAGS``). Writes pass one register stage and enter the RAM
in address order, and the count of beats in the RAM is taken from the write
counter one clock later, so a burst reads only beats written in earlier
clocks. The write port of the small build's register array therefore never
meets a read of the same word, and the macros of the large build never read a
word in the clock it is written.

Bursts
~~~~~~

``fg_dma_slot_addr`` forms ``EXPORT_BASE + (seq mod 2^RING_LOG2_SIZE) *
EXPORT_STRIDE`` in pages from the take, as for the dump. The slot is written
in bursts of 16 beats in address order, the last one shorter (16, 16, 16, 16
and 6 beats large, 16 and 14 small), each starting on a 256-byte boundary. A
burst is offered when its last beat is in the RAM, the address is ready and
fewer than two export bursts have been claimed without a response. The
offer, its address and its length come from registers only. The block
address is a register loaded from the product and advanced by each take.

Hold and notes
~~~~~~~~~~~~~~

The export holds its sequence number from the clock after the take to the
clock after its last response. A SLVERR or DECERR on any of its bursts is
kept, and in the clock after the last response the export sends its closing
note with ``FLAG_EXPORT_ERROR`` set if any burst failed. The note is written
into the slot's note registers at the end of that clock, and the hold falls
one clock later, so the record is never read before the note is final. A
skip note that meets a closing note waits one clock. Bus error capture uses
the burst's dwell ID from the header, through the writer's response queue.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - clocks
   * - take
     - slot address ready
     - 19
   * - take of a refused export
     - skip note and ``stat.export_skip``
     - 1 (2 when it meets a closing note)
   * - last entry
     - last beat in the RAM, last burst offered at the earliest
     - 2
   * - last export response
     - closing note
     - 1
   * - last export response
     - hold released
     - 2
   * - last export response
     - earliest accepted take
     - 3

RAM macros
----------

``fg_ram_1r1w`` keeps an array of up to 4,096 bits in registers. A larger
array is built from the platform's 1R1W register files, the smallest depth
that holds it, tiled in depth and width. The read latency is one clock in
both forms. The simulation models of the macros sit beside the wrapper in
``rtl/common`` and are listed in the common file list, so that every test runs
the macro path. A read of the word written at the same edge returns X in the
models, because the macros have separate read and write clocks.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits
     - macros
   * - record buffer, large
     - 416 x 128
     - 4 x 2 ``fakeregfile_128x64``
   * - record buffer, small
     - 320 x 128
     - 3 x 2 ``fakeregfile_128x64``
   * - dump FIFO
     - 64 x 128
     - 1 x 2 ``fakeregfile_64x64``
   * - export buffer, large
     - 70 x 128
     - 1 x 2 ``fakeregfile_128x64``
   * - export buffer, small
     - 30 x 128
     - registers
   * - overrun queue of ``fg_cov``, and of ``fg_rank``
     - 32 x 241
     - 1 x 6 ``fakeregfile_32x46``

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
   * - result completion
     - last staged beat written
     - ``B`` (13 large, 10 small)
   * - result completion
     - earliest ``awvalid`` of its record
     - ``B + 2``
   * - first beat of a held completion
     - ``ready`` of its port, at the earliest
     - ``B - 1``
   * - commit of a held completion
     - earliest ``awvalid``
     - 2
   * - address handshake
     - earliest ``wvalid``
     - 3

So the term of the block latency that belongs to this unit is
``T_dma = 1`` clock, from the clock in which the result completes to
``res_strobe_o``, in both builds. The records and dumps written to memory
follow whenever the ring and the bus allow and do not enter the latency.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - clocks
   * - ``dump.start``
     - slot address ready
     - 19
   * - 16th queued beat of a dump
     - earliest ``awvalid`` of its burst
     - 2
   * - last dump response
     - earliest ``awvalid`` of the dwell's record
     - 3
   * - last dump response
     - earliest accepted start of the next dump
     - 2

Synthesis of the large build alone at the slow ASAP7 corner
(``make synth-dma``), with the Liberty models of the register files, meets
1.667 ns with 23 ps to spare by the estimate (-11.7 ps by netlist timing,
before repair) at 20,675 cells and 5,671 square micrometres with the ten
macros. These figures are for records of 12 beats. The 13th beat adds a row
of two register files to the record buffer and does not touch the paths
named here. The estimate's closest path runs from the announced sequence number
of the export port into the registered export check, and the netlist's from
the export's copy of the ring tail through the same subtraction. After layout
(``make pnr UNIT=dma``) the worst setup path runs from the stage B completion
port into the commit pointer with 73.0 ps to spare, and the ring check from
the ring tail port into the dump's acceptance keeps 136.7 ps. The commit
bypass is decided per completion port beside the arbiter, so the wide record
select is off the commit path.

Verification
------------

The testbench in ``dv/unit/dma`` replaces the dwell sequencer and the stage
units with models, and connects an AXI4 memory slave with random ``awready``
and ``wready``, random response delays and programmable SLVERR and DECERR.
Slots are reserved at random, the three held ports complete them out of order,
and a result completes once every older slot has committed, at least ``B``
clocks after the previous result. A set share of the late port's records are
profile records (kind ``CMPL_PROFILE``). Software is
modelled by a process that reads each retired record from memory, compares it
with an image built from the record table of the interface specification, and
advances ``RING_TAIL`` after a random delay.

Every test checks commits in order with the right dwell ID and qualifier, the
result strobe one clock after completion, the latency value, the address of
every burst, that no ring index is written twice before software frees it,
that no burst is issued beyond the ring size, the bus error report, and that
every reserved slot is committed, written, retired and checked.

The dump tests add a model of the search stage. It gives every result dwell
a dump start in sequence order after the previous result, streams random
codes of a random count at one code every ``dump_ii`` clocks, and only then
lets the result complete. The testbench judges each start with the tail and
enable it sees in that clock, maps every dump burst to its dwell by the slot
address, and checks:

* bursts fill the slot from its start, 16 beats each but the last, within
  the grid, never for a dump that found its slot taken and never after the
  dwell's record;
* a record is not offered while its dump has a burst without a response;
* the cut flag of the record is set exactly when fewer beats than the grid
  holds were written;
* the written beats in memory hold the packed codes, checked as software
  frees the record;
* with a free slot, a moving bus and each dump started after the previous one
  ended, no dump is cut, and under a stalled bus every dump longer than the
  FIFO is cut;
* the record's dump-beats field equals the beats the dump's bursts carried;
* in the exact-cut tests, a dump whose bus stall lasted until after its last
  code wrote exactly ``min(G, 64)`` beats, and the slot beyond them was not
  written. A FIFO one beat shorter fails these tests.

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
   * - ``dma_small_dump``
     - dumps of up to 300 codes at one code every two clocks
   * - ``dma_large_dump_mix``
     - dumps of 500 to 2,000 codes while slow late and overrun completions
       commit records, so records go out between dump bursts
   * - ``dma_large_dump_ring_full``
     - ring of four with the tail frozen, so dumps find their slot taken
   * - ``dma_small_dump_stall``, ``dma_large_dump_stall``
     - bus stalled for 1,500 or 700 clocks from every dump start, so the FIFO
       overflows and the dump is cut
   * - ``dma_large_dump_hold``
     - responses up to 300 clocks late, so records wait for their dump
   * - ``dma_small_dump_error``
     - 30% SLVERR or DECERR, on dump bursts as well
   * - ``dma_large_dump_busy``
     - dumps back to back on a slow bus, so a dump can find the previous one
       still being written
   * - ``dma_small_dump_ring_en``
     - ``CTRL.RING_EN`` toggled while dumps start
   * - ``dma_small_dump_reset``, ``dma_large_dump_reset``
     - reset in mid-traffic with dumps
   * - ``dma_small_dump_cut_exact``, ``dma_large_dump_cut_exact``
     - bus stalled from every dump start until after its last code, then
       released, with an exact check of the beat count and of the slot
       beyond it
   * - ``dma_small_held_wait``, ``dma_large_held_wait``
     - all three held ports always valid, 30% profile records, results
       between them, so held ports wait up to several records and results
       complete behind younger completed slots

The export tests use a directed testbench, ``tb_fg_dma_export``, with the
same memory slave and a model of the covariance stream with random 50-bit
entries. Its scoreboard applies the acceptance rule at every take from its
own history of the tail, the enable and ``RING_ISSUE`` and from the clock of
the last response it saw, builds each export image from the stimulus by the
layout table of the interface specification, and compares every retired
record's beat 0 (flags and dump beats) and every accepted export slot with
it. It also checks each export burst's address and length, at most two
export bursts in flight, that a record is issued only after its export's last
response, the count of ``stat.export_skip`` pulses and the bus error reports.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``dma_small_export_alone``, ``dma_large_export_alone``
     - two exports to two slots, results after them
   * - ``dma_small_export_dump``, ``dma_large_export_dump``
     - a dump of 71 beats streaming while the export fills, both drained
       together
   * - ``dma_small_export_ring_full``, ``dma_large_export_ring_full``
     - a ring of two with two unread records, so the third dwell is skipped
       and completes as a stage B overrun with the skip flag, then a tail
       beyond ``RING_ISSUE`` that refuses an export whose own slot is free
   * - ``dma_small_export_busy``, ``dma_large_export_busy``
     - bus stalled, so the first export cannot drain and the second is
       skipped
   * - ``dma_small_export_busy_edge``, ``dma_large_export_busy_edge``
     - takes two and three clocks after the last response, refused and
       accepted
   * - ``dma_small_export_error``, ``dma_large_export_error``
     - SLVERR on the middle export burst of a result and of a stage B overrun
   * - ``dma_small_export_tail_edge``, ``dma_large_export_tail_edge``
     - the tail that frees the slot appears at the take, one clock before
       and two clocks before, and only the last is seen
   * - ``dma_large_export_not_asked``
     - a take without a request and an ``ahead`` without a take

Four bound checkers cover the unit. ``fg_dma_chk``, bound to ``fg_dma``,
asserts the AXI4 rules (stable address and data under backpressure, no burst
across 4 KB, ``wlast`` on the last beat of each burst's own length, no data
before its address, at most four outstanding bursts), the pointer order, the
free count against alloc and head, and for the dump no start while a grid
still streams and the end of the stream after an overflow, with cover points
on overflow, a held record and a record issued during a dump. It also asserts
that every bulk note targets a reserved number whose record is not issued. A
record counts as issued from its first clock on AW, which the checker tells
from the takes of the bulk ports as the writer's checker does.

``fg_dma_records_chk``, bound to ``fg_dma_records``, asserts no completion of
a free or complete slot, no slot committed twice, the result commit in its
own clock, the latency one clock after the strobe of each result and never
after another, and the properties of the induction proof for the buffer: the
alloc and commit pointers equal the counts of their events, a commit only of
a completed slot and always of the oldest completed one, and a retire only of
a committed slot. At the strobe it compares the dwell ID and the error
qualifier with a shadow kept per slot from the record and kind of the port
that completed it, so the qualifier must be set for late, overrun and profile
records and clear for results. On the record port it asserts that
``written_seq`` equals the commit pointer unless a result is being staged and
then never passes that result, that ``head_id`` is the dwell ID of the
retiring record, and that no beat is read from a slot being written. It
asserts that a note sets no flag outside ``NOTE_FLAGS``. It keeps its own copy
of every slot's note and of the flags written at completion, and checks the
flags and the dump-beats field of every beat 0 that the writer reads against
them. On the intake it asserts the spacing of results, the completion kind of
each port, stable held records and the locked port, with cover points on a
result during a held write and on a commit run.

``fg_dma_chk`` also asserts that no record is on AW while the export holds
its number. ``fg_dma_records_chk`` asserts that no note reaches a slot
completed on the late or overrun_a port, before or after its completion, and
merges the notes' flags into every record in its shadow of beat 0.

``fg_dma_export_chk``, bound to ``fg_dma_export``, keeps the register values
of the two clocks before every take and its own count of the export's bursts
and responses, and asserts that every take is accepted exactly when the rule
holds, that no take is accepted while the buffer is busy, the skip pulse one
clock after each refused take, at most two export bursts claimed without a
response, every burst at its 256-byte block of the slot with its length, and
offered only when its beats are in the RAM, beats written in order and read
only after they are written, the buffer full after the last entry, the hold
while the export is open, and the closing note in the clock before the hold
falls.

``fg_dma_writer_chk``, bound to ``fg_dma_writer``, asserts the burst
attributes (a record is ``B`` beats, a bulk burst at most 16), the issue and
head pointers against the counts of their events, ``written_seq`` between the
issue and commit pointers, issue only of committed records below
``written_seq``, the ring window with the registered mask, and retire only of
issued records. A new burst on AW that follows no take is taken to be a
record until its handshake. Its address must be the ring slot of the next
sequence number by the checker's own count of issues, and no bulk source may
hold that number in any clock from the start of the burst to its handshake.
On the record port it asserts that beats are read only from issued records
that have not retired. On each bulk port it asserts a take only
while ``valid`` is high, the taken burst's address and length on AW in the
next clock with its ID registered beside them, an offer held stable until
taken, beats read only after their burst's address handshake and responses
only for the source's own issued bursts.
