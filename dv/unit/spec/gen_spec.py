#!/usr/bin/env python3
"""Stimulus and expected values for the steering and spectrum testbench."""
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import fg_model as fm  # noqa: E402

VEC_FRAC = 17
EVEC_FRAC = fm.EVEC_FRAC  # eigenvector read port
EVEC_MAX = (1 << (fm.EVEC_W - 1)) - 1
VEC_MAX = (1 << VEC_FRAC) - 1
G_FRAC = fm.G_FRAC  # pointing terms
COL_FRAC = fm.COL_FRAC  # folded columns
GUARD_SHIFT = fm.GUARD_SHIFT  # folded products are scaled by 1 - 2^-GUARD_SHIFT
TRIG_SCALE = 1 << (VEC_FRAC + 8)  # exact c and s are written with 8 extra fraction bits
TRIG_ERROR = 2.0 ** -VEC_FRAC  # one LSB, above the steering unit's 0.75 LSB
REL_BOUND = fm.SPECTRUM_RELATIVE
FLOOR_SQUARE = fm.FLOOR_SQUARE
FLOOR_LINEAR = fm.FLOOR_LINEAR
W_LIMIT = 3.99  # W, and W0 + W1, stay inside the format of W, which has two integer bits
# Points of the floor dwell as azimuth, elevation and the cosine of element 0 in LSB. With W of
# 1 LSB and det G0 = 16, P is 2^-160, below the code's range, so its code is the smallest one.
FLOOR_RHO = 1056
FLOOR_POINTS = [(1, 1414, 1), (62, 1413, 2), (388, 1361, 1), (373, 1365, 0), (35999, 1414, 1),
                (0, 1414, 1), (62, 1413, 2)]


def trig17(value):
    return int(min(max(math.floor(value * (1 << VEC_FRAC) + 0.5), -VEC_MAX), VEC_MAX))


def gterm(value):
    limit = (1 << G_FRAC) - 1
    return int(min(max(math.floor(value * (1 << G_FRAC) + 0.5), -limit), limit))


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
    """Folded subspace columns as integers with COL_FRAC fraction bits."""
    cos_a = [trig17(math.cos(math.radians(a / 100.0))) for a in alpha]
    sin_a = [trig17(math.sin(math.radians(a / 100.0))) for a in alpha]
    columns = np.zeros((half, half, 4), dtype=np.int64)
    for k, v in enumerate(vectors):
        fixed = [int(math.floor(x * (1 << EVEC_FRAC) + 0.5)) for x in v]
        fixed = [min(max(x, -EVEC_MAX - 1), EVEC_MAX) for x in fixed]
        shift = EVEC_FRAC + VEC_FRAC - COL_FRAC
        for n in range(half):
            products = (fixed[n] * cos_a[n], fixed[n] * sin_a[n], fixed[half + n] * cos_a[n],
                        fixed[half + n] * sin_a[n])
            for part, product in enumerate(products):
                columns[k][n][part] = round_shift(product - (product >> GUARD_SHIFT), shift)
    return columns


def pointing(alpha):
    gcoef = []
    for a in alpha:
        c = math.cos(math.radians(a / 100.0))
        s = math.sin(math.radians(a / 100.0))
        gcoef.append([gterm(c * c), gterm(c * s), gterm(s * s)])
    g00 = sum(g[0] for g in gcoef)
    g01 = sum(g[1] for g in gcoef)
    g11 = sum(g[2] for g in gcoef)
    det = g00 * g11 - g01 * g01  # 2 G_FRAC fraction bits
    assert det > 0
    shift = 0
    while ((1 << (2 * G_FRAC + shift)) // det) < (1 << 31):
        shift += 1
    recip = (1 << (2 * G_FRAC + shift)) // det
    assert (1 << 31) <= recip < (1 << 32) and shift < 64
    return gcoef, recip, shift


def quadratic_forms(columns, gcoef, noise_form):
    """Matrices S_ij with A_ij = z^T S_ij z, z = (c, s), and the vectors u that give W."""
    half = columns.shape[0]
    x = columns.astype(float) / (1 << COL_FRAC)
    g = np.array(gcoef, dtype=float) / (1 << G_FRAC)
    u = np.zeros((half, 2, 2 * half))
    for k in range(half):
        u[k][0] = np.concatenate([x[k, :, 0], x[k, :, 2]])
        u[k][1] = np.concatenate([x[k, :, 1], x[k, :, 3]])
    forms = {}
    for i, j, part in ((0, 0, 0), (1, 1, 2), (0, 1, 1)):
        h = sum(0.5 * (np.outer(u[k][i], u[k][j]) + np.outer(u[k][j], u[k][i])) for k in range(half))
        if noise_form:
            forms[(i, j)] = h
        else:
            forms[(i, j)] = np.diag(np.concatenate([g[:, part], g[:, part]])) - h
    return u, forms


def spectrum(dwell, c, s, trig_error=TRIG_ERROR):
    """P from the specification in float64, and the bound on the distance of the code from it."""
    u, forms = dwell['u'], dwell['forms']
    z = np.concatenate([c, s])
    a = np.zeros((2, 2))
    dev = np.zeros((2, 2))
    for (i, j), form in forms.items():
        a[i][j] = a[j][i] = z @ form @ z
        dev[i][j] = dev[j][i] = 2 * trig_error * np.abs(form @ z).sum() + \
            trig_error ** 2 * dwell['form_size'][(i, j)]
    scale = dwell['recip'] * 2.0 ** -dwell['shift']
    num = max(a[0][0] * a[1][1] - a[0][1] * a[1][0], 0.0)
    # rounding of c and s, as a change of each A term and its effect on det A
    trig = abs(a[0][0]) * dev[1][1] + abs(a[1][1]) * dev[0][0] + 2 * abs(a[0][1]) * dev[0][1] + \
        dev[0][0] * dev[1][1] + dev[0][1] ** 2
    size = abs(a[0][0]) + abs(a[1][1]) + abs(a[0][1]) + dev[0][0] + dev[1][1] + dev[0][1]
    floor = FLOOR_SQUARE * size ** 2 + (0.0 if dwell['noise_form'] else FLOOR_LINEAR * size)
    p = num * scale
    bound = REL_BOUND * p + (1 + REL_BOUND) * (trig + floor) * scale
    w = np.array([[u[k][0] @ z, u[k][1] @ z] for k in range(len(u))])
    return p, bound, w


def pcode(p):
    """Spectrum code of P from the model, with its clamp to the smallest nonzero code."""
    return int(fm.pcode(float(p)))


def code_bounds(p, bound):
    """Reference code and the lowest and highest code within the bound."""
    return pcode(p), pcode(p - bound), pcode(p + bound)


def make_dwell(rng, n_elements, kind, spacing, rho_code=None):
    half = n_elements // 2
    alpha = [int(rng.integers(0, 36000)) for _ in range(half)]
    if rho_code is None:
        rho_code = int(rng.choice([int(rng.integers(1 << 11, 3 << 12)), int(rng.integers(1, 1 << 16))]))
    rho = rho_code / 4096.0
    emitters = []
    noise_form = 0
    columns = None
    if kind == 'random':
        dim = int(rng.integers(1, half + 1))
        basis, _ = np.linalg.qr(rng.normal(size=(n_elements, n_elements)))
        vectors = [basis[:, k] for k in range(dim)]
    elif kind in ('steer', 'noise', 'steer_deep', 'noise_deep'):
        count = int(rng.integers(2, 4)) if kind.startswith('noise') else int(rng.integers(1, 4))
        # 20 dB or, for the deep kinds, 60 to 80 dB per element
        floor = 10.0 ** -rng.uniform(6, 8) if kind.endswith('deep') else 0.01
        covariance = np.eye(n_elements) * floor
        for _ in range(count):
            az = int(rng.integers(0, 36000))
            el = int(rng.integers(0, 9001))
            gamma = rng.uniform(0, math.pi / 2)
            eta = rng.uniform(-math.pi, math.pi) if rng.random() < 0.7 else 0.0
            field = np.array([math.cos(gamma), math.sin(gamma) * np.exp(1j * eta)])
            emitters.append((az, el))
            for y in dipole_snapshots(n_elements, rho, alpha, az, el, field):
                covariance += np.outer(y, y)
        values, basis = np.linalg.eigh(covariance)
        order = np.argsort(values)[::-1]
        basis = basis[:, order]
        dim = 2 * count
        if kind.startswith('noise'):
            dim = max(dim, half + 1)
        if dim <= half:
            vectors = [basis[:, k] for k in range(dim)]
        else:
            noise_form = 1
            vectors = [basis[:, k] for k in range(dim, n_elements)]
    elif kind == 'indefinite':
        # One column of norm 1.1 along the steering of a point makes G - H indefinite there, so
        # det A < 0 and the numerator clamp acts.
        az = int(rng.integers(0, 36000))
        el = int(rng.integers(0, 4501))
        emitters.append((az, el))
        c, s = element_phases(n_elements, rho, az, el)
        gamma = rng.normal(size=2)
        along = [math.cos(math.radians(alpha[n] / 100.0)) * gamma[0] +
                 math.sin(math.radians(alpha[n] / 100.0)) * gamma[1] for n in range(half)]
        vector = np.array([c[n] * along[n] for n in range(half)] + [s[n] * along[n] for n in range(half)])
        vectors = [1.1 * vector / np.linalg.norm(vector)]
    elif kind == 'rank_one':
        # Columns with no sine parts give W1 = 0 exactly, so det H = 0 with W nonzero.
        noise_form = 1
        vectors = []
        columns = np.zeros((half, half, 4), dtype=np.int64)
        for k in range(half // 2 + 1):
            values = rng.normal(size=2 * half)
            values *= 0.9 / np.linalg.norm(values)
            for n in range(half):
                columns[k][n][0] = int(round(values[n] * (1 << COL_FRAC)))
                columns[k][n][2] = int(round(values[half + n] * (1 << COL_FRAC)))
    elif kind == 'zero_signal':
        vectors = []
    else:
        noise_form = 1
        vectors = []
    if columns is None:
        columns = fold(vectors, alpha, half)
    gcoef, recip, shift = pointing(alpha)
    u, forms = quadratic_forms(columns, gcoef, noise_form)
    dwell = dict(alpha=alpha, rho=rho_code, noise_form=noise_form, columns=columns, gcoef=gcoef,
                 recip=recip, shift=shift, u=u, forms=forms,
                 form_size={key: np.abs(form).sum() for key, form in forms.items()})
    points = []
    targets = list(emitters)
    while len(points) < spacing['points']:
        choice = rng.random()
        if targets and choice < 0.3:
            az0, el0 = targets[int(rng.integers(0, len(targets)))]
            spread = 300 if rng.random() < 0.5 else 5
            az = (az0 + int(rng.integers(-spread, spread + 1))) % 36000
            el = min(max(el0 + int(rng.integers(-spread, spread + 1)), 0), 9000)
        elif choice < 0.4:
            az = int(rng.integers(0, 36000))
            el = int(rng.choice([0, 9000, int(rng.integers(0, 50)), int(rng.integers(8950, 9001))]))
        else:
            az = int(rng.integers(0, 36000))
            el = int(rng.integers(0, 9001))
        if targets and rng.random() < 0.1:
            az, el = targets[int(rng.integers(0, len(targets)))]
        if spacing['axis'] or rng.random() < 0.02:
            az = int(rng.choice([9000, 27000]))
        c, s = element_phases(n_elements, rho, az, el)
        p, bound, w = spectrum(dwell, c, s)
        if max(np.abs(w).max(), np.abs(w.sum(axis=1)).max()) > W_LIMIT:
            assert kind == 'indefinite', 'W outside its format in a %s dwell' % kind
            continue
        meta = int(rng.integers(0, 1 << 16))
        gap = spacing['ii'] - 1 + (0 if rng.random() < 0.7 else int(rng.integers(0, 4)))
        reference, low, high = code_bounds(p, bound)
        if kind == 'rank_one':
            # det H is exactly zero in any arithmetic that keeps W1 = 0, so the code must be 0
            low = high = 0
        trig = []
        for n in range(half):
            trig += [int(round(c[n] * TRIG_SCALE)), int(round(s[n] * TRIG_SCALE))]
        points.append((az, el, meta, gap, reference, low, high, trig))
    dwell['points'] = points
    return dwell


def floor_dwell(n_elements, spec_ii):
    """Noise-form dwell whose W is 0, 1 or 2 LSB at chosen points, with det G0 = 16."""
    half = n_elements // 2
    alpha = [n * 18000 // half for n in range(half)]
    columns = np.zeros((half, half, 4), dtype=np.int64)
    columns[0][0][0] = 1
    columns[1][0][1] = 1
    gcoef, recip, shift = pointing(alpha)
    u, forms = quadratic_forms(columns, gcoef, 1)
    dwell = dict(alpha=alpha, rho=FLOOR_RHO, noise_form=1, columns=columns, gcoef=gcoef, recip=recip,
                 shift=shift, u=u, forms=forms,
                 form_size={key: np.abs(form).sum() for key, form in forms.items()})
    rho = FLOOR_RHO / 4096.0
    points = []
    for index, (az, el, lsb) in enumerate(FLOOR_POINTS):
        c, s = element_phases(n_elements, rho, az, el)
        # Only element 0 carries column values. Its cosine is within 0.01 LSB of the integer
        # lsb, so the steering unit's 0.75 LSB bound pins c_0 to it, and the reference takes that
        # value with no rounding term.
        assert abs(abs(c[0]) * (1 << VEC_FRAC) - lsb) < 0.01
        pinned = [math.copysign(lsb, c[0]) / (1 << VEC_FRAC)] + list(c[1:])
        p, bound, _ = spectrum(dwell, pinned, s, trig_error=0.0)
        reference, low, high = code_bounds(p, bound)
        trig = []
        for n in range(half):
            trig += [int(round(c[n] * TRIG_SCALE)), int(round(s[n] * TRIG_SCALE))]
        points.append((az, el, index, spec_ii - 1, reference, low, high, trig))
    dwell['points'] = points
    return dwell


def write_dwell(out, dwell):
    out.write('%d %d %d %d %d\n' % (dwell['rho'], dwell['noise_form'], dwell['recip'],
                                    dwell['shift'], len(dwell['points'])))
    out.write(' '.join(str(int(v)) for v in dwell['columns'].flatten()) + '\n')
    out.write(' '.join(str(int(v)) for g in dwell['gcoef'] for v in g) + '\n')
    for az, el, meta, gap, reference, low, high, trig in dwell['points']:
        out.write('%d %d %d %d %d %d %d %s\n' % (az, el, meta, gap, reference, low, high,
                                                 ' '.join(str(v) for v in trig)))


def write_build(path, n_elements, spec_ii, seed, dwell_count, points_per_dwell, radii=None, axis=False,
                floor=False):
    rng = np.random.default_rng(seed)
    half = n_elements // 2
    kinds = ['random', 'steer', 'noise', 'noise_deep', 'zero_signal', 'steer_deep', 'zero_noise',
             'indefinite', 'rank_one', 'steer']
    with open(path, 'w') as out:
        out.write('%d\n' % (dwell_count + (1 if floor else 0)))
        for index in range(dwell_count):
            kind = kinds[index % len(kinds)]
            rho_code = radii[index % len(radii)] if radii else None
            dwell = make_dwell(rng, n_elements, kind, dict(points=points_per_dwell, ii=spec_ii, axis=axis), rho_code)
            assert dwell['columns'].shape == (half, half, 4)
            write_dwell(out, dwell)
        if floor:
            write_dwell(out, floor_dwell(n_elements, spec_ii))


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    if not os.path.isdir(work):
        # a relative work folder is named from the project root, and we run inside it
        work = '.'
    name = os.path.basename(os.path.abspath(work))
    if 'axis' in name:
        # every point at 90 or 270 degrees, over the whole radius range
        radii = [65535, 61000, 40000, 16384, 5243, 4096, 2048, 30000, 52000, 65000]
        write_build(os.path.join(work, 'spec_16.txt'), 16, 1, 1605, 10, 500, radii, axis=True)
        write_build(os.path.join(work, 'spec_10.txt'), 10, 2, 1006, 10, 500, radii, axis=True)
    elif 'sweep' in name:
        # steering accuracy over the whole radius range, smallest to largest Q4.12 code
        radii = [1, 2048, 4096, 5243, 16384, 40000, 65535, 3000]
        write_build(os.path.join(work, 'spec_16.txt'), 16, 1, 1603, 10, 4000, radii)
        write_build(os.path.join(work, 'spec_10.txt'), 10, 2, 1004, 10, 4000, radii)
    else:
        write_build(os.path.join(work, 'spec_16.txt'), 16, 1, 1601, 10, 500, floor=True)
        write_build(os.path.join(work, 'spec_10.txt'), 10, 2, 1002, 10, 500)


if __name__ == '__main__':
    main()
