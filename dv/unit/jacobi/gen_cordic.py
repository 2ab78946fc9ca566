#!/usr/bin/env python3
"""Operands and bit-exact expected results for the CORDIC rotator and the
vectoring unit of the Jacobi unit.

The models follow the iterations as the unit note describes them (Angle and
Rotator sections), in unbounded integers, and check that no intermediate
value leaves the stated datapath width.
"""
import math
import os
import sys

import numpy as np

SEED = 20261220
WORD_W = 32
WORD_MAX = 2**(WORD_W - 1) - 1
WORD_MIN = -2**(WORD_W - 1)

# rotator: 38 bits with 4 guard bits, 28 iterations, gain constant at 2^-30
ROT_ITER = 28
ROT_GUARD = 4
ROT_W = WORD_W + 2 + ROT_GUARD
GAIN = 0x26dd3b6a
GAIN_FRAC = 30

# vectoring: 37 bits with 2 guard bits, 28 iterations, angles with 30 fraction bits
VECT_ITER = 28
VECT_GUARD = 2
VECT_W = (WORD_W + 1) + 2 + VECT_GUARD
ANGLE_W = 32
ANGLE_FRAC = 30
QUARTER_PI = round(math.pi / 4 * 2**ANGLE_FRAC)

BATCH = 48  # pairs per direction-bit table, the unit's 3N slots
ROT_BATCHES = 240
VECT_CASES = 1500


def fits(value, width):
    return -2**(width - 1) <= value < 2**(width - 1)


def atan_step(m):
    return round(math.atan(2.0**-m) * 2**ANGLE_FRAC)


def round_shift(value, m):
    """value / 2^m rounded half up (the carry-in rounding of the note)."""
    if m == 0:
        return value
    return (value + (1 << (m - 1))) >> m


def rotate(x, y, sigma, bypass):
    """Pair (x, y) rotated by the angle whose direction bits are sigma."""
    if bypass:
        return x, y
    rx = x << ROT_GUARD
    ry = y << ROT_GUARD
    for m in range(ROT_ITER):
        sx = round_shift(rx, m)
        sy = round_shift(ry, m)
        if (sigma >> m) & 1:
            rx, ry = rx - sy, ry + sx
        else:
            rx, ry = rx + sy, ry - sx
        assert fits(rx, ROT_W) and fits(ry, ROT_W)
    shift = GAIN_FRAC + ROT_GUARD
    out = []
    for value in (rx, ry):
        word = (value * GAIN + (1 << (shift - 1))) >> shift
        out.append(min(max(word, WORD_MIN), WORD_MAX))
    return out[0], out[1]


def vector(a_pp, a_pq, a_qq):
    """Direction bits and bypass flag of the angle that zeroes a_pq."""
    diff = a_qq - a_pp
    sign = -1 if diff < 0 else 1
    x = sign * diff << VECT_GUARD
    y = sign * a_pq << (VECT_GUARD + 1)
    z = 0
    for m in range(VECT_ITER):
        if y >= 0:
            x, y, z = x + (y >> m), y - (x >> m), z + atan_step(m)
        else:
            x, y, z = x - (y >> m), y + (x >> m), z - atan_step(m)
        assert fits(x, VECT_W) and fits(y, VECT_W) and fits(z, ANGLE_W)
    if a_pq == 0:
        theta = 0
    elif a_qq == a_pp:
        theta = -QUARTER_PI if a_pq < 0 else QUARTER_PI
    else:
        theta = z >> 1
    sigma = 0
    residual = theta
    for m in range(ROT_ITER):
        if residual >= 0:
            sigma |= 1 << m
            residual -= atan_step(m)
        else:
            residual += atan_step(m)
        assert fits(residual, ANGLE_W)
    return sigma, int(a_pq == 0)


EDGES = [0, 1, -1, 2, -2, WORD_MAX, WORD_MIN, WORD_MAX - 1, WORD_MIN + 1, 2**30, -2**30,
         2**23, -2**23, 15, -15, 16, -16, 0x5A5A5A5A, -0x5A5A5A5A]


def word(rng):
    """A signed word: full range, a random magnitude, or an edge value."""
    kind = rng.integers(0, 4)
    if kind == 0:
        return int(rng.integers(WORD_MIN, WORD_MAX + 1))
    if kind == 1:
        bits = int(rng.integers(0, WORD_W))
        return int(rng.integers(-2**bits, 2**bits))
    if kind == 2:
        return int(EDGES[rng.integers(0, len(EDGES))])
    # norm close to the saturation limit
    angle = rng.uniform(0.0, 2 * math.pi)
    return int(round(math.cos(angle) * rng.uniform(0.6, 1.0) * WORD_MAX))


def sigma_table(rng, units):
    tables = []
    for _ in range(units):
        kind = rng.integers(0, 8)
        if kind == 0:
            tables.append(0)
        elif kind == 1:
            tables.append(2**ROT_ITER - 1)
        else:
            tables.append(int(rng.integers(0, 2**ROT_ITER)))
    return tables


def write_rotator(path, units, rng):
    saturated = 0
    with open(path, 'w') as out:
        out.write('%d\n' % ROT_BATCHES)
        for _ in range(ROT_BATCHES):
            sigma = sigma_table(rng, units)
            bypass = [int(rng.integers(0, 6) == 0) for _ in range(units)]
            out.write('%d %d %s\n' % (BATCH, sum(b << u for u, b in enumerate(bypass)),
                                      ' '.join(str(s) for s in sigma)))
            for _ in range(BATCH):
                unit = int(rng.integers(0, units))
                x = word(rng)
                y = word(rng)
                xo, yo = rotate(x, y, sigma[unit], bypass[unit])
                saturated += xo in (WORD_MAX, WORD_MIN) or yo in (WORD_MAX, WORD_MIN)
                out.write('%d %d %d %d %d\n' % (unit, x, y, xo, yo))
    return saturated


def vect_operands(rng):
    kind = rng.integers(0, 6)
    if kind == 0:
        # the unit's own range: a symmetric block of a normalized matrix
        a_pp = int(rng.integers(0, 2**31))
        a_qq = int(rng.integers(0, 2**31))
        a_pq = int(rng.integers(-2**30, 2**30))
    elif kind == 1:
        a_pp, a_pq, a_qq = (word(rng) for _ in range(3))
    elif kind == 2:
        a_pp = word(rng)
        a_qq = a_pp
        a_pq = word(rng)
    elif kind == 3:
        a_pp, a_qq = word(rng), word(rng)
        a_pq = 0
    elif kind == 4:
        # nearly diagonal block, angles near zero
        a_pp, a_qq = word(rng), word(rng)
        a_pq = int(rng.integers(-16, 17))
    else:
        # diagonal entries one apart, angles near pi/4
        a_pp = word(rng) // 2
        a_qq = a_pp + int(rng.integers(-2, 3))
        a_pq = word(rng)
    return a_pp, a_pq, a_qq


def write_vectoring(path, rng):
    with open(path, 'w') as out:
        out.write('%d\n' % VECT_CASES)
        for _ in range(VECT_CASES):
            a_pp, a_pq, a_qq = vect_operands(rng)
            sigma, bypass = vector(a_pp, a_pq, a_qq)
            out.write('%d %d %d %d %d\n' % (a_pp, a_pq, a_qq, sigma, bypass))


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(work, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for units in (5, 8):
        saturated = write_rotator(os.path.join(work, 'rot_u%d.txt' % units), units, rng)
        print('rotator, %d units: %d pairs, %d with a saturated output'
              % (units, ROT_BATCHES * BATCH, saturated))
    write_vectoring(os.path.join(work, 'vect_cases.txt'), rng)
    print('vectoring: %d cases' % VECT_CASES)
    return 0


if __name__ == '__main__':
    sys.exit(main())
