#!/usr/bin/env python3
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402

# Idle clocks ahead of a dwell, longer than either stage of the build.
SPACING = {'small': 20000, 'large': 40000}

# Seed offsets of the tests that run on both builds, chosen so that no expected
# record has a decision near its threshold.
SEED_BASE = {'small': 0, 'large': 200}
DUMP_SEEDS = {'small': 28, 'large': 800}

DUMP_FIFO_BEATS = 64


def samples(build, cfg, count, seed, emitters=None, snr_db=20.0, amplitude=3000.0):
    if emitters is None:
        emitters = [fm.Emitter(az=250.0, el=12.0)]
    return ft.emitter_samples(build, cfg, emitters, count, snr_db, seed, amplitude)


def lines(build, cfg, count, seed, first_delay=1, **kwargs):
    re, im, over = samples(build, cfg, count, seed, **kwargs)
    return fm.beats_from_samples(re, im, over, first_delay=first_delay)


def standard(test, cfg, ring_log2=4):
    test.script.add('jitter', 20)
    test.script.add('bp', 20, 20, 20)
    test.program(cfg)
    test.ring(ring_log2)
    test.reader(True)


def finish(test):
    test.wait_all()
    test.final_checks()
    test.save()


# MODEL CASES
def model_case(work, name, extra=None):
    test = ft.TopTest(work)
    stream, cfg, events = gc.CASES[name](name)
    if extra is not None:
        extra(stream, cfg)
    standard(test, cfg)
    test.run_case(stream.beats, stream.descriptors, cfg, events)
    finish(test)


def paper(work):
    """The reference paper's scenario on three dwells with random bearings."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    rng = np.random.default_rng(21)
    for index in range(3):
        emitter = fm.Emitter(az=float(rng.uniform(0, 360)), el=float(rng.uniform(1, 29)),
                             gamma=45.0, eta=15.0)
        re, im, over = samples(build, cfg, 100, 30 + index, [emitter])
        stream.dwell(re, im, over, dict(sources=1, sweeps=5),
                     delay=1 if index == 0 else SPACING['small'])
    test = ft.TopTest(work, build)
    standard(test, cfg)
    test.run_case(stream.beats, stream.descriptors, cfg)
    finish(test)


def sequencing(work):
    """Decimation, a late descriptor, a dropped beat, a gap, a PPS load and
    three dwells that end while the eigen stage is busy."""
    test = ft.TopTest(work)
    stream, cfg, events = gc.CASES['sequencing']('sequencing')
    standard(test, cfg)
    # Four sweeps keep the eigen stage busy for about 4,000 clocks, and every
    # overrun here comes at least 2,000 clocks inside that.
    timing = fm.StageTiming(handoff=20, stage_a=4000, stage_b=8700)
    test.run_case(stream.beats, stream.descriptors, cfg, events, timing=timing)
    finish(test)


def count_rule(stream, cfg):
    cfg.thresh.count_rule = 1


def zero_with_reference(stream, cfg):
    """A normal dwell of the same configuration, for the latency comparison."""
    build = stream.build
    first = stream.descriptors[0]
    re, im, over = samples(build, cfg, 64, 77)
    stream.dwell(re, im, over, dict(sources=2, sweeps=first.sweeps, profile=first.profile),
                 delay=SPACING[build.name])


# SEQUENCING
def back_to_back(work):
    """Three dwells, each starting on the beat after the previous one's last."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 3 * 4096, 5, emitters=[fm.Emitter(az=80.0, el=20.0)])
    descriptors = [fm.Descriptor(dwell_id=0x100 + i, start_time=4096 * i, snapshots=4096,
                                 sources=1, sweeps=5) for i in range(3)]
    standard(test, cfg)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def late_one(work):
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 64, 6) + lines(build, cfg, 200, 7, SPACING[build.name])
    descriptors = [
        fm.Descriptor(dwell_id=1, start_time=0, snapshots=64, sources=1, sweeps=4),
        fm.Descriptor(dwell_id=2, start_time=100, snapshots=64, sources=1, sweeps=4,
                      push_at=150),
        fm.Descriptor(dwell_id=3, start_time=180, snapshots=64, sources=1, sweeps=4,
                      push_at=150),
    ]
    standard(test, cfg)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def late_four(work):
    """Four late descriptors ahead of an on-time one that starts back to back."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 64 + 4096, 8)
    descriptors = [fm.Descriptor(dwell_id=10, start_time=0, snapshots=64, sources=1,
                                 sweeps=4)]
    descriptors += [fm.Descriptor(dwell_id=11 + i, start_time=10 * (i + 1), snapshots=64,
                                  sources=1, sweeps=4) for i in range(4)]
    descriptors.append(fm.Descriptor(dwell_id=15, start_time=64, snapshots=4096, sources=1,
                                     sweeps=4))
    standard(test, cfg)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def pps_late(work):
    """A PPS load makes 16 queued descriptors late while two dwells are in flight."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 2 * 4096 + 64, 9)
    descriptors = [fm.Descriptor(dwell_id=0x200 + i, start_time=4096 * i, snapshots=4096,
                                 sources=1, sweeps=4) for i in range(2)]
    push_line = 4096 + 100
    descriptors += [fm.Descriptor(dwell_id=0x300 + i, start_time=100000 + 100 * i,
                                  snapshots=64, sources=1, sweeps=4, push_at=push_line)
                    for i in range(16)]
    # The pending time lies above 2^32, so the stamps after the load use both
    # halves of the counter.
    pending = (1 << 32) + 1_000_000
    clock = fm.line_clocks(beats)[4096 + 2000]
    events = [fm.Event(0, fm.EVENT_ARM, pending), fm.Event(clock, fm.EVENT_PPS)]
    standard(test, cfg)
    _, _, trace = test.run_case(beats, descriptors, cfg, events)
    test.wait_all()
    test.script.rd(REG['PPS_ARM'], 0)
    test.script.rd(REG['TIME_LO'], trace.next_time & 0xFFFFFFFF)
    test.script.rd(REG['TIME_HI'], trace.next_time >> 32)
    test.final_checks()
    test.save()


def stage_timing(build, grid, margin):
    """Stage durations of a dwell from the specification's latency formula."""
    def timing(dwell):
        return fm.stage_timing(build, grid, dwell.desc.sweeps, margin)
    return timing


def pps_late_three(work):
    """A PPS load makes 16 queued descriptors late while three dwells are in flight: one
    in the search stage, one in the eigen stage and one accumulating."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    # Each dwell's search starts about 2,100 clocks after the search ahead of it ends.
    # The second dwell is then in the eigen stage when the load at line 3,500 comes during
    # the first's search, and the third accumulates across the load. The lines past the
    # first 6,847 come from a stream of their own, so the earlier snapshots do not change
    # with the stage durations.
    eight = fm.stage_timing(build, cfg.grids[0], 8)
    four = fm.stage_timing(build, cfg.grids[0], 4)
    clear = eight.stage_b + fm.STAGE_B_GAP + 2100
    first = 64
    second = -(-clear // 4)
    third = -(-(clear + eight.stage_a - four.stage_a) // 4)
    beats = lines(build, cfg, 6847, 9)
    beats += lines(build, cfg, first + second + third - len(beats), 10, fm.BEAT_SPACING)
    descriptors = [
        fm.Descriptor(dwell_id=0x210, start_time=0, snapshots=first, sources=1, sweeps=8),
        fm.Descriptor(dwell_id=0x211, start_time=first, snapshots=second, sources=1, sweeps=8),
        fm.Descriptor(dwell_id=0x212, start_time=first + second, snapshots=third, sources=1,
                      sweeps=4),
    ]
    # The 16 pushes follow the third dwell's start, so that the queue holds them alone.
    push_line = max(3000, first + second + 8)
    descriptors += [fm.Descriptor(dwell_id=0x310 + i, start_time=100000 + 100 * i,
                                  snapshots=64, sources=1, sweeps=4, push_at=push_line)
                    for i in range(16)]
    pending = (1 << 32) + 2_000_000
    clock = fm.line_clocks(beats)[3500]
    events = [fm.Event(0, fm.EVENT_ARM, pending), fm.Event(clock, fm.EVENT_PPS)]
    timing = stage_timing(build, cfg.grids[0], 2000)
    standard(test, cfg)
    records, _, trace = test.run_case(beats, descriptors, cfg, events, timing=timing)
    if any(r.margins for r in records) or any(r.kind == fm.CMPL_OVERRUN for r in records):
        raise SystemExit('a stage handoff lies close to its decision')
    test.wait_all()
    test.script.rd(REG['PPS_ARM'], 0)
    test.script.rd(REG['TIME_LO'], trace.next_time & 0xFFFFFFFF)
    test.script.rd(REG['TIME_HI'], trace.next_time >> 32)
    test.final_checks()
    test.save()


def overrun(work):
    """Handoffs that find the eigen stage or the search stage busy."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 64 + 1250 + 64, 22) + lines(build, cfg, 256, 21,
                                                           SPACING[build.name])
    descriptors = [
        # result, its search runs while the next two dwells end
        fm.Descriptor(dwell_id=0x60, start_time=0, snapshots=64, sources=1, sweeps=2),
        # ends about 5,000 clocks later: the eigen stage is free, the search is not
        fm.Descriptor(dwell_id=0x61, start_time=64, snapshots=1250, sources=1, sweeps=2),
        # ends 256 clocks after that one, while its eigen stage runs
        fm.Descriptor(dwell_id=0x62, start_time=1314, snapshots=64, sources=1, sweeps=2),
        fm.Descriptor(dwell_id=0x63, start_time=1378, snapshots=256, sources=1, sweeps=2),
    ]
    # Rough stage durations of the small build. Both overruns keep a margin of
    # about 2,000 clocks against them, so exact values are not needed.
    timing = fm.StageTiming(handoff=20, stage_a=2300, stage_b=8700)
    standard(test, cfg)
    test.run_case(beats, descriptors, cfg, timing=timing)
    finish(test)


def overrun_from_formula(work):
    """Overruns placed by the specification's stage durations: a dwell whose handoff finds
    the search stage busy, one that finds the eigen stage busy, between two results."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    grid = cfg.grids[0]
    margin = 1000
    timing = stage_timing(build, grid, margin)
    probe = fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=2))
    stage_a, stage_b = timing(probe).stage_a, timing(probe).stage_b
    if stage_b < stage_a + 2 * margin + 1000 or stage_a < 2 * margin + 200:
        raise SystemExit('stage durations leave no room for both overruns')
    first = 64
    first_end = 1 + 4 * (first - 1)
    front = timing(probe).handoff
    search_start = first_end + front + stage_a
    # the second dwell hands off after the first has left the eigen stage
    second_handoff = search_start + margin + 500
    second = (second_handoff - front - first_end) // 4
    # the third hands off in the middle of the second's eigen stage
    third = stage_a // 8
    fourth = 256
    beats = lines(build, cfg, first + second + third, 22) \
        + lines(build, cfg, fourth, 21, stage_a + stage_b + SPACING[build.name])
    descriptors = [
        fm.Descriptor(dwell_id=0x60, start_time=0, snapshots=first, sources=1, sweeps=2),
        fm.Descriptor(dwell_id=0x61, start_time=first, snapshots=second, sources=1, sweeps=2),
        fm.Descriptor(dwell_id=0x62, start_time=first + second, snapshots=third, sources=1,
                      sweeps=2),
        fm.Descriptor(dwell_id=0x63, start_time=first + second + third, snapshots=fourth,
                      sources=1, sweeps=2),
    ]
    standard(test, cfg)
    records, _, _ = test.run_case(beats, descriptors, cfg, timing=timing)
    kinds = [r.kind for r in records]
    if kinds != [fm.CMPL_RESULT, fm.CMPL_OVERRUN, fm.CMPL_OVERRUN, fm.CMPL_RESULT] or \
            any('stage timing' in r.margins for r in records):
        raise SystemExit('overruns not where they were placed: %s' % kinds)
    finish(test)


# RECORD RING
def late_batch(build, cfg, lates, seed):
    """A result dwell, a batch of late descriptors and a second result dwell."""
    beats = lines(build, cfg, 256, seed) + lines(build, cfg, 256, seed + 1, SPACING[build.name])
    descriptors = [fm.Descriptor(dwell_id=0x40, start_time=0, snapshots=256, sources=1,
                                 sweeps=4)]
    descriptors += [fm.Descriptor(dwell_id=0x41 + i, start_time=10 + i, snapshots=64,
                                  sources=1, sweeps=4, push_at=200) for i in range(lates)]
    descriptors.append(fm.Descriptor(dwell_id=0x41 + lates, start_time=256, snapshots=256,
                                     sources=1, sweeps=4, push_at=200))
    return beats, descriptors


def late_records(work):
    """Only late records: the record path without the eigen and search stages."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats = lines(build, cfg, 300, 19)
    descriptors = [fm.Descriptor(dwell_id=0x500 + i, start_time=7 * i, snapshots=64 + i,
                                 sources=i % (build.m_max + 1), sweeps=2 + i % 7,
                                 push_at=200 + 50 * (i // 8)) for i in range(16)]
    test.program(cfg)
    test.script.add('bp', 30, 30, 30)
    test.ring(2)
    test.reader(True, delay=100, poll=10)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def push_refused(work):
    """Pushes refused for no free slot and for a full queue."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    beats = lines(build, cfg, 300, 23)
    test.program(cfg)
    test.ring(2)
    test.stream(beats)
    end = len(beats)
    # 36 late records: four reach the ring, the other 32 hold every slot
    late = [fm.Descriptor(dwell_id=0x700 + i, start_time=i, snapshots=64, sources=1, sweeps=4,
                          push_at=end) for i in range(36)]
    for desc in late:
        test.push(desc)
    s.add('wait', 500)
    s.rd(REG['LEVELS'], 0)
    refused = fm.Descriptor(dwell_id=0x7FF, start_time=5, snapshots=64, sources=1, sweeps=4)
    test.push(refused, resp=ft.PUSH_NO_SLOT)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_NO_SLOT'], 1 << ft.ERROR_BITS['PUSH_NO_SLOT'])
    test.reader(True)
    s.add('wait_records', 36)
    # 16 queued descriptors fill the queue and the 17th is refused
    future = [fm.Descriptor(dwell_id=0x740 + i, start_time=1_000_000 + 64 * i, snapshots=64,
                            sources=1, sweeps=4, push_at=end) for i in range(16)]
    for desc in future:
        test.push(desc)
    s.rd(REG['LEVELS'], 16 | ((32 - 16) << 16))
    test.push(refused, resp=ft.PUSH_FULL)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_FULL'], 1 << ft.ERROR_BITS['PUSH_FULL'])
    s.rd(REG['CNT_PUSH_REFUSED'], 2)
    # a PPS load past all of them makes the whole queue late at once
    test.arm_pps(2_000_000)
    s.add('pps')
    clock = fm.line_clocks(beats)[-1] + 1000
    events = [fm.Event(0, fm.EVENT_ARM, 2_000_000), fm.Event(clock, fm.EVENT_PPS)]
    records, details, _ = fm.run_case(build, beats, late + future, cfg, events)
    test.expect(records, details, cfg=cfg)
    test.wait_all()
    test.final_checks()
    test.save()


def calibrate(beats, cal):
    """Calibrated copy of the beats, from the specification's rounding and saturation."""
    out = []
    for beat in beats:
        re = np.zeros_like(beat.re)
        im = np.zeros_like(beat.im)
        over = False
        for n, (cr, ci) in enumerate(cal):
            i, q = int(beat.re[n]), int(beat.im[n])
            values = []
            for value in ((i * cr - q * ci + (1 << 15)) >> 16, (i * ci + q * cr + (1 << 15)) >> 16):
                over |= not -32768 <= value <= 32767
                values.append(min(32767, max(-32768, value)))
            re[n], im[n] = values
        tuser = beat.tuser | (fm.TUSER_OVERRANGE if over else 0)
        out.append(fm.Beat(beat.delay, tuser, re, im))
    return out


def calibration(work):
    """Complex gain and phase per channel, one beat saturating."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    rng = np.random.default_rng(31)
    cal = []
    for n in range(build.n):
        gain = rng.uniform(0.8, 1.25)
        phase = np.radians(rng.uniform(-30, 30))
        cal.append((int(round(65536 * gain * np.cos(phase))),
                    int(round(65536 * gain * np.sin(phase)))))
    beats = lines(build, cfg, 512, 24)
    # full scale on the channel with the largest gain saturates in calibration
    loud = max(range(build.n), key=lambda n: abs(complex(*cal[n])))
    beats[300].re[loud] = 32767
    beats[300].im[loud] = 32767
    beats[256].delay = SPACING[build.name]
    descriptors = [fm.Descriptor(dwell_id=0x90, start_time=0, snapshots=256, sources=1,
                                 sweeps=6),
                   fm.Descriptor(dwell_id=0x91, start_time=256, snapshots=256, sources=1,
                                 sweeps=6)]
    s = test.script
    s.add('jitter', 20)
    for n, (cr, ci) in enumerate(cal):
        s.wr(ft.CAL_BASE + 8 * n, cr & 0x3FFFF)
        s.wr(ft.CAL_BASE + 8 * n + 4, ci & 0x3FFFF)
        s.rd(ft.CAL_BASE + 8 * n, cr & 0x3FFFF)
    test.program(cfg)
    test.ring(4)
    test.reader(True)
    # The testbench plays the received beats, the model gets the calibrated ones.
    model_beats = calibrate(beats, cal)
    for desc in descriptors:
        test.push(desc)
    test.stream(beats, wait=False)
    records, details, trace = fm.run_case(build, model_beats, descriptors, cfg)
    test.expect(records, details, cfg=cfg)
    finish(test)


def config_sets(work):
    """Configuration sets: a commit during a dwell applies at the next start, and
    working-set writes without a commit change nothing."""
    build = ft.build_of(work)
    first = ft.config(build)
    second = ft.config(build, auto_thresh=640)
    second.alpha = [(a + 1500) % fm.FULL_CIRCLE for a in first.alpha]
    second.grids[0] = second.grids[2]
    test = ft.TopTest(work, build)
    s = test.script
    s.add('jitter', 20)
    test.program(first)
    test.ring(4)
    test.reader(True)
    spacing = SPACING[build.name]
    emitters = [fm.Emitter(az=320.0, el=18.0)]
    beats = lines(build, first, 256, 25, emitters=emitters) \
        + lines(build, first, 256, 26, spacing, emitters=emitters) \
        + lines(build, first, 256, 27, spacing, emitters=emitters)
    descriptors = [fm.Descriptor(dwell_id=0xA0 + i, start_time=256 * i, snapshots=256,
                                 sources=1, sweeps=6) for i in range(3)]
    for desc in descriptors:
        test.push(desc)
    s.rd(REG['CFG_COMMIT'], 1)
    # the first dwell takes the committed set
    test.stream(beats[:100])
    s.rd(REG['CFG_COMMIT'], 0)
    # a new set, committed while the first dwell runs
    test.program(second)
    s.rd(REG['CFG_COMMIT'], 1)
    test.stream(beats[100:300])
    s.rd(REG['CFG_COMMIT'], 0)
    # working-set writes alone reach no dwell
    test.program(first, commit=False)
    s.rd(ft.ALPHA_BASE, first.alpha[0])
    test.stream(beats[300:])
    for cfg, seqs in ((first, {0}), (second, {1, 2})):
        records, details, _ = fm.run_case(build, beats, descriptors, cfg)
        test.expect([r for r in records if r.seq in seqs], details, cfg=cfg)
    finish(test)


def channel_errors(build, seed):
    """Gain and phase error per channel, and the coefficients that undo it."""
    rng = np.random.default_rng(seed)
    errors = rng.uniform(0.75, 1.3, build.n) * np.exp(1j * rng.uniform(-0.6, 0.6, build.n))
    cal = [(int(round(c.real * 65536)), int(round(c.imag * 65536))) for c in 1.0 / errors]
    return errors, cal


def write_cal(script, cal, channels):
    for n in channels:
        script.wr(ft.CAL_BASE + 8 * n, cal[n][0] & 0x3FFFF)
        script.wr(ft.CAL_BASE + 8 * n + 4, cal[n][1] & 0x3FFFF)


def write_grid(script, profile, grid):
    for index, value in enumerate(ft.grid_words(grid)):
        script.wr(ft.GRID_BASE + ft.GRID_PITCH * profile + 4 * index, value)


def config_back_to_back(work):
    """Back-to-back dwells while software rewrites the calibration of every channel and grid
    profile 0. Each rewrite starts in one dwell and ends in the next, and its commit lands in
    the later dwell, so that dwell keeps the old set in full and the one after it takes the
    new set in full."""
    build = ft.build_of(work)
    identity = [(1 << 16, 0)] * build.n
    first = ft.config(build)
    first.cal = identity
    second = ft.config(build)
    errors_second, second.cal = channel_errors(build, 41)
    second.grids[0] = fm.Grid(az_start=100, az_step=200, az_count=180, el_start=0,
                              el_step=200, el_count=21, fine_step=20, fine_size=15)
    third = ft.config(build)
    errors_third, third.cal = channel_errors(build, 42)
    third.grids[0] = fm.Grid(az_start=0, az_step=300, az_count=120, el_start=200,
                             el_step=300, el_count=9, fine_step=20, fine_size=25)
    sets = [first, first, second, second, third]
    errors = [None, None, errors_second, errors_second, errors_third]

    # Each dwell takes 256 snapshots with a pause in its middle, so it lasts longer than
    # either stage and no handoff overruns, while its first and last beats stay 4 clocks
    # from the neighbouring dwell's.
    snapshots = 256
    pause = 14000
    emitter = [fm.Emitter(az=320.0, el=18.0, gamma=45.0, eta=0.0)]
    beats = []
    for index, error in enumerate(errors):
        x = fm.synthesize(build, 3072, first.alpha, emitter, snapshots, 25.0, 2500.0,
                          np.random.default_rng(80 + index))
        if error is not None:
            x = x * error
        re, im, over = fm.quantize_samples(x)
        part = fm.beats_from_samples(re, im, over, first_delay=1 if index == 0 else 4)
        part[snapshots // 2].delay = pause
        beats += part
    descriptors = [fm.Descriptor(dwell_id=0xB0 + i, start_time=snapshots * i,
                                 snapshots=snapshots, sources=1, sweeps=6)
                   for i in range(len(sets))]

    test = ft.TopTest(work, build)
    s = test.script
    s.add('jitter', 20)
    test.program(first, commit=False)
    write_cal(s, first.cal, range(build.n))
    s.wr(ft.REG['CFG_COMMIT'], 1)
    test.ring(4)
    test.reader(True)
    for desc in descriptors:
        test.push(desc)
    channels = list(range(build.n))
    half = build.n // 2
    boundary = [snapshots * i for i in range(len(sets))]
    for update, target in ((second, 1), (third, 3)):
        # the first half of the rewrite in the dwell before the boundary
        test.stream(beats[len(test.beats):boundary[target] - 4])
        write_cal(s, update.cal, channels[:half])
        # the boundary passes while the rest is written
        test.stream(beats[boundary[target] - 4:boundary[target] + 60], wait=False)
        write_cal(s, update.cal, channels[half:])
        write_grid(s, 0, update.grids[0])
        s.add('wait_stream')
        s.rd(ft.REG['CFG_COMMIT'], 0)
        s.wr(ft.REG['CFG_COMMIT'], 1)
        s.rd(ft.REG['CFG_COMMIT'], 1)
    test.stream(beats[len(test.beats):])
    s.rd(ft.REG['CFG_COMMIT'], 0)
    # working values read back after the last commit
    s.rd(ft.CAL_BASE + 8 * (build.n - 1), third.cal[-1][0] & 0x3FFFF)
    for index, cfg in enumerate(sets):
        if index and cfg is sets[index - 1]:
            continue
        seqs = {i for i, c in enumerate(sets) if c is cfg}
        records, details, _ = fm.run_case(build, beats, descriptors, cfg)
        for record in records:
            if record.seq in seqs and record.kind != fm.CMPL_RESULT:
                raise SystemExit('seq %d is not a result' % record.seq)
        test.expect([r for r in records if r.seq in seqs], details, cfg=cfg)
    finish(test)


def dump_ranges(build, cfg, dwell, stage_a):
    """Range of every coarse code: the specification's bound around the model's
    spectrum from both of its eigensolvers, in grid order."""
    desc = dwell.desc
    grid = cfg.grids[desc.profile]
    az = (grid.az_start + np.arange(grid.az_count) * grid.az_step) % fm.FULL_CIRCLE
    el = grid.el_start + np.arange(grid.el_count) * grid.el_step
    az_grid, el_grid = np.meshgrid(az, el, indexing='ij')
    jacobi = fm.stage_a(build, dwell, cfg, solver='jacobi')
    low, high = fm.code_ranges(build, [stage_a.sub, jacobi.sub], desc.rho, az_grid.ravel(),
                               el_grid.ravel())
    return list(zip(low.tolist(), high.tolist()))


def dump(work):
    """Coarse spectrum dumps of a full-circle grid and of a grid whose last beat
    is part full, beside a dwell that asks for none."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    emitters = [fm.Emitter(az=60.0, el=12.0)]
    spacing = SPACING[build.name]
    beats = lines(build, cfg, 256, 28, emitters=emitters) \
        + lines(build, cfg, 256, 29, spacing, emitters=emitters) \
        + lines(build, cfg, 256, 30, spacing, emitters=emitters)
    descriptors = [
        fm.Descriptor(dwell_id=0xD0, start_time=0, snapshots=256, sources=1, sweeps=6, dump=1),
        fm.Descriptor(dwell_id=0xD1, start_time=256, snapshots=256, sources=1, sweeps=6),
        fm.Descriptor(dwell_id=0xD2, start_time=512, snapshots=256, sources=1, sweeps=6,
                      profile=1, dump=1),
    ]
    points = max(g.az_count * g.el_count for g in cfg.grids)
    stride = 4096 * -(-points // 1024)
    standard(test, cfg)
    test.dump(stride)
    records, details, _ = test.run_case(beats, descriptors, cfg)
    test.wait_all()
    for record in records:
        desc = descriptors[record.seq]
        if not desc.dump:
            continue
        dwell, stage_a, _ = details[record.seq]
        ranges = dump_ranges(build, cfg, dwell, stage_a)
        name = 'dump%d.txt' % record.seq
        with open(os.path.join(work, name), 'w') as handle:
            handle.write('%d\n' % len(ranges))
            handle.writelines('%x %x\n' % pair for pair in ranges)
        test.script.add('check_dump', '%x' % record.seq, name)
    test.final_checks()
    test.save()


def window_grids(build):
    """Profiles whose fine (1) and middle (2) windows span the elevation range exactly."""
    base = fm.Grid(az_start=0, az_step=600, az_count=60, el_start=600, el_step=300, el_count=8,
                   fine_step=20, fine_size=9)
    # The smallest re-centre window, because the reset sizes do not fit these fine steps.
    fine = fm.Grid(az_start=0, az_step=600, az_count=60, el_start=600, el_step=300, el_count=8,
                   fine_step=350, fine_size=7, recentre_along=3, recentre_across=3)
    middle = fm.Grid(az_start=0, az_step=600, az_count=60, el_start=600, el_step=300,
                     el_count=8, mid_step=525, mid_size=5, fine_step=50, fine_size=9,
                     recentre_along=3, recentre_across=3)
    return [base, fine, middle, base]


def variant(cfg, profile, **fields):
    changed = copy.deepcopy(cfg)
    for name, value in fields.items():
        setattr(changed.grids[profile], name, value)
    return changed


def profile_check(work):
    """Profile checks at push and at start: windows that span the elevation range exactly
    run, windows one step past it are refused at push, and a commit between push and start
    that makes a profile invalid gives a profile record in place of the dwell."""
    build = ft.build_of(work)
    inside = ft.config(build)
    inside.grids = window_grids(build)
    # every set writes its whole calibration, because the sets below differ in it
    inside.cal = [(1 << 16, 0)] * build.n
    if not all(fm.profile_valid(g, build) for g in inside.grids):
        raise SystemExit('a window grid is not valid')
    fine_step_out = variant(inside, 1, fine_step=351)
    fine_size_out = variant(inside, 1, fine_size=9)
    mid_step_out = variant(inside, 2, mid_step=526)
    mid_size_out = variant(inside, 2, mid_size=7)
    for cfg, profile in ((fine_step_out, 1), (fine_size_out, 1), (mid_step_out, 2),
                         (mid_size_out, 2)):
        if fm.profile_valid(cfg.grids[profile], build):
            raise SystemExit('an outside variant is valid')
    # The later sets carry other coefficients, so a dwell shows by its eigenvalues
    # which set it used.
    _, fine_size_out.cal = channel_errors(build, 51)
    _, mid_size_out.cal = channel_errors(build, 52)

    test = ft.TopTest(work, build)
    test.profile_checks = True
    s = test.script
    s.add('jitter', 20)
    test.ring(4)
    test.reader(True)
    spacing = SPACING[build.name]
    emitters = [fm.Emitter(az=140.0, el=30.0, gamma=40.0, eta=20.0)]
    length = 128

    seeds = SEED_BASE[build.name]

    def block(seed, delay):
        return lines(build, inside, length, seeds + seed, first_delay=delay, emitters=emitters)

    # at push: one step past the range is refused, for each window and both fields
    refused = fm.Descriptor(dwell_id=0xF0, start_time=1 << 40, snapshots=64, sources=1,
                            sweeps=4)
    for cfg, profile in ((fine_step_out, 1), (mid_step_out, 2), (fine_size_out, 1),
                         (mid_size_out, 2)):
        test.program(cfg)
        refused.profile = profile
        test.push(refused, resp=ft.PUSH_RANGE)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['CNT_PUSH_REFUSED'], 4)
    s.rd(REG['CNT_PROFILE'], 0)

    # the windows that fit exactly run, with their valleys near the range edges
    test.program(inside)
    beats = block(60, 1) + block(61, spacing)
    descriptors = [fm.Descriptor(dwell_id=0xF1, start_time=0, snapshots=length, sources=1,
                                 sweeps=6, profile=1),
                   fm.Descriptor(dwell_id=0xF2, start_time=length, snapshots=length,
                                 sources=1, sweeps=6, profile=2)]
    sets = [inside, inside]
    for desc in descriptors:
        test.push(desc)
    test.stream(beats)

    # at start: fine window one step long, after a commit between push and start
    third = len(beats)
    beats += block(62, spacing)
    later = [fm.Descriptor(dwell_id=0xF3, start_time=2 * length, snapshots=length, sources=1,
                           sweeps=6, profile=1, push_at=third),
             # the same start: the refused dwell's beat goes to no dwell, so this is late
             fm.Descriptor(dwell_id=0xF4, start_time=2 * length, snapshots=length, sources=1,
                           sweeps=6, profile=0, push_at=third)]
    for desc in later:
        test.push(desc)
    test.program(fine_size_out)
    s.rd(REG['CFG_COMMIT'], 1)
    test.stream(beats[third:])
    # the refused dwell applied no set
    s.rd(REG['CFG_COMMIT'], 1)
    s.rd(REG['STATUS'], 1 << 4, 1 << 4)
    s.rd(REG['CNT_PROFILE'], 1)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PROFILE'], 1 << ft.ERROR_BITS['PROFILE'])
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PROFILE'], 1 << ft.IRQ_BITS['PROFILE'])
    descriptors += later
    sets += [fine_size_out, fine_size_out]

    # the next dwell applies the pending set
    fifth = len(beats)
    beats += block(63, spacing)
    desc = fm.Descriptor(dwell_id=0xF5, start_time=3 * length, snapshots=length, sources=1,
                         sweeps=6, profile=0, push_at=fifth)
    test.push(desc)
    test.stream(beats[fifth:])
    s.rd(REG['CFG_COMMIT'], 0)
    descriptors.append(desc)
    sets.append(fine_size_out)

    # at start: middle window one step long, then a dwell on the next beat, with the
    # fine window spanning the range exactly
    sixth = len(beats)
    beats += block(64, spacing) + block(65, 4)
    test.program(inside)
    late = [fm.Descriptor(dwell_id=0xF6, start_time=4 * length, snapshots=length, sources=1,
                          sweeps=6, profile=2, push_at=sixth),
            fm.Descriptor(dwell_id=0xF7, start_time=4 * length + 1, snapshots=length,
                          sources=1, sweeps=6, profile=1, push_at=sixth)]
    for desc in late:
        test.push(desc)
    test.program(mid_size_out)
    s.rd(REG['PUSH_SEQ'], 6)
    test.stream(beats[sixth:])
    descriptors += late
    sets += [mid_size_out, mid_size_out]

    # at start: each window one step (0.01 degree) too wide, each followed by a dwell
    # on the next beat
    for seed, profile, other, broken in ((66, 1, 2, fine_step_out), (68, 2, 0, mid_step_out)):
        split = len(beats)
        beats += block(seed, spacing) + block(seed + 1, 4)
        stamp = fm.run_ingest(beats).accepted[split].stamp
        ident = 0xF0 + len(descriptors) + 1
        pair = [fm.Descriptor(dwell_id=ident, start_time=stamp, snapshots=length, sources=1,
                              sweeps=6, profile=profile, push_at=split),
                fm.Descriptor(dwell_id=ident + 1, start_time=stamp + 1, snapshots=length,
                              sources=1, sweeps=6, profile=other, push_at=split)]
        if profile == 1:
            test.program(inside)
        for desc in pair:
            test.push(desc)
        test.program(broken)
        test.stream(beats[split:], wait=profile == 1)
        descriptors += pair
        sets += [broken, broken]

    records, details, trace = fm.run_case(build, beats, descriptors, sets)
    kinds = [r.kind for r in records]
    want = [fm.CMPL_RESULT, fm.CMPL_RESULT, fm.CMPL_PROFILE, fm.CMPL_LATE, fm.CMPL_RESULT,
            fm.CMPL_PROFILE, fm.CMPL_RESULT, fm.CMPL_PROFILE, fm.CMPL_RESULT,
            fm.CMPL_PROFILE, fm.CMPL_RESULT]
    if kinds != want:
        raise SystemExit('records %s, planned %s' % (kinds, want))
    test.expect(records, details, cfg=sets)
    test.drops += len(trace.drops)
    test.wait_all()
    test.final_checks()
    s.rd(REG['CNT_PUSH_REFUSED'], 4)
    test.save()


def dump_cut(work):
    """Spectrum dumps under a write stall that the testbench holds past the FIFO, with the
    ring full, and on a free bus. Every record's dump-beat count is held against the beats
    found in its dump slot."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    s = test.script
    emitters = [fm.Emitter(az=60.0, el=12.0)]
    spacing = SPACING[build.name]
    blocks = [lines(build, cfg, 256, DUMP_SEEDS[build.name] + i, 1 if i == 0 else spacing,
                    emitters=emitters)
              for i in range(5)]
    beats = [beat for block in blocks for beat in block]
    descriptors = [fm.Descriptor(dwell_id=0xC0 + i, start_time=256 * i, snapshots=256,
                                 sources=1, sweeps=6, dump=1) for i in range(5)]
    records, details, trace = fm.run_case(build, beats, descriptors, cfg)
    for seq in (0, 2, 4):
        dwell, stage_a, _ = details[seq]
        ranges = dump_ranges(build, cfg, dwell, stage_a)
        with open(os.path.join(work, 'dump%d.txt' % seq), 'w') as handle:
            handle.write('%d\n' % len(ranges))
            handle.writelines('%x %x\n' % pair for pair in ranges)

    points = max(g.az_count * g.el_count for g in cfg.grids)
    s.add('jitter', 20)
    test.program(cfg)
    # a ring of one record, so that a single unread record fills it
    test.ring(0)
    test.dump(4096 * -(-points // 1024))
    test.reader(True)
    for desc in descriptors:
        test.push(desc)
    # whole dump on a free bus
    test.stream(blocks[0])
    s.add('wait_records', 1)
    s.add('check_dump', '0', 'dump0.txt')
    # address and data channels stalled from the end of the snapshots until long after
    # the coarse pass, so the FIFO fills and the dump is cut
    test.stream(blocks[1])
    s.add('bp', 100, 100, 0)
    s.add('wait', 2 * spacing)
    s.add('bp', 0, 0, 0)
    s.add('wait_records', 2)
    # with the reader stopped, the third record fills the ring when the fourth dwell's
    # coarse pass starts, so the fourth dump is not written
    test.reader(False)
    test.stream(blocks[2])
    test.stream(blocks[3])
    s.add('wait_strobes', 4)
    s.add('wait', 2000)
    s.add('check_dump', '2', 'dump2.txt')
    test.reader(True)
    s.add('wait_records', 4)
    # whole dump into the reused slot
    test.stream(blocks[4], wait=False)
    # With the address channel held from before the coarse pass until after its
    # last code, the record path states that exactly the FIFO's 64 beats are
    # written. The dump that finds its slot taken writes none.
    test.expect(records, details, cfg=cfg)
    for seq, written in ((1, DUMP_FIFO_BEATS), (3, 0)):
        records[seq].flags |= 1 << fm.FLAG_DUMP_CUT
        records[seq].dump_beats = min(written, records[seq].dump_beats)
    test.wait_all()
    s.add('check_dump', '4', 'dump4.txt')
    test.final_checks()
    test.save()


def ring_slow(work):
    """Ring of four, slow tail, random backpressure on every write channel."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats, descriptors = late_batch(build, cfg, 10, 11)
    test.program(cfg)
    test.script.add('bp', 40, 40, 40)
    test.ring(2)
    test.reader(True, delay=300, poll=20)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def ring_full(work):
    """Records held while the ring is full and software reads nothing."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats, descriptors = late_batch(build, cfg, 14, 13)
    count = len(descriptors)
    test.program(cfg)
    test.ring(2)
    test.run_case(beats, descriptors, cfg)
    s = test.script
    s.add('wait_strobes', count)
    s.add('wait', 2000)
    s.rd(REG['RING_HEAD'], 4)
    s.rd(REG['RING_ISSUE'], 4)
    s.rd(REG['LEVELS'], (32 - count + 4) << 16)
    test.reader(True, delay=50)
    finish(test)


def bus_error(work):
    """SLVERR and DECERR on chosen bursts: the records still retire."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    beats, descriptors = late_batch(build, cfg, 3, 15)
    s = test.script
    test.program(cfg)
    s.wr(REG['IRQ_ENABLE'], 1 << ft.IRQ_BITS['BUS'])
    s.add('err', 1, ft.RESP_SLVERR)
    s.add('err', 3, ft.RESP_DECERR)
    test.ring(4)
    test.reader(True)
    test.run_case(beats, descriptors, cfg)
    test.wait_all()
    test.final_checks()
    # the first error is captured, burst 1 carries seq 1
    first = next(r for r, _, _ in test.records if r.seq == 1)
    address = ft.RING_BASE + 1 * 256
    s.rd(REG['CNT_BUS_ERR'], 2)
    s.rd(REG['BUS_ERR_ADDR_LO'], address & 0xFFFFFFFF)
    s.rd(REG['BUS_ERR_ADDR_HI'], address >> 32)
    s.rd(REG['BUS_ERR_INFO'], first.dwell_id | (ft.RESP_SLVERR << 16))
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['BUS'], 1 << ft.ERROR_BITS['BUS'])
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['BUS'], 1 << ft.IRQ_BITS['BUS'])
    s.add('irq', 1)
    s.wr(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['BUS'])
    s.add('irq', 0)
    test.save()


def reset_traffic(work):
    """Resets with record bursts outstanding and in the middle of a dwell, each
    followed by an access in its first clock, then a clean dwell."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    # late records whose bursts crawl under heavy backpressure
    first = ft.TopTest(work, build)
    first.program(cfg)
    first.script.add('bp', 95, 95, 95)
    first.ring(2)
    beats = lines(build, cfg, 300, 16)
    late = [fm.Descriptor(dwell_id=0x7A0 + i, start_time=i, snapshots=64, sources=1, sweeps=4,
                          push_at=300) for i in range(12)]
    first.run_case(beats, late, cfg)
    first.script.add('wait_strobes', len(late))
    first.script.add('wait', 40)
    first.save_expected('expected0.txt')

    test = ft.TopTest(work, build)
    s = test.script
    s.lines = first.script.lines
    test.clock_budget = first.clock_budget
    test.reset(3)
    s.rd(REG['RING_HEAD'], 0)
    s.rd(REG['RING_ISSUE'], 0)
    s.rd(REG['LEVELS'], 32 << 16)
    s.rd(REG['CNT_LATE'], 0)
    # a reset while a dwell accumulates, with random inputs while it lasts
    standard(test, cfg)
    test.push(fm.Descriptor(dwell_id=0x77, start_time=0, snapshots=1024, sources=1, sweeps=4))
    test.stream(lines(build, cfg, 1024, 17), wait=False)
    s.add('wait', 1500)
    test.reset(10, scramble=True)
    s.rd(REG['TIME_LO'], 0)
    s.rd(REG['LEVELS'], 32 << 16)
    s.rd(REG['RING_HEAD'], 0)
    beats = lines(build, cfg, 128, 18, first_delay=4)
    descriptors = [fm.Descriptor(dwell_id=0x78, start_time=0, snapshots=128, sources=1,
                                 sweeps=4)]
    standard(test, cfg)
    test.run_case(beats, descriptors, cfg)
    finish(test)


def large_target(work):
    model_case(work, 'large_target')


TESTS = {
    'top_paper': paper,
    'top_two_emitters': lambda w: model_case(w, 'two_emitters'),
    'top_three_emitters': lambda w: model_case(w, 'three_emitters'),
    'top_circular_linear': lambda w: model_case(w, 'circular_linear'),
    'top_pair_minimum': lambda w: model_case(w, 'pair_minimum'),
    'top_all_zero': lambda w: model_case(w, 'all_zero', zero_with_reference),
    'top_dead_channel': lambda w: model_case(w, 'dead_channel', zero_with_reference),
    'top_back_to_back': back_to_back,
    'top_late_one': late_one,
    'top_late_four': late_four,
    'top_pps_late': pps_late,
    'top_pps_late_three': pps_late_three,
    'top_late_records': late_records,
    'top_late_records_large': late_records,
    'top_overrun': overrun,
    'top_sequencing': sequencing,
    'top_high_snr': lambda w: model_case(w, 'high_snr_auto'),
    'top_seam': lambda w: model_case(w, 'seam_valley'),
    'top_el_edge': lambda w: model_case(w, 'el_edge_valley'),
    'top_one_cell': lambda w: model_case(w, 'one_cell_pair'),
    'top_middle_pass': lambda w: model_case(w, 'middle_pass'),
    'top_sector': lambda w: model_case(w, 'sector_grid'),
    'top_calibration': calibration,
    'top_config_sets': config_sets,
    'top_config_back_to_back': config_back_to_back,
    'top_dump': dump,
    'top_count_rule': lambda w: model_case(w, 'two_emitters', count_rule),
    'top_push_refused': push_refused,
    'top_ring_slow': ring_slow,
    'top_ring_full': ring_full,
    'top_bus_error': bus_error,
    'top_reset_traffic': reset_traffic,
    'top_large_target': large_target,
    'top_random_init': paper,
    'top_ring_full_large': ring_full,
    'top_bus_error_large': bus_error,
    'top_overrun_large': overrun_from_formula,
    'top_reset_traffic_large': reset_traffic,
    'top_random_init_large': late_one,
    'top_profile_start': profile_check,
    'top_profile_start_large': profile_check,
    'top_dump_cut': dump_cut,
    'top_dump_cut_large': dump_cut,
}


def main(work):
    name = ft.test_name(work)
    TESTS[name](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
