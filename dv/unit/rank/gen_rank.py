#!/usr/bin/env python3
"""Write ranking unit stimulus and expected results for both builds.

Each case file is a list of integer lines read by the testbench:
  1 seq flags sources count_rule auto_thresh noise_floor zero exponent mode gap
    alpha[K] eig[N] vectors[N][N]                 one dwell from the Jacobi unit
      mode 0: gap idle clocks, then the dwell, which hands off to stage B
      mode 1: the same, with stage B busy at the handoff
      mode 2: reset gap clocks after the results are offered
  3 sources_max dim noise_form flags sorted[N] col[K][K][4] gcoef[K][3]
    det_hi det_lo recip recip_shift               expected subspace bank
  4                                               expected overrun completion
  7 clocks                                        overrun ready held low
  0                                               end
vectors[i][n] is component n of the eigenvector of eig[i]. det is det G0 with
2 G_FRAC fraction bits, split in two 32-bit halves.
"""
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import fg_model as fm  # noqa: E402

BUILDS = ((10, 3), (16, 6))
EIG_MASK = (1 << 32) - 1
VEC_FRAC = 17
VEC_MAX = (1 << VEC_FRAC) - 1
EVEC_FRAC = fm.EVEC_FRAC  # eigenvector read port
EVEC_MAX = (1 << (fm.EVEC_W - 1)) - 1
G_FRAC = fm.G_FRAC  # pointing terms
G_MAX = (1 << G_FRAC) - 1
COL_FRAC = fm.COL_FRAC  # folded columns
COL_MAX = (1 << COL_FRAC) - 1
GUARD_SHIFT = fm.GUARD_SHIFT  # folded products are scaled by 1 - 2^-GUARD_SHIFT
DET_SMALL = 1 << (2 * G_FRAC - 32)  # det G0 whose quotient would not fit 32 bits
FLAG_DEAD = 6
FLAG_ZERO = 7
FLAG_DETG_LOW = 9
FLAG_NOISE_FORM = 10


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def trig(alpha):
    turn = alpha * math.pi / 18000.0
    c = math.floor(math.cos(turn) * (1 << VEC_FRAC) + 0.5)
    s = math.floor(math.sin(turn) * (1 << VEC_FRAC) + 0.5)
    return max(-VEC_MAX, min(VEC_MAX, c)), max(-VEC_MAX, min(VEC_MAX, s))


DET_LOW_LIMIT = 1 << (2 * G_FRAC - 4)  # det G0 of 1/16


def gram(alpha):
    """Gram terms of each element and det G0 with 2 G_FRAC fraction bits."""
    gcoef = []
    for c, s in (trig(a) for a in alpha):
        gcoef.append([max(-G_MAX, min(G_MAX, round_shift(a * b, 2 * VEC_FRAC - G_FRAC)))
                      for a, b in ((c, c), (c, s), (s, s))])
    g00 = sum(g[0] for g in gcoef)
    g01 = sum(g[1] for g in gcoef)
    g11 = sum(g[2] for g in gcoef)
    return gcoef, g00 * g11 - g01 * g01


def expected(n, m_max, dwell):
    k = n // 2
    eig = dwell['eig']
    order = sorted(range(n), key=lambda i: (-eig[i], i))
    ranked = [eig[i] for i in order]
    floor = dwell['noise_floor']
    thresh = dwell['auto_thresh']

    def count(noise):
        total = sum(ranked[n - noise:])
        total = max(total, noise * floor)
        return sum(1 for value in eig if value * noise * 256 > thresh * total)

    q = count(n - 2 * m_max)
    q_limit = count(n - m_max) if dwell['count_rule'] else q
    mf = dwell['sources']

    cs = [trig(a) for a in dwell['alpha']]
    gcoef, det = gram(dwell['alpha'])
    det_low = 1 if det < DET_LOW_LIMIT else 0

    # a zero, dead or det G low dwell has no source and no subspace
    if dwell['zero'] or (dwell['flags'] >> FLAG_DEAD) & 1 or det_low:
        sources_max, dim = 0, 0
    elif mf == 0:
        sources_max, dim = min(q_limit, m_max), min(q, 2 * m_max)
    else:
        sources_max, dim = mf, min(max(q, mf), 2 * mf)
    noise_form = 1 if dim > k else 0
    if noise_form:
        ranks = [dim + j if dim + j < n else None for j in range(k)]
    else:
        ranks = [j if j < dim else None for j in range(k)]

    columns = []
    for rank in ranks:
        column = []
        for e in range(k):
            if rank is None:
                column.append([0, 0, 0, 0])
                continue
            vector = dwell['vectors'][order[rank]]
            near = vector[e]
            far = vector[k + e]
            parts = []
            for value, factor in ((near, cs[e][0]), (near, cs[e][1]), (far, cs[e][0]),
                                  (far, cs[e][1])):
                product = value * factor
                product -= product >> GUARD_SHIFT
                folded = round_shift(product, EVEC_FRAC + VEC_FRAC - COL_FRAC)
                parts.append(max(-COL_MAX, min(COL_MAX, folded)))
            column.append(parts)
        columns.append(column)

    flags = dwell['flags'] | (dwell['zero'] << FLAG_ZERO) | (noise_form << FLAG_NOISE_FORM) | \
        (det_low << FLAG_DETG_LOW)
    line = [3, sources_max, dim, noise_form, flags] + ranked
    for column in columns:
        for parts in column:
            line += parts
    for g in gcoef:
        line += g
    det_bits = det & ((1 << 64) - 1)
    line += [det_bits >> 32, det_bits & 0xffffffff] + list(reciprocal(det))
    return line


def reciprocal(det):
    """recip = floor(2^(s + 2 G_FRAC) / det) for the smallest s that sets its MSB."""
    if det <= DET_SMALL:
        return (1 << 32) - 1, 0
    shift = 0
    while (1 << (shift + 2 * G_FRAC)) // det < (1 << 31):
        shift += 1
    recip = (1 << (shift + 2 * G_FRAC)) // det
    assert (1 << 31) <= recip < (1 << 32)
    return recip, shift


def random_vectors(rng, n, scale=1.0):
    """Orthonormal-looking rows in the read port's format."""
    rows = []
    for _ in range(n):
        raw = [rng.gauss(0, 1) for _ in range(n)]
        norm = math.sqrt(sum(v * v for v in raw)) or 1.0
        rows.append([max(-EVEC_MAX - 1, min(EVEC_MAX,
                                    int(round(scale * v / norm * (1 << EVEC_FRAC)))))
                     for v in raw])
    return rows


class Case:
    def __init__(self, n, m_max, rng):
        self.n = n
        self.m_max = m_max
        self.rng = rng
        self.lines = []
        self.seq = 500

    def dwell(self, eig, sources=0, count_rule=0, auto_thresh=3 * 256, noise_floor=0, zero=0,
              flags=None, alpha=None, vectors=None, mode=0, gap=None):
        rng = self.rng
        n = self.n
        k = n // 2
        self.seq += 1
        if flags is None:
            flags = rng.randint(0, 0xffff) & ~((1 << FLAG_DEAD) | (1 << FLAG_ZERO) |
                                               (1 << FLAG_DETG_LOW) | (1 << FLAG_NOISE_FORM))
        if alpha is None:
            alpha = [rng.randint(0, 65535) for _ in range(k)]
        if vectors is None:
            vectors = random_vectors(rng, n)
        if gap is None:
            gap = rng.randint(20, 200)
        dwell = dict(eig=eig, sources=sources, count_rule=count_rule, auto_thresh=auto_thresh,
                     noise_floor=noise_floor, zero=zero, flags=flags, alpha=alpha,
                     vectors=vectors)
        line = [1, self.seq, flags, sources, count_rule, auto_thresh, noise_floor, zero,
                rng.randint(0, 26), mode, gap] + alpha + [v & EIG_MASK for v in eig]
        for row in vectors:
            line += [v & ((1 << fm.EVEC_W) - 1) for v in row]
        self.lines.append(line)
        if mode == 1:
            self.lines.append([4])
        elif mode == 0:
            self.lines.append(expected(n, self.m_max, dwell))

    def hold(self, clocks):
        self.lines.append([7, clocks])

    def write(self, path):
        with open(path, 'w') as handle:
            for line in self.lines + [[0]]:
                handle.write(' '.join(str(v) for v in line) + '\n')


def signal_eig(rng, n, signals, noise=1000, spread=8):
    values = [rng.randint(noise - noise // spread, noise + noise // spread) for _ in range(n)]
    for i in rng.sample(range(n), signals):
        values[i] = rng.randint(20 * noise, 1 << 30)
    return values


def case_random(n, m_max, rng):
    case = Case(n, m_max, rng)
    for index in range(12):
        signals = rng.randint(0, 2 * m_max + 1)
        case.dwell(signal_eig(rng, n, signals), sources=rng.choice([0, 0] + list(range(1, m_max + 1))),
                   count_rule=index % 2, auto_thresh=rng.randint(256, 8 * 256),
                   noise_floor=rng.choice((0, 0, 500, 2000)))
    return case


def case_ties(n, m_max, rng):
    case = Case(n, m_max, rng)
    case.dwell([7] * n)
    case.dwell([rng.choice((-3, 5, 5, 9, 1 << 20)) for _ in range(n)], sources=1)
    case.dwell([-(1 << 31)] * (n // 2) + [(1 << 31) - 1] * (n - n // 2), sources=m_max)
    case.dwell([rng.choice((100, 100, 100, 400000)) for _ in range(n)], count_rule=1)
    return case


def case_counts(n, m_max, rng):
    k = n // 2
    case = Case(n, m_max, rng)
    noise = n - 2 * m_max
    # one value exactly on the threshold and one just above
    base = [100] * n
    base[0], base[1], base[2] = 300, 301, 5000
    case.dwell(base, auto_thresh=3 * 256)
    case.dwell(base, auto_thresh=3 * 256, count_rule=1)
    # every eigenvalue large: r above K, noise form, in both modes
    case.dwell([rng.randint(1 << 20, 1 << 24) for _ in range(n - noise)] + [10] * noise)
    case.dwell([rng.randint(1 << 20, 1 << 24) for _ in range(n - noise)] + [10] * noise,
               sources=m_max)
    # r exactly K and K + 1
    for dim in (k, k + 1):
        values = [50] * n
        for i in range(dim):
            values[i] = 1 << 22
        case.dwell(values, sources=0 if dim <= 2 * m_max else m_max)
    # fixed counts clamp r from below and above
    case.dwell([1000] * n, sources=m_max)
    case.dwell([1 << 25] * (n - noise) + [1] * noise, sources=1)
    # noise floor above the noise sum, and a negative noise sum without a floor
    case.dwell(signal_eig(rng, n, 2, noise=200), noise_floor=5000)
    case.dwell([-40, -30, -20, -10] + [900] * (n - 4), noise_floor=0, count_rule=1)
    case.dwell([-40, -30, -20, -10] + [900] * (n - 4), noise_floor=3)
    # q above 2 M_MAX caps r in automatic mode: one strong value among the
    # noise eigenvalues, or all of them equal under a low threshold
    strong = 2 * m_max + 1
    case.dwell([1 << 22] * strong + [100] * (n - strong), auto_thresh=256)
    case.dwell([1 << 22] * strong + [100] * (n - strong), auto_thresh=256, count_rule=1)
    case.dwell([5000] * n, auto_thresh=128, noise_floor=10)
    return case


def case_overrides(n, m_max, rng):
    case = Case(n, m_max, rng)
    strong = signal_eig(rng, n, 3)
    case.dwell(strong, zero=1)
    case.dwell(strong, zero=1, sources=2)
    case.dwell(strong, flags=1 << FLAG_DEAD)
    case.dwell(strong, flags=1 << FLAG_DEAD, sources=m_max)
    # pointing angles that make det G0 small or zero
    k = n // 2
    case.dwell(strong, alpha=[4500] * k)
    case.dwell(strong, alpha=[0] * (k - 1) + [18000])
    case.dwell(strong, alpha=[0] * (k - 1) + [700])
    case.dwell(strong, alpha=[36000 * i // k for i in range(k)])
    if k % 2 == 0:
        # 45 and 135 degrees give Gram terms of exactly +-2^(G_FRAC - 1), so det G0 is a power
        # of two
        case.dwell(strong, alpha=[4500, 13500] * (k // 2))
    # extreme vector components drive the fold into its clamp
    vectors = [[rng.choice((-EVEC_MAX - 1, EVEC_MAX)) for _ in range(n)] for _ in range(n)]
    case.dwell(strong, vectors=vectors, alpha=[0, 9000] * (k // 2) + [0] * (k % 2))
    return case


def case_det_low(n, m_max, rng):
    case = Case(n, m_max, rng)
    k = n // 2
    strong = signal_eig(rng, n, 3)
    # every pointing angle at its reset value, automatic and fixed counts
    case.dwell(strong, alpha=[0] * k)
    case.dwell(strong, alpha=[0] * k, sources=m_max)
    case.dwell(strong, alpha=[0] * k, count_rule=1)
    # many strong eigenvalues, which would give the noise form
    large = [rng.randint(1 << 20, 1 << 24) for _ in range(2 * m_max)] + [10] * (n - 2 * m_max)
    case.dwell(large, alpha=[9000] * k)
    # a good dwell after a low one, and back to back with a low one behind it
    case.dwell(strong, alpha=[0, 9000] * (k // 2) + [0] * (k % 2))
    case.dwell(strong, alpha=[0] * k, gap=1)
    case.dwell(strong, alpha=[0, 9000] * (k // 2) + [4500] * (k % 2), gap=1)
    # det G0 just below and just above 1/16: one element tilted by the
    # smallest angle that reaches 1/16, or 0.01 degree less
    tilt = next(t for t in range(1, 9000) if gram([0] * (k - 1) + [t])[1] >= DET_LOW_LIMIT)
    for angle in (tilt - 1, tilt):
        case.dwell(strong, alpha=[0] * (k - 1) + [angle])
    return case


def case_overrun(n, m_max, rng):
    case = Case(n, m_max, rng)
    case.dwell(signal_eig(rng, n, 2))
    case.hold(900)
    case.dwell(signal_eig(rng, n, 2), mode=1, gap=30)
    case.dwell(signal_eig(rng, n, 3))
    case.dwell(signal_eig(rng, n, 1), mode=1)
    case.dwell(signal_eig(rng, n, 2), mode=2, gap=40)
    case.dwell(signal_eig(rng, n, 2), gap=3)
    case.dwell(signal_eig(rng, n, 2), mode=2, gap=400)
    case.dwell(signal_eig(rng, n, 4), gap=1)
    return case


def case_overrun_held(n, m_max, rng):
    """Overruns while earlier overrun completions still wait with ready low."""
    k = n // 2
    dwell_clocks = 72 * k + 78 + 250
    case = Case(n, m_max, rng)
    case.dwell(signal_eig(rng, n, 2))
    # four overruns in a row, all made while ready is held low
    case.hold(5 * dwell_clocks)
    for _ in range(4):
        case.dwell(signal_eig(rng, n, 2), mode=1, gap=30)
    case.dwell(signal_eig(rng, n, 3), gap=30)
    # ready low again across two overruns, released between them
    case.hold(dwell_clocks // 2)
    case.dwell(signal_eig(rng, n, 1), mode=1, gap=10)
    case.dwell(signal_eig(rng, n, 1), mode=1, gap=10)
    case.dwell(signal_eig(rng, n, 2), gap=3)
    # a reset while completions wait discards them
    case.hold(4 * dwell_clocks)
    case.dwell(signal_eig(rng, n, 2), mode=1, gap=20)
    case.dwell(signal_eig(rng, n, 2), mode=2, gap=200)
    case.dwell(signal_eig(rng, n, 4), gap=1)
    return case


CASES = {
    'random': case_random,
    'ties': case_ties,
    'counts': case_counts,
    'overrides': case_overrides,
    'overrun': case_overrun,
    'det_low': case_det_low,
    'overrun_held': case_overrun_held,
}

SEED_INDEX = {'counts': 0, 'det_low': 1, 'overrides': 2, 'overrun': 3, 'random': 4, 'ties': 5,
              'overrun_held': 6}


def main():
    work = sys.argv[1]
    os.makedirs(work, exist_ok=True)
    for n, m_max in BUILDS:
        for name, build in CASES.items():
            rng = random.Random(7000 + 100 * n + SEED_INDEX[name])
            build(n, m_max, rng).write(os.path.join(work, '%s_n%d.txt' % (name, n)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
