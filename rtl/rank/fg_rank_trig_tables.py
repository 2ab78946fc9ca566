#!/usr/bin/env python3
"""Write the CORDIC constants of the ranking unit as a SystemVerilog package.

The script also runs a bit-exact model of the unit's sequential CORDIC over
every 16-bit pointing angle and refuses to write the package unless each
result equals cos and sin rounded half up to 17 fraction bits.
"""
import math
import os
import sys

ITERATIONS = 34
XY_FRAC = 34  # fraction bits of x and y
Z_FRAC = 20  # fraction bits of the angle, in 0.01 degree
OUT_FRAC = 17
OUT_MAX = (1 << OUT_FRAC) - 1
QUARTER = 9000
TURN = 36000


def atan_table():
    return [int(math.floor(math.atan(2.0 ** -i) * 18000.0 / math.pi * (1 << Z_FRAC) + 0.5))
            for i in range(ITERATIONS)]


def gain_start():
    gain = 1.0
    for i in range(ITERATIONS):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return int(math.floor((1 << XY_FRAC) / gain + 0.5))


def saturate(value):
    return max(-OUT_MAX, min(OUT_MAX, value))


def model(alpha, atans, start):
    """cos and sin of alpha (0.01 degree) as the RTL computes them."""
    angle = alpha - TURN if alpha >= TURN else alpha
    quadrant = 3 if angle >= 3 * QUARTER else 2 if angle >= 2 * QUARTER else \
        1 if angle >= QUARTER else 0
    rest = angle - quadrant * QUARTER
    x, y, z = start, 0, rest << Z_FRAC
    for i in range(ITERATIONS):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - atans[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + atans[i]
    drop = XY_FRAC - OUT_FRAC
    c = min(OUT_MAX, (x + (1 << (drop - 1))) >> drop)
    s = min(OUT_MAX, (y + (1 << (drop - 1))) >> drop)
    return [(c, s), (-s, c), (-c, -s), (s, -c)][quadrant]


def exact(alpha):
    turn = alpha * math.pi / 18000.0
    return (saturate(math.floor(math.cos(turn) * (1 << OUT_FRAC) + 0.5)),
            saturate(math.floor(math.sin(turn) * (1 << OUT_FRAC) + 0.5)))


def main():
    atans = atan_table()
    start = gain_start()
    wrong = [a for a in range(1 << 16) if model(a, atans, start) != exact(a)]
    if wrong:
        print('CORDIC differs from exact rounding at %d angles, first %d' % (len(wrong), wrong[0]))
        return 1
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), 'fg_rank_trig_pkg.sv')
    lines = [
        '// CORDIC constants of the ranking unit, written by fg_rank_trig_tables.py.',
        'package fg_rank_trig_pkg;',
        '',
        '  localparam int unsigned TRIG_ITERATIONS = %d;' % ITERATIONS,
        '  localparam int unsigned TRIG_XY_FRAC = %d;' % XY_FRAC,
        '  localparam int unsigned TRIG_Z_FRAC = %d;' % Z_FRAC,
        '  localparam logic [%d:0] TRIG_START = %d\'d%d;' % (XY_FRAC, XY_FRAC + 1, start),
        '',
        '  // atan(2^-i) in 0.01 degree with %d fraction bits' % Z_FRAC,
        '  localparam logic [%d:0] TRIG_ATAN[%d] = \'{' % (Z_FRAC + 13, ITERATIONS),
    ]
    for index, value in enumerate(atans):
        tail = ',' if index + 1 < ITERATIONS else ''
        lines.append("    %d'd%d%s" % (Z_FRAC + 14, value, tail))
    lines += ['  };', '', 'endpackage', '']
    with open(out, 'w') as handle:
        handle.write('\n'.join(lines))
    return 0


if __name__ == '__main__':
    sys.exit(main())
