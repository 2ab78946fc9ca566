#!/usr/bin/env python3
import copy
import dataclasses
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import SPACING, DUMP_FIFO_BEATS, dump_ranges, lines, stage_timing  # noqa: E402

EMITTERS = [fm.Emitter(az=60.0, el=12.0)]
SEEDS = {'small': 900, 'large': 950}
BURST_BEATS = 16


def setup(test, cfg, log2, stall=10):
    """Registers, a ring of 2^log2 records, the dump slots and a running reader. The
    backpressure is kept light, so that no dump is cut on a free bus."""
    test.script.add('jitter', 20)
    test.script.add('bp', stall, stall, stall)
    test.program(cfg)
    test.ring(log2)
    test.dump(dump_stride(cfg))
    test.reader(True)


def dump_stride(cfg):
    points = max(g.az_count * g.el_count for g in cfg.grids)
    return 4096 * -(-points // 1024)


def dump_address(cfg, log2, seq, burst=0):
    slot = seq % (1 << log2)
    return (ft.DUMP_BASE + slot * dump_stride(cfg) + burst * BURST_BEATS * 16) % (1 << 40)


def dump_bursts(grid):
    return -(-fm.dump_beats(grid) // BURST_BEATS)


def write_dump(test, cfg, details, seq, beats=None, name=None):
    """Code ranges of a dump in the test folder, cut to its first beats when asked, and
    the check of the slot against them. The file is named after the slot unless a name
    is given."""
    dwell, stage_a, _ = details[seq]
    ranges = dump_ranges(test.build, cfg, dwell, stage_a)
    if beats is not None:
        ranges = ranges[:4 * beats]
    if name is None:
        name = 'dump%d.txt' % seq
    with open(os.path.join(test.work, name), 'w') as handle:
        handle.write('%d\n' % len(ranges))
        handle.writelines('%x %x\n' % pair for pair in ranges)
    test.script.add('check_dump', '%x' % seq, name)


def clear_handoffs(records):
    """Stop when a stage handoff lies near its decision. Decisions of the estimate near
    their thresholds are left to the check after the run."""
    for record in records:
        if 'stage timing' in record.margins:
            raise SystemExit('seq %d lies near a decision (%s)'
                             % (record.seq, ', '.join(record.margins)))


def levels(queued, pending):
    return queued | ((32 - pending) << 16)


# TAIL BEYOND THE ISSUE POINTER
def tail_ahead(work, log2=2):
    """RING_TAIL written beyond RING_ISSUE while dwells complete: the ring looks full, so
    every record is held and the dump of the dwell that runs meanwhile is not written. A
    tail one less than the ring size behind the issue pointer then lets exactly one record
    out, and a tail at the reader's own position lets the rest out in order."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    size = 1 << log2
    spacing = SPACING[build.name]
    seed = SEEDS[build.name]
    length = 256
    first = lines(build, cfg, length, seed, emitters=EMITTERS)
    second = lines(build, cfg, length, seed + 1, spacing, emitters=EMITTERS)
    third = lines(build, cfg, length, seed + 2, spacing, emitters=EMITTERS)
    beats = first + second + third
    split = 200

    def result(seq, start, push_at):
        return fm.Descriptor(dwell_id=0x600 + seq, start_time=start, snapshots=length,
                             sources=1, sweeps=6, dump=1, push_at=push_at)

    def late(seq, start, push_at, dump=0):
        return fm.Descriptor(dwell_id=0x600 + seq, start_time=start, snapshots=64, sources=1,
                             sweeps=4, dump=dump, push_at=push_at)

    # The late records held behind the tail also ask for a dump, which they never get.
    descriptors = [result(0, 0, 0)]
    descriptors += [late(seq, 10 + seq, split) for seq in (1, 2, 3)]
    descriptors += [late(seq, 20 + seq, length, dump=1) for seq in (4, 5, 6)]
    descriptors.append(result(7, length, length))
    descriptors.append(result(8, 2 * length, 2 * length))
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    kinds = [r.kind for r in records]
    if kinds != [fm.CMPL_RESULT] + [fm.CMPL_LATE] * 6 + [fm.CMPL_RESULT] * 2:
        raise SystemExit('records %s not as planned' % kinds)
    clear_handoffs(records)

    setup(test, cfg, log2)

    # normal traffic
    test.push(descriptors[0])
    test.stream(first[:split])
    for desc in descriptors[1:4]:
        test.push(desc)
    test.stream(first[split:])
    s.add('wait_records', 4)
    write_dump(test, cfg, details, 0)
    issue = 4

    # The reader stops and software writes a tail one record beyond the issue pointer.
    # The reader's last tail write must land first, so the test waits for it.
    test.reader(False)
    s.add('wait', 300)
    s.rd(REG['RING_ISSUE'], issue)
    s.rd(REG['RING_HEAD'], issue)
    tails = [issue + 1, issue + 5, issue + size, issue + (1 << 17) - 1, issue + (1 << 31),
             issue - size]
    tails = [t % (1 << 32) for t in sorted(set(tails), key=tails.index)]
    s.wr(REG['RING_TAIL'], tails[0])
    s.add('bus_mark')
    for desc in descriptors[4:8]:
        test.push(desc)
    test.stream(second)
    s.add('wait_strobes', 7)
    s.rd(REG['RING_TAIL'], tails[0])
    s.rd(REG['LEVELS'], levels(0, 4))

    # Tails that a subtraction narrower than 32 bits, or a signed one, would let through.
    # The last is exactly a full ring.
    for tail in tails:
        if fm.ring_issue(issue, 7, tail, log2) != issue:
            raise SystemExit('tail 0x%x lets a record out' % tail)
        s.wr(REG['RING_TAIL'], tail)
        s.add('wait', 300)
        s.rd(REG['RING_ISSUE'], issue)

    # A tail the ring size and one beyond the dwell's own sequence number is also a full
    # ring for its dump, and a subtraction one bit wider than the size would see room for
    # both the record and the dump.
    held = 7
    beyond = held + size + 1
    if fm.ring_room(held, beyond, log2) or fm.ring_room(issue, beyond, log2):
        raise SystemExit('tail 0x%x leaves room' % beyond)
    s.wr(REG['RING_TAIL'], beyond)
    s.add('wait_strobes', 8)
    s.add('wait', 500)
    s.rd(REG['RING_ISSUE'], issue)
    s.rd(REG['RING_HEAD'], issue)
    s.rd(REG['LEVELS'], levels(0, 4))
    s.add('bus_quiet')
    fm.dump_not_written(records[held])

    # a tail one less than the ring size behind the issue pointer: one record goes out
    behind = (issue - (size - 1)) % (1 << 32)
    released = fm.ring_issue(issue, 8, behind, log2)
    if released != issue + 1:
        raise SystemExit('tail %d releases %d records' % (behind, released - issue))
    s.wr(REG['RING_TAIL'], behind)
    s.add('wait', 500)
    s.rd(REG['RING_ISSUE'], released)
    s.rd(REG['RING_HEAD'], released)
    s.add('bus_mark')
    s.add('wait', 300)
    s.add('bus_quiet')
    s.rd(REG['LEVELS'], levels(0, 3))

    # a tail at the reader's own position: the rest goes out in order
    s.add('tail', '%x' % issue)
    test.reader(True)
    s.add('wait_records', 8)

    # normal traffic again, with the dump written into a reused slot
    test.push(descriptors[8])
    test.stream(third, wait=False)
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    test.wait_all()
    write_dump(test, cfg, details, 8)
    test.final_checks()
    test.save()


def tail_at_dwell(work):
    """RING_TAIL beyond RING_ISSUE but equal to the sequence number of the dwell that runs:
    the records are held, and although the dwell's own sequence number is within the ring
    of the tail, RING_ISSUE - RING_TAIL exceeds the ring size, so its dump is not written
    and the record carries the dump-cut flag with no beats."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 2
    spacing = SPACING[build.name]
    seed = SEEDS[build.name] + 30
    length = 256
    first = lines(build, cfg, length, seed, emitters=EMITTERS)
    second = lines(build, cfg, length, seed + 1, spacing, emitters=EMITTERS)
    beats = first + second
    split = 200

    def desc(seq, start, push_at, dump=0):
        return fm.Descriptor(dwell_id=0x680 + seq, start_time=start,
                             snapshots=length if dump else 64, sources=1, sweeps=6 if dump else 4,
                             dump=dump, push_at=push_at)

    descriptors = [desc(0, 0, 0, dump=1)]
    descriptors += [desc(seq, 10 + seq, split) for seq in (1, 2, 3)]
    descriptors += [desc(seq, 20 + seq, length) for seq in (4, 5, 6)]
    descriptors.append(desc(7, length, length, dump=1))
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    kinds = [r.kind for r in records]
    if kinds != [fm.CMPL_RESULT] + [fm.CMPL_LATE] * 6 + [fm.CMPL_RESULT]:
        raise SystemExit('records %s not as planned' % kinds)
    clear_handoffs(records)
    issue, dwell = 4, 7
    if fm.ring_issue(issue, dwell + 1, dwell, log2) != issue or \
            not fm.ring_room(dwell, dwell, log2):
        raise SystemExit('the tail does not split the two checks')

    setup(test, cfg, log2)
    test.push(descriptors[0])
    test.stream(first[:split])
    for item in descriptors[1:4]:
        test.push(item)
    test.stream(first[split:])
    s.add('wait_records', issue)
    write_dump(test, cfg, details, 0)

    test.reader(False)
    s.add('wait', 300)
    s.rd(REG['RING_ISSUE'], issue)
    s.wr(REG['RING_TAIL'], dwell)
    s.add('bus_mark')
    for item in descriptors[4:]:
        test.push(item)
    test.stream(second)
    s.add('wait_strobes', dwell + 1)
    s.add('wait', 500)
    s.rd(REG['RING_ISSUE'], issue)
    s.rd(REG['RING_HEAD'], issue)
    s.rd(REG['LEVELS'], levels(0, dwell + 1 - issue))
    s.add('ring_quiet')

    s.add('tail', '%x' % issue)
    test.reader(True)
    fm.dump_not_written(records[dwell])
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    test.wait_all()
    test.final_checks()
    test.save()


# BUS ERRORS ON DUMP BURSTS
def dump_bus_error(work):
    """SLVERR and DECERR on dump bursts: the beats count as written, the record carries the
    whole count and no cut flag, and the first error while ERROR.BUS is clear is captured.
    A dump cut by a stalled bus counts its errored beats as well."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 4
    spacing = SPACING[build.name]
    seed = SEEDS[build.name] + 10
    length = 256
    # a sector grid leaves the last dump burst part full in the small build
    profiles = [0, 2, 2, 0] if build.name == 'small' else [0, 0, 0, 0]
    blocks = [lines(build, cfg, length, seed + i, 1 if i == 0 else spacing, emitters=EMITTERS)
              for i in range(4)]
    beats = [beat for block in blocks for beat in block]
    descriptors = [fm.Descriptor(dwell_id=0x6A0 + i, start_time=length * i, snapshots=length,
                                 sources=1, sweeps=6, profile=profiles[i], dump=1)
                   for i in range(4)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    if any(r.kind != fm.CMPL_RESULT for r in records):
        raise SystemExit('a dwell is not a result')
    clear_handoffs(records)

    # Burst ordinals: each dwell's dump bursts, then its record. The stalled dump of the
    # last dwell stops at the FIFO's 64 beats.
    counts = [dump_bursts(cfg.grids[p]) for p in profiles]
    counts[3] = DUMP_FIFO_BEATS // BURST_BEATS
    first = [sum(counts[:i]) + i for i in range(4)]
    slverr, decerr = ft.RESP_SLVERR, ft.RESP_DECERR
    errors = [(first[0] + 1, slverr), (first[0] + counts[0] - 1, decerr),
              (first[1] + counts[1] - 1, decerr), (first[1] + counts[1], slverr),
              (first[2], decerr),
              (first[3] + 1, slverr), (first[3] + 3, decerr)]

    bus = 1 << ft.ERROR_BITS['BUS']
    setup(test, cfg, log2)
    s.wr(REG['IRQ_ENABLE'], 1 << ft.IRQ_BITS['BUS'])
    for ordinal, resp in errors:
        s.add('err', ordinal, resp)
    for desc in descriptors:
        test.push(desc)

    # first error: a dump burst of seq 0, then three more while ERROR.BUS is set
    test.stream(blocks[0])
    test.stream(blocks[1])
    s.add('wait_records', 2)
    address = dump_address(cfg, log2, 0, 1)
    s.rd(REG['CNT_BUS_ERR'], 4)
    s.rd(REG['BUS_ERR_ADDR_LO'], address & 0xFFFFFFFF)
    s.rd(REG['BUS_ERR_ADDR_HI'], address >> 32)
    s.rd(REG['BUS_ERR_INFO'], descriptors[0].dwell_id | (slverr << 16))
    s.rd(REG['ERROR'], bus, bus)
    s.add('irq', 1)
    s.wr(REG['ERROR'], bus)
    s.wr(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['BUS'])
    s.rd(REG['ERROR'], 0, bus)
    s.add('irq', 0)

    # the next error after the clear is captured again
    test.stream(blocks[2])
    s.add('wait_records', 3)
    address = dump_address(cfg, log2, 2, 0)
    s.rd(REG['CNT_BUS_ERR'], 5)
    s.rd(REG['BUS_ERR_ADDR_LO'], address & 0xFFFFFFFF)
    s.rd(REG['BUS_ERR_ADDR_HI'], address >> 32)
    s.rd(REG['BUS_ERR_INFO'], descriptors[2].dwell_id | (decerr << 16))
    s.rd(REG['ERROR'], bus, bus)

    # Both write channels are stalled from the end of the snapshots until long after the
    # coarse pass, so the dump stops at the FIFO, and two of its four bursts get errors.
    test.stream(blocks[3])
    s.add('bp', 100, 100, 0)
    s.add('wait', 2 * spacing)
    s.add('bp', 10, 10, 10)
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    cut = records[3]
    cut.flags |= 1 << fm.FLAG_DUMP_CUT
    cut.dump_beats = min(DUMP_FIFO_BEATS, cut.dump_beats)
    test.wait_all()
    for seq in range(3):
        write_dump(test, cfg, details, seq)
    write_dump(test, cfg, details, 3, beats=cut.dump_beats)
    s.rd(REG['CNT_BUS_ERR'], len(errors))
    s.rd(REG['BUS_ERR_INFO'], descriptors[2].dwell_id | (decerr << 16))
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['BUS'], 1 << ft.IRQ_BITS['BUS'])
    test.final_checks()
    test.save()


# DUMP FIELDS OF ERROR RECORDS
def error_dump(work):
    """Every descriptor asks for a dump: two overruns, two late records and a profile
    record carry no dump-cut flag and no dump beats, and nothing is written to their dump
    slots, while the results around them dump in full. The ring holds two records and the
    reader starts late, so the second overrun is held behind a full ring."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    # The profiles of a configuration can share one grid object, so profile 3 gets a copy
    # of its own before it is broken.
    bad = copy.deepcopy(cfg)
    bad.grids[3] = dataclasses.replace(cfg.grids[3], fine_size=cfg.grids[3].fine_size + 1)
    if fm.profile_valid(bad.grids[3], build):
        raise SystemExit('the broken profile is valid')
    test = ft.TopTest(work, build)
    s = test.script
    log2 = 1
    margin = 1000
    timing = stage_timing(build, cfg.grids[0], margin)
    probe = fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=2))
    stage_a, stage_b = timing(probe).stage_a, timing(probe).stage_b
    if stage_b < stage_a + 2 * margin + 1000 or stage_a < 2 * margin + 200:
        raise SystemExit('stage durations leave no room for both overruns')
    spacing = SPACING[build.name]
    seed = SEEDS[build.name] + 20

    # Overruns as in the formula-placed overrun test: the second dwell hands off while the
    # first is searched, the third while the second is in the eigen stage.
    first = 64
    first_end = 1 + 4 * (first - 1)
    front = timing(probe).handoff
    second = (first_end + front + stage_a + margin + 500 - front - first_end) // 4
    third = stage_a // 8
    fourth = 256
    fifth = 256
    run = first + second + third
    beats = lines(build, cfg, run, seed, emitters=EMITTERS) \
        + lines(build, cfg, fourth, seed + 1, stage_a + stage_b + spacing, emitters=EMITTERS) \
        + lines(build, cfg, fifth, seed + 2, spacing, emitters=EMITTERS)
    late_line = run + 100
    last_line = run + fourth

    def desc(seq, start, snapshots, push_at=0, profile=0, sweeps=2):
        return fm.Descriptor(dwell_id=0x6C0 + seq, start_time=start, snapshots=snapshots,
                             sources=1, sweeps=sweeps, profile=profile, dump=1,
                             push_at=push_at)

    descriptors = [desc(0, 0, first), desc(1, first, second), desc(2, first + second, third),
                   desc(3, run, fourth, sweeps=6),
                   desc(4, 5, 64, late_line), desc(5, run + 10, 64, late_line),
                   # refused at its start, and the next dwell starts on the beat after it
                   desc(6, last_line, fifth, last_line, profile=3),
                   desc(7, last_line + 1, fifth - 1, last_line, sweeps=6)]
    sets = [cfg] * 6 + [bad] * 2
    records, details, trace = fm.run_case(build, beats, descriptors, sets, timing=timing)
    kinds = [r.kind for r in records]
    want = [fm.CMPL_RESULT, fm.CMPL_OVERRUN, fm.CMPL_OVERRUN, fm.CMPL_RESULT, fm.CMPL_LATE,
            fm.CMPL_LATE, fm.CMPL_PROFILE, fm.CMPL_RESULT]
    if kinds != want:
        raise SystemExit('records %s, planned %s' % (kinds, want))
    clear_handoffs(records)
    for record in records:
        if record.kind != fm.CMPL_RESULT and (record.dump_beats or
                                              record.flags >> fm.FLAG_DUMP_CUT & 1):
            raise SystemExit('seq %d: the model gives an error record dump fields'
                             % record.seq)

    setup(test, cfg, log2, stall=0)
    test.reader(False)
    for item in descriptors[:4]:
        test.push(item)
    test.stream(beats[:run])
    s.add('wait_strobes', 3)
    s.add('wait', 300)
    s.rd(REG['RING_ISSUE'], 2)
    s.rd(REG['RING_HEAD'], 2)
    test.reader(True)
    s.add('wait_records', 1)
    write_dump(test, cfg, details, 0)

    # The pause ahead of the fourth dwell is counted from here, which only widens the
    # gaps between the dwells.
    test.stream(beats[run:late_line])
    for item in descriptors[4:6]:
        test.push(item)
    test.stream(beats[late_line:last_line])
    s.add('wait_records', 4)
    write_dump(test, cfg, details, 3)
    for item in descriptors[6:]:
        test.push(item)
    test.program(bad)
    test.stream(beats[last_line:], wait=False)
    test.expect(records, details, cfg=sets)
    test.drops += len(trace.drops)
    test.wait_all()
    write_dump(test, sets[7], details, 7)
    test.final_checks()
    test.save()


TESTS = {
    'top_ring_tail_ahead': tail_ahead,
    'top_ring_tail_ahead_large': tail_ahead,
    'top_ring_tail_ahead_wide': lambda work: tail_ahead(work, 16),
    'top_ring_tail_dump': tail_at_dwell,
    'top_ring_tail_dump_large': tail_at_dwell,
    'top_dump_bus_error': dump_bus_error,
    'top_dump_bus_error_large': dump_bus_error,
    'top_error_dump': error_dump,
    'top_error_dump_large': error_dump,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
