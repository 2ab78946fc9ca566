#!/usr/bin/env python3
import os
import sys

import numpy as np

try:
    from scipy.linalg import eigh
except ImportError:
    from numpy.linalg import eigh

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import fg_model  # noqa: E402

CASES = 200
SEED = 20240611
MANT_MAX = 2**23 - 1
FAMILIES = ['psd', 'low_rank', 'clustered', 'near_diag', 'zero']
WEIGHTS = [50, 50, 46, 46, 8]
TOP = 3
SUBSPACE_SWEEPS = range(5, 10)  # manifest sweep counts and the extra sweep on the last case
EIG_BOUND = 2.0**-14
GAP_BOUND = 2.0**-8


def orthonormal(rng, n):
    q, r = np.linalg.qr(rng.standard_normal((n, n)))
    return q * np.sign(np.diag(r))


def family_matrix(rng, family, n):
    if family == 'psd':
        snaps = int(rng.integers(n, 4 * n + 1))
        x = rng.standard_normal((n, snaps)) * rng.uniform(0.2, 1.0, size=(n, 1))
        return x @ x.T
    if family == 'low_rank':
        rank = int(rng.integers(1, n // 2 + 1))
        u = orthonormal(rng, n)[:, :rank]
        power = 10.0 ** rng.uniform(0.0, 4.0, size=rank)
        snaps = int(rng.integers(4 * n, 64 * n))
        w = rng.standard_normal((n, snaps))
        return (u * power) @ u.T + w @ w.T / snaps
    if family == 'clustered':
        clusters = int(rng.integers(2, 4))
        centre = 10.0 ** rng.uniform(-2.0, 0.0, size=clusters)
        centre[0] = 1.0
        lam = centre[rng.integers(0, clusters, size=n)]
        lam = lam * (1.0 + 1e-4 * rng.standard_normal(n))
        q = orthonormal(rng, n)
        return (q * lam) @ q.T
    if family == 'near_diag':
        diag = rng.uniform(0.1, 1.0, size=n)
        off = rng.standard_normal((n, n)) * 10.0 ** rng.uniform(-4.0, -2.0)
        off = np.triu(off, 1)
        return np.diag(diag) + off + off.T
    return np.zeros((n, n))


def mantissas(rng, r):
    d = np.max(np.diag(r))
    if d <= 0.0:
        return np.zeros(r.shape, dtype=np.int64)
    target = rng.uniform(2.0**22, MANT_MAX)
    m = np.rint(r * (target / d)).astype(np.int64)
    return np.clip(m, -MANT_MAX, MANT_MAX)


def columns(vec):
    return ''.join(' '.join('%.17e' % v for v in vec[:, k]) + '\n' for k in range(vec.shape[1]))


def held_gaps(lam):
    """For every r from 1 to N - 1, whether the gap below the r leading eigenvalues is held."""
    scale = max(lam[0], 1.0)
    return [int((lam[r - 1] - lam[r]) / scale >= GAP_BOUND) for r in range(1, len(lam))]


def subspace_head(lam, vec, held):
    bound = EIG_BOUND * max(lam[0], 1.0)
    sigma = [bound / (lam[r - 1] - lam[r] - bound) if held[r - 1] else 0.0
             for r in range(1, len(lam))]
    return (' '.join(str(h) for h in held) + '\n' + ' '.join('%.17e' % s for s in sigma) + '\n' +
            columns(vec))


def model_columns(m, sweeps):
    model = fg_model.eigen(m, 'jacobi', sweeps)
    return columns(model.vectors[:, np.argsort(-model.values, kind='stable')])


def write_set(path, n, seed):
    rng = np.random.default_rng(seed)
    order = np.repeat(np.arange(len(FAMILIES)), WEIGHTS)
    rng.shuffle(order)
    stem = os.path.splitext(path)[0]
    subspace = {s: open('%s_s%d_subspace.txt' % (stem, s), 'w') for s in SUBSPACE_SWEEPS}
    with open(path, 'w') as out:
        for case, code in enumerate(order):
            m = mantissas(rng, family_matrix(rng, FAMILIES[code], n))
            lam, vec = eigh(m.astype(np.float64))
            lam = lam[::-1]
            vec = vec[:, ::-1]
            held = held_gaps(lam)
            out.write('%d %d\n' % (case, code))
            upper = [m[i, j] for i in range(n) for j in range(i, n)]
            out.write(' '.join(str(v) for v in upper) + '\n')
            out.write(' '.join('%.17e' % v for v in lam) + '\n')
            out.write(' '.join(str(g) for g in held[:TOP]) + '\n')
            for r in range(TOP):
                out.write(' '.join('%.17e' % v for v in vec[:, r]) + '\n')
            head = '%d\n' % case + subspace_head(lam, vec, held)
            for sweeps, handle in subspace.items():
                handle.write(head + model_columns(m, sweeps))
    for handle in subspace.values():
        handle.close()


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(work, exist_ok=True)
    write_set(os.path.join(work, 'cases_n16.txt'), 16, SEED)
    write_set(os.path.join(work, 'cases_n10.txt'), 10, SEED + 1)
    return 0


if __name__ == '__main__':
    sys.exit(main())
