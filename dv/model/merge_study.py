#!/usr/bin/env python3
import argparse
import json
import multiprocessing
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402

SEED = 4711
RHO = 3072
AMPLITUDE = 3000.0
NEAR = 800  # valleys within 8 degrees of the emitter are its own
PROCESSES = 3

POLARIZATIONS = {
    'linear 0': (0.0, 0.0),
    'linear 30': (30.0, 0.0),
    'linear 45': (45.0, 0.0),
    'linear 60': (60.0, 0.0),
    'linear 90': (90.0, 0.0),
    'circular': (45.0, 90.0),
    'elliptical 45/15': (45.0, 15.0),
    'elliptical 45/45': (45.0, 45.0),
    'elliptical 70/60': (70.0, 60.0),
}
LOW_POLARIZATIONS = ('linear 0', 'linear 45', 'circular', 'elliptical 45/15')
SNRS = (10.0, 20.0, 30.0, 40.0)
EL_RANGE = {'small': (0.0, 30.0), 'large': (0.0, 80.0)}
LOW_EL = (0.0, 8.0)


# SCENARIOS
def scenarios():
    """(case, build, polarization, SNR, snapshots, trials, elevation range)"""
    cases = [('paper', 'small', 'elliptical 45/15', 20.0, 100, 600, EL_RANGE['small'])]
    for build, trials, low_trials in (('small', 80, 60), ('large', 24, 25)):
        for pol in POLARIZATIONS:
            for snr in SNRS:
                cases.append((pol, build, pol, snr, 1024, trials, EL_RANGE[build]))
        for pol in LOW_POLARIZATIONS:
            for snr in SNRS:
                cases.append((pol + ' low', build, pol, snr, 1024, low_trials, LOW_EL))
    return cases


def search_trial(build, cfg, emitters, snr, snapshots, rng, sources=0):
    x = fm.synthesize(build, RHO, cfg.alpha, emitters, snapshots, snr, AMPLITUDE, rng)
    real, imaginary, _ = fm.quantize_samples(x)
    desc = fm.Descriptor(1, 0, snapshots, rho=RHO, sources=sources, sweeps=6)
    a = fm.stage_a(build, fm.Dwell(0, desc, re=real, im=imaginary), cfg)
    search = fm.run_search(build, cfg.grids[0], lambda az, el: fm.pcode(
        fm.spectrum(build, a.sub, RHO, az, el)), cfg.thresh.merge_sep)
    return a, search


def distance(first, second):
    """Distance of two valleys as the merge rule measures it, in 0.01 degree."""
    return max(fm.angle_distance(first[0], second[0]), abs(first[1] - second[1]))


def one_trial(job):
    index, trial, build_name, pol, snr, snapshots, (el_low, el_high) = job
    build = fm.BUILDS[build_name]
    cfg = gen_cases.config(build)
    rng = np.random.default_rng([SEED, index, trial])
    gamma, eta = POLARIZATIONS[pol]
    emitter = fm.Emitter(az=float(rng.uniform(0.0, 360.0)), el=float(rng.uniform(el_low, el_high)),
                         gamma=gamma, eta=eta)
    a, search = search_trial(build, cfg, [emitter], snr, snapshots, rng)
    truth = (int(round(emitter.az * 100)) % fm.FULL_CIRCLE, int(round(emitter.el * 100)))
    near = [(v.az, v.el, int(v.value)) for v in search.candidates
            if distance((v.az, v.el), truth) <= NEAR]
    return dict(index=index, trial=trial, truth=truth, q=a.ranked.q,
                pool=[(v.az, v.el, int(v.value)) for v in search.pool], near=near)


# RESOLUTION
PAPER_POLARIZATION = (45.0, 15.0)
WIDE = (2.0, 4.0, 6.0, 10.0, 15.0, 20.0, 25.0, 30.0, 40.0, 60.0)
NARROW = (1.0, 1.4, 1.8, 2.2, 2.6, 3.0, 3.4, 3.8, 4.2, 5.0, 6.0)
PAIRS = [(20.0, 100, (0.0, 30.0), WIDE), (20.0, 100, (10.0, 30.0), WIDE),
         (40.0, 1024, (0.0, 30.0), NARROW)]


def pair_trial(job):
    """Two emitters of equal power with the paper's polarization, apart in azimuth at one
    elevation, searched with a fixed count of two."""
    row, spacing, trial = job
    snr, snapshots, (el_low, el_high), _ = PAIRS[row]
    build = fm.BUILDS['small']
    cfg = gen_cases.config(build)
    rng = np.random.default_rng([SEED, row, int(spacing * 10), trial])
    az = float(rng.uniform(0.0, 360.0))
    el = float(rng.uniform(el_low, el_high))
    pair = [(az, el), ((az + spacing) % 360.0, el)]
    gamma, eta = PAPER_POLARIZATION
    emitters = [fm.Emitter(az=a, el=e, gamma=gamma, eta=eta) for a, e in pair]
    _, search = search_trial(build, cfg, emitters, snr, snapshots, rng, sources=2)
    truth = [(int(round(a * 100)) % fm.FULL_CIRCLE, int(round(e * 100))) for a, e in pair]
    return dict(row=row, spacing=spacing, trial=trial, truth=truth,
                pool=[(v.az, v.el, int(v.value)) for v in search.pool])


def both_reported(result, separation):
    """Each emitter has a source of its own within half the spacing in azimuth and 3 degrees
    in elevation."""
    pool = [fm.Valley(az, el, code) for az, el, code in result['pool']]
    sources = [(v.az, v.el) for v in fm.merge(pool, separation, fm.BUILDS['small'].m_max)[:2]]
    if len(sources) < 2:
        return False
    half = result['spacing'] * 50.0

    def near(source, emitter):
        return fm.angle_distance(source[0], emitter[0]) < half and \
            abs(source[1] - emitter[1]) < 300
    first, second = result['truth']
    return (near(sources[0], first) and near(sources[1], second)) or \
        (near(sources[0], second) and near(sources[1], first))


# MEASURES
def own_valleys(result, depth):
    return [v for v in result['near'] if v[2] < depth]


def spread(result, depth):
    """Largest distance from the deepest valley of the emitter to another of its own."""
    own = own_valleys(result, depth)
    if len(own) < 2:
        return 0
    deepest = min(own, key=lambda v: (v[2], v[0], v[1]))
    return max(distance(deepest, v) for v in own)


def reports(result, separation, limit, depth):
    """Valleys of the emitter in the merged list, below the reset DEPTH_THRESH."""
    pool = [fm.Valley(az, el, code) for az, el, code in result['pool']]
    own = {(v[0], v[1]) for v in own_valleys(result, depth)}
    return sum(1 for v in fm.merge(pool, separation, limit) if (v.az, v.el) in own)


def spread_table(results, cases, values):
    depth = fm.Thresh().depth_thresh
    print('%-21s %-5s %4s %5s %6s %5s  %s' % ('case', 'build', 'SNR', 'L', 'trials', 'far',
                                            ' '.join('sep %-4d' % v for v in values)))
    for index, (name, build_name, _, snr, snapshots, _, _) in enumerate(cases):
        mine = [r for r in results if r['index'] == index]
        if not mine:
            continue
        build = fm.BUILDS[build_name]
        step = gen_cases.config(build).grids[0].fine_step
        far = max(spread(r, depth) for r in mine) // step
        twice = ['%7.1f%%' % (100.0 * sum(1 for r in mine
                                           if reports(r, v * step, build.m_max, depth) > 1)
                              / len(mine)) for v in values]
        print('%-21s %-5s %4d %5d %6d %5d  %s' % (name, build_name, snr, snapshots, len(mine),
                                                far, ' '.join(twice)))


def resolution_table(results, values):
    step = gen_cases.config(fm.BUILDS['small']).grids[0].fine_step
    print('%4s %5s %9s %7s  %s' % ('SNR', 'L', 'elevation', 'spacing',
                                   ' '.join('sep %-4d' % v for v in values)))
    for row, (snr, snapshots, (el_low, el_high), spacings) in enumerate(PAIRS):
        for spacing in spacings:
            mine = [r for r in results if (r['row'], r['spacing']) == (row, spacing)]
            counts = [sum(1 for r in mine if both_reported(r, v * step)) for v in values]
            print('%4d %5d %3d to %2d %7.1f  %s'
                  % (snr, snapshots, el_low, el_high, spacing,
                     ' '.join('%3d/%-4d' % (c, len(mine)) for c in counts)))


def main(argv=None):
    parser = argparse.ArgumentParser(description='Valleys of one emitter and the merge '
                                     'separation, or the resolution of two emitters.')
    parser.add_argument('--resolution', action='store_true', help='pairs of emitters')
    parser.add_argument('--cases', default='', help='regular expression on case and build')
    parser.add_argument('--values', default='0,4,24', help='MERGE_SEP values')
    parser.add_argument('--save', help='write the raw results as JSON')
    parser.add_argument('--load', help='read raw results instead of running the trials')
    args = parser.parse_args(argv)
    values = [int(v) for v in args.values.split(',')]
    cases = scenarios()
    if args.resolution:
        work, jobs = pair_trial, [(row, spacing, trial) for row, pair in enumerate(PAIRS)
                                  for spacing in pair[3] for trial in range(100)]
    else:
        work, jobs = one_trial, [(index, trial, build, pol, snr, snapshots, el_range)
                                 for index, (name, build, pol, snr, snapshots, trials, el_range)
                                 in enumerate(cases)
                                 if re.search(args.cases, '%s %s' % (name, build))
                                 for trial in range(trials)]
    if args.load:
        with open(args.load) as handle:
            results = json.load(handle)
    else:
        with multiprocessing.Pool(PROCESSES) as pool:
            results = pool.map(work, jobs, chunksize=4)
        if args.save:
            with open(args.save, 'w') as handle:
                json.dump(results, handle)
    if args.resolution:
        resolution_table(results, values)
    else:
        spread_table(results, cases, values)
    return 0


if __name__ == '__main__':
    sys.exit(main())
