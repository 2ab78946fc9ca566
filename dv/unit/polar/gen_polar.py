#!/usr/bin/env python3
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import fg_model as fm  # noqa: E402

OFFSET = fm.POL_OFFSET  # 2 eps - eps^2 of the column scale 1 - eps
TERM_FRAC = 26
ARITHMETIC = 2.0 ** -20  # the specification's arithmetic term, relative to t
CODE_FLOOR = 2.0 ** -62
POL_PASS = 3
DWELLS = 24
PENCILS = 48


def mu_code(value):
    """16-bit eigenvalue code: 2^(E - 63) (1 + F 2^-10), 0 below 2^-62, saturated at 2."""
    if value < CODE_FLOOR:
        return 0
    if value >= 2.0:
        return 0xFFFF
    mantissa, exponent = math.frexp(value)  # value = mantissa 2^exponent, mantissa in [0.5, 1)
    e = exponent - 1 + 63
    f = int(math.floor((2.0 * mantissa - 1.0) * 1024.0))
    return (e << 10) | f


def pointing(rng, k):
    while True:
        if rng.random() < 0.6:
            offset = rng.integers(0, 36000)
            alpha = [int((offset + 18000 * n // k) % 36000) for n in range(k)]
        else:
            alpha = [int(a) for a in rng.integers(0, 36000, size=k)]
        _, gcoef = fm.pointing_tables(alpha)
        recip, shift, det = fm.reciprocal(gcoef)
        if det >= 1.0 / 16:
            return alpha, gcoef, recip, shift


def whitened(rng, kind):
    """Eigenvalues (lambda1, lambda2) of the pencil for a case kind."""
    if kind == 'linear':
        return 10.0 ** rng.uniform(-7, -2), rng.uniform(0.3, 1.0)
    if kind == 'round':
        top = 10.0 ** rng.uniform(-5, -1)
        return top * rng.uniform(0.05, 1.0), top
    if kind == 'floor':
        low = 10.0 ** rng.uniform(-7, -5)
        return low, low + 4 * fm.POL_FLOOR * rng.uniform(0.3, 3.0)
    if kind == 'tiny':
        top = 10.0 ** rng.uniform(-16, -6)
        return top * rng.uniform(0.0, 1.0), top
    if kind == 'equal':
        value = rng.uniform(0.0, 1.0)
        return value, value
    return 0.0, 0.0


def pencil_terms(rng, g0, noise_form, kind):
    lam1, lam2 = whitened(rng, kind)
    angle = rng.uniform(0.0, math.pi)
    rot = np.array([[math.cos(angle), -math.sin(angle)], [math.sin(angle), math.cos(angle)]])
    qw = rot @ np.diag([lam1, lam2]) @ rot.T
    w, v = np.linalg.eigh(g0)
    root = v @ np.diag(np.sqrt(w)) @ v.T
    q = root @ qw @ root
    if not noise_form:
        q = q + OFFSET * g0
    values = [q[0, 0] + q[1, 1], q[0, 0] - q[1, 1], q[0, 1]]
    largest = max(abs(x) for x in values)
    if largest == 0.0:
        return [0, 0, 0], 50
    shift = 34 - TERM_FRAC - math.floor(math.log2(largest))
    shift = min(max(shift, 2), 120)
    terms = [int(math.floor(x * 2.0 ** (TERM_FRAC + shift))) for x in values]
    limit = 1 << 36
    terms = [min(max(t, -limit), limit - 1) for t in terms]
    return terms, shift


def reference(terms, shift, g0, noise_form, az, el, ratio, el_min, k):
    scale = 2.0 ** -(TERM_FRAC + shift)
    p, m, x = (t * scale for t in terms)
    q = np.array([[(p + m) / 2, x], [x, (p - m) / 2]])
    w, v = np.linalg.eigh(g0)
    inv_root = v @ np.diag(w ** -0.5) @ v.T
    qw = inv_root @ q @ inv_root
    lam, vec = np.linalg.eigh((qw + qw.T) / 2)
    null = inv_root @ vec[:, 0]
    off = 0.0 if noise_form else OFFSET
    mu1, mu2 = lam[0] - off, lam[1] - off
    spread = lam[1] - lam[0]
    t = abs(q[0, 0]) + abs(q[1, 1]) + abs(q[0, 1])
    e = ARITHMETIC * t / w.min() + 2.0 ** -60
    a = math.radians(az / 100.0)
    s_el = math.sin(math.radians(el / 100.0))
    radial = math.cos(a) * null[0] + math.sin(a) * null[1]
    tangent = -math.sin(a) * null[0] + math.cos(a) * null[1]
    tilt = math.degrees(math.atan2(radial, s_el * tangent)) % 180.0
    floor = fm.POL_FLOOR * k * (g0[0, 0] + g0[1, 1]) / np.linalg.det(g0)
    r = ratio / 65536.0
    ratio_hi = (mu1 + e) > r * (mu2 - e)
    ratio_lo = (mu1 - e) > r * (mu2 + e)
    spread_open = abs(spread - floor) <= 2 * e
    marks = (int(ratio_hi) << 0) | (int(spread < floor) << 1) | \
        (int(el < el_min or el == 0) << 2)
    care = 0b100 | (0b001 if ratio_hi == ratio_lo else 0) | (0b010 if not spread_open else 0)
    code_lo = [mu_code(max(0.0, v - e) * (1 - 2.0 ** -10) - CODE_FLOOR) for v in (mu1, mu2)]
    code_hi = [mu_code(max(0.0, v + e)) for v in (mu1, mu2)]
    if s_el > 0:
        kappa = math.sqrt(w.max() / w.min()) / s_el
        bound = 90.0 if spread <= 0 else min(
            90.0, 90.0 / math.pi * kappa * math.asin(min(1.0, 2 * e / spread))) + 0.02
    else:
        bound = 90.0
    tilt_code = int(math.floor(tilt * 100.0 + 0.5)) % 18000
    tolerance = int(math.ceil(bound * 100.0))
    return tilt_code, tolerance, code_lo, code_hi, marks, care


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    seed = int(os.environ.get('POLAR_SEED', '7'))
    for name, n in (('large', 16), ('small', 10)):
        rng = np.random.default_rng(seed + n)
        k = n // 2
        kinds = ['linear'] * 8 + ['round'] * 3 + ['floor'] * 3 + ['tiny', 'tiny', 'equal', 'zero']
        with open(os.path.join(work, 'polar_%s.txt' % name), 'w') as out:
            for dwell in range(DWELLS):
                alpha, gcoef, recip, rshift = pointing(rng, k)
                g = gcoef.sum(axis=0) / float(1 << fm.G_FRAC)
                g0 = np.array([[g[0], g[1]], [g[1], g[2]]])
                noise_form = int(rng.random() < 0.4)
                ratio = int(rng.choice([0x4000, 0x8000, 0x1000, int(rng.integers(0, 65536))]))
                el_min = int(rng.choice([500, 0, int(rng.integers(0, 9001))]))
                flat = ' '.join('%d' % v for v in gcoef.flatten())
                out.write('D %d %d %d %d %d %s\n' % (noise_form, ratio, el_min, recip, rshift, flat))
                for index in range(PENCILS):
                    kind = kinds[int(rng.integers(0, len(kinds)))]
                    terms, shift = pencil_terms(rng, g0, noise_form, kind)
                    az = int(rng.choice([int(rng.integers(0, 36000)), 0, 9000, 18000, 27000]))
                    if rng.random() < 0.7:
                        el = int(rng.integers(el_min, 9001))
                    else:
                        el = int(rng.choice([0, 1, 9000, el_min, max(el_min - 1, 0)]))
                    selected = int(rng.random() < 0.85)
                    meta = ((POL_PASS if selected else int(rng.integers(0, 3))) << 14) | \
                        int(rng.integers(0, 1 << 14))
                    gap = int(rng.choice([1, 1, 1, 2, 3, 7]))
                    expect = reference(terms, shift, g0, noise_form, az, el, ratio, el_min, k)
                    tilt_code, tolerance, code_lo, code_hi, marks, care = expect
                    out.write('P %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                        gap, meta, terms[0], terms[1], terms[2], shift, az, el, selected,
                        tilt_code, tolerance, code_lo[0], code_hi[0], code_lo[1], code_hi[1],
                        marks, care))
            out.write('E\n')


if __name__ == '__main__':
    main()
