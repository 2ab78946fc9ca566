#!/usr/bin/env python3
import argparse
import dataclasses
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402
import accuracy  # noqa: E402

SEED = 8191
RHO = 3072
AMPLITUDE = 3000.0
LOW_TRIALS = 113
LOW_SNR_DB = 30.0
LOW_SNAPSHOTS = 2048
LOW_EL = (0.0, 6.0)
PAPER_TRIALS = 100
LOST = 300  # an estimate more than 3 degrees from its emitter is another valley
PROBE = (127, 63)  # along and across, to find the emitter's valley beyond a fine window
LIMIT = 63
LARGE_BUDGET = 1006  # largest RECENTRE_ALONG x RECENTRE_ACROSS in the large build
PROCESSES = 3
RANDOM_POLARIZATION = False


# TRIALS
def low_emitter(build, trial):
    rng = np.random.default_rng([SEED, build.n, trial])
    emitter = fm.Emitter(az=float(rng.uniform(0.0, 360.0)), el=float(rng.uniform(*LOW_EL)),
                         gamma=45.0, eta=15.0)
    if RANDOM_POLARIZATION:
        emitter.gamma = float(rng.uniform(0.0, 90.0))
        emitter.eta = float(rng.choice([0.0, 15.0, 45.0, 90.0]))
    return emitter


def paper_emitters():
    """The emitters and sample seeds of the dwells of the long paper-accuracy test."""
    rng = np.random.default_rng(100)
    for index in range(PAPER_TRIALS):
        emitter = fm.Emitter(az=float(rng.uniform(0, 360)), el=float(rng.uniform(0.5, 29.5)),
                             gamma=45.0, eta=15.0)
        yield index, emitter, 5000 + index


def with_sizes(grid, sizes):
    return dataclasses.replace(grid, recentre_along=sizes[0], recentre_across=sizes[1])


def truth_of(emitter):
    return int(round(emitter.az * 100)) % fm.FULL_CIRCLE, int(round(emitter.el * 100))


def distance(point, truth):
    return max(fm.angle_distance(point[0], truth[0]), abs(point[1] - truth[1]))


def stage_a(build, cfg, re, im, sweeps):
    desc = fm.Descriptor(1, 0, len(re), rho=RHO, sources=1, sweeps=sweeps)
    return fm.stage_a(build, fm.Dwell(0, desc, re=re, im=im), cfg), desc


# OFFSETS
def needed(grid, point, valley, along, across):
    """Smallest odd RECENTRE_ALONG (across fixed) and RECENTRE_ACROSS (along fixed) whose
    window holds the valley off its inner edges, or None beyond the largest size."""
    def inside(sizes):
        az, el = fm.recentre_lattice(grid, point, *sizes)
        columns = [i for i, a in enumerate(az) if a == valley[0]]
        rows = [j for j, e in enumerate(el) if e == valley[1]]
        if not columns or not rows:
            return False
        i, j = columns[0], rows[0]
        row_edge = (j == 0 and el[0] != grid.el_min) or \
            (j == len(el) - 1 and el[-1] != grid.el_max)
        return 0 < i < len(az) - 1 and not row_edge
    sizes = range(3, LIMIT + 1, 2)
    along_need = next((a for a in sizes if inside((a, across))), None)
    across_need = next((w for w in sizes if inside((along, w))), None)
    return along_need, across_need


def offsets(build, grid, value_fn, search, truth):
    """Per triggered fine window: the emitter's valley beyond the edge in fine steps (along,
    across) and the sizes that hold it."""
    result = []
    for centre in search.centres:
        wa, we, wv = fm.window(grid, value_fn, centre, grid.fine_size, grid.fine_step)
        point = fm.recentre_trigger(grid, wa, we, wv)
        if point is None:
            continue
        ra, rl, rv = fm.recentre_window(grid, value_fn, point, *PROBE)
        found = {}
        fm.scan_window(grid, ra, rl, rv, None, None, found, None)
        own = [p for p in found if distance(p, truth) <= LOST]
        if not own:
            result.append(dict(edge=point[2], valley=None))
            continue
        valley = min(own, key=lambda p: found[p])
        az_e, el_e, edge = point
        step = grid.fine_step
        d_az = ((valley[0] - az_e + 18000) % fm.FULL_CIRCLE - 18000) // step
        d_el = (valley[1] - el_e) // step
        along, across = {'low': (-d_el, d_az), 'high': (d_el, d_az),
                         'first': (-d_az, d_el), 'last': (d_az, d_el)}[edge]
        sizes = needed(grid, point, valley, PROBE[0], PROBE[1])
        result.append(dict(edge=edge, valley=valley, along=int(along), across=int(abs(across)),
                           need=sizes))
    return result


def low_trial(job):
    build_name, trial, sizes_list = job
    build = fm.BUILDS[build_name]
    cfg = gen_cases.config(build)
    emitter = low_emitter(build, trial)
    truth = truth_of(emitter)
    rng = np.random.default_rng([SEED, build.n, trial, 1])
    x = fm.synthesize(build, RHO, cfg.alpha, [emitter], LOW_SNAPSHOTS, LOW_SNR_DB, AMPLITUDE, rng)
    re, im, _ = fm.quantize_samples(x)
    a, _ = stage_a(build, cfg, re, im, 6)

    def value_fn(az, el):
        return fm.pcode(fm.spectrum(build, a.sub, RHO, az, el))
    out = dict(trial=trial, truth=truth, estimates={})
    for sizes in sizes_list:
        grid = with_sizes(cfg.grids[0], sizes)
        search = fm.run_search(build, grid, value_fn, cfg.thresh.merge_sep)
        estimate = (search.fine[0].az, search.fine[0].el) if search.fine else None
        out['estimates'][sizes] = estimate
        if sizes[0] == 0:
            out['offsets'] = offsets(build, grid, value_fn, search, truth)
    return out


def paper_trial(job):
    index, emitter, seed, sizes_list, fixed = job
    build = fm.BUILDS['small']
    cfg = gen_cases.config(build)
    truth = truth_of(emitter)
    re, im, _ = gen_cases.emitter_samples(build, RHO, cfg.alpha, [emitter], 100, 20.0, seed)
    desc = fm.Descriptor(1, 0, len(re), rho=RHO, sources=1, sweeps=5)
    out = dict(trial=index, truth=truth, estimates={}, fixed={})
    for sizes in sizes_list:
        sized = dataclasses.replace(cfg, grids=[with_sizes(g, sizes) for g in cfg.grids])
        fine, ranked = accuracy.float_estimate(build, sized, desc, re, im)
        out['estimates'][sizes] = (fine[0].az, fine[0].el) if fine else None
        if fixed:
            fine, _ = accuracy.fixed_estimate(build, sized, desc, re, im)
            out['fixed'][sizes] = (fine[0].az, fine[0].el) if fine else None
    if sizes_list[0][0] == 0:
        grid = with_sizes(cfg.grids[0], (0, 0))
        sub, _ = accuracy.float_subspace(build, cfg, desc, re, im)

        def value_fn(az, el):
            return fm.spectrum(build, sub, RHO, az, el, 'float')
        search = fm.run_search(build, grid, value_fn, cfg.thresh.merge_sep)
        out['offsets'] = offsets(build, grid, value_fn, search, truth)
    return out


# REPORT
def lost(results, sizes):
    return sorted(r['trial'] for r in results
                  if r['estimates'][sizes] is None or distance(r['estimates'][sizes],
                                                              r['truth']) > LOST)


def summary(label, results, sizes_list):
    print(label)
    for sizes in sizes_list:
        misses = lost(results, sizes)
        name = 'pass off' if sizes[0] == 0 else '%d x %d' % sizes
        print('  %-9s %3d of %d lost %s' % (name, len(misses), len(results), misses))
    windows = [o for r in results for o in r.get('offsets', [])]
    held = [o for o in windows if o['valley'] is not None]
    print('  %d triggered fine windows, %d with the emitter\'s valley beyond the edge'
          % (len(windows), len(held)))
    if held:
        worst_along = max(held, key=lambda o: o['along'])
        worst_across = max(held, key=lambda o: o['across'])
        print('  largest offset: %d fine steps along (%s edge), %d across'
              % (worst_along['along'], worst_along['edge'], worst_across['across']))
        need = [o['need'] for o in held]
        if any(n[0] is None or n[1] is None for n in need):
            print('  some valleys lie beyond %d points' % LIMIT)
        along = max(n[0] for n in need if n[0] is not None)
        across = max(n[1] for n in need if n[1] is not None)
        print('  largest along sizes needed: %s'
              % sorted(n[0] for n in need if n[0] is not None)[-5:])
        print('  smallest sizes that hold every one: %d x %d' % (along, across))
        return along, across
    return None


def run(pool, function, jobs):
    return pool.map(function, jobs) if pool else [function(job) for job in jobs]


def main(argv=None):
    global SEED, RANDOM_POLARIZATION
    parser = argparse.ArgumentParser(description='Losses of low emitters and sidelobes of the '
                                     'paper dwells with and without the re-centre pass.')
    for name in fm.BUILDS:
        build = fm.BUILDS[name]
        parser.add_argument('--' + name, type=int, nargs=2, metavar=('ALONG', 'ACROSS'),
                            default=[build.recentre_along, build.recentre_across],
                            help='re-centre sizes of the %s build' % name)
    parser.add_argument('--trials', type=int, default=LOW_TRIALS)
    parser.add_argument('--fixed', action='store_true',
                        help='also hold the fixed-point stand-in to the float64 model')
    parser.add_argument('--only', choices=('small', 'large', 'paper'))
    parser.add_argument('--processes', type=int, default=PROCESSES)
    parser.add_argument('--seed', type=int, default=SEED, help='seed of the low-elevation trials')
    parser.add_argument('--random-polarization', action='store_true',
                        help='low-elevation emitters of random polarization')
    args = parser.parse_args(argv)
    SEED = args.seed
    RANDOM_POLARIZATION = args.random_polarization
    chosen = {'small': tuple(args.small), 'large': tuple(args.large)}
    pool = multiprocessing.Pool(args.processes) if args.processes > 1 else None
    status = 0
    for name in ('small', 'large'):
        if args.only not in (None, name):
            continue
        build = fm.BUILDS[name]
        sizes_list = [(0, 0), chosen[name]]
        results = run(pool, low_trial, [(name, t, sizes_list) for t in range(args.trials)])
        summary('%s build, single emitters below %g degrees, %g dB, %d snapshots'
                % (name, LOW_EL[1], LOW_SNR_DB, LOW_SNAPSHOTS), results, sizes_list)
        grid = with_sizes(gen_cases.config(build).grids[0], chosen[name])
        terms = fm.latency_terms(build, grid, 6)
        print('  T_R %d, T_B %d, T %d clocks at 6 sweeps'
              % (fm.recentre_pass(build, grid), terms['stage_b'], terms['total']))
        if name == 'large' and chosen[name][0] * chosen[name][1] > LARGE_BUDGET:
            print('  %d x %d exceeds the latency budget' % chosen[name])
            status = 1
    if args.only in (None, 'paper'):
        sizes_list = [(0, 0), chosen['small']]
        results = run(pool, paper_trial, [(i, e, s, sizes_list, args.fixed)
                                          for i, e, s in paper_emitters()])
        summary('paper dwells, float64 model', results, sizes_list)
        if args.fixed:
            step = gen_cases.config(fm.BUILDS['small']).grids[0].fine_step
            for sizes in sizes_list:
                hits = sum(1 for r in results
                           if r['fixed'][sizes] is not None and r['estimates'][sizes] is not None
                           and accuracy.within(r['fixed'][sizes], r['estimates'][sizes], step))
                print('  fixed point within one fine step of the float64 model, %s: %d of %d'
                      % ('pass off' if sizes[0] == 0 else '%d x %d' % sizes, hits,
                         len(results)))
    if pool:
        pool.close()
    return status


if __name__ == '__main__':
    sys.exit(main())
