#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc  # noqa: E402
import accuracy  # noqa: E402

# Idle clocks ahead of a dwell, longer than either stage of the build.
SPACING = {'small': 20000, 'large': 40000}

CIRCULAR = dict(gamma=45.0, eta=90.0)


def circular(directions):
    return [fm.Emitter(az=az, el=el, **CIRCULAR) for az, el in directions]


def radial_alpha(build):
    return [fm.FULL_CIRCLE * n // build.n for n in range(build.k)]


def standard(test, cfg, keep_reset=()):
    test.script.add('jitter', 20)
    test.script.add('bp', 20, 20, 20)
    test.program(cfg, keep_reset=keep_reset)
    test.ring(4)
    test.reader(True)


def add_dwell(stream, cfg, emitters, count, snr_db, seed, fields, amplitude, rho=3072,
              gap=None):
    re, im, over = gc.emitter_samples(stream.build, rho, cfg.alpha, emitters, count, snr_db,
                                      seed, amplitude)
    delay = None if not stream.beats else gap or SPACING[stream.build.name]
    return stream.dwell(re, im, over, dict(rho=rho, **fields), delay=delay)


# EXPECTED SOURCES FROM THE FLOAT64 MODEL
def float_sources(build, cfg, dwell):
    fine, _ = accuracy.float_estimate(build, cfg, dwell.desc, dwell.re, dwell.im)
    return fine


def describe(valleys, count):
    return ' '.join('(%d, %d)' % (v.az, v.el) for v in valleys[:count]) or 'none'


def expect_float64(test, records, details, cfg, keep_model=()):
    """Hold every source to the float64 model's estimate, with the code range of the
    specification's spectrum around it, where the block reports the model's own sources
    (ft.TopTest.hold), and put the estimate in place of the model's point. Dwells in
    keep_model are left to the acceptance conditions, for a run whose miss the float64
    model shares."""
    build = test.build
    for record in records:
        if record.kind != fm.CMPL_RESULT:
            continue
        dwell, stage, search = details[record.seq]
        grid = cfg.grids[dwell.desc.profile]
        reference = float_sources(build, cfg, dwell)
        print('seq %d: M %d, r %d, specification model %s, float64 model %s'
              % (record.seq, record.sources, record.dim, describe(search.fine, record.sources),
                 describe(reference, record.sources)))
        if record.seq in keep_model:
            continue
        if len(reference) < record.sources:
            raise SystemExit('seq %d: the float64 model has %d valleys for %d sources'
                             % (record.seq, len(reference), record.sources))
        jacobi = fm.stage_a(build, dwell, cfg, solver='jacobi')
        points = []
        for valley in reference[:record.sources]:
            low, high = fm.neighbourhood_range(build, [stage.sub, jacobi.sub], dwell.desc.rho,
                                               grid, valley.az, valley.el, 'ref',
                                               fm.reference_turn(stage.ranked, jacobi))
            points.append((valley.az, valley.el, low, high))
        test.hold(record, points)
        for index, (az, el, low, high) in enumerate(points):
            record.az[index], record.el[index] = az, el
            record.depth_low[index], record.depth_high[index] = low, high


def run(test, stream, cfg, keep_model=(), keep_reset=()):
    standard(test, cfg, keep_reset)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    expect_float64(test, records, details, cfg, keep_model)
    test.wait_all()
    test.final_checks()
    test.save()


# CASES
SIX_DIRECTIONS = [(20, 45), (80, 25), (140, 55), (200, 35), (260, 15), (320, 40)]
THREE_DIRECTIONS = [(40, 25), (160, 15), (280, 20)]


def six_circular(work):
    """Six circular emitters in the large build, automatic and with a fixed count of 6. At
    20 dB eleven of the twelve signal eigenvalues clear the threshold, so the noise form
    keeps five columns."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    emitters = circular(SIX_DIRECTIONS)
    for sources in (0, build.m_max):
        add_dwell(stream, cfg, emitters, 256, 20.0, 1, dict(sources=sources, sweeps=6), 1500.0)
    run(ft.TopTest(work, build), stream, cfg)


def six_circular_strong(work):
    """The same six emitters at 25 dB: all twelve signal eigenvalues count and the valleys
    fall below the resolution of the spectrum code."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    emitters = circular(SIX_DIRECTIONS)
    for sources in (0, build.m_max):
        add_dwell(stream, cfg, emitters, 256, 25.0, 1, dict(sources=sources, sweeps=6), 1500.0)
    run(ft.TopTest(work, build), stream, cfg)


def three_circular(work):
    """Three circular emitters in the small build (six signal eigenvalues, noise form)."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    emitters = circular(THREE_DIRECTIONS)
    for sources in (0, build.m_max):
        add_dwell(stream, cfg, emitters, 256, 20.0, 1, dict(sources=sources, sweeps=6), 1500.0)
    run(ft.TopTest(work, build), stream, cfg)


def three_circular_strong(work):
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    emitters = circular(THREE_DIRECTIONS)
    for sources in (0, build.m_max):
        add_dwell(stream, cfg, emitters, 1024, 30.0, 1, dict(sources=sources, sweeps=6),
                  1500.0)
    run(ft.TopTest(work, build), stream, cfg)


def one_circular(work):
    """One circular emitter at 40 dB in automatic mode: q = 2, one valley below the depth
    threshold, one source."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    add_dwell(stream, cfg, circular([(110, 18)]), 1024, 40.0, 1, dict(sources=0, sweeps=6),
              3000.0)
    run(ft.TopTest(work, build), stream, cfg)


def three_circular_auto_large(work):
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    add_dwell(stream, cfg, circular([(30, 20), (150, 35), (270, 50)]), 1024, 30.0, 1,
              dict(sources=0, sweeps=6), 2000.0)
    run(ft.TopTest(work, build), stream, cfg)


def five_circular(work):
    """Five circular emitters in the large build in automatic mode. The valleys of one
    emitter can hold two fine valleys half a degree apart, and both are below the depth
    threshold. With a merge separation of eight fine steps the record must report five
    sources, one per emitter. The emitters' valleys are near P = 2^-30, and a valley of the
    noise at 345.6 degrees comes to 2^-11, so DEPTH_THRESH is set to 2^-16."""
    build = fm.BUILDS['large']
    cfg = ft.config(build, merge_sep=8, depth_thresh=fm.code_of(2.0 ** -16))
    stream = gc.Stream(build)
    directions = [(20, 45), (92, 25), (164, 55), (236, 35), (308, 15)]
    add_dwell(stream, cfg, circular(directions), 256, 20.0, 2, dict(sources=0, sweeps=6),
              1500.0)
    run(ft.TopTest(work, build), stream, cfg)


def skewed_valley(work):
    """A linear emitter at 45 degrees polarization, azimuth 91 and elevation 9, on radial
    dipoles. Profile 0 has the middle pass and must find it. Profile 1 has none, and there
    the fine window centred on the coarse valley holds no valley: the record reports the
    next-best fine valley, far from the emitter, and so does the float64 model run with the
    same profile."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    cfg.alpha = radial_alpha(build)
    coarse = dict(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=16,
                  fine_step=10, fine_size=41)
    cfg.grids[0] = fm.Grid(mid_step=50, mid_size=21, **coarse)
    cfg.grids[1] = fm.Grid(**coarse)
    emitter = [fm.Emitter(az=91.0, el=9.0, gamma=45.0, eta=0.0)]
    stream = gc.Stream(build)
    for profile in (0, 1):
        # stage B with the middle pass and 41x41 windows takes about 19,000 clocks
        add_dwell(stream, cfg, emitter, 256, 20.0, 1,
                  dict(sources=1, sweeps=6, profile=profile), 3000.0, gap=30000)
    run(ft.TopTest(work, build), stream, cfg, keep_model={1})


def horizon_horizontal(work):
    """A horizontally polarized emitter at elevation 5 degrees on radial dipoles, rho = 0.5,
    8,192 snapshots at 30 dB, fixed count 1 and a 0.2 degree fine step."""
    build = fm.BUILDS['small']
    cfg = ft.config(build)
    cfg.alpha = radial_alpha(build)
    stream = gc.Stream(build)
    add_dwell(stream, cfg, [fm.Emitter(az=200.0, el=5.0, gamma=0.0, eta=0.0)], 8192, 30.0, 1,
              dict(sources=1, sweeps=6), 3000.0, rho=2048)
    run(ft.TopTest(work, build), stream, cfg)


# SNR SWEEP
SWEEP_SNR = (20.0, 30.0, 40.0, 50.0)
SWEEP_LINEAR = {'small': [(60, 12, 30), (200, 22, 70)],
                'large': [(40, 20, 30), (150, 40, 60), (280, 30, 10)]}
SWEEP_CIRCULAR = {'small': [(40, 25), (160, 15), (280, 20)],
                  'large': [(20, 45), (95, 25), (170, 55), (245, 35), (320, 15)]}


def snr_sweep(work, noise_form):
    """Each SNR of the sweep with a fixed count and in automatic mode, every source within
    one fine step of the float64 model and every emitter reported once. Linear emitters span
    one dimension each, so the spectrum uses the signal form. Circular emitters span two
    each, which takes the subspace past K into the noise form."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    stream = gc.Stream(build)
    if noise_form:
        # Valleys of the emitters are near P = 2^-30 and those of the noise reach 2^-11.
        cfg.thresh.depth_thresh = fm.code_of(2.0 ** -16)
        emitters = circular(SWEEP_CIRCULAR[build.name])
    else:
        emitters = [fm.Emitter(az=az, el=el, gamma=gamma, eta=0.0)
                    for az, el, gamma in SWEEP_LINEAR[build.name]]
    for index, snr in enumerate(SWEEP_SNR):
        for sources in (len(emitters), 0):
            add_dwell(stream, cfg, emitters, 1024, snr, 10 + index,
                      dict(sources=sources, sweeps=6), 1500.0)
    test = ft.TopTest(work, build)
    standard(test, cfg)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    expect_float64(test, records, details, cfg)
    forms = {bool(r.flags & (1 << fm.FLAG_NOISE_FORM)) for r in records}
    if forms != {noise_form}:
        raise SystemExit('the sweep does not keep to one spectrum form')
    once_each(records, emitters)
    test.wait_all()
    test.final_checks()
    test.save()


def once_each(records, emitters):
    """Every emitter must be reported exactly once, by the source nearest to it."""
    truth = [(round(e.az * 100) % fm.FULL_CIRCLE, round(e.el * 100)) for e in emitters]
    for record in records:
        nearest = [min(range(len(truth)), key=lambda i: max(
            fm.angle_distance(az, truth[i][0]), abs(el - truth[i][1])))
            for az, el in zip(record.az, record.el)]
        if sorted(nearest) != list(range(len(truth))):
            raise SystemExit('seq %d: sources %s, not one per emitter'
                             % (record.seq, describe_points(record.az, record.el)))


def describe_points(az, el):
    return ' '.join('(%d, %d)' % point for point in zip(az, el)) or 'none'


def run_checked(test, stream, cfg, keep_reset=()):
    standard(test, cfg, keep_reset)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    expect_float64(test, records, details, cfg)
    test.wait_all()
    test.final_checks()
    test.save()
    return records


# MERGE SEPARATION
def separation(work):
    """Two linear emitters whose valleys lie just beyond the merge separation are both
    reported, and two whose valleys lie just inside it are reported once, in automatic
    mode, at 45 dB. The separation is eight fine steps (1.6 degrees), one step below the
    distance of the first pair's valleys and one above that of the second's."""
    build = fm.BUILDS['small']
    cfg = ft.config(build, merge_sep=8)
    sep = cfg.thresh.merge_sep * cfg.grids[0].fine_step
    stream = gc.Stream(build)
    pairs = [(100.0, 101.8), (100.0, 101.4)]
    for index, (first, second) in enumerate(pairs):
        emitters = [fm.Emitter(az=first, el=12.0, gamma=30.0, eta=0.0),
                    fm.Emitter(az=second, el=12.0, gamma=70.0, eta=0.0)]
        add_dwell(stream, cfg, emitters, 2048, 45.0, 20 + index, dict(sources=0, sweeps=8),
                  2500.0)
    test = ft.TopTest(work, build)
    standard(test, cfg)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    # Without the merge both pairs give two valleys, at the distances the test needs.
    for record, wanted, inside in zip(records, (2, 1), (False, True)):
        dwell, stage, search = details[record.seq]
        loose = fm.dataclasses.replace(cfg, thresh=fm.dataclasses.replace(cfg.thresh,
                                                                          merge_sep=0))
        valleys = [v for v in fm.process_result(build, dwell, loose)[2].fine
                   if v.value < cfg.thresh.depth_thresh and abs(v.el - 1200) <= 100]
        distance = fm.angle_distance(valleys[0].az, valleys[1].az) if len(valleys) > 1 else 0
        print('seq %d: %d valleys %d apart without the merge, separation %d, M %d'
              % (record.seq, len(valleys), distance, sep, record.sources))
        if len(valleys) != 2 or (distance < sep) != inside or \
                not sep - 20 <= distance <= sep + 20 or record.sources != wanted:
            raise SystemExit('seq %d does not test the separation' % record.seq)
    expect_float64(test, records, details, cfg)
    test.wait_all()
    test.final_checks()
    test.save()


# RESET THRESHOLDS
def reset_thresholds(work):
    """Automatic count with NOISE_FLOOR, DEPTH_THRESH and MERGE_SEP left at their reset
    values."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    reset = fm.Thresh()
    for name in ('noise_floor', 'depth_thresh', 'merge_sep'):
        setattr(cfg.thresh, name, getattr(reset, name))
    stream = gc.Stream(build)
    if build.name == 'small':
        emitters = [fm.Emitter(az=70.0, el=15.0, gamma=40.0, eta=0.0),
                    fm.Emitter(az=250.0, el=25.0, gamma=45.0, eta=90.0)]
    else:
        emitters = [fm.Emitter(az=30.0, el=20.0, gamma=30.0, eta=0.0),
                    fm.Emitter(az=130.0, el=45.0, gamma=45.0, eta=90.0),
                    fm.Emitter(az=230.0, el=10.0, gamma=60.0, eta=15.0),
                    fm.Emitter(az=320.0, el=60.0, gamma=20.0, eta=0.0)]
    for index, snr in enumerate((25.0, 45.0)):
        add_dwell(stream, cfg, emitters, 1024, snr, 30 + index, dict(sources=0, sweeps=6),
                  1500.0)
    run_checked(ft.TopTest(work, build), stream, cfg,
                keep_reset=('NOISE_FLOOR', 'DEPTH_THRESH', 'MERGE_SEP'))


TESTS = {
    'top_six_circular_large': six_circular,
    'top_six_circular_strong_large': six_circular_strong,
    'top_three_circular': three_circular,
    'top_three_circular_strong': three_circular_strong,
    'top_one_circular': one_circular,
    'top_three_circular_auto_large': three_circular_auto_large,
    'top_five_circular_large': five_circular,
    'top_skewed_valley': skewed_valley,
    'top_horizon_horizontal': horizon_horizontal,
    'top_snr_sweep': lambda work: snr_sweep(work, False),
    'top_snr_sweep_noise': lambda work: snr_sweep(work, True),
    'top_snr_sweep_large': lambda work: snr_sweep(work, False),
    'top_snr_sweep_noise_large': lambda work: snr_sweep(work, True),
    'top_merge_separation': separation,
    'top_reset_thresholds': reset_thresholds,
    'top_reset_thresholds_large': reset_thresholds,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
