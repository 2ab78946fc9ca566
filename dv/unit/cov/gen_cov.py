#!/usr/bin/env python3
"""Write covariance unit stimulus and expected results for both builds.

Each case file is a list of integer lines read by the testbench:
  1 bank L seq dwell_id signal_floor flags ready   dwell header
  3 exponent zero m0 .. m(E-1)                    expected matrix stream
  4                                               expected overrun completion
  2 repeat spacing y0 .. y(N-1)                   beats, spacing in clocks
  5 clocks                                        idle
  6 clocks                                        reset held for that long
  7 clocks                                        overrun ready held low
  8 a0 .. a(E-1)                                  expected export accumulators
  0                                               end
The expected values follow the specification's integer arithmetic directly.
"""
import math
import os
import random
import sys

MANT_MAX = (1 << 23) - 1
BUILDS = (10, 16)


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def expected(n, beats, signal_floor, length):
    """Exact covariance, exponent, mantissas, zero flag and accumulators of one dwell."""
    cov = [[0] * n for _ in range(n)]
    for repeat, _, y in beats:
        for i in range(n):
            for j in range(i, n):
                cov[i][j] += repeat * y[i] * y[j]
    largest = max(cov[i][i] for i in range(n))
    exponent = 0
    while round_shift(largest, exponent) > MANT_MAX:
        exponent += 1
    mantissas = []
    accumulators = []
    for i in range(n):
        for j in range(i, n):
            assert abs(cov[i][j]) < (1 << 49)
            value = round_shift(cov[i][j], exponent)
            assert -MANT_MAX - 1 <= value <= MANT_MAX
            mantissas.append(value)
            accumulators.append(cov[i][j])
    zero = 1 if largest < signal_floor * length else 0
    return exponent, zero, mantissas, largest, accumulators


def transform(n, samples):
    """Real-valued transform of one complex snapshot (I, Q pairs)."""
    k = n // 2
    y = [0] * n
    for i in range(k):
        y[i] = samples[i][0] - samples[i + k][0]
        y[k + i] = -(samples[i][1] + samples[i + k][1])
    return y


def clip16(value):
    return max(-32768, min(32767, int(round(value))))


def random_snapshot(rng, n, scale):
    return transform(n, [(clip16(rng.gauss(0, scale)), clip16(rng.gauss(0, scale)))
                         for _ in range(n)])


def four_squares(target):
    """Four integers whose squares add up to target."""
    a = math.isqrt(target)
    while a >= 0:
        rest_a = target - a * a
        b = math.isqrt(rest_a)
        while b >= 0:
            rest_b = rest_a - b * b
            c = math.isqrt(rest_b)
            while c >= 0 and c * c * 2 >= rest_b - c * c:
                d2 = rest_b - c * c
                d = math.isqrt(d2)
                if d * d == d2:
                    return [a, b, c, d]
                c -= 1
            b -= 1
        a -= 1
    raise ValueError(target)


def column_with_energy(length, target):
    """length values whose squares add up to target exactly."""
    values = []
    rest = target
    for index in range(length - 4):
        value = math.isqrt(rest // (length - index))
        values.append(value)
        rest -= value * value
    values.extend(four_squares(rest))
    return values


class Case:
    def __init__(self, n):
        self.n = n
        self.lines = []
        self.bank = 0
        self.seq = 100

    def dwell(self, beats, signal_floor=0, flags=0, ready=1, bank=None):
        """beats: list of (repeat, spacing, y); spacing applies before each beat."""
        length = sum(repeat for repeat, _, _ in beats)
        if bank is None:
            bank = self.bank
            self.bank ^= 1
        self.seq += 1
        self.lines.append([1, bank, length, self.seq, self.seq * 7 % 65536, signal_floor,
                           flags, ready])
        if ready:
            exponent, zero, mantissas, _, accumulators = expected(self.n, beats, signal_floor,
                                                                  length)
            self.lines.append([3, exponent, zero] + mantissas)
            self.lines.append([8] + accumulators)
        else:
            self.lines.append([4])
        for repeat, spacing, y in beats:
            self.lines.append([2, repeat, spacing] + list(y))

    def partial(self, beats, bank=None):
        """Beats of a dwell that a reset cuts short: no header, no result."""
        if bank is None:
            bank = self.bank
            self.bank ^= 1
        self.lines.append([1, bank, 1 << 20, 0, 0, 0, 0, 1])
        for repeat, spacing, y in beats:
            self.lines.append([2, repeat, spacing] + list(y))

    def idle(self, clocks):
        self.lines.append([5, clocks])

    def reset(self, clocks):
        self.lines.append([6, clocks])
        self.bank = 0

    def hold(self, clocks):
        self.lines.append([7, clocks])

    def write(self, path):
        with open(path, 'w') as handle:
            for line in self.lines + [[0]]:
                handle.write(' '.join(str(v) for v in line) + '\n')


def random_beats(rng, n, length, scale, spacing=None):
    return [(1, spacing if spacing else rng.choice((4, 4, 5, 7)),
             random_snapshot(rng, n, scale)) for _ in range(length)]


def floor_for(n, beats, zero):
    """Signal floor that puts the largest diagonal exactly at the flag's edge."""
    length = sum(r for r, _, _ in beats)
    largest = expected(n, beats, 0, length)[3]
    if zero:
        return largest // length + 1  # floor * L > d
    return largest // length  # floor * L <= d


def case_random(n, rng):
    case = Case(n)
    for index in range(10):
        length = rng.randint(64, 160)
        scale = 2.0 ** rng.uniform(-1, 14)
        beats = random_beats(rng, n, length, scale)
        mode = index % 4
        signal_floor = floor_for(n, beats, mode == 1) if mode in (1, 2) else rng.randint(0, 3)
        case.dwell(beats, signal_floor=signal_floor, flags=rng.randint(0, 0xffff),
                   ready=0 if index == 6 else 1)
        if index % 3 == 2:
            case.idle(rng.randint(1, 40))
    return case


def case_extreme(n, rng):
    k = n // 2
    case = Case(n)
    top = [65535 if i % 2 == 0 else -65535 for i in range(k)] + [65536] * k
    bottom = [-65535] * k + [-65534] * k
    # full scale, L = 64
    case.dwell([(32, 4, top), (32, 4, bottom)], signal_floor=1 << 20)
    # -32768 on both channels of every pair
    pair = [0] * k + [65536] * k
    case.dwell([(64, 4, pair)])
    # all zero, with and without a floor
    zero = [0] * n
    case.dwell([(64, 4, zero)], signal_floor=0)
    case.dwell([(64, 4, zero)], signal_floor=1)
    # exponent edges around the rounding carry
    for target in ((1 << 23) - 1, 1 << 23, (1 << 24) - 2, (1 << 24) - 1, (1 << 25) - 1):
        column = column_with_energy(64, target)
        beats = []
        for value in column:
            y = [value] + [rng.randint(-200, 200) for _ in range(n - 1)]
            beats.append((1, 4, y))
        case.dwell(beats)
    # mantissa ties at exponent 1, both signs
    beats = [(1, 4, [rng.choice((-1, 1)) * rng.randint(300, 380) for _ in range(n)])
             for _ in range(64)]
    case.dwell(beats)
    # L = 65536 at full scale
    case.dwell([(32768, 4, top), (32768, 4, bottom)], signal_floor=0xffffffff)
    return case


def case_overrun(n, rng):
    case = Case(n)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4))
    case.hold(1200)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4), ready=0)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4), ready=0)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4))
    case.idle(1000)
    case.dwell(random_beats(rng, n, 70, 100.0, spacing=4), ready=0)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4))
    return case


def case_overrun_queue(n, rng):
    # The record buffer leaves overrun.ready low while every record slot
    # fills with a refused dwell, so each bank is refused many times over.
    case = Case(n)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4))
    case.hold(9000)
    for _ in range(32):
        case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4), ready=0)
    case.idle(400)
    case.dwell(random_beats(rng, n, 64, 3000.0, spacing=4))
    return case


def case_reset(n, rng):
    case = Case(n)
    case.dwell(random_beats(rng, n, 64, 1000.0))
    case.partial(random_beats(rng, n, 30, 1000.0))
    case.reset(3)
    case.dwell(random_beats(rng, n, 64, 1000.0))
    case.hold(600)
    case.dwell(random_beats(rng, n, 64, 1000.0), ready=0)
    case.idle(20)
    case.reset(1)
    case.dwell(random_beats(rng, n, 65, 20000.0, spacing=4))
    case.dwell(random_beats(rng, n, 64, 20000.0, spacing=4))
    return case


CASES = {
    'random': case_random,
    'extreme': case_extreme,
    'overrun': case_overrun,
    'overrun_queue': case_overrun_queue,
    'reset': case_reset,
}


def main():
    work = sys.argv[1]
    os.makedirs(work, exist_ok=True)
    for n in BUILDS:
        for index, (name, build) in enumerate(sorted(CASES.items())):
            rng = random.Random(1000 * n + index)
            build(n, rng).write(os.path.join(work, '%s_n%d.txt' % (name, n)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
