#!/usr/bin/env python3
"""Stimulus and expected values for the steering and spectrum testbench."""
import math
import os
import sys

import numpy as np

VEC_FRAC = 17
EVEC_FRAC = 22
VEC_MAX = (1 << VEC_FRAC) - 1
TRIG_SCALE = 1 << (VEC_FRAC + 8)  # exact c and s are written with 8 extra fraction bits
CODE_MAX = (1 << 32) - 1


def trig17(value):
    return int(min(max(math.floor(value * (1 << VEC_FRAC) + 0.5), -VEC_MAX), VEC_MAX))


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def element_phases(n_elements, rho, az, el):
    """Exact cos and sin of the element phases for n < K."""
    half = n_elements // 2
    turns = [rho * math.cos(math.radians(el / 100.0)) *
             math.cos(math.radians(az / 100.0 - 360.0 * n / n_elements)) for n in range(half)]
    return ([math.cos(2 * math.pi * u) for u in turns], [math.sin(2 * math.pi * u) for u in turns])


def dipole_snapshots(n_elements, rho, alpha, az, el, field):
    """Element responses b_n^T E exp(-j psi_n) for amplitudes 1 and j, transformed."""
    half = n_elements // 2
    angles = [alpha[n % half] / 100.0 + (180.0 if n >= half else 0.0) for n in range(n_elements)]
    x = np.zeros(n_elements, dtype=complex)
    for n in range(n_elements):
        psi = 2 * math.pi * rho * math.cos(math.radians(el / 100.0)) * \
            math.cos(math.radians(az / 100.0 - 360.0 * n / n_elements))
        b = np.array([math.cos(math.radians(angles[n])), math.sin(math.radians(angles[n]))])
        x[n] = np.exp(-1j * psi) * (b @ field)
    vectors = []
    for amplitude in (1.0, 1j):
        snap = x * amplitude
        y = np.zeros(n_elements)
        for n in range(half):
            y[n] = snap[n].real - snap[n + half].real
            y[half + n] = -(snap[n].imag + snap[n + half].imag)
        vectors.append(y)
    return vectors


def fold(vectors, alpha, half):
    """Folded subspace columns as integers with 17 fraction bits."""
    cos_a = [trig17(math.cos(math.radians(a / 100.0))) for a in alpha]
    sin_a = [trig17(math.sin(math.radians(a / 100.0))) for a in alpha]
    columns = np.zeros((half, half, 4), dtype=np.int64)
    for k, v in enumerate(vectors):
        fixed = [int(math.floor(x * (1 << EVEC_FRAC) + 0.5)) for x in v]
        fixed = [min(max(x, -(1 << 23)), (1 << 23) - 1) for x in fixed]
        scaled = [x - (x >> 13) for x in fixed]
        for n in range(half):
            shift = EVEC_FRAC
            columns[k][n][0] = round_shift(scaled[n] * cos_a[n], shift)
            columns[k][n][1] = round_shift(scaled[n] * sin_a[n], shift)
            columns[k][n][2] = round_shift(scaled[half + n] * cos_a[n], shift)
            columns[k][n][3] = round_shift(scaled[half + n] * sin_a[n], shift)
    return columns


def pointing(alpha):
    gcoef = []
    for a in alpha:
        c = math.cos(math.radians(a / 100.0))
        s = math.sin(math.radians(a / 100.0))
        gcoef.append([trig17(c * c), trig17(c * s), trig17(s * s)])
    g00 = sum(g[0] for g in gcoef)
    g01 = sum(g[1] for g in gcoef)
    g11 = sum(g[2] for g in gcoef)
    det = g00 * g11 - g01 * g01  # 34 fraction bits
    assert det > 0
    shift = 0
    while ((1 << (34 + shift)) // det) < (1 << 31):
        shift += 1
    recip = (1 << (34 + shift)) // det
    assert (1 << 31) <= recip < (1 << 32) and shift < 64
    return gcoef, recip, shift


def spectrum(columns, gcoef, recip, shift, noise_form, c, s):
    half = len(c)
    x = columns.astype(float) / (1 << VEC_FRAC)
    g = np.array(gcoef, dtype=float) / (1 << VEC_FRAC)
    w = np.zeros((half, 2))
    for k in range(half):
        w[k][0] = sum(x[k][n][0] * c[n] + x[k][n][2] * s[n] for n in range(half))
        w[k][1] = sum(x[k][n][1] * c[n] + x[k][n][3] * s[n] for n in range(half))
    h = w.T @ w
    g0 = np.array([[g[:, 0].sum(), g[:, 1].sum()], [g[:, 1].sum(), g[:, 2].sum()]])
    a = h if noise_form else g0 - h
    num = max(a[0][0] * a[1][1] - a[0][1] * a[1][0], 0.0)
    return num * recip * 2.0 ** -shift


def code_bounds(p):
    """Reference code and the allowed distance from it, in codes."""
    tol = 2.0 ** -20 + 2.0 ** -10 * p
    return min(int(round(p * 2.0 ** 32)), 1 << 40), int(math.ceil(tol * 2.0 ** 32)) + 1


def make_dwell(rng, n_elements, kind, spacing, rho_code=None):
    half = n_elements // 2
    alpha = [int(rng.integers(0, 36000)) for _ in range(half)]
    if rho_code is None:
        rho_code = int(rng.choice([int(rng.integers(1 << 11, 3 << 12)), int(rng.integers(1, 1 << 16))]))
    rho = rho_code / 4096.0
    emitters = []
    noise_form = 0
    if kind == 'random':
        dim = int(rng.integers(1, half + 1))
        basis, _ = np.linalg.qr(rng.normal(size=(n_elements, n_elements)))
        vectors = [basis[:, k] for k in range(dim)]
    elif kind in ('steer', 'noise'):
        count = int(rng.integers(1, 4)) if kind == 'steer' else int(rng.integers(2, 4))
        covariance = np.eye(n_elements) * 0.01
        for _ in range(count):
            az = int(rng.integers(0, 36000))
            el = int(rng.integers(0, 9001))
            gamma = rng.uniform(0, math.pi / 2)
            eta = rng.uniform(-math.pi, math.pi)
            field = np.array([math.cos(gamma), math.sin(gamma) * np.exp(1j * eta)])
            emitters.append((az, el))
            for y in dipole_snapshots(n_elements, rho, alpha, az, el, field):
                covariance += np.outer(y, y)
        values, basis = np.linalg.eigh(covariance)
        order = np.argsort(values)[::-1]
        basis = basis[:, order]
        dim = 2 * count
        if kind == 'noise':
            dim = max(dim, half + 1)
        if dim <= half:
            vectors = [basis[:, k] for k in range(dim)]
        else:
            noise_form = 1
            vectors = [basis[:, k] for k in range(dim, n_elements)]
    elif kind == 'zero_signal':
        vectors = []
    else:
        noise_form = 1
        vectors = []
    columns = fold(vectors, alpha, half)
    gcoef, recip, shift = pointing(alpha)
    points = []
    targets = list(emitters)
    for _ in range(spacing['points']):
        choice = rng.random()
        if targets and choice < 0.3:
            az0, el0 = targets[int(rng.integers(0, len(targets)))]
            az = (az0 + int(rng.integers(-300, 301))) % 36000
            el = min(max(el0 + int(rng.integers(-300, 301)), 0), 9000)
        elif choice < 0.4:
            az = int(rng.integers(0, 36000))
            el = int(rng.choice([0, 9000, int(rng.integers(0, 50)), int(rng.integers(8950, 9001))]))
        else:
            az = int(rng.integers(0, 36000))
            el = int(rng.integers(0, 9001))
        if targets and rng.random() < 0.1:
            az, el = targets[int(rng.integers(0, len(targets)))]
        meta = int(rng.integers(0, 1 << 16))
        gap = spacing['ii'] - 1 + (0 if rng.random() < 0.7 else int(rng.integers(0, 4)))
        c, s = element_phases(n_elements, rho, az, el)
        p = spectrum(columns, gcoef, recip, shift, noise_form, c, s)
        low, high = code_bounds(p)
        trig = []
        for n in range(half):
            trig += [int(round(c[n] * TRIG_SCALE)), int(round(s[n] * TRIG_SCALE))]
        points.append((az, el, meta, gap, low, high, trig))
    return dict(alpha=alpha, rho=rho_code, noise_form=noise_form, columns=columns, gcoef=gcoef,
                recip=recip, shift=shift, points=points)


def write_build(path, n_elements, spec_ii, seed, dwell_count, points_per_dwell, radii=None):
    rng = np.random.default_rng(seed)
    half = n_elements // 2
    kinds = ['random', 'steer', 'noise', 'steer', 'zero_signal', 'random', 'zero_noise', 'steer']
    with open(path, 'w') as out:
        out.write('%d\n' % dwell_count)
        for index in range(dwell_count):
            kind = kinds[index % len(kinds)]
            rho_code = radii[index % len(radii)] if radii else None
            dwell = make_dwell(rng, n_elements, kind, dict(points=points_per_dwell, ii=spec_ii), rho_code)
            out.write('%d %d %d %d %d\n' % (dwell['rho'], dwell['noise_form'], dwell['recip'],
                                            dwell['shift'], len(dwell['points'])))
            out.write(' '.join(str(int(v)) for v in dwell['columns'].flatten()) + '\n')
            out.write(' '.join(str(int(v)) for g in dwell['gcoef'] for v in g) + '\n')
            for az, el, meta, gap, low, high, trig in dwell['points']:
                out.write('%d %d %d %d %d %d %s\n' % (az, el, meta, gap, low, high,
                                                      ' '.join(str(v) for v in trig)))
            assert dwell['columns'].shape == (half, half, 4)


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    if not os.path.isdir(work):
        # a relative work folder is named from the project root, and we run inside it
        work = '.'
    name = os.path.basename(os.path.abspath(work))
    if 'sweep' in name:
        # steering accuracy over the whole radius range, smallest to largest Q4.12 code
        radii = [1, 2048, 4096, 5243, 16384, 40000, 65535, 3000]
        write_build(os.path.join(work, 'spec_16.txt'), 16, 1, 1603, 8, 5000, radii)
        write_build(os.path.join(work, 'spec_10.txt'), 10, 2, 1004, 8, 5000, radii)
    else:
        write_build(os.path.join(work, 'spec_16.txt'), 16, 1, 1601, 8, 500)
        write_build(os.path.join(work, 'spec_10.txt'), 10, 2, 1002, 8, 500)


if __name__ == '__main__':
    main()
