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


def standard(test, cfg):
    test.script.add('jitter', 20)
    test.script.add('bp', 20, 20, 20)
    test.program(cfg)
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


def distinct(valleys, separation):
    """Valleys with every one closer than separation to a deeper one left out."""
    kept = []
    for valley in valleys:
        if all(fm.angle_distance(valley.az, other.az) > separation
               or abs(valley.el - other.el) > separation for other in kept):
            kept.append(valley)
    return kept


def expect_float64(test, records, details, cfg, keep_model=(), separation=0):
    """Replace the angles of every reported source by the float64 model's estimate, with the
    code range of the specification's spectrum around it. Dwells in keep_model keep the
    model's own sources, for a run whose miss the float64 model shares. With a separation,
    valleys of one emitter count once and the source count follows the emitters."""
    build = test.build
    for record in records:
        if record.kind != fm.CMPL_RESULT:
            continue
        if record.margins:
            raise SystemExit('seq %d: decision near its threshold (%s)'
                             % (record.seq, ', '.join(record.margins)))
        dwell, stage, search = details[record.seq]
        grid = cfg.grids[dwell.desc.profile]
        reference = float_sources(build, cfg, dwell)
        print('seq %d: M %d, r %d, specification model %s, float64 model %s'
              % (record.seq, record.sources, record.dim, describe(search.fine, record.sources),
                 describe(reference, record.sources)))
        if separation:
            reference = distinct(reference, separation)
            record.sources = min(len(reference), build.m_max)
            del record.az[record.sources:], record.el[record.sources:]
            del record.depth_low[record.sources:], record.depth_high[record.sources:]
            print('seq %d: %d emitters, one source each' % (record.seq, record.sources))
        if record.seq in keep_model:
            continue
        if len(reference) < record.sources:
            raise SystemExit('seq %d: the float64 model has %d valleys for %d sources'
                             % (record.seq, len(reference), record.sources))
        jacobi = fm.stage_a(build, dwell, cfg, solver='jacobi')
        for index in range(record.sources):
            valley = reference[index]
            record.az[index], record.el[index] = valley.az, valley.el
            low, high = fm.neighbourhood_range(build, [stage.sub, jacobi.sub], dwell.desc.rho,
                                               grid, valley.az, valley.el, 'ref')
            record.depth_low[index], record.depth_high[index] = low, high


def run(test, stream, cfg, keep_model=(), separation=0):
    standard(test, cfg)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    expect_float64(test, records, details, cfg, keep_model, separation)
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
    emitter can hold two fine valleys less than half a degree apart, and both are below
    the depth threshold. The record must still report five sources, one per emitter."""
    build = fm.BUILDS['large']
    cfg = ft.config(build)
    stream = gc.Stream(build)
    directions = [(20, 45), (92, 25), (164, 55), (236, 35), (308, 15)]
    add_dwell(stream, cfg, circular(directions), 256, 20.0, 2, dict(sources=0, sweeps=6),
              1500.0)
    run(ft.TopTest(work, build), stream, cfg, separation=100)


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
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
