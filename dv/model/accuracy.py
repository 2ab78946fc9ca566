#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402

TRIALS = 100
TARGET = 0.98
SEED_BASE = 1000
SNAPSHOTS = 100
SNR_DB = 20.0
RHO = 3072
SWEEPS = 6
EIGEN_TRIALS = 200


# PAPER SCENARIO
def trial_emitter(trial):
    rng = np.random.default_rng(SEED_BASE + trial)
    return fm.Emitter(az=float(rng.uniform(0.0, 360.0)), el=float(rng.uniform(0.0, 30.0)),
                      gamma=45.0, eta=15.0)


def trial_samples(build, cfg, trial):
    rng = np.random.default_rng(SEED_BASE + 500 + trial)
    x = fm.synthesize(build, RHO, cfg.alpha, [trial_emitter(trial)], SNAPSHOTS, SNR_DB, 3000.0,
                      rng)
    return fm.quantize_samples(x)


def float_estimate(build, cfg, desc, re, im):
    """Float64 model: exact covariance, eigh, unrounded folding and spectrum."""
    sub, ranked = float_subspace(build, cfg, desc, re, im)
    grid = cfg.grids[desc.profile]
    search = fm.run_search(build, grid,
                           lambda az, el: fm.spectrum(build, sub, desc.rho, az, el, 'float'),
                           cfg.thresh.merge_sep)
    return search.fine, ranked


def float_subspace(build, cfg, desc, re, im):
    y = fm.real_transform(build, re, im)
    r = fm.covariance(build, y)
    norm = fm.normalize(build, r, cfg.thresh.signal_floor, desc.snapshots)
    scaled = np.array(r, dtype=np.float64) * 2.0 ** -norm.exponent
    values, vectors = scipy.linalg.eigh(scaled)
    fields = [int(math.floor(v * 16 + 0.5)) for v in values]
    eig = fm.Eigen(values, vectors, fields)
    ranked = fm.rank(build, eig, desc, cfg.thresh, norm.zero, False)
    return fm.fold(build, eig, ranked, cfg.alpha, exact=True), ranked


def fixed_estimate(build, cfg, desc, re, im, mode='fixed'):
    """Fixed-point stand-in: mantissas, the Jacobi schedule, rounded folding, rounded c and s,
    G per point and spectrum codes."""
    beats = fm.beats_from_samples(re, im, np.zeros(len(re), dtype=bool))
    trace = fm.run_ingest(beats)
    dwell = fm.run_dwells(build, trace, [desc], cfg)[0]
    a = fm.stage_a(build, dwell, cfg, solver='jacobi')
    grid = cfg.grids[desc.profile]
    search = fm.run_search(build, grid, lambda az, el: fm.pcode(
        fm.spectrum(build, a.sub, desc.rho, az, el, mode)), cfg.thresh.merge_sep)
    return search.fine, a.ranked


def within(estimate, reference, step):
    return fm.angle_distance(estimate[0], reference[0]) <= step and \
        abs(estimate[1] - reference[1]) <= step


def run_trials(records=None, mode='fixed'):
    build = fm.BUILDS['small']
    cfg = gen_cases.config(build)
    grid = cfg.grids[0]
    desc = fm.Descriptor(1, 0, SNAPSHOTS, rho=RHO, sources=1, sweeps=SWEEPS)
    hits = 0
    for trial in range(TRIALS):
        re, im, _ = trial_samples(build, cfg, trial)
        reference, _ = float_estimate(build, cfg, desc, re, im)
        if records is not None:
            fields = records[trial]
            estimate = (fields['az'][0], fields['el'][0]) if fields['sources'] else None
            label = 'record'
        else:
            fine, _ = fixed_estimate(build, cfg, desc, re, im, mode)
            estimate = (fine[0].az, fine[0].el) if fine else None
            label = 'fixed point'
        truth = trial_emitter(trial)
        if estimate is not None and reference and \
                within(estimate, (reference[0].az, reference[0].el), grid.fine_step):
            hits += 1
        else:
            print('miss: trial %d emitter (%.2f, %.2f) float64 (%s) %s %s'
                  % (trial, truth.az, truth.el,
                     '%d, %d' % (reference[0].az, reference[0].el) if reference else 'none',
                     label, '(%d, %d)' % estimate if estimate else 'none'))
    fraction = hits / TRIALS
    print('%d of %d estimates within one fine step of the float64 model (target %d%%)'
          % (hits, TRIALS, round(TARGET * 100)))
    return fraction >= TARGET


def accuracy_case():
    """All trials as one stream of descriptors with idle time between dwells, and the
    expected records with the float64 model's estimate as source 0 and any spectrum code."""
    build = fm.BUILDS['small']
    cfg = gen_cases.config(build)
    stream = gen_cases.Stream(build)
    for trial in range(TRIALS):
        re, im, over = trial_samples(build, cfg, trial)
        stream.dwell(re, im, over, dict(rho=RHO, sources=1, sweeps=SWEEPS),
                     delay=None if trial == 0 else stream.gap())
    records, details, _ = fm.run_case(build, stream.beats, stream.descriptors, cfg)
    for trial, record in enumerate(records):
        re, im, _ = trial_samples(build, cfg, trial)
        reference, _ = float_estimate(build, cfg, stream.descriptors[trial], re, im)
        record.az[0], record.el[0] = reference[0].az, reference[0].el
        record.depth_low[0], record.depth_high[0] = 0, fm.PCODE_MAX
    return build, stream, cfg, records, details


def write_stimulus(folder):
    build, stream, cfg, records, details = accuracy_case()
    os.makedirs(folder, exist_ok=True)
    fm.write_case(os.path.join(folder, 'accuracy'), build, stream.beats, stream.descriptors,
                  cfg, records, (), details)
    print('wrote %d dwells to %s' % (TRIALS, folder))


def read_records(build, path):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    records = sorted((fm.decode_record(build, line) for line in lines), key=lambda r: r['seq'])
    if len(records) != TRIALS:
        raise SystemExit('%s holds %d records, expected %d' % (path, len(records), TRIALS))
    return records


# EIGENVALUE ACCURACY
def random_covariance(build, rng):
    cfg = gen_cases.config(build)
    count = int(rng.integers(64, 1025))
    emitters = [fm.Emitter(float(rng.uniform(0, 360)), float(rng.uniform(0, 90)),
                           float(rng.uniform(0, 90)), float(rng.uniform(-90, 90)),
                           float(rng.uniform(-10, 0)))
                for _ in range(int(rng.integers(0, build.m_max + 1)))]
    x = fm.synthesize(build, int(rng.integers(1024, 8192)), cfg.alpha, emitters, count,
                      float(rng.uniform(0, 60)), 3000.0, rng)
    re, im, _ = fm.quantize_samples(x)
    y = fm.real_transform(build, re, im)
    return fm.normalize(build, fm.covariance(build, y), 0, count)


def eigen_matrices(build, trials=EIGEN_TRIALS, seed=77):
    rng = np.random.default_rng(seed + build.n)
    return [random_covariance(build, rng) for _ in range(trials)]


def eigen_run():
    status = True
    for build in fm.BUILDS.values():
        matrices = eigen_matrices(build)
        print('%s build, %d covariances: worst eigenvalue error / largest eigenvalue'
              % (build.name, len(matrices)))
        for sweeps in range(2, 9):
            worst = 0.0
            for norm in matrices:
                mant = np.array(norm.mant, dtype=np.float64)
                reference = scipy.linalg.eigh(mant, eigvals_only=True)
                values, _ = fm.jacobi_float(mant * 16.0, sweeps)
                fields = np.floor(values + 0.5) / 16.0
                error = np.abs(np.sort(fields) - reference).max() / np.abs(reference).max()
                worst = max(worst, error)
            meets = worst <= 2.0 ** -14
            print('  %d sweeps: 2^%.1f %s' % (sweeps, math.log2(worst) if worst else -99,
                                             'meets 2^-14' if meets else 'misses 2^-14'))
            if sweeps == 6 and not meets:
                status = False
    return status


def write_eigen_cases(folder):
    """Mantissa matrices in stream order, then the expected fields in descending order."""
    os.makedirs(folder, exist_ok=True)
    for build in fm.BUILDS.values():
        path = os.path.join(folder, 'eigen_random_%s.txt' % build.name)
        with open(path, 'w') as handle:
            for norm in eigen_matrices(build):
                eig = fm.eigen(norm.mant)
                fields = sorted(eig.fields, reverse=True)
                tolerance = int(math.ceil(math.ldexp(max(abs(v) for v in fields), -14))) + 1
                words = [fm.to_hex(v, fm.MANT_W) for _, _, v in fm.upper_stream(build, norm.mant)]
                words += [fm.to_hex(v, fm.EIG_W) for v in fields] + ['%x' % tolerance]
                handle.write(' '.join(words) + '\n')
        print('wrote', path)


def main(argv=None):
    parser = argparse.ArgumentParser(description='Accuracy of the small build on the reference '
                                     "paper's scenario, and of the eigenvalues.")
    parser.add_argument('--records', help='records of the accuracy stream from a simulation')
    parser.add_argument('--write-stimulus', metavar='DIR', help='write the accuracy stream')
    parser.add_argument('--constant-g', action='store_true',
                        help='hold G at G0 in the fixed-point estimate')
    parser.add_argument('--eigen', action='store_true', help='eigenvalue error per sweep count')
    parser.add_argument('--write-eigen', metavar='DIR', help='write the random covariances')
    args = parser.parse_args(argv)
    if args.write_stimulus:
        write_stimulus(args.write_stimulus)
        return 0
    if args.write_eigen:
        write_eigen_cases(args.write_eigen)
        return 0
    if args.eigen:
        return 0 if eigen_run() else 1
    records = None
    if args.records:
        records = read_records(fm.BUILDS['small'], args.records)
    return 0 if run_trials(records, 'fixed_g0' if args.constant_g else 'fixed') else 1


if __name__ == '__main__':
    sys.exit(main())
