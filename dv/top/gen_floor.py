#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc  # noqa: E402
import gen_emitters as ge  # noqa: E402

SNR_DB = (25.0, 35.0, 45.0)
SNAPSHOTS = (1024, 8192)

# (azimuth, elevation, gamma, eta) in degrees
SINGLES = {'small': [(17.0, 3.0, 45.0, 90.0), (95.0, 7.0, 30.0, 0.0), (170.0, 14.0, 60.0, 15.0),
                     (245.0, 30.0, 45.0, 90.0), (320.0, 60.0, 20.0, 0.0)],
           'large': [(40.0, 3.0, 45.0, 90.0), (115.0, 6.0, 60.0, 15.0), (190.0, 12.0, 30.0, 0.0),
                     (265.0, 25.0, 45.0, 90.0), (340.0, 60.0, 20.0, 0.0)]}

# Emitters at 45 dB that the 23-bit fold left more than one fine step from the float64
# model. The first is the floor study's, on its own seed.
EARLIER_MISSES = {'large': [((15.26, 4.0, 60.0, 15.0), 1024, [4099, 16, 4, 2, 45, 1024], 1500.0),
                          ((284.0, 3.0, 45.0, 90.0), 1024, 145, 3000.0)]}

# emitters of the large build's reset-threshold test
FOUR = [(30.0, 20.0, 30.0, 0.0), (130.0, 45.0, 45.0, 90.0), (230.0, 10.0, 60.0, 15.0),
        (320.0, 60.0, 20.0, 0.0)]

# seeds of the reset-threshold test's own dwells, by snapshots and SNR
FOUR_SEEDS = {(1024, 25.0): 30, (1024, 45.0): 31}

RESET_KEPT = ('NOISE_FLOOR', 'DEPTH_THRESH', 'MERGE_SEP')

AHEAD = 8  # descriptors pushed ahead of the stream, half the queue


def emitters_of(rows):
    return [fm.Emitter(az=az, el=el, gamma=gamma, eta=eta) for az, el, gamma, eta in rows]


def sweep_config(build):
    cfg = ft.config(build)
    reset = fm.Thresh()
    for name in RESET_KEPT:
        setattr(cfg.thresh, name.lower(), getattr(reset, name.lower()))
    if build.name == 'small':
        # The paper grid stops at 30 degrees, so the small build gets one reaching 64.
        cfg.grids[0] = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200,
                               el_count=33, fine_step=20, fine_size=21)
    return cfg


# EXPECTED SOURCES FROM THE FLOAT64 MODEL
def float64_points(build, stage, jacobi, rho, grid, reference, count, exact):
    """Positions of the first count float64 valleys, each with the code range of the
    specification's spectrum around it, or any code where exact is false."""
    if len(reference) < count:
        return None
    az = [v.az for v in reference[:count]]
    el = [v.el for v in reference[:count]]
    low, high = [0] * count, [fm.PCODE_MAX] * count
    if exact:
        for index in range(count):
            low[index], high[index] = fm.neighbourhood_range(
                build, [stage.sub, jacobi.sub], rho, grid, az[index], el[index], 'ref',
                fm.reference_turn(stage.ranked, jacobi))
    return az, el, low, high


def hold_to_float64(test, records, details, cfg):
    """Hold every reported source to the float64 model's estimate, with the code range of
    the specification's spectrum around it. Unlike the other emitter tests, the hold also
    applies where the block reports a record other than the model's own, so an open
    decision never lets a position stand that the float64 model does not give."""
    build = test.build
    for record in records:
        if record.kind != fm.CMPL_RESULT:
            continue
        dwell, stage, search = details[record.seq]
        grid = cfg.grids[dwell.desc.profile]
        reference = ge.float_sources(build, cfg, dwell)
        steps = [min((max(fm.angle_distance(v.az, own.az), abs(v.el - own.el))
                      for v in reference[:max(record.sources, 1)]), default=-1) / grid.fine_step
                 for own in search.fine[:record.sources]]
        print('seq %d: L %d, M %d, r %d, specification model %s, float64 model %s, fine steps '
              'apart %s' % (record.seq, dwell.desc.snapshots, record.sources, record.dim,
                            ge.describe(search.fine, record.sources),
                            ge.describe(reference, record.sources),
                            ' '.join('%g' % s for s in steps) or 'none'))
        jacobi = fm.stage_a(build, dwell, cfg, solver='jacobi')
        points = float64_points(build, stage, jacobi, dwell.desc.rho, grid, reference,
                                record.sources, True)
        if points is None:
            raise SystemExit('seq %d: the float64 model has %d valleys for %d sources'
                             % (record.seq, len(reference), record.sources))
        test.hold(record, list(zip(*points)), always=True)


# SWEEP
def floor_sweep(work):
    build = ft.build_of(work)
    cfg = sweep_config(build)
    stream = gc.Stream(build)
    cases = [(emitters_of([row]), 1, 3000.0, {}) for row in SINGLES[build.name]]
    if build.m_max >= len(FOUR):
        cases.append((emitters_of(FOUR), 0, 1500.0, FOUR_SEEDS))
    seed = 40
    for count in SNAPSHOTS:
        for snr in SNR_DB:
            for emitters, sources, amplitude, seeds in cases:
                ge.add_dwell(stream, cfg, emitters, count, snr, seeds.get((count, snr), seed),
                             dict(sources=sources, sweeps=6), amplitude)
                seed += 1
    for row, count, seed, amplitude in EARLIER_MISSES.get(build.name, []):
        ge.add_dwell(stream, cfg, emitters_of([row]), count, 45.0, seed,
                     dict(sources=1, sweeps=6), amplitude)

    # Later descriptors are pushed as the dwell AHEAD places before them starts.
    for index, desc in enumerate(stream.descriptors[AHEAD:]):
        desc.push_at = stream.descriptors[index].start_time

    test = ft.TopTest(work, build)
    ge.standard(test, cfg, keep_reset=RESET_KEPT)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    hold_to_float64(test, records, details, cfg)
    test.wait_all()
    test.final_checks()
    test.save()


TESTS = {
    'top_floor_sweep': floor_sweep,
    'top_floor_sweep_large': floor_sweep,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
