#!/usr/bin/env python3
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402
from gen_dwells import stage_timing  # noqa: E402

# Idle clocks between dwells, longer than either stage with the grids used here.
SPACING = {'small': 12000, 'large': 40000}

# Registers and bits that fg_top does not name
CNT_PROFILE = 0x0E8
ERROR_PROFILE = 7
IRQ_PROFILE = 6
FLAG_PROFILE = 11
KIND_PROFILE = 3

EMITTER = [fm.Emitter(az=250.0, el=12.0)]


# CONFIGURATION SETS
def identity(build):
    return [(1 << 16, 0)] * build.n


def half_gain(build):
    """Gain 0.5 on every channel and a phase of 40 degrees on the odd ones."""
    cal = []
    for n in range(build.n):
        phase = np.radians(40.0) if n % 2 else 0.0
        cal.append((int(round(32768 * np.cos(phase))), int(round(32768 * np.sin(phase)))))
    return cal


def small_search(build):
    """A coarse grid that keeps the search stage shorter than the eigen stage."""
    cfg = ft.config(build)
    if build.name == 'small':
        cfg.grids[0] = fm.Grid(az_start=0, az_step=300, az_count=120, el_start=0, el_step=300,
                               el_count=11, fine_step=20, fine_size=15)
    return cfg


def with_cal(cfg, cal):
    other = copy.deepcopy(cfg)
    other.cal = list(cal)
    return other


def received(build, cfg, count, seed, cal=None, first_delay=4, emitters=EMITTER, rho=3072):
    """Beats whose calibration with cal gives a clean scene (cal of None is the identity)."""
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, rho, cfg.alpha, emitters, count, 20.0, 3000.0, rng)
    if cal is not None:
        x = x / np.array([complex(re, im) / 65536.0 for re, im in cal])
    re, im, over = fm.quantize_samples(x)
    return fm.beats_from_samples(re, im, over, first_delay=first_delay)


class ReviewTest(ft.TopTest):
    """TopTest with stream segments whose first delay may differ from the model's."""

    def segment(self, beats, wait=True, first_delay=None):
        name = 'beats%d.hex' % self.segments
        self.segments += 1
        with open(os.path.join(self.work, name), 'w') as handle:
            for index, beat in enumerate(beats):
                if index == 0 and first_delay is not None:
                    beat = fm.Beat(first_delay, beat.tuser, beat.re, beat.im)
                handle.write(ft.beat_line(self.build, beat) + '\n')
        self.beats += beats
        self.clock_budget += sum(b.delay for b in beats)
        self.script.add('stream', name)
        if wait:
            self.script.add('wait_stream')

    def write_cal(self, cal):
        for n, (re, im) in enumerate(cal):
            self.script.wr(ft.CAL_BASE + 8 * n, re & 0x3FFFF)
            self.script.wr(ft.CAL_BASE + 8 * n + 4, im & 0x3FFFF)

    def program_set(self, cfg, commit=True, alpha=True):
        s = self.script
        for profile, grid in enumerate(cfg.grids):
            self.write_grid(profile, grid)
        if alpha:
            for k, value in enumerate(cfg.alpha):
                s.wr(ft.ALPHA_BASE + 4 * k, value)
        t = cfg.thresh
        s.wr(REG['AUTO_THRESH'], t.auto_thresh)
        s.wr(REG['NOISE_FLOOR'], t.noise_floor)
        s.wr(REG['SIGNAL_FLOOR'], t.signal_floor)
        s.wr(REG['DEAD_FLOOR'], t.dead_floor)
        s.wr(REG['DEPTH_THRESH'], t.depth_thresh)
        s.wr(REG['COUNT_RULE'], t.count_rule)
        self.write_cal(cfg.cal or identity(self.build))
        if commit:
            s.wr(REG['CFG_COMMIT'], 1)

    def write_grid(self, profile, grid):
        for index, value in enumerate(ft.grid_words(grid)):
            self.script.wr(ft.GRID_BASE + ft.GRID_PITCH * profile + 4 * index, value)
        self.write_recentre(profile, grid)

    def expect_sets(self, records, details, sets):
        for record in records:
            self.expect([record], details, cfg=sets[record.seq])

    def model(self, descriptors, sets, events=()):
        records, details, trace = fm.run_case(self.build, self.beats, descriptors, sets, events)
        self.drops += len(trace.drops)
        return records, details, trace

    def finish(self, extra=None):
        self.wait_all()
        if extra is not None:
            extra()
        self.final_checks()
        self.save()


def first_line(beats):
    return len(beats)


# CALIBRATION AND PPS
def cal_pps_running(work):
    """Each running dwell is crossed by a PPS load, and a queued descriptor starts on a
    stamp that the load gives to one of its remaining beats, so it is late. A set committed
    while the dwell runs must reach neither that dwell nor the late record, and must reach
    the next dwell that starts."""
    build = ft.build_of(work)
    plain = small_search(build)
    sets = {'A': with_cal(plain, identity(build)), 'B': with_cal(plain, half_gain(build))}
    test = ReviewTest(work, build)
    s = test.script
    snapshots = 256
    # dwell set, line of the commit, line of the load, pending time and the running beat
    # whose loaded stamp the late descriptor takes
    plan = [('A', 40, 100, 1_000_000, 140),
            ('B', 20, 200, (1 << 32) + 2_000_000, 200),
            ('A', 10, 30, (1 << 32) + 3_000_000, 255),
            ('B', None, None, None, None)]

    beats = []
    for index, (name, _, _, _, _) in enumerate(plan):
        cal = sets[name].cal
        beats += received(build, plain, snapshots, 60 + index, cal=None if name == 'A' else cal,
                          first_delay=1 if index == 0 else SPACING[build.name])
    clocks = fm.line_clocks(beats)
    events = []
    for index, (_, commit, load, pending, _) in enumerate(plan):
        if load is None:
            continue
        base = index * snapshots
        events.append(fm.Event(clocks[base + commit - 1] + 1, fm.EVENT_ARM, pending))
        events.append(fm.Event(clocks[base + load], fm.EVENT_PPS))
    trace = fm.run_ingest(beats, events)
    stamp = {a.line: a.stamp for a in trace.accepted}

    descriptors = []
    dwell_sets = []
    for index, (name, _, _, _, late_line) in enumerate(plan):
        base = index * snapshots
        descriptors.append(fm.Descriptor(dwell_id=0x100 + index, start_time=stamp[base],
                                         snapshots=snapshots, sources=1, sweeps=6))
        dwell_sets.append(sets[name])
        if late_line is not None:
            descriptors.append(fm.Descriptor(dwell_id=0x180 + index,
                                             start_time=stamp[base + late_line],
                                             snapshots=64, sources=1, sweeps=6))
            dwell_sets.append(sets[plan[index + 1][0]])

    test.program_set(sets['A'])
    test.ring(4)
    for desc in descriptors:
        test.push(desc)
    for index, (_, _, load, _, _) in enumerate(plan):
        if load is not None:
            s.add('pps_beat', index * snapshots + load, 0)
    for index, (_, commit, _, pending, _) in enumerate(plan):
        base = index * snapshots
        if commit is None:
            test.segment(beats[base:base + snapshots])
            continue
        test.segment(beats[base:base + commit])
        s.rd(REG['CFG_COMMIT'], 0)
        # the other set, committed while this dwell runs
        test.write_cal(sets[plan[index + 1][0]].cal)
        s.wr(REG['CFG_COMMIT'], 1)
        test.arm_pps(pending)
        test.segment(beats[base + commit:base + snapshots])
        s.rd(REG['PPS_ARM'], 0)
        s.rd(REG['CFG_COMMIT'], 1)
    records, details, trace = test.model(descriptors, dwell_sets, events)
    kinds = [r.kind for r in records]
    if kinds != [fm.CMPL_RESULT, fm.CMPL_LATE] * 3 + [fm.CMPL_RESULT]:
        raise SystemExit('unexpected record kinds %s' % kinds)
    test.expect_sets(records, details, dwell_sets)
    test.reader(True)

    def time_check():
        s.rd(REG['TIME_LO'], trace.next_time & 0xFFFFFFFF)
        s.rd(REG['TIME_HI'], trace.next_time >> 32)
        s.rd(REG['CFG_COMMIT'], 0)
    test.finish(time_check)


def cal_late_head(work):
    """The queue holds D, whose start has passed once a PPS load lands, and E, whose start
    is the stamp of the beat that carries the load. E starts on that beat with the set
    committed before it, and D completes as a late record."""
    build = ft.build_of(work)
    plain = small_search(build)
    sets = {'A': with_cal(plain, identity(build)), 'B': with_cal(plain, half_gain(build))}
    test = ReviewTest(work, build)
    s = test.script
    snapshots = 256
    lead = 120  # beats ahead of the load that no dwell takes
    pending = 5_000_000
    beats = received(build, plain, lead, 70, first_delay=1)
    beats += received(build, plain, snapshots, 71, cal=sets['B'].cal)
    beats += received(build, plain, snapshots, 72, cal=sets['B'].cal,
                      first_delay=SPACING[build.name])
    clocks = fm.line_clocks(beats)
    events = [fm.Event(clocks[lead - 21] + 1, fm.EVENT_ARM, pending),
              fm.Event(clocks[lead], fm.EVENT_PPS)]
    trace = fm.run_ingest(beats, events)
    stamp = {a.line: a.stamp for a in trace.accepted}
    if stamp[lead] != pending:
        raise SystemExit('the load does not give the pending time to its beat')
    descriptors = [
        fm.Descriptor(dwell_id=0x2D, start_time=pending - 10, snapshots=64, sources=1, sweeps=6),
        fm.Descriptor(dwell_id=0x2E, start_time=pending, snapshots=snapshots, sources=1,
                      sweeps=6),
        # a dwell after E keeps the set that E applied
        fm.Descriptor(dwell_id=0x2F, start_time=stamp[lead + snapshots], snapshots=snapshots,
                      sources=1, sweeps=6),
    ]
    dwell_sets = [sets['B'], sets['B'], sets['B']]
    test.program_set(sets['A'])
    test.ring(4)
    test.segment(beats[:lead - 20])
    test.write_cal(sets['B'].cal)
    s.wr(REG['CFG_COMMIT'], 1)
    test.arm_pps(pending)
    for desc in descriptors:
        test.push(desc)
    s.add('pps_beat', lead, 0)
    test.segment(beats[lead - 20:])
    records, details, _ = test.model(descriptors, dwell_sets, events)
    kinds = [r.kind for r in records]
    print('model records: %s' % ', '.join('seq %d kind %d' % (r.seq, r.kind) for r in records))
    test.expect_sets(records, details, dwell_sets)
    test.reader(True)
    test.finish(lambda: s.rd(REG['PPS_ARM'], 0))
    if kinds != [fm.CMPL_LATE, fm.CMPL_RESULT, fm.CMPL_RESULT]:
        print('the model does not start E on the loaded beat')


def cal_commit_race(work):
    """CFG_COMMIT near the first beat of a dwell, in several dwells. Before the beat, the
    write's response comes 1 to 8 clocks ahead of the beat on s_axis. After it, the write
    is offered 5 to 8 clocks after the beat, once the beat has reached the sequencer. Each
    dwell must use the set pending at its start."""
    build = ft.build_of(work)
    plain = small_search(build)
    sets = [with_cal(plain, identity(build)), with_cal(plain, half_gain(build))]
    test = ReviewTest(work, build)
    s = test.script
    snapshots = 128
    # commit offset and committed set of each dwell; a dwell after a late commit has none
    plan = [(-8, 1), (5, 0), (None, None), (-7, 1), (6, 0), (None, None), (-6, 1), (7, 0),
            (None, None), (-5, 1), (8, 0), (None, None), (-4, 1), (-3, 0), (-2, 1), (-1, 0)]
    committed = 0
    order = []
    for offset, which in plan:
        if offset is not None and offset < 0:
            committed = which
        order.append(committed)
        if offset is not None and offset > 0:
            committed = which

    beats = []
    for index, which in enumerate(order):
        beats += received(build, plain, snapshots, 90 + index,
                          cal=None if which == 0 else sets[1].cal,
                          first_delay=1 if index == 0 else SPACING[build.name])
    descriptors = [fm.Descriptor(dwell_id=0x300 + i, start_time=snapshots * i,
                                 snapshots=snapshots, sources=1, sweeps=6)
                   for i in range(len(order))]
    dwell_sets = [sets[which] for which in order]

    test.program_set(sets[0])
    test.ring(4)
    for desc in descriptors:
        test.push(desc)
    # No other bus traffic may delay the commit, so the ring reader runs only at the end
    # and the bus has no random delays.
    for index, (offset, which) in enumerate(plan):
        part = beats[index * snapshots:(index + 1) * snapshots]
        if offset is None:
            test.segment(part)
        elif offset < 0:
            test.write_cal(sets[which].cal)
            s.note('dwell %d commit response %d clocks ahead of its first beat' % (index, -offset))
            s.wr(REG['CFG_COMMIT'], 1)
            test.segment(part, first_delay=-offset)
        else:
            test.write_cal(sets[which].cal)
            s.note('dwell %d commit offered %d clocks after its first beat' % (index, offset))
            # stream takes one clock, so the write is offered offset clocks after the beat
            test.segment(part, wait=False, first_delay=4)
            s.add('wait', offset + 2)
            s.wr(REG['CFG_COMMIT'], 1)
            s.add('wait_stream')
        s.add('wait', SPACING[build.name])
    records, details, _ = test.model(descriptors, dwell_sets)
    if any(r.kind != fm.CMPL_RESULT for r in records):
        raise SystemExit('a dwell of the race is not a result')
    test.expect_sets(records, details, dwell_sets)
    test.reader(True)
    test.finish()


# SEARCH
def zenith_two_windows(work):
    """An emitter at the zenith and a weaker one at azimuth 200 and elevation 86 degrees,
    on the large build's target grid with a fine step of 0.2 degree. The second emitter's
    fine window then reaches the zenith row, so two windows hold a zenith valley, and the
    zenith must be reported once."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    # At the target's 0.1-degree step only a window centred above 88 degrees reaches the
    # zenith row, and an emitter that close shares its null with the zenith emitter.
    for grid in cfg.grids:
        grid.fine_step = 20
    test = ReviewTest(work, build)
    rho = 6144
    emitters = [fm.Emitter(az=0.0, el=90.0, gamma=45.0, eta=15.0, power_db=6.0),
                fm.Emitter(az=200.0, el=86.0, gamma=30.0, eta=60.0, power_db=-6.0)]
    beats = []
    descriptors = []
    for index, sources in enumerate((2, 0)):
        beats += received(build, cfg, 1024, 130 + index, emitters=emitters, rho=rho,
                          first_delay=1 if index == 0 else SPACING[build.name])
        descriptors.append(fm.Descriptor(dwell_id=0x90 + index, start_time=1024 * index,
                                         snapshots=1024, rho=rho, sources=sources, sweeps=6))
    test.program_set(cfg)
    test.ring(4)
    test.reader(True)
    for desc in descriptors:
        test.push(desc)
    test.segment(beats)
    records, details, _ = test.model(descriptors, [cfg, cfg])
    for record in records:
        dwell, _, search = details[record.seq]
        print('seq %d: fine valleys %s, reported %s' % (
            record.seq, ' '.join('(%d, %d)' % (v.az, v.el) for v in search.fine),
            ' '.join('(%d, %d)' % p for p in zip(record.az, record.el))))
        zenith = sum(1 for el in record.el if el == fm.ZENITH)
        if zenith != 1:
            print('seq %d: the model reports the zenith %d times' % (record.seq, zenith))
    test.expect_sets(records, details, [cfg, cfg])
    test.finish()


# POINTING ANGLES
def alpha_reset(work):
    """Pointing angles left at reset make det G0 zero: a no-source record with flag 9 in
    automatic and fixed-count mode, at the latency of a normal dwell."""
    build = ft.build_of(work)
    normal = ft.config(build)
    parallel = copy.deepcopy(normal)
    parallel.alpha = [0] * build.k
    test = ReviewTest(work, build)
    s = test.script
    beats = received(build, normal, 256, 120, first_delay=1)
    beats += received(build, normal, 256, 121, first_delay=SPACING[build.name])
    beats += received(build, normal, 256, 122, first_delay=SPACING[build.name])
    descriptors = [fm.Descriptor(dwell_id=0xA0, start_time=0, snapshots=256, sources=0,
                                 sweeps=6),
                   fm.Descriptor(dwell_id=0xA1, start_time=256, snapshots=256,
                                 sources=build.m_max - 1, sweeps=6),
                   fm.Descriptor(dwell_id=0xA2, start_time=512, snapshots=256, sources=1,
                                 sweeps=6)]
    dwell_sets = [parallel, parallel, normal]
    test.program_set(parallel, alpha=False)
    test.ring(4)
    test.reader(True)
    for desc in descriptors:
        test.push(desc)
    test.segment(beats[:512])
    s.rd(ft.ALPHA_BASE, 0)
    test.program_set(normal)
    test.segment(beats[512:])
    records, details, _ = test.model(descriptors, dwell_sets)
    for record in records[:2]:
        if not record.flags & (1 << fm.FLAG_DETG_LOW) or record.sources or record.dim:
            raise SystemExit('seq %d is not a no-source record with flag 9' % record.seq)
    test.expect_sets(records, details, dwell_sets)
    grid = normal.grids[0]
    timing = stage_timing(build, grid, 0)(details[2][0])
    latency = timing.handoff + timing.stage_a + timing.stage_b + 1

    def latency_check():
        s.rd(REG['LATENCY'], latency)
    test.finish(latency_check)


# PROFILE RANGES
def baseline_grid():
    """The smallest re-centre window, so that the reset sizes decide none of the cases."""
    return fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=16,
                   fine_step=20, fine_size=21, recentre_along=3, recentre_across=3)


def edit(**fields):
    grid = baseline_grid()
    for key, value in fields.items():
        setattr(grid, key, value)
    return grid


RANGE_CASES = [
    # azimuth
    ('az_count 1', edit(az_count=1)),
    ('az_count 0', edit(az_count=0)),
    ('az_step 1', edit(az_step=1, az_count=1)),
    ('az_step 0', edit(az_step=0, az_count=1)),
    ('az_start 35999', edit(az_start=35999)),
    ('az_start 36000', edit(az_start=36000)),
    ('az span 36000', edit(az_step=36, az_count=1000)),
    ('az span 36036', edit(az_step=36, az_count=1001)),
    ('az span 36200', edit(az_count=181)),
    # elevation
    ('el_count 64', edit(el_step=100, el_count=64)),
    ('el_count 65', edit(el_step=100, el_count=65)),
    ('el_count 0', edit(el_count=0)),
    ('el_step 0', edit(el_step=0)),
    ('el top 9000', edit(el_start=6000)),
    ('el top 9001', edit(el_start=6001)),
    ('el top 9200', edit(el_start=200, el_step=600, el_count=16)),
    # fine window
    ('fine 3', edit(fine_size=3)),
    ('fine 63', edit(fine_size=63, fine_step=40)),
    ('fine 1', edit(fine_size=1)),
    ('fine 65', edit(fine_size=65, fine_step=40)),
    ('fine even', edit(fine_size=20)),
    ('fine_step 0', edit(fine_step=0)),
    ('fine fits', edit(fine_step=150)),
    ('fine too wide', edit(fine_step=151)),
    # middle window
    ('mid 3', edit(mid_size=3, mid_step=1)),
    ('mid 63', edit(mid_size=63, mid_step=40)),
    ('mid 1', edit(mid_size=1, mid_step=100)),
    ('mid 65', edit(mid_size=65, mid_step=40)),
    ('mid even', edit(mid_size=4, mid_step=100)),
    ('mid_step 0', edit(mid_size=3, mid_step=0)),
    ('mid fits', edit(mid_size=9, mid_step=375)),
    ('mid too wide', edit(mid_size=9, mid_step=376)),
]

# Profiles that become invalid after the push, one new rule each
LATE_BREAKS = [
    ('az_start 36000', edit(az_start=36000)),
    ('az span 36200', edit(az_count=181)),
    ('az_step 0', edit(az_step=0)),
    ('el top 9001', edit(el_start=6001)),
    ('mid_step 0', edit(mid_size=3, mid_step=0)),
]


def profile_ranges(work):
    """Pushes with a profile just inside and just outside each validity range, then
    commits between push and start that make a pushed profile invalid."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids[1] = baseline_grid()
    test = ReviewTest(work, build)
    s = test.script
    test.program_set(cfg)
    test.ring(4)
    test.reader(True)
    descriptors = []
    dwell_sets = []
    profile_seqs = {}

    # PUSH CHECK
    beats = received(build, cfg, 16, 130, first_delay=1)
    test.segment(beats)
    refused = 0
    batch = 0
    for name, grid in RANGE_CASES:
        set_now = copy.deepcopy(cfg)
        set_now.grids[1] = grid
        s.note('profile %s' % name)
        test.write_grid(1, grid)
        s.wr(REG['CFG_COMMIT'], 1)
        desc = fm.Descriptor(dwell_id=0x400 + len(descriptors) + refused, start_time=3,
                             snapshots=64, sources=1, sweeps=6, profile=1,
                             push_at=len(test.beats))
        if fm.profile_valid(grid, build):
            test.push(desc)
            descriptors.append(desc)
            dwell_sets.append(set_now)
            batch += 1
        else:
            test.push(desc, resp=ft.PUSH_RANGE)
            refused += 1
        if batch == 8:
            # beats step the counter, so the late descriptors leave the queue
            test.segment(received(build, cfg, 8, 131 + len(descriptors)))
            batch = 0
    test.segment(received(build, cfg, 8, 140))
    s.rd(REG['CNT_PUSH_REFUSED'], refused)
    bits = 1 << ft.ERROR_BITS['PUSH_RANGE']
    s.rd(REG['ERROR'], bits, bits)
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PUSH'], 1 << ft.IRQ_BITS['PUSH'])
    s.wr(REG['ERROR'], bits)
    print('%d pushes refused, %d accepted' % (refused, len(descriptors)))

    # CHECK AT START
    # D is pushed with a valid profile 2, a commit breaks it, and D completes as a
    # profile record on its start beat. E, on profile 0, starts later on the pending set.
    spacing = SPACING[build.name]
    for index, (name, grid) in enumerate(LATE_BREAKS):
        broken = copy.deepcopy(cfg)
        broken.grids[2] = grid
        start = len(test.beats)
        part = received(build, cfg, 8 + 256, 150 + index, first_delay=spacing)
        d_start = start + 4
        e_start = start + 8
        s.note('profile broken after push: %s' % name)
        test.write_grid(2, baseline_grid())
        s.wr(REG['CFG_COMMIT'], 1)
        d = fm.Descriptor(dwell_id=0x500 + index, start_time=d_start, snapshots=64, sources=1,
                          sweeps=6, profile=2, push_at=start)
        e = fm.Descriptor(dwell_id=0x580 + index, start_time=e_start, snapshots=256, sources=1,
                          sweeps=6, profile=0, push_at=start)
        test.push(d)
        test.push(e)
        test.write_grid(2, grid)
        s.wr(REG['CFG_COMMIT'], 1)
        profile_seqs[len(descriptors)] = d
        # the model is given D as late, and its record is turned into a profile record
        descriptors.append(fm.Descriptor(**dict(vars(d), start_time=0)))
        dwell_sets.append(cfg)
        descriptors.append(e)
        dwell_sets.append(broken)
        test.segment(part[:6])
        # the profile record applies no pending set
        s.rd(REG['CFG_COMMIT'], 1)
        test.segment(part[6:])
        s.rd(REG['CFG_COMMIT'], 0)
    records, details, _ = test.model(descriptors, dwell_sets)
    for record in records:
        if record.seq in profile_seqs:
            if record.kind != fm.CMPL_LATE:
                raise SystemExit('seq %d: the model did not reject D' % record.seq)
            d = profile_seqs[record.seq]
            record.kind = KIND_PROFILE
            record.flags = 1 << FLAG_PROFILE
            record.start_time = d.start_time
        elif record.kind != (fm.CMPL_LATE if record.start_time == 3 else fm.CMPL_RESULT):
            raise SystemExit('seq %d: unexpected kind %d' % (record.seq, record.kind))
    test.expect_sets(records, details, dwell_sets)
    profiles = len(profile_seqs)

    def profile_checks():
        s.rd(CNT_PROFILE, profiles)
        s.rd(REG['ERROR'], 1 << ERROR_PROFILE, 1 << ERROR_PROFILE)
        s.rd(REG['IRQ_STATUS'], 1 << IRQ_PROFILE, 1 << IRQ_PROFILE)
    test.finish(profile_checks)


TESTS = {
    'top_cal_pps_running': cal_pps_running,
    'top_cal_late_head': cal_late_head,
    'top_cal_commit_race': cal_commit_race,
    'top_zenith_two_windows': zenith_two_windows,
    'top_alpha_reset': alpha_reset,
    'top_profile_ranges': profile_ranges,
    'top_profile_ranges_large': profile_ranges,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
