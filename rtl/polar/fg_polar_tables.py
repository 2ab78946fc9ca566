#!/usr/bin/env python3
import math
import os

ANGLE_FRAC = 12  # fraction bits of an angle in 0.01 degree
ITERATIONS = 24  # longest CORDIC of the unit
VECTOR_STAGES = 22
TILT_STAGES = 24
TRIG_STAGES = 22
GAIN_INV_FRAC = 35
TRIG_FRAC = 26


def gain(stages):
    return math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(stages))


def atan_units(i):
    return round(math.atan(2.0 ** -i) * 18000.0 / math.pi * (1 << ANGLE_FRAC))


def main():
    atan = [atan_units(i) for i in range(ITERATIONS)]
    gain_inv = round((1 << GAIN_INV_FRAC) / gain(VECTOR_STAGES))
    trig_start = round((1 << TRIG_FRAC) / gain(TRIG_STAGES))
    lines = [
        '// CORDIC constants of the polarization unit, written by fg_polar_tables.py.',
        'package fg_polar_pkg;',
        '',
        '  localparam int unsigned ANGLE_FRAC = %d;  // fraction bits of an angle in 0.01 degree' % ANGLE_FRAC,
        '  localparam int unsigned ITERATIONS = %d;' % ITERATIONS,
        '  localparam int unsigned VECTOR_STAGES = %d;  // magnitude of the whitened pencil' % VECTOR_STAGES,
        '  localparam int unsigned TILT_STAGES = %d;' % TILT_STAGES,
        '  localparam int unsigned TRIG_STAGES = %d;' % TRIG_STAGES,
        '  localparam int unsigned TRIG_FRAC = %d;' % TRIG_FRAC,
        '  localparam int unsigned GAIN_INV_FRAC = %d;' % GAIN_INV_FRAC,
        '',
        '  // 2^35 over the gain of the magnitude CORDIC',
        '  localparam longint GAIN_INV = 64\'d%d;' % gain_inv,
        '',
        '  // 2^26 over the gain of the sine and cosine CORDIC',
        '  localparam longint TRIG_START = 64\'d%d;' % trig_start,
        '',
        '  // atan(2^-i) in 0.01 degree with ANGLE_FRAC fraction bits',
        '  localparam longint ATAN[ITERATIONS] = \'{',
    ]
    for i, value in enumerate(atan):
        lines.append('      64\'d%d%s' % (value, ',' if i + 1 < len(atan) else ''))
    lines += ['  };', '', 'endpackage', '']
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'fg_polar_pkg.sv')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines))


if __name__ == '__main__':
    main()
