#!/usr/bin/env python3
import copy
import dataclasses
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import SPACING, lines, stage_timing  # noqa: E402
from gen_ring import EMITTERS, clear_handoffs, dump_stride, levels, write_dump  # noqa: E402

SEEDS = {'small': 1300, 'large': 1400}
IDENT = 0x900
LENGTH = 256

# Clocks from a dwell's last beat to its stage A handoff and to the take three clocks
# before it, and from a register handshake to the clock from which the register holds
# the new value.
T_FRONT = fm.latency_terms(fm.BUILDS['small'], None, 2)['front']
assert T_FRONT == fm.latency_terms(fm.BUILDS['large'], None, 2)['front']
T_TAKE = T_FRONT - 3
WRITE_CLOCKS = 2

# The export check uses the register values held two clocks before the take.
CHECK_LEAD = 2

# Latest tail handshake, counted from the last beat, that the export check still sees.
TAIL_REACH = T_TAKE - CHECK_LEAD - WRITE_CLOCKS

BEYOND = 1 << 31  # a tail this far beyond RING_ISSUE looks like a full ring


def setup(test, cfg, log2, stall=10, reader=True):
    test.script.add('jitter', 20)
    test.script.add('bp', stall, stall, stall)
    test.program(cfg)
    test.ring(log2)
    test.dump(dump_stride(cfg))
    test.export()
    test.reader(reader)


def dwell(seq, start, snapshots=LENGTH, push_at=0, sweeps=6, dump=0, export=1, profile=0):
    return fm.Descriptor(dwell_id=IDENT + seq, start_time=start, snapshots=snapshots,
                         sources=1, sweeps=sweeps, dump=dump, export=export, profile=profile,
                         push_at=push_at)


def blocks_of(build, cfg, count, seed, length=LENGTH, gap=None):
    gap = SPACING[build.name] if gap is None else gap
    return [lines(build, cfg, length, seed + i, 1 if i == 0 else gap, emitters=EMITTERS)
            for i in range(count)]


def plan_kinds(records, want):
    kinds = [r.kind for r in records]
    if kinds != want:
        raise SystemExit('records %s, planned %s' % (kinds, want))
    clear_handoffs(records)


def exported(records):
    return [r.seq for r in records if r.export is not None]


def finish(test, records, details, trace, cfg):
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    test.wait_all()
    test.final_checks()


def export_address(seq, log2, burst=0):
    return fm.export_address(ft.EXPORT_BASE, ft.EXPORT_STRIDE, seq, log2, burst)


# EXPORTS WITH AND WITHOUT DUMPS
def basic(work):
    """Exports beside dumps and beside dwells that ask for neither. A dwell without the
    export bit carries neither export flag."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    asks = [(1, 0), (1, 1), (0, 0), (0, 1), (1, 0), (1, 1)]
    blocks = blocks_of(build, cfg, len(asks), SEEDS[build.name])
    beats = [beat for block in blocks for beat in block]
    descriptors = [dwell(i, LENGTH * i, dump=dump, export=export)
                   for i, (export, dump) in enumerate(asks)]
    setup(test, cfg, 4)
    records, details, _ = test.run_case(beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT] * len(asks))
    if exported(records) != [0, 1, 4, 5]:
        raise SystemExit('exports of %s' % exported(records))
    test.wait_all()
    for seq in (1, 3, 5):
        write_dump(test, cfg, details, seq)
    test.final_checks()
    test.save()


# BACK-TO-BACK DWELLS
def back_to_back(work):
    """Short dwells back to back in the small build: stage A takes one in ten, and
    the others are stage A overruns without export or flag. A taken dwell whose stage B
    start finds the search busy still writes its export. In the large build, dwells of
    8,192 snapshots back to back, each a result with its export."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    grid = cfg.grids[0]
    seed = SEEDS[build.name] + 10
    if build.name == 'small':
        # The queue holds all 16 at the start, because a push between them would pause the
        # stream for longer than the model's clocks allow.
        count, length, margin = 16, 64, 30
        timing = stage_timing(build, grid, margin)
        beats = lines(build, cfg, count * length, seed, emitters=EMITTERS)
        tail = lines(build, cfg, LENGTH, seed + 1, SPACING[build.name], emitters=EMITTERS)
        descriptors = [dwell(i, length * i, length, sweeps=2, dump=int(i % 5 == 0))
                       for i in range(count)]
        descriptors.append(dwell(count, count * length, LENGTH, push_at=count * length))
        beats += tail
    else:
        count, length, margin = 3, 8192, 1000
        timing = stage_timing(build, grid, margin)
        beats = lines(build, cfg, count * length, seed, emitters=EMITTERS)
        descriptors = [dwell(i, length * i, length, dump=int(i == 1)) for i in range(count)]
    setup(test, cfg, 5)
    test.clock_budget += 100000
    records, _, _ = test.run_case(beats, descriptors, cfg, timing=timing)
    clear_handoffs(records)
    taken = exported(records)
    refused_b = [r.seq for r in records if r.stages.get('refused') == 'b']
    refused_a = [r.seq for r in records if r.stages.get('refused') == 'a']
    print('exports of %s, stage B overruns %s, %d stage A overruns'
          % (taken, refused_b, len(refused_a)))
    if build.name == 'small' and (not refused_b or len(refused_a) < 12):
        raise SystemExit('no stage B overrun among the short dwells')
    if any(records[seq].export is not None for seq in refused_a):
        raise SystemExit('a stage A overrun has an export')
    test.wait_all()
    test.final_checks()
    test.save()


# RING FULL AT THE TAKE
def ring_full(work):
    """A ring of two that software does not read: the exports of the third and fourth
    dwells find it full at their take and are skipped, and once software reads the ring
    the next export is written into a reused slot."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 1
    blocks = blocks_of(build, cfg, 5, SEEDS[build.name] + 20)
    beats = [beat for block in blocks for beat in block]
    descriptors = [dwell(i, LENGTH * i, dump=int(i == 2)) for i in range(5)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT] * 5)
    for seq in (2, 3):
        test.export_modes[seq] = ft.EXPORT_SKIPPED
    # the dump of the third dwell finds the same full ring
    fm.dump_not_written(records[2])

    setup(test, cfg, log2, reader=False)
    for desc in descriptors:
        test.push(desc)
    test.stream(beats[:4 * LENGTH])
    s.add('wait_strobes', 4)
    s.add('wait', 300)
    s.rd(REG['RING_ISSUE'], 2)
    s.rd(REG['CNT_EXPORT_SKIP'], 2)
    test.reader(True)
    s.add('wait_records', 4)
    test.stream(beats[4 * LENGTH:], wait=False)
    finish(test, records, details, trace, cfg)
    test.save()


# TAIL WRITES AROUND THE CHECK
def tail_clock(work, offsets=None):
    """A tail beyond RING_ISSUE makes the ring look full, and a write of the reader's own
    tail, timed from the dwell's last beat, frees it. The write is seen when its
    handshakes come up to TAIL_REACH clocks after the last beat, and the export is
    written. One or two clocks later it takes effect in one of the two clocks before the
    take, is not seen, and the export is skipped."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 3
    offsets = offsets or [TAIL_REACH - 1, TAIL_REACH, TAIL_REACH + 1, TAIL_REACH + 2]
    count = len(offsets) + 2
    blocks = blocks_of(build, cfg, count, SEEDS[build.name] + 30)
    beats = [beat for block in blocks for beat in block]
    descriptors = [dwell(i, LENGTH * i, push_at=LENGTH * i) for i in range(count)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT] * count)

    setup(test, cfg, log2)
    test.push(descriptors[0])
    test.stream(blocks[0])
    s.add('wait_records', 1)
    for index, offset in enumerate(offsets):
        seq = index + 1
        seen = offset <= TAIL_REACH
        if not seen:
            test.export_modes[seq] = ft.EXPORT_SKIPPED
        s.note('tail %+d clocks from the last check that sees it' % (offset - TAIL_REACH))
        test.reader(False)
        s.add('wait', 300)
        s.rd(REG['RING_ISSUE'], seq)
        s.wr(REG['RING_TAIL'], seq + BEYOND)
        test.push(descriptors[seq])
        block = blocks[seq]
        first = LENGTH * seq
        test.stream(block, wait=False)
        s.add('tail_at', first + LENGTH - 1, sum(b.delay for b in block), offset, '%x' % seq)
        s.add('wait_stream')
        test.reader(True)
        s.add('wait_records', seq + 1)
    # the last dwell has a free ring again
    test.push(descriptors[-1])
    test.stream(blocks[-1], wait=False)
    finish(test, records, details, trace, cfg)
    test.save()


def tail_ahead(work):
    """Two records held unread, then a tail written two beyond RING_ISSUE. The dwell whose
    sequence number equals that tail passes the first term of the export and dump checks,
    and its slot is that of a held record, so only the second term keeps its export and
    dump out, and the write master stays quiet. The held records' exports still match the
    model when they are read."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 1
    size = 1 << log2
    seed = SEEDS[build.name] + 40
    blocks = blocks_of(build, cfg, 5, seed)
    beats = [beat for block in blocks for beat in block]
    late_line = 2 * LENGTH + 100

    # results 0 and 1 held, late 2 and 3, the dwell 4 on the tail, a result 5 after
    descriptors = [dwell(0, 0, dump=1), dwell(1, LENGTH, dump=1),
                   dwell(2, 10, 64, push_at=late_line, dump=1),
                   dwell(3, 20, 64, push_at=late_line, dump=1),
                   dwell(4, 3 * LENGTH, push_at=late_line, dump=1),
                   dwell(5, 4 * LENGTH, push_at=4 * LENGTH, dump=1)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT] * 2 + [fm.CMPL_LATE] * 2 + [fm.CMPL_RESULT] * 2)
    issue, tail, target = 2, 4, 4
    if not fm.ring_room(target, tail, log2) or fm.ring_room(issue, tail, log2) or \
            target % size != 0:
        raise SystemExit('the tail does not split the two terms')
    test.export_modes[target] = ft.EXPORT_SKIPPED
    fm.dump_not_written(records[target])
    if records[2].export is not None or records[3].export is not None:
        raise SystemExit('a late record has an export')

    setup(test, cfg, log2, reader=False)
    test.push(descriptors[0])
    test.push(descriptors[1])
    test.stream(beats[:2 * LENGTH])
    s.add('wait_strobes', 2)
    s.add('wait', 500)
    s.rd(REG['RING_ISSUE'], issue)
    s.wr(REG['RING_TAIL'], tail)
    s.add('bus_mark')
    test.stream(beats[2 * LENGTH:late_line])
    for desc in descriptors[2:5]:
        test.push(desc)
    test.stream(beats[late_line:4 * LENGTH])
    s.add('wait_strobes', 5)
    s.add('wait', 500)
    s.rd(REG['RING_ISSUE'], issue)
    s.rd(REG['LEVELS'], levels(0, 3))
    s.rd(REG['CNT_EXPORT_SKIP'], 1)
    s.add('bus_quiet')

    # the reader's own tail lets the held records out in order
    s.add('tail', '0')
    test.reader(True)
    s.add('wait_records', 5)
    test.push(descriptors[5])
    test.stream(beats[4 * LENGTH:], wait=False)
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    test.wait_all()
    # the last dwell's dump reuses the slot of the second
    for seq in (0, 5):
        write_dump(test, cfg, details, seq)
    test.final_checks()
    test.save()


# AN EXPORT STILL DRAINING AT THE NEXT TAKE
def draining(work):
    """Both write channels stalled from before a dwell's handoff until after the next
    dwell's: the first export is accepted and cannot drain, so the second is skipped.
    Then every response comes a fixed time after its burst, longer than the gap to the
    next handoff, which stage A takes while stage B refuses it: that overrun record
    carries the skipped flag its result would have carried."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    grid = cfg.grids[0]
    margin = 500
    timing = stage_timing(build, grid, margin)
    probe = fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=2))
    stage_a = timing(probe).stage_a
    seed = SEEDS[build.name] + 50
    spacing = SPACING[build.name]
    gap = stage_a + margin  # stage A free again, stage B still busy
    latency = gap + 2000
    blocks = blocks_of(build, cfg, 4, seed)
    blocks.append(lines(build, cfg, 64, seed + 4, spacing + latency, emitters=EMITTERS))
    blocks.append(lines(build, cfg, 64, seed + 5, gap - 4 * 63, emitters=EMITTERS))
    blocks.append(lines(build, cfg, LENGTH, seed + 6, spacing + latency, emitters=EMITTERS))
    beats = [beat for block in blocks for beat in block]
    starts = [0]
    for block in blocks[:-1]:
        starts.append(starts[-1] + len(block))
    descriptors = [dwell(i, starts[i], len(blocks[i]), sweeps=2, push_at=starts[i])
                   for i in range(len(blocks))]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg, timing=timing)
    plan_kinds(records, [fm.CMPL_RESULT] * 5 + [fm.CMPL_OVERRUN, fm.CMPL_RESULT])
    if records[5].stages.get('refused') != 'b':
        raise SystemExit('the sixth dwell is not refused at stage B')
    test.export_modes[2] = ft.EXPORT_SKIPPED
    test.export_modes[5] = ft.EXPORT_SKIPPED

    setup(test, cfg, 4)
    test.clock_budget += 4 * latency
    test.push(descriptors[0])
    test.stream(blocks[0])
    s.add('wait_records', 1)

    # stalled bus from the second dwell's last beat to after the third's handoff
    test.push(descriptors[1])
    test.push(descriptors[2])
    test.stream(blocks[1], wait=False)
    s.add('wait_stream')
    s.add('bp', 100, 100, 0)
    test.stream(blocks[2])
    s.add('wait', 1000)
    s.add('bp', 10, 10, 10)
    s.add('wait_records', 3)

    # slow responses across two handoffs
    test.push(descriptors[3])
    test.stream(blocks[3])
    s.add('wait_records', 4)
    s.add('blat', latency)
    test.push(descriptors[4])
    test.push(descriptors[5])
    test.stream(blocks[4])
    test.stream(blocks[5])
    s.add('wait_strobes', 6)
    s.add('blat', 0)
    s.add('wait_records', 6)
    test.push(descriptors[6])
    test.stream(blocks[6], wait=False)
    finish(test, records, details, trace, cfg)
    test.save()


# AN EXPORT DURING A DUMP UNDER SLOW RESPONSES
SLOW_RESPONSE = 220


def dump_slow(work):
    """Every write response 220 clocks after its burst. The next dwell hands off while the
    coarse pass of the dwell ahead runs, so its export bursts share the bus with that
    dump. The export holds at most two of the four outstanding places, so the dump is
    written whole."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    # A 9 x 9 re-centre window, because the reset size makes stage B too long for the
    # next handoff to clear it inside the coarse pass.
    cfg.grids[0] = dataclasses.replace(cfg.grids[0], recentre_along=9, recentre_across=9)
    grid = cfg.grids[0]
    sweeps = 6 if build.name == 'small' else 8
    timing = stage_timing(build, grid, 200)
    probe = fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=sweeps))
    stage_a, stage_b = timing(probe).stage_a, timing(probe).stage_b
    coarse = build.spec_ii * (grid.az_count + 2 * int(grid.full_circle)) * grid.el_count
    # handoff of the second dwell after the first's, inside the coarse pass
    lead = stage_b + fm.STAGE_B_GAP + 600
    if not stage_a + 1 < lead < stage_a + coarse - 1500:
        raise SystemExit('no handoff inside the coarse pass: %d, %d, %d'
                         % (lead, stage_a, coarse))
    seed = SEEDS[build.name] + 60
    first = lines(build, cfg, LENGTH, seed, emitters=EMITTERS)
    second = lines(build, cfg, LENGTH, seed + 1, lead - 4 * (LENGTH - 1), emitters=EMITTERS)
    third = lines(build, cfg, LENGTH, seed + 2, SPACING[build.name] + stage_b,
                  emitters=EMITTERS)
    beats = first + second + third
    descriptors = [dwell(0, 0, sweeps=sweeps, dump=1, export=0),
                   dwell(1, LENGTH, sweeps=sweeps, dump=1),
                   dwell(2, 2 * LENGTH, sweeps=sweeps, dump=1)]
    setup(test, cfg, 4, stall=0)
    s.add('blat', SLOW_RESPONSE)
    test.clock_budget += 50000
    records, details, _ = test.run_case(beats, descriptors, cfg, timing=timing)
    plan_kinds(records, [fm.CMPL_RESULT] * 3)
    handoffs = [r.stages['handoff'] for r in records]
    print('handoffs %s, coarse pass of seq 0 from %d to %d'
          % (handoffs, handoffs[0] + stage_a + 1, handoffs[0] + stage_a + coarse))
    test.wait_all()
    for seq in range(3):
        write_dump(test, cfg, details, seq)
    s.add('blat', 0)
    test.final_checks()
    test.save()


# AN EXPORT CLAIMING PLACES OVER A DUMP BACKLOG
DUMP_FIFO_BEATS = 64

# Dump beats queued when the address channel opens. Behind four export bursts the dump
# overflows from about 6 beats, and from 16 it is ready and goes first, so 12 keeps
# clear of both.
BACKLOG_BEATS = 12


def dump_backlog(work):
    """Every write response 220 clocks after its burst. The next dwell hands off as the
    dump dwell leaves stage A, so stage B refuses it and its export is still written.
    The address channel is stalled from before that take until the dump FIFO holds part
    of its first burst. The export then claims the free places ahead of the dump, which
    is not ready yet, but holds only two of them, so the dump is written whole.

    On an open channel the export bursts become ready one every 32 clocks as stage A
    reads the bank, and the first is answered too soon for the dump to overflow behind
    them. The stall lines them up, as four other bursts answered together would."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    grid = cfg.grids[0]
    sweeps = 6
    timing = stage_timing(build, grid, 10)
    terms = fm.latency_terms(build, grid, sweeps)
    pipeline = 56 + 4 * (build.spec_ii - 1) + fm.clog2(build.n) + fm.clog2(build.k)

    # clocks from the first dwell's stage B start
    lead = 25
    if lead > fm.stage_a_early(build) - 20:
        raise SystemExit('the second handoff is not clear of stage A')
    take = -lead - 3
    # The coarse pass starts a clock after stage B and issues its wrap column first.
    first_code = 1 + build.spec_ii * grid.el_count + pipeline
    release = first_code + build.spec_ii * 4 * BACKLOG_BEATS
    if take + build.n * (build.n + 1) // 2 + 20 >= release:
        raise SystemExit('the export is not whole in its buffer when the channel opens')

    # dump beats queued when the first export burst is answered
    behind = BACKLOG_BEATS + (fm.EXPORT_BURST + SLOW_RESPONSE) // (4 * build.spec_ii)
    if behind <= DUMP_FIFO_BEATS + 4:
        raise SystemExit('no dump overflow behind four export bursts: %d beats' % behind)

    seed = SEEDS[build.name] + 100
    first = lines(build, cfg, LENGTH, seed, emitters=EMITTERS)
    last_first = 1 + 4 * (LENGTH - 1)
    stage_b_first = last_first + terms['front'] + terms['stage_a']
    last_second = stage_b_first - lead - terms['front']
    second = lines(build, cfg, LENGTH, seed + 1, last_second - 4 * (LENGTH - 1) - last_first,
                   emitters=EMITTERS)
    beats = first + second
    descriptors = [dwell(0, 0, sweeps=sweeps, dump=1, export=0),
                   dwell(1, LENGTH, sweeps=sweeps)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg, timing=timing,
                                          refine=ft.refine_result(build))
    plan_kinds(records, [fm.CMPL_RESULT, fm.CMPL_OVERRUN])
    if records[1].stages.get('refused') != 'b' or exported(records) != [1]:
        raise SystemExit('the second dwell is not a stage B overrun with its export')
    print('stage B start of seq 0 at %d, take of seq 1 at %+d, channel open at %+d, '
          '%d dump beats behind four export bursts'
          % (stage_b_first, take, release, behind))

    setup(test, cfg, 4, stall=0)
    s.add('blat', SLOW_RESPONSE)
    for desc in descriptors:
        test.push(desc)
    test.stream(beats)

    # address channel stalled from the second dwell's last beat
    s.add('bp', 100, 0, 0)
    s.add('wait', release + lead + terms['front'])
    s.add('bp', 0, 0, 0)
    finish(test, records, details, trace, cfg)
    write_dump(test, cfg, details, 0)
    s.add('blat', 0)
    test.save()


# ERROR RESPONSES ON EXPORT BURSTS
def bus_error(work):
    """SLVERR on a middle export burst and DECERR on the last one of another dwell. The
    memory keeps the data of an errored burst, so every word still matches, and the
    record carries the export-error flag. The first error while ERROR.BUS is clear is
    captured with the export burst's address and the dwell's ID."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 4
    blocks = blocks_of(build, cfg, 3, SEEDS[build.name] + 70)
    beats = [beat for block in blocks for beat in block]
    descriptors = [dwell(i, LENGTH * i, dump=int(i == 1), push_at=LENGTH * i)
                   for i in range(3)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT] * 3)
    bursts = len(fm.export_bursts(build))
    middle = bursts // 2
    slverr = export_address(0, log2, middle)
    decerr = export_address(1, log2, bursts - 1)
    test.export_errors[0] = ft.EXPORT_ERROR_MUST
    test.export_errors[1] = ft.EXPORT_ERROR_MUST

    bus = 1 << ft.ERROR_BITS['BUS']
    setup(test, cfg, log2)
    s.wr(REG['IRQ_ENABLE'], 1 << ft.IRQ_BITS['BUS'])
    s.add('err_addr', '%x' % slverr, ft.RESP_SLVERR)
    s.add('err_addr', '%x' % decerr, ft.RESP_DECERR)
    test.push(descriptors[0])
    test.stream(blocks[0])
    s.add('wait_records', 1)
    s.rd(REG['CNT_BUS_ERR'], 1)
    s.rd(REG['BUS_ERR_ADDR_LO'], slverr & 0xFFFFFFFF)
    s.rd(REG['BUS_ERR_ADDR_HI'], slverr >> 32)
    s.rd(REG['BUS_ERR_INFO'], descriptors[0].dwell_id | (ft.RESP_SLVERR << 16))
    s.rd(REG['ERROR'], bus, bus)
    s.add('irq', 1)
    s.wr(REG['ERROR'], bus)
    s.wr(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['BUS'])
    s.add('irq', 0)

    # captured again after the clear
    test.push(descriptors[1])
    test.stream(blocks[1])
    s.add('wait_records', 2)
    s.rd(REG['CNT_BUS_ERR'], 2)
    s.rd(REG['BUS_ERR_ADDR_LO'], decerr & 0xFFFFFFFF)
    s.rd(REG['BUS_ERR_ADDR_HI'], decerr >> 32)
    s.rd(REG['BUS_ERR_INFO'], descriptors[1].dwell_id | (ft.RESP_DECERR << 16))
    s.rd(REG['ERROR'], bus, bus)

    # the next export of the slot of the first is clean again
    test.push(descriptors[2])
    test.stream(blocks[2], wait=False)
    finish(test, records, details, trace, cfg)
    write_dump(test, cfg, details, 1)
    s.rd(REG['CNT_BUS_ERR'], 2)
    test.save()


# RECORDS WITHOUT AN EXPORT
def refused(work):
    """Every descriptor asks for the export. A dwell refused at stage B has its export
    written and its overrun record carries no export flag, while a stage A overrun, two
    late records and a profile record have no export, no flag and no count."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    bad = copy.deepcopy(cfg)
    bad.grids[3] = dataclasses.replace(cfg.grids[3], fine_size=cfg.grids[3].fine_size + 1)
    if fm.profile_valid(bad.grids[3], build):
        raise SystemExit('the broken profile is valid')
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 4
    margin = 1000
    timing = stage_timing(build, cfg.grids[0], margin)
    probe = fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=2))
    stage_a, stage_b = timing(probe).stage_a, timing(probe).stage_b
    if stage_b < stage_a + 2 * margin + 1000 or stage_a < 2 * margin + 200:
        raise SystemExit('stage durations leave no room for both overruns')
    seed = SEEDS[build.name] + 80
    spacing = SPACING[build.name]

    # the second dwell hands off after the first has left stage A and while it is searched,
    # the third in the middle of the second's stage A
    first = 64
    first_end = 1 + 4 * (first - 1)
    second = (first_end + T_FRONT + stage_a + margin + 500 - T_FRONT - first_end) // 4
    third = stage_a // 8
    fourth = fifth = LENGTH
    run = first + second + third
    beats = lines(build, cfg, run, seed, emitters=EMITTERS) \
        + lines(build, cfg, fourth, seed + 1, stage_a + stage_b + spacing, emitters=EMITTERS) \
        + lines(build, cfg, fifth, seed + 2, spacing, emitters=EMITTERS)
    late_line = run + 100
    last_line = run + fourth
    descriptors = [dwell(0, 0, first, sweeps=2), dwell(1, first, second, sweeps=2),
                   dwell(2, first + second, third, sweeps=2), dwell(3, run, fourth),
                   dwell(4, 5, 64, late_line), dwell(5, run + 10, 64, late_line),
                   dwell(6, last_line, fifth, last_line, profile=3),
                   dwell(7, last_line + 1, fifth - 1, last_line)]
    sets = [cfg] * 6 + [bad] * 2
    records, details, trace = fm.run_case(build, beats, descriptors, sets, timing=timing)
    plan_kinds(records, [fm.CMPL_RESULT, fm.CMPL_OVERRUN, fm.CMPL_OVERRUN, fm.CMPL_RESULT,
                         fm.CMPL_LATE, fm.CMPL_LATE, fm.CMPL_PROFILE, fm.CMPL_RESULT])
    if [r.stages.get('refused') for r in records[1:3]] != ['b', 'a']:
        raise SystemExit('overruns not at stages B and A')
    if exported(records) != [0, 1, 3, 7]:
        raise SystemExit('exports of %s' % exported(records))

    setup(test, cfg, log2)
    for item in descriptors[:4]:
        test.push(item)
    test.stream(beats[:late_line])
    for item in descriptors[4:6]:
        test.push(item)
    test.stream(beats[late_line:last_line])
    s.add('wait_records', 4)
    for item in descriptors[6:]:
        test.push(item)
    test.program(bad)
    test.stream(beats[last_line:], wait=False)
    test.expect(records, details, cfg=sets)
    test.drops += len(trace.drops)
    test.wait_all()
    test.profile_checks = True
    test.final_checks()
    test.save()


# RESET IN THE MIDDLE OF AN EXPORT
def reset_export(work):
    """The write channels stall while a dwell's export is written, and reset comes with
    export bursts open. An access in the first clock after reset reads the reset values,
    and a clean dwell then writes its export whole."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    seed = SEEDS[build.name] + 90
    setup(test, cfg, 4, stall=0)
    interrupted = lines(build, cfg, LENGTH, seed, emitters=EMITTERS)
    test.push(dwell(0, 0, dump=1))
    test.stream(interrupted, wait=False)
    s.add('wait_stream')
    s.add('bp', 70, 95, 0)
    s.add('wait', T_FRONT + 60)
    test.reset(3)
    s.rd(REG['CNT_EXPORT_SKIP'], 0)
    s.rd(REG['RING_HEAD'], 0)
    s.rd(REG['LEVELS'], 32 << 16)
    for name in ('EXPORT_BASE_LO', 'EXPORT_BASE_HI', 'EXPORT_STRIDE', 'CTRL'):
        s.rd(REG[name], 0)
    s.rd(REG['STATUS'], 0, 0x3)

    beats = lines(build, cfg, LENGTH, seed + 1, first_delay=4, emitters=EMITTERS)
    descriptors = [dwell(0, 0, dump=1)]
    setup(test, cfg, 4)
    records, details, _ = test.run_case(beats, descriptors, cfg)
    plan_kinds(records, [fm.CMPL_RESULT])
    test.wait_all()
    write_dump(test, cfg, details, 0)
    test.final_checks()
    test.save()


TESTS = {
    'top_export_basic': basic,
    'top_export_basic_large': basic,
    'top_export_back_to_back': back_to_back,
    'top_export_back_to_back_large': back_to_back,
    'top_export_ring_full': ring_full,
    'top_export_ring_full_large': ring_full,
    'top_export_tail_clock': tail_clock,
    'top_export_tail_clock_large': tail_clock,
    'top_export_tail_ahead': tail_ahead,
    'top_export_tail_ahead_large': tail_ahead,
    'top_export_draining': draining,
    'top_export_draining_large': draining,
    'top_export_dump_slow': dump_slow,
    'top_export_dump_slow_large': dump_slow,
    'top_export_dump_backlog_large': dump_backlog,
    'top_export_bus_error': bus_error,
    'top_export_bus_error_large': bus_error,
    'top_export_refused': refused,
    'top_export_refused_large': refused,
    'top_export_reset': reset_export,
    'top_export_reset_large': reset_export,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
