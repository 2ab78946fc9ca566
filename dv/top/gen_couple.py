#!/usr/bin/env python3
import cmath
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import SPACING  # noqa: E402
from gen_emitters import describe, float_sources  # noqa: E402

SEEDS = {'small': 1600, 'large': 1700}
IDENT = 0xC00
LENGTH = 256
SCALE = 1 << fm.COEF_FRAC
COEF_MAX = (1 << (fm.COEF_W - 1)) - 1
COEF_MIN = -(1 << (fm.COEF_W - 1))

NEITHER = 'neither'
COUPLING = 'coupling'
CALIBRATION = 'calibration'
BOTH = 'both'

# Saturation planned for each dwell of the export test, with its decimation. The second
# half runs on a second set committed between the two.
EXPORT_PLAN = [(COUPLING, 1), (NEITHER, 1), (CALIBRATION, 1),
               (COUPLING, 2), (BOTH, 1), (NEITHER, 2)]
SECOND_SET = 3


def quantize(value):
    """Coefficient code of a complex value, 16 fraction bits."""
    parts = (int(math.floor(value.real * SCALE + 0.5)), int(math.floor(value.imag * SCALE + 0.5)))
    if not all(COEF_MIN <= part <= COEF_MAX for part in parts):
        raise SystemExit('coefficient %s is outside 18 bits' % value)
    return parts


def coef_value(parts):
    return complex(parts[0], parts[1]) / SCALE


def matrix_codes(matrix):
    return [[quantize(value) for value in row] for row in matrix]


def setup(test, cfg):
    test.script.add('jitter', 20)
    test.script.add('bp', 10, 10, 10)
    test.program(cfg)
    test.ring(4)
    test.export()
    test.reader(True)


def descriptor(seq, start, snapshots, decim=1, sources=1, export=1):
    return fm.Descriptor(dwell_id=IDENT + seq, start_time=start, snapshots=snapshots,
                         decim=decim, sources=sources, sweeps=6, export=export)


def finish(test, records, details, trace, cfg):
    test.expect(records, details, cfg=cfg)
    test.drops += len(trace.drops)
    test.wait_all()
    test.final_checks()


# RANDOM SETS AT FULL SCALE
def random_calibration(rng, build, loud):
    """Gains of 0.85 to 1.2 at up to 30 degrees, and 1.25 on the loud channel."""
    cal = []
    for n in range(build.n):
        gain = 1.25 if n == loud else rng.uniform(0.85, 1.2) * cmath.exp(
            1j * math.radians(rng.uniform(-30.0, 30.0)))
        cal.append(quantize(gain))
    return cal


def random_coupling(rng, build, extreme=None):
    """A full complex set: diagonal of magnitude 0.6 to 0.95 and every other coefficient
    of 0.02 to 0.12, at random phases. An extreme entry (m, n) gets the two end codes of
    18 bits."""
    n = build.n
    codes = []
    for m in range(n):
        row = []
        for k in range(n):
            size = rng.uniform(0.6, 0.95) if m == k else rng.uniform(0.02, 0.12)
            row.append(quantize(size * cmath.exp(1j * rng.uniform(-math.pi, math.pi))))
        codes.append(row)
    if extreme is not None:
        m, k = extreme
        codes[m][k] = (COEF_MIN, COEF_MAX)
    return codes


def saturations(cfg, re, im):
    """Per beat, whether calibration and whether the coupling correction saturate."""
    cal_re, cal_im, cal_saturated = fm.calibrate(re, im, cfg.cal)
    _, _, couple_saturated = fm.couple(cal_re, cal_im, cfg.couple)
    return cal_saturated, couple_saturated


def kind_of(cal_saturated, couple_saturated):
    return {(False, False): NEITHER, (False, True): COUPLING, (True, False): CALIBRATION,
            (True, True): BOTH}[(bool(cal_saturated), bool(couple_saturated))]


def quiet(cfg, re, im):
    """Scale every beat that saturates anywhere until none does."""
    for index in range(re.shape[0]):
        while kind_of(*[s[0] for s in saturations(cfg, re[index:index + 1],
                                                 im[index:index + 1])]) != NEITHER:
            re[index] = np.round(re[index] * 0.8).astype(np.int64)
            im[index] = np.round(im[index] * 0.8).astype(np.int64)


def beat_kind(cfg, re, im):
    cal_saturated, couple_saturated = saturations(cfg, re[None, :], im[None, :])
    return kind_of(cal_saturated[0], couple_saturated[0])


def coupling_beat(rng, build, cfg):
    """A beat that saturates in the coupling correction and not in calibration: the
    calibrated beat lines up with the conjugate phases of one row."""
    cal = [coef_value(c) for c in cfg.cal]
    for _ in range(200):
        m = int(rng.integers(build.n))
        row = [coef_value(c) for c in cfg.couple[m]]
        size = rng.uniform(20000.0, 26000.0)
        z = [size * (c.conjugate() / abs(c) if abs(c) > 0 else 0) for c in row]
        x = [value / gain for value, gain in zip(z, cal)]
        re = np.array([int(round(v.real)) for v in x], dtype=np.int64)
        im = np.array([int(round(v.imag)) for v in x], dtype=np.int64)
        if np.abs(re).max() > fm.SAMPLE_MAX or np.abs(im).max() > fm.SAMPLE_MAX:
            continue
        if beat_kind(cfg, re, im) == COUPLING:
            return re, im
    raise SystemExit('no beat saturates in coupling alone')


def calibration_beat(rng, build, cfg, loud):
    """A beat that saturates in calibration on the loud channel, with the others small,
    and not in the coupling correction."""
    for _ in range(200):
        re = rng.integers(-1500, 1501, size=build.n)
        im = rng.integers(-1500, 1501, size=build.n)
        re[loud] = fm.SAMPLE_MAX if rng.integers(2) else fm.SAMPLE_MIN
        im[loud] = rng.integers(-200, 201)
        if beat_kind(cfg, re, im) == CALIBRATION:
            return re, im
    raise SystemExit('no beat saturates in calibration alone')


def plan_block(rng, build, cfg, kind, decim, loud):
    """Beats of one dwell and one beat after it, at full scale, with the saturation of
    the plan. A dwell of decimation 2 has its coupling saturation on a beat it does not
    take. The beat after the dwell saturates in the coupling correction, where no dwell
    looks."""
    span = (LENGTH - 1) * decim + 1
    re = rng.integers(fm.SAMPLE_MIN, fm.SAMPLE_MAX + 1, size=(span + 1, build.n))
    im = rng.integers(fm.SAMPLE_MIN, fm.SAMPLE_MAX + 1, size=(span + 1, build.n))
    quiet(cfg, re, im)
    positions = rng.permutation(np.arange(1, span - 1))
    coupled = [int(p) for p in positions if p % decim == (1 if decim > 1 else 0)][:1]
    calibrated = [int(p) for p in positions if p not in coupled][:1]
    if kind in (COUPLING, BOTH):
        re[coupled[0]], im[coupled[0]] = coupling_beat(rng, build, cfg)
    if kind in (CALIBRATION, BOTH):
        re[calibrated[0]], im[calibrated[0]] = calibration_beat(rng, build, cfg, loud)
    re[span], im[span] = coupling_beat(rng, build, cfg)
    return re, im


def check_plan(cfg, re, im, kind, decim):
    """The model's own view of the block: the kinds of saturation in the dwell's span."""
    span = (LENGTH - 1) * decim + 1
    cal_saturated, couple_saturated = saturations(cfg, re[:span], im[:span])
    found = kind_of(cal_saturated.any(), couple_saturated.any())
    if found != kind:
        raise SystemExit('a dwell planned with %s saturation has %s' % (kind, found))
    taken = couple_saturated[::decim]
    if decim > 1 and taken.any():
        raise SystemExit('the coupling saturation of a decimated dwell is on a take')
    return int(cal_saturated.sum()), int(couple_saturated.sum())


def couple_export(work):
    """Random full complex coupling sets with random full-scale beats, six dwells with
    exports over two sets. Every covariance word is checked through the export, and the
    overrange flag is set on exactly the dwells with a saturating beat: in the coupling
    correction, in calibration, in both, or on a beat that a decimated dwell does not take.
    A saturation after the dwell's last take is in no dwell."""
    build = ft.build_of(work)
    test = ft.TopTest(work, build)
    s = test.script
    rng = np.random.default_rng(SEEDS[build.name])
    loud = int(rng.integers(build.n))
    extreme = (int((loud + 1) % build.n), int((loud + 3) % build.n))
    sets = []
    for index in range(2):
        cfg = ft.config(build)
        cfg.cal = random_calibration(rng, build, loud)
        cfg.couple = random_coupling(rng, build, extreme if index else None)
        sets.append(cfg)

    blocks, descriptors, configs = [], [], []
    start = 0
    for seq, (kind, decim) in enumerate(EXPORT_PLAN):
        cfg = sets[int(seq >= SECOND_SET)]
        re, im = plan_block(rng, build, cfg, kind, decim, loud)
        cal_count, couple_count = check_plan(cfg, re, im, kind, decim)
        print('seq %d: %s saturation, decimation %d, %d beats saturate in calibration and '
              '%d in coupling' % (seq, kind, decim, cal_count, couple_count))
        over = np.zeros(re.shape[0], dtype=bool)
        first_delay = 1 if seq == 0 else SPACING[build.name]
        blocks.append(fm.beats_from_samples(re, im, over, first_delay=first_delay))
        descriptors.append(descriptor(seq, start, LENGTH, decim))
        configs.append(cfg)
        start += re.shape[0]
    beats = [beat for block in blocks for beat in block]

    records, details, trace = fm.run_case(build, beats, descriptors, configs)
    for record, (kind, _) in zip(records, EXPORT_PLAN):
        if record.kind != fm.CMPL_RESULT or record.export is None:
            raise SystemExit('seq %d is not a result with an export' % record.seq)
        over = bool(record.flags & (1 << fm.FLAG_OVERRANGE))
        if over != (kind != NEITHER):
            raise SystemExit('seq %d: the model sets overrange %d for %s saturation'
                             % (record.seq, over, kind))

    setup(test, sets[0])
    for desc in descriptors:
        test.push(desc)
    test.stream([beat for block in blocks[:SECOND_SET] for beat in block])
    test.program(sets[1])
    test.read_couple(entries=[extreme, (loud, loud), (build.n - 1, 0)])
    test.stream([beat for block in blocks[SECOND_SET:] for beat in block], wait=False)
    finish(test, records, details, trace, configs)
    s.rd(REG['COUPLE_SEQ'], SECOND_SET)
    s.rd(REG['COUPLE_STATUS'], ft.COUPLE_CLAIMED)
    test.save()


# COUPLED ARRAY
NEIGHBOUR = 10.0 ** (-10.0 / 20.0) * cmath.exp(1j * math.radians(-110.0))
SECOND = 10.0 ** (-22.0 / 20.0) * cmath.exp(1j * math.radians(75.0))
ARRAY_SNR = 20.0
ARRAY_AMPLITUDE = 2500.0
ARRAY_SNAPSHOTS = 1024
TRUTH_TOLERANCE = 100  # 0.01 degree
ARRAY_EMITTERS = {
    'small': [[fm.Emitter(az=47.3, el=14.2, gamma=30.0, eta=0.0)],
              [fm.Emitter(az=212.6, el=21.7, gamma=45.0, eta=90.0),
               fm.Emitter(az=318.1, el=8.4, gamma=60.0, eta=20.0)]],
    'large': [[fm.Emitter(az=33.7, el=24.3, gamma=30.0, eta=0.0),
               fm.Emitter(az=151.2, el=52.6, gamma=45.0, eta=90.0)],
              [fm.Emitter(az=247.9, el=38.1, gamma=60.0, eta=20.0),
               fm.Emitter(az=12.4, el=12.8, gamma=20.0, eta=-40.0),
               fm.Emitter(az=118.6, el=71.3, gamma=45.0, eta=45.0)]],
}


def circulant(build):
    """Symmetric circulant coupling of the ring: neighbours near -10 dB, the next ring
    near -22 dB."""
    n = build.n
    matrix = np.zeros((n, n), dtype=np.complex128)
    for m in range(n):
        matrix[m, m] = 1.0
        for offset, value in ((1, NEIGHBOUR), (2, SECOND)):
            matrix[m, (m + offset) % n] = value
            matrix[m, (m - offset) % n] = value
    return matrix


def array_field(build, cfg, emitters, seed):
    rng = np.random.default_rng(seed)
    return fm.synthesize(build, 3072, cfg.alpha, emitters, ARRAY_SNAPSHOTS, ARRAY_SNR,
                         ARRAY_AMPLITUDE, rng)


def true_points(emitters):
    return [(int(round(e.az * 100)) % fm.FULL_CIRCLE, int(round(e.el * 100))) for e in emitters]


def couple_array(work):
    """A ring whose elements couple, with a symmetric circulant matrix applied to the
    received field before quantization. The first dwells run on the identity set and show
    the bias of the coupled array. The quantized inverse is then committed as the coupling
    set, and every source of the corrected dwells is held within one fine step of the
    float64 model of the uncoupled array and near the true direction."""
    build = ft.build_of(work)
    test = ft.TopTest(work, build)
    plain = ft.config(build)
    corrected = ft.config(build)
    coupling = circulant(build)
    corrected.couple = matrix_codes(np.linalg.inv(coupling))
    residual = np.abs(np.array([[coef_value(c) for c in row] for row in corrected.couple])
                      @ coupling - np.eye(build.n)).max()
    print('coupling: neighbour %.1f dB, next %.1f dB, quantized inverse within %.1e of '
          'the inverse' % (20 * math.log10(abs(NEIGHBOUR)), 20 * math.log10(abs(SECOND)),
                           residual))

    scenarios = ARRAY_EMITTERS[build.name]
    fields = []
    for index, emitters in enumerate(scenarios):
        for corrected_run in (False, True):
            seed = SEEDS[build.name] + 10 * index + int(corrected_run)
            fields.append((emitters, corrected_run, array_field(build, plain, emitters, seed)))
    fields.sort(key=lambda item: item[1])

    blocks, descriptors, configs, uncoupled = [], [], [], []
    start = 0
    for seq, (emitters, corrected_run, x) in enumerate(fields):
        re, im, over = fm.quantize_samples(x @ coupling.T)
        if over.any():
            raise SystemExit('seq %d: the coupled field leaves the sample range' % seq)
        uncoupled.append(fm.quantize_samples(x)[:2])
        first_delay = 1 if seq == 0 else SPACING[build.name]
        blocks.append(fm.beats_from_samples(re, im, over, first_delay=first_delay))
        descriptors.append(descriptor(seq, start, ARRAY_SNAPSHOTS, sources=len(emitters),
                                      export=0))
        configs.append(corrected if corrected_run else plain)
        start += ARRAY_SNAPSHOTS
    beats = [beat for block in blocks for beat in block]
    records, details, trace = fm.run_case(build, beats, descriptors, configs)

    misses = []
    for record, (emitters, corrected_run, _), (re, im) in zip(records, fields, uncoupled):
        if record.kind != fm.CMPL_RESULT:
            raise SystemExit('seq %d is not a result' % record.seq)
        dwell, stage, search = details[record.seq]
        grid = plain.grids[dwell.desc.profile]
        truth = true_points(emitters)
        biased = float_sources(build, plain, dwell_of(dwell, plain))
        reference = float_sources(build, plain, dwell_with(dwell, re, im))
        print('seq %d (%s): truth %s, specification model %s, float64 model of the uncoupled '
              'array %s, float64 model of the coupled array without correction %s'
              % (record.seq, 'inverse set' if corrected_run else 'identity set',
                 ' '.join('(%d, %d)' % p for p in truth),
                 describe(search.fine, record.sources), describe(reference, record.sources),
                 describe(biased, record.sources)))
        if not corrected_run:
            continue
        if len(reference) < record.sources:
            raise SystemExit('seq %d: the float64 model has %d valleys for %d sources'
                             % (record.seq, len(reference), record.sources))
        jacobi = fm.stage_a(build, dwell, corrected, solver='jacobi')
        points = []
        for valley in reference[:record.sources]:
            low, high = fm.neighbourhood_range(build, [stage.sub, jacobi.sub], dwell.desc.rho,
                                               grid, valley.az, valley.el, 'ref',
                                               fm.reference_turn(stage.ranked, jacobi))
            points.append((valley.az, valley.el, low, high))
            near = [p for p in truth if fm.angle_distance(valley.az, p[0]) <= TRUTH_TOLERANCE
                    and abs(valley.el - p[1]) <= TRUTH_TOLERANCE]
            if not near:
                misses.append('seq %d: float64 point (%d, %d)' % (record.seq, valley.az,
                                                                 valley.el))
        own = [(v.az, v.el) for v in search.fine[:record.sources]]
        for az, el, _, _ in points:
            if not any(fm.angle_distance(az, a) <= grid.fine_step and abs(el - e) <= grid.fine_step
                       for a, e in own):
                print('seq %d: the specification model has no source within one fine step '
                      'of (%d, %d)' % (record.seq, az, el))
        test.hold(record, points, always=True)
        for index, (az, el, low, high) in enumerate(points):
            record.az[index], record.el[index] = az, el
            record.depth_low[index], record.depth_high[index] = low, high
        test.positions[id(record)] = (TRUTH_TOLERANCE, TRUTH_TOLERANCE, truth)
    if misses:
        raise SystemExit('the float64 model of the uncoupled array is not near the truth: '
                         + '; '.join(misses))

    setup(test, plain)
    for desc in descriptors:
        test.push(desc)
    switch = sum(1 for _, corrected_run, _ in fields if not corrected_run)
    test.stream([beat for block in blocks[:switch] for beat in block])
    test.program(corrected)
    test.stream([beat for block in blocks[switch:] for beat in block], wait=False)
    finish(test, records, details, trace, configs)
    test.save()


def dwell_with(dwell, re, im):
    """A copy of a dwell that carries other samples, for the float64 model."""
    other = fm.Dwell(dwell.seq, dwell.desc)
    other.re, other.im = np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)
    return other


def dwell_of(dwell, cfg):
    """The dwell's received beats without correction."""
    re, im, _ = fm.calibrate([b.re for b in dwell.takes], [b.im for b in dwell.takes], cfg.cal)
    return dwell_with(dwell, re, im)


TESTS = {
    'top_couple_export': couple_export,
    'top_couple_export_large': couple_export,
    'top_couple_array': couple_array,
    'top_couple_array_large': couple_array,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
