#!/usr/bin/env python3
import argparse
import contextlib
import dataclasses
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402
import accuracy  # noqa: E402

SEED = 4099
RHO = 3072
AMPLITUDE = 1500.0
SWEEPS = 6
SNRS = (25.0, 35.0, 45.0)
SNAPSHOTS = (1024, 8192)
LOW_ELEVATIONS = tuple(range(2, 21, 2))
HIGH_ELEVATIONS = tuple(range(30, 61, 5))
AZIMUTHS = 3  # random azimuths per elevation
POLARIZATIONS = ((60.0, 15.0), (45.0, 15.0), (45.0, 90.0), (30.0, 0.0))
GROUP_SEEDS = 5
LOST = 300  # a valley more than 3 degrees from the float64 model's is another valley
FIRST_PORT = 22  # read port and g terms of the first attempt, the 23-bit fold
FIRST_G = 19
WIDTHS = tuple(range(17, FIRST_PORT + 1))
PROCESSES = min(3, int(os.environ.get('FG_MODEL_JOBS', 3)))

# the emitters of the reset-threshold tests
GROUPS = {
    'large': [fm.Emitter(az=30.0, el=20.0, gamma=30.0, eta=0.0),
              fm.Emitter(az=130.0, el=45.0, gamma=45.0, eta=90.0),
              fm.Emitter(az=230.0, el=10.0, gamma=60.0, eta=15.0),
              fm.Emitter(az=320.0, el=60.0, gamma=20.0, eta=0.0)],
    'small': [fm.Emitter(az=70.0, el=15.0, gamma=40.0, eta=0.0),
              fm.Emitter(az=250.0, el=25.0, gamma=45.0, eta=90.0)],
}


@dataclasses.dataclass(frozen=True)
class Variant:
    col_frac: int
    shift: int
    g_frac: int = fm.G_FRAC
    product: bool = True
    port_frac: int = fm.EVEC_FRAC  # eigenvector read port
    vec_frac: int = fm.VEC_FRAC  # steering and pointing terms
    exact_cov: bool = False  # eigenvectors of the covariance before its 24-bit mantissa
    solver: str = 'jacobi'
    codes: bool = True  # search on spectrum codes rather than on P itself


@contextlib.contextmanager
def formats(port_frac=fm.EVEC_FRAC, vec_frac=fm.VEC_FRAC):
    """Set the read port and the steering terms of the model for a study of other widths."""
    saved = fm.EVEC_FRAC, fm.EVEC_W, fm.VEC_FRAC, fm.VEC_LIMIT
    fm.EVEC_FRAC, fm.EVEC_W = port_frac, port_frac + 2
    fm.VEC_FRAC, fm.VEC_LIMIT = vec_frac, (1 << vec_frac) - 1
    try:
        yield
    finally:
        fm.EVEC_FRAC, fm.EVEC_W, fm.VEC_FRAC, fm.VEC_LIMIT = saved


# GUARD BOUND
def guard_bound(build, col_frac, mu=None, g_frac=fm.G_FRAC, scale_product=True, departure=0.0):
    """Smallest eps of the column scale 1 - eps for which G - H stays positive semidefinite:
    folded values off by half an LSB, the eigenvector port's rounding, the scale's own
    rounding and g terms off by half an LSB. mu is the least eigenvalue of G0, and departure
    is ||V||_2 - 1 of the eigensolver's own columns."""
    k, n, r = build.k, build.n, build.k
    if mu is None:
        mu = k / 2.0
    steer = 1.0 + 2.0 ** -(fm.VEC_FRAC - 2)  # c_n^2 + s_n^2 with c_n and s_n off by an LSB
    port = 2.0 ** -(fm.EVEC_FRAC + 1)
    folded = 2.0 ** -(col_frac + 1)
    if scale_product:
        folded += 2.0 ** -(fm.EVEC_FRAC + fm.VEC_FRAC)
        before = port
    else:
        before = port + 2.0 ** -fm.EVEC_FRAC

    # eigenvector entries, against y = D x
    nu = math.sqrt(n * r) * before + departure

    # folded values, against x
    beta = 2.0 * k * math.sqrt(r) * folded * math.sqrt(steer)

    # g terms, and the least eigenvalue of D^T D
    gamma = 2.0 * k * 2.0 ** -(g_frac + 1) * steer
    mu_d = (mu - gamma) * (1.0 - 2.0 ** -(fm.VEC_FRAC - 2))
    need = 2.0 * (1.0 + nu) * beta / math.sqrt(mu_d) + (beta ** 2 + gamma) / mu_d
    return 1.0 + nu - math.sqrt(1.0 - need)


def guard_shift(col_frac, g_frac=fm.G_FRAC, scale_product=True):
    """Exponent of the largest power-of-two guard that meets the bound in both builds."""
    bound = max(guard_bound(fm.BUILDS[name], col_frac, None, g_frac, scale_product)
                for name in ('small', 'large'))
    return int(math.floor(-math.log2(bound)))


def least_mu(build, col_frac, shift, g_frac=fm.G_FRAC, scale_product=True):
    """Least eigenvalue of G0 down to which a guard of 2^-shift holds."""
    low, high = 0.1, build.k
    for _ in range(60):
        mid = 0.5 * (low + high)
        if guard_bound(build, col_frac, mid, g_frac, scale_product) <= 2.0 ** -shift:
            high = mid
        else:
            low = mid
    return high


def variants():
    """The fold of earlier releases, every width of the first attempt's read port with its
    derived guard, and two guards that are not derived, around the first attempt's."""
    with formats(FIRST_PORT):
        shifts = {f: guard_shift(f, FIRST_G) for f in WIDTHS}
    out = [Variant(17, 13, 17, False, port_frac=FIRST_PORT)]
    out += [Variant(f, shifts[f], FIRST_G, port_frac=FIRST_PORT) for f in WIDTHS]
    out += [Variant(FIRST_PORT, shifts[FIRST_PORT] + 1, FIRST_G, port_frac=FIRST_PORT),
            Variant(FIRST_PORT, shifts[FIRST_PORT] - 1, FIRST_G, port_frac=FIRST_PORT)]
    return out


def chosen_variants():
    """The chosen read port, fold, g terms and guard."""
    return [Variant(fm.COL_FRAC, fm.GUARD_SHIFT)]


def derived(port_frac, g_frac, vec_frac=fm.VEC_FRAC, **extra):
    """Folded columns as wide as the read port, with the guard derived for these widths."""
    with formats(port_frac, vec_frac):
        shift = guard_shift(port_frac, g_frac)
    return Variant(port_frac, shift, g_frac, port_frac=port_frac, vec_frac=vec_frac, **extra)


PORT_WIDTHS = ((22, 19), (24, 19), (24, 21), (25, 20), (26, 23), (28, 25), (30, 27))


def port_variants():
    """Wider read ports, columns and g terms, each with its derived guard."""
    return [derived(p, g) for p, g in PORT_WIDTHS]


def limit_variants():
    """One rounding at a time taken away from the chosen fold (the steering terms, the
    covariance mantissa, the Jacobi schedule, the spectrum codes, the guard and the g
    terms), then the widest port with steering terms two bits coarser, or with the chosen
    guard, g terms or port put back, and last with none of these roundings."""
    base = Variant(fm.COL_FRAC, fm.GUARD_SHIFT)
    port, g_frac = PORT_WIDTHS[-1]
    wide = derived(port, g_frac)
    return [base,
            dataclasses.replace(base, vec_frac=30),
            dataclasses.replace(base, exact_cov=True),
            dataclasses.replace(base, solver='eigh'),
            dataclasses.replace(base, codes=False),
            dataclasses.replace(base, shift=19),
            dataclasses.replace(base, g_frac=g_frac),
            wide,
            dataclasses.replace(wide, vec_frac=fm.VEC_FRAC - 2),
            dataclasses.replace(wide, shift=fm.GUARD_SHIFT),
            dataclasses.replace(wide, g_frac=fm.G_FRAC),
            Variant(fm.COL_FRAC, wide.shift, g_frac),
            derived(port, g_frac, vec_frac=30, exact_cov=True, solver='eigh', codes=False)]


VARIANT_SETS = {'fold': variants, 'port': port_variants, 'limits': limit_variants,
                'chosen': chosen_variants}


def label(variant):
    v = variant
    text = '%d/2^-%d%s' % (v.col_frac, v.shift, '' if v.product else ' old')
    if v.port_frac != fm.EVEC_FRAC or (v.product and v.g_frac != fm.G_FRAC):
        text = 'p%d g%d %s' % (v.port_frac, v.g_frac, text)
    if v.vec_frac != fm.VEC_FRAC:
        text += ' cs%d' % v.vec_frac
    if v.exact_cov:
        text += ' cov'
    if v.solver != 'jacobi':
        text += ' ' + v.solver
    if not v.codes:
        text += ' P'
    return text


# TRIALS
def study_grid(build):
    if build.name == 'large':
        return gen_cases.large_grids()[0]
    return fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200,
                   el_count=46, fine_step=20, fine_size=21)


def trials(builds, quick=False, cases=None):
    jobs = []
    for name in builds:
        build = fm.BUILDS[name]
        elevations = LOW_ELEVATIONS + HIGH_ELEVATIONS
        for snr in SNRS:
            for count in SNAPSHOTS:
                if cases and (snr, count) not in cases:
                    continue
                for el in elevations:
                    for index in range(1 if quick else AZIMUTHS):
                        rng = np.random.default_rng([SEED, build.n, el, index])
                        az = float(rng.uniform(0.0, 360.0))
                        gamma, eta = POLARIZATIONS[(el // 2 + index) % len(POLARIZATIONS)]
                        emitters = [fm.Emitter(az=az, el=float(el), gamma=gamma, eta=eta)]
                        jobs.append((name, 'single', emitters, snr, count,
                                     [SEED, build.n, el, index, int(snr), count]))
                for seed in range(1 if quick else GROUP_SEEDS):
                    jobs.append((name, 'group', GROUPS[name], snr, count,
                                 [SEED, build.n, 99, seed, int(snr), count]))
    return jobs


def nearest(valleys, point):
    best = None
    for v in valleys:
        d = max(fm.angle_distance(v.az, point[0]), abs(v.el - point[1]))
        if best is None or d < best[0]:
            best = (d, v)
    return best


def stage_a(build, dwell, cfg, exact_cov, solver):
    """Stage A up to the ranking, on the mantissas or on the covariance before rounding."""
    y = fm.real_transform(build, dwell.re, dwell.im)
    r = fm.covariance(build, y)
    norm = fm.normalize(build, r, cfg.thresh.signal_floor, dwell.desc.snapshots)
    matrix = norm.mant
    if exact_cov:
        matrix = np.array(r, dtype=np.float64) * 2.0 ** -norm.exponent
    eig = fm.eigen(matrix, solver, dwell.desc.sweeps)
    dead = bool(dwell.flags & (1 << fm.FLAG_DEAD))
    _, _, det_g0 = fm.reciprocal(fm.pointing_tables(cfg.alpha)[1])
    ranked = fm.rank(build, eig, dwell.desc, cfg.thresh, norm.zero, dead or det_g0 < 1.0 / 16)
    return eig, ranked


def run_trial(job):
    name, kind, emitters, snr, count, seed, chosen = job
    build = fm.BUILDS[name]
    cfg = gen_cases.config(build)
    grid = study_grid(build)
    cfg = dataclasses.replace(cfg, grids=[grid] * 4)
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, RHO, cfg.alpha, emitters, count, snr, AMPLITUDE, rng)
    re, im, _ = fm.quantize_samples(x)
    desc = fm.Descriptor(1, 0, count, rho=RHO, sources=0, sweeps=SWEEPS)
    reference, _ = accuracy.float_estimate(build, cfg, desc, re, im)
    beats = fm.beats_from_samples(re, im, np.zeros(len(re), dtype=bool))
    dwell = fm.run_dwells(build, fm.run_ingest(beats), [desc], cfg)[0]
    stages = {}
    results = []
    for emitter in emitters:
        truth = (int(round(emitter.az * 100)) % fm.FULL_CIRCLE, int(round(emitter.el * 100)))
        own = nearest(reference, truth)
        results.append(dict(truth=truth, float=None if own is None or own[0] > LOST else
                            (own[1].az, own[1].el, float(own[1].value)), steps={}))
    for v in chosen:
        key = (v.exact_cov, v.solver)
        if key not in stages:
            stages[key] = stage_a(build, dwell, cfg, v.exact_cov, v.solver)
        eig, ranked = stages[key]
        with formats(v.port_frac, v.vec_frac):
            sub = fm.fold(build, eig, ranked, cfg.alpha, col_frac=v.col_frac,
                          guard_shift=v.shift, g_frac=v.g_frac, scale_product=v.product)

            def value(az, el):
                p = fm.spectrum(build, sub, RHO, az, el, 'fixed')
                return fm.pcode(p) if v.codes else p

            search = fm.run_search(build, grid, value, cfg.thresh.merge_sep)
        for result in results:
            if result['float'] is None:
                continue
            found = nearest(search.fine, result['float'][:2])
            steps = None if found is None or found[0] > LOST else found[0] // grid.fine_step
            result['steps'][v] = steps
    return dict(build=name, kind=kind, snr=snr, count=count, results=results)


# REPORT
def summarize(outcomes, builds, chosen):
    rows = []
    for name in builds:
        for kind in ('single', 'group'):
            for snr in SNRS:
                for count in SNAPSHOTS:
                    runs = [o for o in outcomes if o['build'] == name and o['kind'] == kind
                            and o['snr'] == snr and o['count'] == count]
                    emitters = [r for o in runs for r in o['results']]
                    called = [r for r in emitters if r['float'] is not None]
                    if not emitters:
                        continue
                    cells = []
                    for variant in chosen:
                        steps = [r['steps'][variant] for r in called]
                        within = sum(1 for s in steps if s is not None and s <= 1)
                        worst = max((99 if s is None else s) for s in steps) if steps else 0
                        cells.append((within, worst))
                    depth = float(np.median([r['float'][2] for r in called])) if called else 0
                    rows.append((name, kind, snr, count, len(emitters), len(called), depth,
                                 cells))
    return rows


def print_bounds(build, chosen):
    if chosen[0] == Variant(17, 13, 17, False, port_frac=FIRST_PORT):
        with formats(FIRST_PORT):
            for f in WIDTHS:
                shift = guard_shift(f, FIRST_G)
                bound = guard_bound(build, f, None, FIRST_G)
                print('  %d fraction bits: bound 2^%.2f, guard 2^-%d holds down to '
                      'lambda_min(G0) = %.2f' % (f, math.log2(bound), shift,
                                                 least_mu(build, f, shift, FIRST_G)))
        return
    for v in chosen:
        with formats(v.port_frac, v.vec_frac):
            bound = guard_bound(build, v.col_frac, None, v.g_frac, v.product)
            mu = least_mu(build, v.col_frac, v.shift, v.g_frac, v.product)
        print('  %s: bound 2^%.2f, guard holds down to lambda_min(G0) = %.2f'
              % (label(v), math.log2(bound), mu))


def print_table(rows, builds, chosen):
    print('variants: %s' % ', '.join(label(v) for v in chosen))
    for name in builds:
        print('%s build' % name)
        print_bounds(fm.BUILDS[name], chosen)
        for row in rows:
            if row[0] != name:
                continue
            _, kind, snr, count, total, called, depth, cells = row
            print('  %-6s %2d dB %5d: %3d emitters, %3d with a float64 valley, median P %.2e | %s'
                  % (kind, snr, count, total, called, depth, cell_text(cells)))

    # BOTH BUILDS
    print('all emitters')
    for snr in SNRS:
        for count in SNAPSHOTS:
            chosen_rows = [row for row in rows if row[2] == snr and row[3] == count]
            if not chosen_rows:
                continue
            cells = [(sum(row[7][i][0] for row in chosen_rows),
                      max(row[7][i][1] for row in chosen_rows)) for i in range(len(chosen))]
            print('  %2d dB %5d: %3d emitters | %s'
                  % (snr, count, sum(row[5] for row in chosen_rows), cell_text(cells)))


def cell_text(cells):
    return '  '.join('%3d w%-2s' % (w, 'L' if worst == 99 else worst) for w, worst in cells)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', choices=('small', 'large', 'both'), default='both')
    parser.add_argument('--quick', action='store_true', help='one azimuth per elevation')
    parser.add_argument('--misses', action='store_true', help='list the emitters missed')
    parser.add_argument('--variants', choices=sorted(VARIANT_SETS), default='fold',
                        help='folds of the first attempt\'s port, wider ports, the other '
                        'roundings, or the chosen design')
    parser.add_argument('--cases', nargs='*', metavar='SNR:SNAPSHOTS',
                        help='only these cases, such as 35:8192')
    args = parser.parse_args()
    builds = ('small', 'large') if args.build == 'both' else (args.build,)
    cases = None
    if args.cases:
        cases = {(float(c.split(':')[0]), int(c.split(':')[1])) for c in args.cases}
    chosen = VARIANT_SETS[args.variants]()
    jobs = [job + (chosen,) for job in trials(builds, args.quick, cases)]
    with multiprocessing.Pool(PROCESSES) as pool:
        outcomes = pool.map(run_trial, jobs, chunksize=4)
    rows = summarize(outcomes, builds, chosen)
    print_table(rows, builds, chosen)
    if args.misses:
        for outcome in outcomes:
            for result in outcome['results']:
                far = {v: s for v, s in result['steps'].items() if s is None or s > 1}
                if far:
                    print('%s %s %d dB %d: emitter %s float64 %s: %s'
                          % (outcome['build'], outcome['kind'], outcome['snr'],
                             outcome['count'], result['truth'], result['float'][:2],
                             '; '.join('%s %s' % (label(v), 'lost' if s is None else s)
                                       for v, s in far.items())))


if __name__ == '__main__':
    main()
