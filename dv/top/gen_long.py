#!/usr/bin/env python3
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc  # noqa: E402
import accuracy  # noqa: E402

SPACING = {'small': 20000, 'large': 40000}


def require_spacing(build, grid, sweeps, apart):
    """The model runs these dwells without stage timing, so dwells whose last beats lie
    apart clocks apart must clear both stage bounds of the dwell ahead."""
    timing = fm.stage_timing(build, grid, sweeps)
    bound = max(timing.stage_b + fm.STAGE_B_GAP, timing.stage_a - fm.stage_a_early(build))
    if apart < bound:
        raise SystemExit('dwells %d clocks apart, the stages need %d' % (apart, bound))


def random_emitters(rng, build, grid):
    count = int(rng.integers(1, build.m_max + 1))
    el_top = grid.el_max / 100.0
    emitters = []
    for _ in range(count):
        emitters.append(fm.Emitter(az=float(rng.uniform(0, 360)),
                                   el=float(rng.uniform(0.5, el_top - 0.5)),
                                   gamma=float(rng.uniform(10, 80)),
                                   eta=float(rng.choice([0.0, 15.0, 90.0])),
                                   power_db=float(rng.uniform(-3, 3))))
    return emitters


# Results whose counts and sources must be checked, of 200
CHECKED_TARGET = 180

# Latency limit of the large build's target configuration, in clocks
LATENCY_LIMIT = 36000


def random_dwells(build, cfg, dwells=200):
    """Emitters, SNR and fixed count of each random dwell of the latency run, in order."""
    rng = np.random.default_rng(200)
    for index in range(dwells):
        emitters = random_emitters(rng, build, cfg.grids[0])
        snr_db = float(rng.uniform(20, 40))
        sources = int(rng.integers(0, len(emitters) + 1))
        yield index, emitters, snr_db, sources


def random_dwell(stream, build, cfg, index, emitters, snr_db, sources, delay):
    re, im, over = ft.emitter_samples(build, cfg, emitters, 1024, snr_db, 1000 + index,
                                      amplitude=1500.0)
    return stream.dwell(re, im, over, dict(sources=sources, sweeps=6), delay=delay)


def large_latency(work, dwells=200):
    """Dwells of one configuration with random content: one latency for all, and counts and
    sources checked wherever the model can call them. A fixed count never exceeds the
    emitters, whose extra valleys would be noise, and the SNR of 20 to 40 dB keeps most
    valleys deep against the spectrum bound."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    require_spacing(build, cfg.grids[0], 6, 4 * 1023 + SPACING['large'])
    stream = gc.Stream(build)
    for index, emitters, snr_db, sources in random_dwells(build, cfg, dwells):
        random_dwell(stream, build, cfg, index, emitters, snr_db, sources,
                     1 if index == 0 else SPACING['large'])
    test = run(work, build, cfg, stream, save=False)
    require_checked(test, CHECKED_TARGET)
    # Every result shares one latency, and LATENCY must read the formula's figure for it.
    latency = fm.latency(build, cfg.grids[0], 6)
    print('latency of the target configuration by the formula: %d clocks, limit %d'
          % (latency, LATENCY_LIMIT))
    if latency > LATENCY_LIMIT:
        raise SystemExit('the formula gives %d clocks, above the limit' % latency)
    test.script.rd(ft.REG['LATENCY'], latency)
    test.save()


def latency_dwell(work, chosen):
    """One dwell of the latency run on its own, with its stimulus, descriptor and dwell ID."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    for index, emitters, snr_db, sources in random_dwells(build, cfg, chosen + 1):
        if index == chosen:
            desc = random_dwell(stream, build, cfg, index, emitters, snr_db, sources, 1)
            desc.dwell_id = index + 1
            print('dwell %d: SNR %.2f dB, sources %d, %s'
                  % (index, snr_db, sources,
                     ', '.join('az %.3f el %.3f gamma %.1f eta %.0f power %.2f dB'
                               % (e.az, e.el, e.gamma, e.eta, e.power_db) for e in emitters)))
    run(work, build, cfg, stream)


def require_checked(test, target):
    results = sum(1 for r, _, _ in test.records if r.kind == fm.CMPL_RESULT)
    checked = len(test.contexts)
    print('%d of %d results have counts and sources checked, %d of them with a decision '
          'near its threshold (at least %d required)'
          % (checked, results, test.on_margins, target))
    # A shortfall fails the simulation rather than the generator, so that the latency of
    # every dwell is still measured.
    if checked < target:
        test.script.fail('%d of %d results checked, at least %d required'
                         % (checked, results, target))


def large_back_to_back(work):
    stream, cfg, events = gc.CASES['large_back_to_back']('large_back_to_back')
    snapshots = stream.descriptors[0].snapshots
    require_spacing(stream.build, cfg.grids[0], stream.descriptors[0].sweeps, 4 * snapshots)
    run(work, stream.build, cfg, stream, events)


# Estimates of the paper scenario allowed off the float64 model by more than one fine step
PAPER_MISSES = 2


def paper_accuracy(work, trials=100):
    """The reference paper's scenario: 100 trials, each source held to the float64 model's
    estimate within one fine step with any spectrum code, at most two misses."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    require_spacing(build, cfg.grids[0], 5, 4 * 99 + SPACING['small'])
    rng = np.random.default_rng(100)
    stream = gc.Stream(build)
    for index in range(trials):
        emitter = fm.Emitter(az=float(rng.uniform(0, 360)), el=float(rng.uniform(0.5, 29.5)),
                             gamma=45.0, eta=15.0)
        re, im, over = ft.emitter_samples(build, cfg, [emitter], 100, 20.0, 5000 + index)
        stream.dwell(re, im, over, dict(sources=1, sweeps=5),
                     delay=1 if index == 0 else SPACING['small'])
    test = run(work, build, cfg, stream, save=False)
    for record, _, _ in test.records:
        if record.kind != fm.CMPL_RESULT:
            raise SystemExit('seq %d is not a result' % record.seq)
        dwell = test.details[record.seq][0]
        fine, _ = accuracy.float_estimate(build, cfg, dwell.desc, dwell.re, dwell.im)
        reference = (fine[0].az, fine[0].el)
        test.hold(record, [reference + (0, fm.PCODE_MAX)] if record.sources else [],
                  always=True)
    require_checked(test, trials)
    test.miss_limit = PAPER_MISSES
    test.save()


def pace(beats, descriptors, ahead=8):
    """Push each descriptor once the one `ahead` places before it has started,
    so the queue and the record slots never fill."""
    line_of = {a.stamp: a.line for a in fm.run_ingest(beats).accepted}
    for index in range(ahead, len(descriptors)):
        descriptors[index].push_at = line_of[descriptors[index - ahead].start_time] + 1


def run(work, build, cfg, stream, events=(), save=True, checks=ft.CHECK_ALL):
    pace(stream.beats, stream.descriptors)
    test = ft.TopTest(work, build)
    test.checks = checks
    test.program(cfg)
    test.ring(6)
    test.reader(True)
    _, test.details, _ = test.run_case(stream.beats, stream.descriptors, cfg, events)
    test.wait_all()
    test.final_checks()
    if save:
        test.save()
    return test


TESTS = {
    'long_large_latency': large_latency,
    'long_large_back_to_back': large_back_to_back,
    'long_paper_accuracy': paper_accuracy,
    'top_latency_seq60_large': lambda work: latency_dwell(work, 60),
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
