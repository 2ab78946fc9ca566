import dataclasses
import math
import os
import re
import sys

import numpy as np
import pytest
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402

SMALL = fm.BUILDS['small']
LARGE = fm.BUILDS['large']


def beats_at(clocks, n=10, tuser=0):
    beats = []
    previous = 0
    for index, clock in enumerate(clocks):
        re = np.full(n, index, dtype=np.int64)
        beats.append(fm.Beat(clock - previous, tuser, re, -re))
        previous = clock
    return beats


# TRANSFORM AND COVARIANCE
def test_transform_of_full_scale_pair():
    re = np.zeros(10, dtype=np.int64)
    im = np.zeros(10, dtype=np.int64)
    re[0], re[5], im[0], im[5] = -32768, 32767, -32768, -32768
    y = fm.real_transform(SMALL, re, im)
    assert y[0] == -65535
    assert y[5] == 65536
    r = fm.covariance(SMALL, [y])
    assert r[5][5] == 1 << 32
    assert r[0][5] == -65535 * 65536


def test_covariance_matches_python_integers():
    rng = np.random.default_rng(3)
    y = rng.integers(-65536, 65537, size=(300, 16))
    assert fm.covariance(LARGE, y) == fm.covariance_reference(LARGE, y)


@pytest.mark.parametrize('peak, exponent', [
    (0, 0), (1, 0), ((1 << 23) - 1, 0), (1 << 23, 1), ((1 << 24) - 2, 1), ((1 << 24) - 1, 2),
    ((1 << 24) + 1, 2), (1 << 48, 26)])
def test_exponent_boundaries(peak, exponent):
    r = [[0] * 10 for _ in range(10)]
    r[3][3] = peak
    assert fm.normalize(SMALL, r, 0, 64).exponent == exponent


def test_mantissa_rounds_half_up():
    r = [[0] * 10 for _ in range(10)]
    r[0][0] = 1 << 24
    r[0][1] = r[1][0] = -6  # -6 / 4 = -1.5 rounds to -1
    r[1][1] = 10  # 2.5 rounds to 3
    norm = fm.normalize(SMALL, r, 0, 64)
    assert norm.exponent == 2
    assert norm.mant[0][1] == -1
    assert norm.mant[1][1] == 3
    assert norm.mant[0][0] == 1 << 22


def test_zero_flag_uses_exact_product():
    r = [[0] * 10 for _ in range(10)]
    r[2][2] = 16 * 100 - 1
    assert fm.normalize(SMALL, r, 16, 100).zero
    r[2][2] = 16 * 100
    assert not fm.normalize(SMALL, r, 16, 100).zero


def test_no_mantissa_overflows_at_full_scale():
    y = np.full((64, 10), -65536, dtype=np.int64)
    y[:, 5:] = 65536
    norm = fm.normalize(SMALL, fm.covariance(SMALL, y), 1, 64)
    assert max(abs(v) for row in norm.mant for v in row) <= fm.MANT_LIMIT


# INGEST
def test_spacing_drops_close_beats():
    trace = fm.run_ingest(beats_at([1, 5, 8, 9, 13, 16, 17]))
    assert [b.clock for b in trace.accepted] == [1, 5, 9, 13, 17]
    assert [b.stamp for b in trace.accepted] == [0, 1, 2, 3, 4]
    assert trace.drops == [8, 16]
    assert trace.next_time == 5


def test_pps_load_with_and_without_beat():
    beats = beats_at([4, 8, 12, 16])
    events = [fm.Event(0, fm.EVENT_ARM, 100), fm.Event(8, fm.EVENT_PPS)]
    trace = fm.run_ingest(beats, events)
    assert [b.stamp for b in trace.accepted] == [0, 100, 101, 102]
    events = [fm.Event(0, fm.EVENT_ARM, 100), fm.Event(10, fm.EVENT_PPS)]
    trace = fm.run_ingest(beats, events)
    assert [b.stamp for b in trace.accepted] == [0, 1, 100, 101]
    assert trace.loads == [(10, 100)]


def test_pps_needs_armed_state_before_the_clock():
    beats = beats_at([4, 8, 12])
    trace = fm.run_ingest(beats, [fm.Event(6, fm.EVENT_ARM, 50), fm.Event(6, fm.EVENT_PPS)])
    assert [b.stamp for b in trace.accepted] == [0, 1, 2]
    trace = fm.run_ingest(beats, [fm.Event(1, fm.EVENT_ARM, 50), fm.Event(2, fm.EVENT_DISARM),
                                  fm.Event(6, fm.EVENT_PPS)])
    assert [b.stamp for b in trace.accepted] == [0, 1, 2]
    trace = fm.run_ingest(beats, [fm.Event(1, fm.EVENT_ARM, 50), fm.Event(6, fm.EVENT_PPS),
                                  fm.Event(10, fm.EVENT_PPS)])
    assert [b.stamp for b in trace.accepted] == [0, 50, 51]


# DWELL SEQUENCER
def dwell_config():
    return gen_cases.config(SMALL)


def test_decimation_and_back_to_back_start():
    beats = beats_at([4 * (i + 1) for i in range(300)])
    trace = fm.run_ingest(beats)
    descs = [fm.Descriptor(1, 5, 64, decim=3), fm.Descriptor(2, 195, 64)]
    dwells = fm.run_dwells(SMALL, trace, descs, dwell_config())
    assert [b.stamp for b in dwells[0].takes] == list(range(5, 5 + 3 * 64, 3))
    assert dwells[0].end_time == 194
    assert dwells[1].takes[0].stamp == 195
    assert not any(d.late for d in dwells)


def test_late_descriptors_are_rejected_together():
    beats = beats_at([4 * (i + 1) for i in range(300)])
    trace = fm.run_ingest(beats)
    descs = [fm.Descriptor(1, 0, 64), fm.Descriptor(2, 10, 64), fm.Descriptor(3, 20, 64),
             fm.Descriptor(4, 64, 64), fm.Descriptor(5, 50, 64, push_at=200)]
    dwells = fm.run_dwells(SMALL, trace, descs, dwell_config())
    assert [d.late for d in dwells] == [False, True, True, False, True]
    assert dwells[3].takes[0].stamp == 64
    assert [d.seq for d in dwells] == [0, 1, 2, 3, 4]


def test_descriptor_past_the_end_of_the_stream():
    trace = fm.run_ingest(beats_at([4 * (i + 1) for i in range(70)]))
    descs = [fm.Descriptor(1, 0, 64), fm.Descriptor(2, 3, 64), fm.Descriptor(3, 100, 64)]
    dwells = fm.run_dwells(SMALL, trace, descs, dwell_config())
    assert [d.seq for d in dwells] == [0, 1]
    assert dwells[1].late


def test_backward_load_rejects_before_the_load():
    beats = beats_at([4 * (i + 1) for i in range(200)])
    events = [fm.Event(0, fm.EVENT_ARM, 3), fm.Event(4 * 11, fm.EVENT_PPS)]
    trace = fm.run_ingest(beats, events)
    descs = [fm.Descriptor(1, 5, 64)]
    dwells = fm.run_dwells(SMALL, trace, descs, dwell_config())
    assert dwells[0].takes[0].line == 0 + 5
    assert dwells[0].flags & (1 << fm.FLAG_TIME_LOAD)
    assert dwells[0].end_time == 3 + (68 - 10)


def test_ring_check_is_modulo_2_32():
    assert fm.ring_room(7, 4, 2) and not fm.ring_room(8, 4, 2)
    # a tail beyond the issue pointer looks like a full ring
    for tail in (5, 9, 8 + (1 << 16), 4 + (1 << 17) - 1, 4 + (1 << 31)):
        assert fm.ring_issue(4, 8, tail, 2) == 4
    assert fm.ring_issue(4, 8, (4 - 3) % (1 << 32), 2) == 5
    assert fm.ring_issue(2, 8, (1 << 32) - 1, 2) == 3
    assert not fm.ring_room(4, 4 + (1 << 16), 16)


def test_dwell_flags():
    beats = beats_at([4 * (i + 1) for i in range(80)])
    beats[10].tuser = fm.TUSER_GAP
    beats[20].tuser = fm.TUSER_OVERRANGE
    for beat in beats:
        beat.re[2] = 0
        beat.im[2] = 3
    cfg = dwell_config()
    cfg.thresh.dead_floor = 3
    dwells = fm.run_dwells(SMALL, fm.run_ingest(beats), [fm.Descriptor(1, 0, 64)], cfg)
    flags = dwells[0].flags
    assert flags == (1 << fm.FLAG_GAP) | (1 << fm.FLAG_OVERRANGE) | (1 << fm.FLAG_DEAD)


# EIGENDECOMPOSITION
PAPER_TABLE_1 = [
    [(1, 2), (3, 4), (5, 6), (7, 8), (9, 10)],
    [(1, 4), (2, 6), (3, 8), (5, 10), (7, 9)],
    [(1, 6), (4, 8), (2, 10), (3, 9), (5, 7)],
    [(1, 8), (6, 10), (4, 9), (2, 7), (3, 5)],
    [(1, 10), (8, 9), (6, 7), (5, 4), (2, 3)],
    [(1, 9), (10, 7), (8, 5), (6, 3), (4, 2)],
    [(1, 7), (9, 5), (10, 3), (8, 2), (6, 4)],
    [(1, 5), (7, 3), (9, 2), (10, 4), (8, 6)],
    [(1, 3), (5, 2), (7, 4), (9, 6), (10, 8)]]


def test_pair_schedule_reproduces_table_1():
    steps, final = fm.jacobi_pairs(10)
    for ours, paper in zip(steps, PAPER_TABLE_1):
        assert [tuple(sorted((p + 1, q + 1))) for p, q in ours] == \
            [tuple(sorted(pair)) for pair in paper]
    assert final == list(range(10))


@pytest.mark.parametrize('n', [10, 16])
def test_pair_schedule_covers_every_pair_once(n):
    steps, final = fm.jacobi_pairs(n)
    pairs = [tuple(sorted(pair)) for step in steps for pair in step]
    assert len(pairs) == len(set(pairs)) == n * (n - 1) // 2
    assert final == list(range(n))


def random_mantissas(build, rng, rank=None):
    count = 256
    y = rng.integers(-30000, 30001, size=(count, build.n))
    if rank is not None:
        mix = rng.standard_normal((rank, build.n))
        y = np.rint(rng.standard_normal((count, rank)) @ mix * 3000
                    + rng.standard_normal((count, build.n)) * 30)
        y = np.clip(y, -65536, 65536).astype(np.int64)
    return fm.normalize(build, fm.covariance(build, y), 0, count).mant


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
def test_jacobi_schedule_meets_eigen_target_in_six_sweeps(build):
    rng = np.random.default_rng(11)
    for trial in range(20):
        mant = random_mantissas(build, rng, rank=None if trial % 2 else 2)
        reference = scipy.linalg.eigh(np.array(mant, dtype=float), eigvals_only=True)
        values, vectors = fm.jacobi_float(np.array(mant) * 16.0, 6)
        error = np.abs(np.sort(values / 16) - reference).max()
        assert error <= math.ldexp(np.abs(reference).max(), -14)
        assert np.abs(vectors.T @ vectors - np.eye(build.n)).max() < 1e-9


def test_rotation_zeroes_the_pair():
    a = np.array([[5.0, 2.0], [2.0, 1.0]])
    values, _ = fm.jacobi_float(a, 1)
    assert sorted(values) == pytest.approx(sorted(np.linalg.eigvalsh(a)))
    values, vectors = fm.jacobi_float(np.array([[3.0, -1.0], [-1.0, 3.0]]), 1)
    assert sorted(values) == pytest.approx([2.0, 4.0])


def test_eigen_fields_have_four_fraction_bits():
    eig = fm.eigen([[3, 0], [0, -1]])
    assert sorted(eig.fields) == [-16, 48]


# RANKING
def test_descending_order_ties_to_lower_index():
    assert fm.descending_order([5, 7, 5, 9, 7]) == [3, 1, 4, 0, 2]


def ranked_for(fields, sources=0, **thresh):
    eig = fm.Eigen(np.array(fields, dtype=float) / 16, np.eye(len(fields)), list(fields))
    values = dict(auto_thresh=768, noise_floor=0, count_rule=0)
    values.update(thresh)
    return fm.rank(SMALL, eig, fm.Descriptor(1, 0, 64, sources=sources), fm.Thresh(**values),
                   False, False)


def test_count_threshold_is_strict():
    # Noise mean of the four smallest is 100, so the threshold is 300 exactly.
    fields = [1000, 300, 301, 250, 120, 110, 100, 100, 100, 100]
    ranked = ranked_for(fields)
    assert ranked.q == 2
    assert ranked.sources_max == 2 and ranked.dim == 2
    assert ranked.eig_sorted == sorted(fields, reverse=True)


def test_noise_floor_and_fixed_clamps():
    fields = [1000, 300, 301, 250, 120, 110, 100, 100, 100, 100]
    assert ranked_for(fields, noise_floor=200).q == 1
    assert ranked_for(fields, sources=1).dim == 2
    assert ranked_for(fields, sources=3).dim == 3
    assert ranked_for([10 ** 6] * 6 + [100] * 4, sources=2).dim == 4
    ranked = ranked_for([10 ** 6] * 6 + [100] * 4)
    assert ranked.dim == 6 and ranked.noise_form and ranked.sources_max == 3


def test_count_rule_uses_the_wider_mean():
    fields = [10000, 9000, 8000, 100, 100, 100, 100, 100, 100, 100]
    assert ranked_for(fields, count_rule=1).q_count == 3
    fields = [10000, 9000, 3000, 1000, 1000, 1000, 100, 100, 100, 100]
    ranked = ranked_for(fields, count_rule=1)
    assert ranked.q == 6 and ranked.q_count == 3 and ranked.sources_max == 3
    assert ranked.dim == 6 and ranked.noise_form


def test_zero_and_dead_clear_the_subspace():
    eig = fm.Eigen(np.ones(10), np.eye(10), [16] * 10)
    desc = fm.Descriptor(1, 0, 64, sources=2)
    ranked = fm.rank(SMALL, eig, desc, fm.Thresh(), True, False)
    assert (ranked.sources_max, ranked.dim, ranked.flags) == (0, 0, 1 << fm.FLAG_ZERO)
    ranked = fm.rank(SMALL, eig, desc, fm.Thresh(), False, True)
    assert (ranked.sources_max, ranked.dim, ranked.flags) == (0, 0, 0)


# FOLD
def test_fold_scales_and_rounds():
    alpha = [0, 9000, 4500, 13500, 3000]
    vectors = np.eye(10)
    vectors[:, 0] = 0
    vectors[0, 0] = 0.5
    vectors[5, 0] = -0.25
    eig = fm.Eigen(np.arange(10.0)[::-1], vectors, list(range(10))[::-1])
    ranked = fm.Ranked(list(range(10)), eig.fields, 1, 1, 1, 1, False, 0, [])
    sub = fm.fold(SMALL, eig, ranked, alpha)
    top = (1 << 17) - 1  # cos 0 saturates
    first = (1 << (fm.EVEC_FRAC - 1)) * top
    second = -(1 << (fm.EVEC_FRAC - 2)) * top
    drop = fm.EVEC_FRAC + fm.VEC_FRAC - fm.COL_FRAC
    assert sub.col[0, 0, 0] == (first - (first >> fm.GUARD_SHIFT) + (1 << (drop - 1))) >> drop
    assert sub.col[0, 0, 1] == 0
    assert sub.col[0, 0, 2] == (second - (second >> fm.GUARD_SHIFT) + (1 << (drop - 1))) >> drop
    assert (sub.col[1:] == 0).all()
    assert sub.trig[1].tolist() == [0, (1 << 17) - 1]
    half = round(2 ** 16.5)
    assert sub.trig[2].tolist() == [half, half]
    g_drop = 2 * fm.VEC_FRAC - fm.G_FRAC
    assert sub.gcoef[2].tolist() == [(half * half + (1 << (g_drop - 1))) >> g_drop] * 3
    assert sub.gcoef[0].tolist() == [(top * top + (1 << (g_drop - 1))) >> g_drop, 0, 0]
    assert sub.det_g0 == pytest.approx(6.0, rel=1e-4)
    assert sub.recip * 2.0 ** -sub.recip_shift == pytest.approx(1 / sub.det_g0, rel=1e-9)
    assert not sub.flags


def test_guard_keeps_g_minus_h_semidefinite():
    # A column along D x at the point gives H its largest share of G in the direction of x,
    # which is where the rounding of the fold could make G - H indefinite.
    for build in (SMALL, fm.BUILDS['large']):
        cfg = gen_cases.config(build)
        rng = np.random.default_rng(17)
        worst = math.inf
        for trial in range(40):
            az = rng.uniform(0, 36000, 1)
            el = rng.uniform(0, 9000, 1)
            c, s = fm.steering_trig(build, 3072, az, el, rounded=True)
            trig, _ = fm.pointing_tables(cfg.alpha)
            b = trig / float(1 << fm.VEC_FRAC)
            x = rng.standard_normal(2)
            y = np.concatenate([c[0] * (b @ x), s[0] * (b @ x)])
            basis = np.linalg.qr(np.column_stack(
                [y, rng.standard_normal((build.n, build.k - 1))]))[0]
            eig = fm.Eigen(np.arange(build.n, 0.0, -1), np.column_stack(
                [basis, np.zeros((build.n, build.n - build.k))]), list(range(build.n, 0, -1)))
            ranked = fm.Ranked(list(range(build.n)), eig.fields, build.k, build.k, 1, build.k,
                               False, 0, [])
            sub = fm.fold(build, eig, ranked, cfg.alpha)
            p = fm.spectrum(build, sub, 3072, az, el, 'fixed')
            worst = min(worst, float(p[0]))
        assert worst > 0.0


def test_det_g_low_flag():
    eig = fm.Eigen(np.ones(10), np.eye(10), [16] * 10)
    ranked = fm.Ranked(list(range(10)), eig.fields, 0, 0, 0, 0, False, 0, [])
    sub = fm.fold(SMALL, eig, ranked, [0, 0, 0, 0, 200])
    assert sub.flags == 1 << fm.FLAG_DETG_LOW


# SPECTRUM
def subspace_of(build, emitters, snr_db=30.0, count=2000, rho=3072, sources=0, seed=5):
    cfg = gen_cases.config(build)
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, rho, cfg.alpha, emitters, count, snr_db, 3000.0, rng)
    re, im, over = fm.quantize_samples(x)
    y = fm.real_transform(build, re, im)
    norm = fm.normalize(build, fm.covariance(build, y), 1, count)
    eig = fm.eigen(norm.mant)
    ranked = fm.rank(build, eig, fm.Descriptor(1, 0, 64, sources=sources), cfg.thresh,
                     norm.zero, False)
    return fm.fold(build, eig, ranked, cfg.alpha), ranked, cfg


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
def test_paper_form_gives_the_same_spectrum(build):
    emitters = [fm.Emitter(50.0, 20.0, 30.0, 40.0), fm.Emitter(200.0, 45.0, 60.0, 0.0)]
    rng = np.random.default_rng(2)
    for sources in (0, 2, 3):
        sub, ranked, cfg = subspace_of(build, emitters, sources=sources)
        az = rng.uniform(0, 36000, 200)
        el = rng.uniform(300, 8900, 200)
        ours = fm.spectrum(build, sub, 3072, az, el, 'float')
        paper = fm.paper_spectrum(build, 3072, cfg.alpha, sub.columns, sub.noise_form, az, el)
        assert ours == pytest.approx(paper, rel=1e-8, abs=1e-12)


def test_noise_form_covers_large_dimension():
    emitters = [fm.Emitter(40.0 + 60 * i, 10.0 + 5 * i, 45.0, 60.0) for i in range(3)]
    sub, ranked, cfg = subspace_of(SMALL, emitters, snr_db=40.0)
    assert ranked.dim == 6 and sub.noise_form
    az = np.array([4000.0, 10000.0])
    el = np.array([1000.0, 3000.0])
    ours = fm.spectrum(SMALL, sub, 3072, az, el, 'float')
    paper = fm.paper_spectrum(SMALL, 3072, cfg.alpha, sub.columns, True, az, el)
    assert ours == pytest.approx(paper, rel=1e-8)


def test_spectrum_vanishes_at_the_emitter():
    sub, ranked, cfg = subspace_of(SMALL, [fm.Emitter(123.0, 17.0, 45.0, 15.0)], snr_db=60.0,
                                   count=4000, sources=1)
    at = fm.spectrum(SMALL, sub, 3072, [12300], [1700], 'float')[0]
    away = fm.spectrum(SMALL, sub, 3072, [20000], [1700], 'float')[0]
    assert at < 1e-4 < away


def test_code_ranges_hold_both_evaluations():
    sub, ranked, cfg = subspace_of(SMALL, [fm.Emitter(123.0, 17.0, 45.0, 15.0)], sources=1)
    az, el = np.meshgrid(np.arange(0, 36000, 250.0), np.arange(0, 9001, 250.0))
    az, el = az.ravel(), el.ravel()
    reference = fm.spectrum(SMALL, sub, 3072, az, el, 'ref')
    fixed = fm.spectrum(SMALL, sub, 3072, az, el, 'fixed')
    low, high = fm.code_ranges(SMALL, [sub], 3072, az, el, column_error=0.0)
    for codes in (fm.pcode(reference), fm.pcode(fixed)):
        assert ((low <= codes) & (codes <= high)).all()
    wide_low, wide_high = fm.code_ranges(SMALL, [sub], 3072, az, el)
    assert (wide_low <= low).all() and (high <= wide_high).all()
    # Away from the valley the range is the relative bound, 2^8 code steps each side, and a
    # few times that for the steering terms.
    far = reference > 0.1
    assert ((high - low)[far] >= 1 << 9).all() and ((high - low)[far] < 1 << 13).all()


# SPECTRUM CODE
def test_code_of_hand_values():
    assert fm.code_of(0.0) == 0
    assert fm.code_of(1.0) == 0xA0000000
    assert fm.code_of(1.5) == 0xA0800000
    assert fm.code_of(2.0 ** -8) == 0x98000000
    assert fm.code_of(2.0 ** -159) == 0x01000000
    assert fm.code_of(0.75 * 2.0 ** -6) == 0x99800000
    assert fm.code_of(2.0 ** 95 * (2 - 2.0 ** -24)) == 0xFFFFFFFF
    assert fm.code_of(-1.0) == 0


def test_code_truncates_and_round_trips():
    rng = np.random.default_rng(8)
    p = np.ldexp(rng.uniform(1.0, 2.0, 2000), rng.integers(-159, 96, 2000))
    codes = fm.pcode(p)
    assert (fm.pcode(fm.pcode_value(codes)) == codes).all()
    assert (fm.pcode_value(codes) <= p).all()
    assert (p < fm.pcode_value(codes + 1)).all()
    assert (p - fm.pcode_value(codes) < np.ldexp(p, -24)).all()
    # one step below 1.0 has the largest fraction of the exponent below
    assert fm.code_of(1.0 - 2.0 ** -30) == 0x9FFFFFFF


def test_codes_order_as_unsigned_integers():
    rng = np.random.default_rng(9)
    p = np.sort(np.concatenate([[0.0], np.ldexp(rng.uniform(1.0, 2.0, 3000),
                                                rng.integers(-159, 96, 3000))]))
    codes = fm.pcode(p)
    assert (np.diff(codes) >= 0).all()
    assert codes[0] == 0 and codes[1] >= fm.PCODE_MIN
    apart = np.diff(p) > np.ldexp(p[1:], -23)
    assert (np.diff(codes)[apart] > 0).all()


def test_thresholds_follow_the_reset_values():
    thresh = fm.Thresh()
    assert (thresh.auto_thresh, thresh.noise_floor, thresh.signal_floor, thresh.dead_floor,
            thresh.depth_thresh, thresh.count_rule, thresh.merge_sep, thresh.pol_ratio,
            thresh.pol_el_min) == (0x400, 0x10000, 1, 0, 0x98000000, 0, 24, 0x4000, 500)
    assert fm.REG_THRESH['merge_sep'] == 0x08C
    assert (fm.REG_THRESH['pol_ratio'], fm.REG_THRESH['pol_el_min']) == (0x0F0, 0x0F4)


def test_latency_of_the_target_configuration():
    grid = gen_cases.large_grids()[0]
    terms = fm.latency_terms(LARGE, grid, 6)
    assert (terms['front'], terms['stage_a'], terms['stage_b']) == (42, 11051, 21516)
    assert fm.recentre_pass(LARGE, grid) == 2727
    assert fm.latency(LARGE, grid, 6) == 32610
    wide = dataclasses.replace(grid, recentre_along=45, recentre_across=21)
    assert fm.recentre_pass(LARGE, wide) == 5751
    assert fm.latency_terms(LARGE, wide, 6)['stage_b'] == 24540
    assert fm.latency(LARGE, wide, 6) == 35634
    assert fm.latency_terms(LARGE, wide, 6, track=True)['stage_b'] == 16098
    assert fm.latency(LARGE, wide, 6, track=True) == 27192
    off = dataclasses.replace(grid, recentre_along=0, recentre_across=63)
    assert fm.latency(LARGE, off, 6) == 29883
    assert fm.latency(LARGE, off, 6, track=True) == 21441


# SEARCH
def bowl(centres, floor=0.0):
    def value(az, el):
        total = np.ones_like(az)
        for c_az, c_el in centres:
            d_az = (az - c_az + 18000) % 36000 - 18000
            total = np.minimum(total, floor + ((d_az / 3000.0) ** 2 + ((el - c_el) / 3000.0) ** 2))
        return fm.pcode(np.minimum(total, 0.99))
    return value


def small_grid(**changes):
    grid = fm.Grid()
    for name, value in changes.items():
        setattr(grid, name, value)
    return grid


def test_seam_valley_is_found():
    search = fm.run_search(SMALL, small_grid(), bowl([(35930, 1530)]))
    assert (search.coarse[0].az, search.coarse[0].el) == (0, 1600)
    # Equal codes on both sides of the centre go to the lower window coordinate.
    assert (search.fine[0].az, search.fine[0].el) == (35920, 1520)


def test_elevation_edge_valley():
    search = fm.run_search(SMALL, small_grid(), bowl([(9000, -500)]))
    assert (search.fine[0].az, search.fine[0].el) == (9000, 0)
    search = fm.run_search(SMALL, small_grid(), bowl([(9000, 3600)]))
    assert (search.fine[0].az, search.fine[0].el) == (9000, 3000)


def test_plateau_gives_one_valley():
    search = fm.run_search(SMALL, small_grid(), lambda az, el: np.full(az.shape, 7))
    assert [(v.az, v.el) for v in search.coarse] == [(0, 0)]
    assert search.fine == []


def test_sector_edges_are_one_sided():
    grid = small_grid(az_start=1000, az_count=30)
    search = fm.run_search(SMALL, grid, bowl([(500, 1500)]))
    assert (search.coarse[0].az, search.coarse[0].el) == (1000, 1400)
    assert not grid.full_circle


def test_two_valleys_inside_one_coarse_cell():
    def value(az, el):
        first = ((az - 10040) / 100.0) ** 2 + ((el - 1240) / 100.0) ** 2
        second = ((az - 10160) / 100.0) ** 2 + ((el - 1360) / 100.0) ** 2
        return fm.pcode(np.minimum(0.001 * np.minimum(first, second + 0.5), 0.99))
    search = fm.run_search(SMALL, small_grid(), value)
    assert (search.coarse[0].az, search.coarse[0].el) == (10000, 1200)
    assert (search.coarse[1].az, search.coarse[1].el) == (0, 0)  # plateau of the cap
    assert [(v.az, v.el) for v in search.fine] == [(10040, 1240), (10160, 1360)]


def test_fine_windows_merge_duplicates():
    def value(az, el):
        first = ((az - 10000) / 150.0) ** 2 + ((el - 1000) / 150.0) ** 2
        second = ((az - 10400) / 150.0) ** 2 + ((el - 1000) / 150.0) ** 2
        return fm.pcode(np.minimum(np.minimum(first, second + 0.01), 0.99))
    # Both windows hold both minima.
    search = fm.run_search(SMALL, small_grid(fine_size=41), value)
    assert [(v.az, v.el) for v in search.coarse[:2]] == [(10000, 1000), (10400, 1000)]
    assert [(v.az, v.el) for v in search.fine] == [(10000, 1000), (10400, 1000)]


def test_window_edge_is_never_a_valley():
    grid = small_grid(fine_size=5)
    search = fm.run_search(SMALL, grid, bowl([(10090, 1501)]))
    for valley in search.fine:
        assert valley.el not in (1460, 1540) or valley.el in (grid.el_min, grid.el_max)


def test_middle_pass_recentres():
    grid = small_grid(az_step=400, az_count=90, el_step=400, el_count=8, mid_step=100,
                      mid_size=9, fine_size=11)
    search = fm.run_search(SMALL, grid, bowl([(10335, 1273)]))
    assert (search.coarse[0].az, search.coarse[0].el) == (10400, 1200)
    assert (search.centres[0].az, search.centres[0].el) == (10300, 1300)
    assert (search.fine[0].az, search.fine[0].el) == (10340, 1280)


def valleys(*points):
    return [fm.Valley(az, el, code) for code, (az, el) in enumerate(points)]


def merged(pool, merge_sep, fine_step=10, limit=6):
    return [(v.az, v.el) for v in fm.merge(pool, merge_sep * fine_step, limit)]


def test_merge_separation_is_strict():
    pool = valleys((10000, 1000), (10030, 1000), (10040, 1000), (10000, 1039), (10000, 1040),
                   (10039, 1039), (10039, 1040))
    assert merged(pool, 4) == [(10000, 1000), (10040, 1000), (10000, 1040)]
    # (10039, 1040) is within 40 of (10040, 1000) in azimuth, but not in elevation
    assert merged(pool, 4, limit=3) == [(10000, 1000), (10040, 1000), (10000, 1040)]


def test_merge_reads_the_pool_in_order():
    # B is suppressed by A, so C, within the separation of B only, is accepted.
    pool = valleys((10000, 1000), (10030, 1000), (10060, 1000))
    assert merged(pool, 4) == [(10000, 1000), (10060, 1000)]


def test_merge_wraps_at_the_seam():
    pool = valleys((35990, 1000), (20, 1000), (40, 1000), (35950, 1000))
    assert merged(pool, 4) == [(35990, 1000), (40, 1000), (35950, 1000)]
    assert merged(pool, 6) == [(35990, 1000)]


def test_merge_separation_zero_keeps_every_entry():
    pool = valleys((10000, 1000), (10010, 1000), (10000, 1010), (10010, 1010))
    assert merged(pool, 0) == [(10000, 1000), (10010, 1000), (10000, 1010), (10010, 1010)]
    assert merged(pool, 0, limit=3) == [(10000, 1000), (10010, 1000), (10000, 1010)]
    assert merged(pool, 1) == [(10000, 1000), (10010, 1000), (10000, 1010), (10010, 1010)]
    assert merged(pool, 2) == [(10000, 1000)]


def egg_crate(az, el):
    """A bowl at (100, 10) degrees with a ripple of valleys every 0.4 degree within 2 degrees
    of it, a shallow bowl at (200, 10) degrees and a cap elsewhere."""
    d_az = az - 10000
    d_el = el - 1000
    near = (np.abs(d_az) <= 200) & (np.abs(d_el) <= 200)
    ripple = np.where(near, 0.001 * (2 - np.cos(2 * np.pi * d_az / 40)
                                     - np.cos(2 * np.pi * d_el / 40)), 0.0)
    cluster = 0.001 * ((d_az / 300.0) ** 2 + (d_el / 300.0) ** 2) + ripple
    far = 0.5 + ((az - 20000) / 3000.0) ** 2 + ((el - 1000) / 3000.0) ** 2
    return fm.pcode(np.minimum(np.minimum(cluster, far), 0.99))


def test_pool_holds_the_lowest_valleys_only():
    grid = small_grid()
    everything = fm.run_search(SMALL, grid, egg_crate, merge_sep=0)
    assert [(v.az, v.el) for v in everything.coarse[:2]] == [(10000, 1000), (20000, 1000)]
    assert len(everything.pool) == 4 * SMALL.m_max
    assert all((v.az - 10000) % 40 == 0 and (v.el - 1000) % 40 == 0 for v in everything.pool)
    assert [(v.az, v.el) for v in everything.fine] == [(10000, 1000), (9960, 1000),
                                                       (10000, 960)]
    # The cluster fills the pool, so the valley at 200 degrees never reaches the merge.
    search = fm.run_search(SMALL, grid, egg_crate, merge_sep=20)
    assert [(v.az, v.el) for v in search.fine] == [(10000, 1000)]
    assert not any(v.az == 20000 for v in search.pool)


def test_zenith_valleys_are_one_direction():
    pool = valleys((100, 9000), (20000, 9000), (20000, 8990))
    assert merged(pool, 0) == [(100, 9000), (20000, 8990)]
    assert merged(pool, 4) == [(100, 9000), (20000, 8990)]


def test_zenith_row_of_a_fine_window():
    grid = small_grid(el_count=46)
    search = fm.run_search(SMALL, grid, lambda az, el: fm.pcode(0.5 * (1 - el / 9000) + 0.01))
    assert (search.coarse[0].az, search.coarse[0].el) == (0, 9000)
    assert [(v.az, v.el) for v in search.fine] == [(0, 9000)]


# RE-CENTRE PASS
def recentre_search(centre, bowl_at, along=21, across=11, **changes):
    grid = small_grid(recentre_along=along, recentre_across=across, **changes)
    entry = fm.Valley(centre[0], centre[1], 0)
    return grid, fm.run_search(SMALL, grid, bowl([bowl_at]), entries=[entry])


def fine_window(grid, value, centre):
    return fm.window(grid, value, fm.Valley(centre[0], centre[1], 0), grid.fine_size,
                     grid.fine_step)


@pytest.mark.parametrize('edge, bowl_at, columns, rows', [
    ('low', (10000, 1100), range(9900, 10101, 20), range(1020, 1421, 20)),
    ('high', (10000, 1300), range(9900, 10101, 20), range(1180, 1581, 20)),
    ('first', (9500, 1500), range(9420, 9821, 20), range(1400, 1601, 20)),
    ('last', (10500, 1500), range(10180, 10581, 20), range(1400, 1601, 20))])
def test_recentre_window_follows_the_valley_out_of_each_edge(edge, bowl_at, columns, rows):
    centre = {'low': (10000, 1600), 'high': (10000, 1000)}.get(edge, (10000, 1500))
    grid, search = recentre_search(centre, bowl_at)
    wa, we, wv = fine_window(grid, bowl([bowl_at]), centre)
    point = fm.recentre_trigger(grid, wa, we, wv)
    assert point[2] == edge
    az, el = fm.recentre_lattice(grid, point, 21, 11)
    assert (list(az), list(el)) == (list(columns), list(rows))
    assert [(v.az, v.el) for v in search.fine] == [bowl_at]
    _, off = recentre_search(centre, bowl_at, along=0)
    assert off.fine == []


def test_recentre_corner_goes_to_the_elevation_edge():
    grid = small_grid()
    value = bowl([(9000, 1000)])
    wa, we, wv = fine_window(grid, value, (10000, 1600))
    assert fm.recentre_trigger(grid, wa, we, wv) == (9800, 1400, 'low')
    az, el = fm.recentre_lattice(grid, (9800, 1400, 'low'), 21, 11)
    assert (az[0], az[-1], el[0], el[-1]) == (9700, 9900, 1020, 1420)


def test_recentre_rows_are_shifted_into_the_elevation_range():
    grid = small_grid()
    az, el = fm.recentre_lattice(grid, (10000, 200, 'low'), 21, 11)
    assert (el[0], el[-1]) == (0, 400)
    az, el = fm.recentre_lattice(grid, (35980, 2900, 'high'), 21, 11)
    assert (el[0], el[-1]) == (2600, 3000)
    assert (az[0], az[-1]) == (35880, 80)
    # The valley on the range's own lowest row is kept.
    _, search = recentre_search((10000, 600), (10000, -300), along=33)
    assert [(v.az, v.el) for v in search.fine] == [(10000, 0)]


def test_recentre_pass_skips_the_zenith():
    grid = small_grid(el_count=46)

    def value(az, el):
        return fm.pcode(0.5 * (1 - el / 9000) + 0.001 * (az - 9800) / 400 + 0.01)
    wa, we, wv = fine_window(grid, value, (10000, 9000))
    assert (wa[0, -1], we[0, -1]) == (9800, 9000)
    assert fm.recentre_trigger(grid, wa, we, wv) is None


def test_recentre_pass_on_a_flat_spectrum():
    grid = small_grid()
    for level in (0, 7):
        wa, we, wv = fine_window(grid, lambda az, el: np.full(az.shape, level), (10000, 1500))
        assert fm.recentre_trigger(grid, wa, we, wv) is None
    search = fm.run_search(SMALL, grid, lambda az, el: np.zeros(az.shape))
    assert search.fine == []


def test_untriggered_windows_add_nothing():
    grid = small_grid(recentre_along=21, recentre_across=11)
    value = bowl([(10000, 1100), (20000, 1500)])
    entries = [fm.Valley(20000, 1500, 0), fm.Valley(10000, 1600, 0)]
    search = fm.run_search(SMALL, grid, value, entries=entries)
    assert sorted((v.az, v.el) for v in search.candidates) == [(10000, 1100), (20000, 1500)]


def test_track_dwell_runs_the_recentre_pass():
    grid = small_grid(recentre_along=21, recentre_across=11)
    search = fm.run_search(SMALL, grid, bowl([(10000, 1100)]), seeds=[(10000, 1600)])
    assert [(v.az, v.el) for v in search.fine] == [(10000, 1100)]


def test_recentre_sizes_and_profile_validity():
    grid = small_grid()
    assert fm.recentre_sizes(SMALL, grid) == (SMALL.recentre_along, SMALL.recentre_across)
    assert fm.recentre_sizes(LARGE, grid) == (LARGE.recentre_along, LARGE.recentre_across)
    with pytest.raises(ValueError):
        fm.profile_valid(grid)
    assert fm.profile_valid(small_grid(recentre_along=0, recentre_across=0))
    assert fm.profile_valid(small_grid(recentre_along=63, recentre_across=3))
    for along, across in ((2, 11), (21, 1), (65, 11), (21, 64)):
        assert not fm.profile_valid(small_grid(recentre_along=along, recentre_across=across))
    short = small_grid(el_step=100, el_count=5, fine_size=3, recentre_along=21,
                       recentre_across=21)
    assert fm.profile_valid(short)
    assert not fm.profile_valid(dataclasses.replace(short, recentre_along=23))
    assert not fm.profile_valid(dataclasses.replace(short, recentre_across=23))
    assert fm.recentre_pass(SMALL, small_grid(recentre_along=0, recentre_across=63)) == 0


def test_recentre_register_is_written_only_when_set():
    cfg = gen_cases.config(SMALL)
    assert not any(address == fm.REG_RECENTRE + 4 * p for address, _ in
                   fm.register_writes(SMALL, cfg) for p in range(4))
    cfg.grids[2] = dataclasses.replace(cfg.grids[2], recentre_along=0)
    writes = dict(fm.register_writes(SMALL, cfg))
    assert writes[fm.REG_RECENTRE + 8] == SMALL.recentre_across << 16
    cfg.grids[2] = dataclasses.replace(cfg.grids[2], recentre_along=9, recentre_across=7)
    assert dict(fm.register_writes(SMALL, cfg))[fm.REG_RECENTRE + 8] == 9 | (7 << 16)


def test_recentre_trigger_and_edge_point_open_within_ranges():
    grid = small_grid(fine_size=5)
    wa, we = np.meshgrid(10000 + 20 * np.arange(5), 1000 + 20 * np.arange(5), indexing='ij')
    low = np.full(wa.shape, 100)
    high = np.full(wa.shape, 110)
    low[2, 2], high[2, 2] = 50, 60
    assert fm.recentre_choices(grid, wa, we, low, high) == ([], True)
    low[2, 0], high[2, 0] = 20, 30
    assert fm.recentre_choices(grid, wa, we, low, high) == ([(10040, 1000, 'low')], True)
    low[2, 0], high[2, 0] = 55, 65
    assert fm.recentre_choices(grid, wa, we, low, high) == ([(10040, 1000, 'low')], False)
    low[4, 3], high[4, 3] = 58, 70
    choices, sure = fm.recentre_choices(grid, wa, we, low, high)
    assert sorted(choices) == [(10040, 1000, 'low'), (10080, 1060, 'last')] and not sure


def test_open_recentre_valley_may_be_absent():
    grid = small_grid(recentre_along=21, recentre_across=11)
    value = bowl([(10000, 1100)])

    def range_fn(az, el):
        codes = value(az, el).astype(np.int64)
        inside = (np.abs(az - 10000) < 200) & (np.abs(el - 1600) < 200)
        return np.where(inside, codes >> 4, codes), np.where(inside, codes, codes)
    entry = fm.Valley(10000, 1600, 0)
    sure = fm.run_search(SMALL, grid, value, entries=[entry], range_fn=lambda a, e: (
        value(a, e).astype(np.int64), value(a, e).astype(np.int64)))
    assert sure.open_points == set()
    assert any((v.az, v.el) == (10000, 1100) and v.sure for v in sure.fine_possible)
    search = fm.run_search(SMALL, grid, value, entries=[entry], range_fn=range_fn)
    assert search.open_points == {(10000, 1100)}
    assert all(not v.sure for v in search.fine_possible if v.el < 1400)


def test_det_g_low_gives_no_sources():
    case = gen_cases.build_case('paper_small')
    case.cfg.alpha = [0] * SMALL.k
    records, _, _ = fm.run_case(SMALL, case.beats, case.descriptors, case.cfg)
    assert (records[0].sources, records[0].dim) == (0, 0)
    assert records[0].flags & (1 << fm.FLAG_DETG_LOW)


# ACCEPTANCE
def ranged(az, el, low, high, sure=True):
    return fm.Valley(az, el, low, 0, low, high, sure)


def test_merge_orders_follow_overlapping_ranges():
    first, second, far = ranged(10000, 1000, 10, 20), ranged(10030, 1000, 15, 25), \
        ranged(20000, 1000, 30, 40)
    assert fm.merge_orders([first, second, far], 40, 12, 6) == \
        {frozenset({0, 2}), frozenset({1, 2})}
    second = ranged(10030, 1000, 21, 25)
    assert fm.merge_orders([first, second, far], 40, 12, 6) == {frozenset({0, 2})}
    # a valley that is not sure may be absent
    maybe = ranged(30000, 1000, 5, 8, sure=False)
    assert fm.merge_orders([first, second, far, maybe], 40, 12, 6) == \
        {frozenset({0, 2}), frozenset({0, 2, 3})}
    # the pool ends after two entries
    assert fm.merge_orders([first, second, far], 40, 2, 6) == {frozenset({0})}


def test_ridge_may_give_one_valley():
    ridge = [ranged(29000 + 10 * i, 7620, 100 + i % 3, 200, sure=False) for i in range(20)]
    ridge[11].value, ridge[19].value = 90, 95
    model_points = {(29110, 7620), (29190, 7620)}
    lowest, other = fm.clusters(ridge, 10, model_points, optional=True)
    assert [(v.az, v.sure, len(v.members)) for v in (lowest, other)] == [(29110, True, 16),
                                                                         (29190, False, 4)]
    assert len(lowest.group) == 20 and other.group is lowest.group
    # the points of an absent part go to the parts present
    assert len(fm.present_region(lowest, [lowest])) == 20
    assert len(fm.present_region(other, [other])) == 20
    both = fm.present_region(other, [lowest, other])
    assert both[0] == (29190, 7620) and len(both) == 4
    # a sure point keeps its part present
    ridge[17].sure = True
    assert fm.clusters(ridge, 10, model_points, optional=True)[1].sure
    # without optional, and for a group with one model valley, every part is present
    assert all(v.sure and not v.group for v in fm.clusters(ridge, 10, model_points))
    assert all(not v.group for v in fm.clusters(ridge[:15], 10, model_points, optional=True))


def test_outcome_found_again_gains_further_points():
    known = fm.Outcome(1, 2, [29110], [7620], [5], [9], [[(29100, 7620, 5, 9)]])
    again = fm.Outcome(1, 2, [29110], [7620], [5], [9],
                       [[(29100, 7620, 5, 9), (29190, 7620, 4, 8), (29110, 7620, 5, 9)]])
    fm.widen_regions(known, again)
    assert known.regions == [[(29100, 7620, 5, 9), (29190, 7620, 4, 8)]]


def test_reported_sets_at_the_depth_threshold():
    low, high = [10, 30, 60], [20, 50, 70]
    sets = fm.reported_sets(frozenset({0, 1, 2}), low, high, True, 3, 40)
    assert sorted(sorted(s) for s in sets) == [[0], [0, 1]]
    sets = fm.reported_sets(frozenset({0, 1, 2}), low, high, False, 2, 40)
    assert sorted(sorted(s) for s in sets) == [[0, 1]]
    low, high = [10, 15], [20, 25]
    sets = fm.reported_sets(frozenset({0, 1}), low, high, False, 1, 40)
    assert sorted(sorted(s) for s in sets) == [[0], [1]]


def test_comparison_accepts_other_outcomes_and_further_points():
    expected = fm.Expected(fm.CMPL_RESULT, 0, 1, 0, sources=1, dim=2, az=[10000], el=[1000],
                           depth_low=[100], depth_high=[200], angle_tol=10, eig=[0] * 10)
    expected.regions = [[(10050, 1000, 150, 250)]]
    expected.outcomes = [fm.Outcome(2, 2, [10000, 20000], [1000, 1500], [100, 300],
                                    [200, 400])]
    actual = dict(seq=0, dwell_id=1, flags=0, exponent=0, snapshots=0, start_time=0,
                  end_time=0, dump_beats=0, sources=1, dim=2, az=[10010, 0, 0], el=[990, 0, 0],
                  depth=[150, 0, 0], eig=[0] * 10)
    assert fm.compare_record(SMALL, expected, actual) == []
    actual['az'][0] = 10060
    assert fm.compare_record(SMALL, expected, actual) == []
    actual['depth'][0] = 120  # outside the range of the further point
    assert fm.compare_record(SMALL, expected, actual)
    actual.update(sources=2, az=[20000, 10000, 0], el=[1500, 1000, 0], depth=[350, 150, 0])
    assert fm.compare_record(SMALL, expected, actual) == []
    actual['dim'] = 3
    assert fm.compare_record(SMALL, expected, actual)


# POLARIZATION STATE
def test_eigenvalue_codes_on_hand_values():
    values = [0.0, -1.0, 2.0 ** -63, 2.0 ** -62, 1.0, 1.5, 1.0 + 1.5 * 2.0 ** -10, 2.0, 7.0]
    assert fm.mucode(values).tolist() == [0, 0, 0, 0x400, 0xFC00, 0xFE00, 0xFC01, 0xFFFF,
                                          0xFFFF]
    codes = fm.mucode(np.geomspace(2.0 ** -60, 1.9, 500))
    assert (np.diff(codes) >= 0).all()
    for value in (3e-5, 0.37, 1.2):
        code = int(fm.mucode(value))
        assert fm.mucode_value(code) <= value < fm.mucode_value(code + 1)
    low, high = fm.mucode_range(0.3, 0.31)
    assert fm.mucode_value(low) >= 0.3 > fm.mucode_value(low - 1)
    assert fm.mucode_value(high) <= 0.31 < fm.mucode_value(high + 1)


@pytest.mark.parametrize('gamma, eta, tilt', [(30.0, 0.0, 30.0), (45.0, 180.0, 135.0),
                                              (0.0, 0.0, 0.0), (90.0, 0.0, 90.0),
                                              (10.0, 180.0, 170.0)])
def test_true_tilt_of_a_linear_emitter(gamma, eta, tilt):
    emitter = fm.Emitter(az=123.4, el=30.0, gamma=gamma, eta=eta)
    got = fm.true_tilt(emitter, 12340, 3000)
    assert min(abs(got - tilt), 180 - abs(got - tilt)) < 1e-9


def test_tilt_at_the_zenith_follows_the_reported_azimuth():
    # The frame at the zenith turns with the azimuth, so a field seen from azimuth a_r
    # instead of the emitter's a_e reads gamma + a_r - a_e.
    emitter = fm.Emitter(az=40.0, el=90.0, gamma=30.0, eta=0.0)
    assert abs(fm.true_tilt(emitter, 4000, 9000) - 30.0) < 1e-9
    assert abs(fm.true_tilt(emitter, 5000, 9000) - 40.0) < 1e-9
    assert abs(fm.true_tilt(emitter, 0, 9000) - 170.0) < 1e-9


def test_elliptical_emitter_reads_the_dominant_component():
    # the examples of the specification
    assert abs(fm.dominant_tilt(fm.Emitter(0, 10.0, 45.0, 45.0)) - 35.7) < 0.05
    assert abs(fm.dominant_tilt(fm.Emitter(0, 10.0, 60.0, 60.0)) - 42.8) < 0.05
    assert abs(fm.major_axis_tilt(fm.Emitter(0, 10.0, 60.0, 60.0)) - 69.6) < 0.05
    assert abs(fm.dominant_tilt(fm.Emitter(0, 90.0, 60.0, 60.0)) - 69.6) < 0.05


def polar_case(build, emitter, snapshots, snr, sources=1, seed=1, cfg=None):
    cfg = cfg or gen_cases.config(build)
    stream = gen_cases.Stream(build)
    re, im, over = gen_cases.emitter_samples(build, 3072, cfg.alpha, [emitter], snapshots, snr,
                                             seed)
    stream.dwell(re, im, over, dict(sources=sources, sweeps=6))
    records, details, _ = fm.run_case(build, stream.beats, stream.descriptors, cfg)
    return records[0], details[records[0].seq], cfg


def test_linear_emitter_gives_its_tilt():
    emitter = fm.Emitter(az=123.4, el=24.0, gamma=30.0, eta=0.0)
    record, _, _ = polar_case(SMALL, emitter, 1024, 30.0)
    tilt, marks, mu1, mu2 = record.polar[0]
    assert marks == 0 and abs(tilt - 3000) <= 20
    assert fm.mucode_value(mu1) < 1e-3 and 0.9 < fm.mucode_value(mu2) < 1.1
    ref = record.polar_table[(record.dim, record.az[0], record.el[0])]
    assert ref.open == 0 and fm.on_arc(tilt, ref.tilt_low, ref.tilt_high)
    assert ref.mu1_low <= mu1 <= ref.mu1_high and ref.mu2_low <= mu2 <= ref.mu2_high


def test_circular_emitter_and_low_elevation_are_marked():
    circular = fm.Emitter(az=200.0, el=24.0, gamma=45.0, eta=90.0)
    record, _, _ = polar_case(SMALL, circular, 8192, 40.0, sources=0)
    assert record.polar[0][1] and record.polar[0][0] == 0
    low = fm.Emitter(az=200.0, el=2.0, gamma=20.0, eta=0.0)
    record, _, _ = polar_case(SMALL, low, 1024, 30.0)
    assert record.el[0] < 500 and record.polar[0][1] & (1 << fm.MARK_ELEVATION)


def test_polar_table_covers_the_neighbours_and_checks_a_field():
    emitter = fm.Emitter(az=123.4, el=24.0, gamma=150.0, eta=0.0)
    record, _, _ = polar_case(SMALL, emitter, 1024, 30.0)
    table = record.polar_table
    for d_az in (-20, 0, 20):
        for d_el in (-20, 0, 20):
            assert (record.dim, record.az[0] + d_az, record.el[0] + d_el) in table
    word = fm.polar_word(record.polar[0])
    assert fm.polar_problems(table, record.dim, record.az[0], record.el[0], word) == []
    assert fm.polar_problems(table, record.dim, record.az[0], record.el[0],
                             word ^ 1000)
    assert fm.polar_problems(table, record.dim, record.az[0], record.el[0],
                             (word & ~0xFFFF) | 1 << 16)  # a mark that is not open
    assert fm.polar_problems(table, record.dim + 1, record.az[0], record.el[0], word)


def test_open_mark_accepts_either_value_and_arcs_wrap():
    ref = fm.PolarRef(1, 0, 3000, 17990.0, 17980, 10, 0, 1 << fm.MARK_RATIO, 0, 0xFFFF, 0,
                      0xFFFF)
    table = {(1, 0, 3000): ref}
    assert fm.polar_problems(table, 1, 0, 3000, 5) == []
    assert fm.polar_problems(table, 1, 0, 3000, 17985) == []
    assert fm.polar_problems(table, 1, 0, 3000, 1 << 16) == []
    assert fm.polar_problems(table, 1, 0, 3000, 20)
    assert fm.polar_problems(table, 1, 0, 3000, 2 << 16)
    merged = fm.unite(ref, fm.dataclasses.replace(ref, tilt_low=30, tilt_high=50))
    assert (merged.tilt_low, merged.tilt_high) == (17980, 50)


def test_polarization_pass_of_the_latency():
    assert (fm.polar_pass(SMALL), fm.polar_pass(LARGE)) == (143, 142)


def test_record_beats_of_the_builds():
    assert (fm.record_beats(SMALL), fm.record_beats(LARGE)) == (10, 13)
    assert (fm.polar_beat(SMALL), fm.polar_beat(LARGE)) == (7, 9)


# RECORDS AND FILES
def test_committed_cases_reproduce():
    case = gen_cases.build_case('sequencing')
    assert [r.kind for r in case.records] == [0, 1, 0, 0, 1, 0]
    assert case.records[0].flags == (1 << fm.FLAG_GAP) | (1 << fm.FLAG_RATE)
    assert case.records[5].start_time == 9001
    for record in case.records:
        assert not record.margins


def test_record_round_trips():
    case = gen_cases.build_case('paper_small')
    record = case.records[0]
    fields = fm.expected_fields(SMALL, record)
    assert fm.decode_memory(SMALL, fm.encode_memory(SMALL, fields).split()) == fields
    packed = fm.decode_packed(fm.encode_packed(fields))
    assert packed['eig'][:10] == fields['eig']
    assert packed['polar'][:3] == fields['polar'] and packed['seed_seq'] == fields['seed_seq']
    line = fm.expected_line(SMALL, record)
    again = fm.parse_expected_line(SMALL, line)
    assert (again.az, again.el, again.eig) == (record.az, record.el, record.eig)
    memory = fm.decode_record(SMALL, fm.encode_memory(SMALL, fields))
    assert fm.compare_record(SMALL, record, memory) == []
    assert memory['polar'][0] == fm.polar_word(record.polar[0]) and memory['polar'][1:] == [0, 0]
    memory['polar'][0] ^= 1 << 17
    assert fm.compare_record(SMALL, record, memory)
    memory['polar'][0] ^= 1 << 17
    fields['az'][0] = (fields['az'][0] + 1000) % 36000
    assert fm.compare_record(SMALL, record, fields)


def test_stream_lines_round_trip():
    case = gen_cases.build_case('pair_minimum')
    for beat in case.beats[:60]:
        again = fm.parse_beat_line(SMALL, fm.beat_line(SMALL, beat))
        assert again.delay == beat.delay and again.tuser == beat.tuser
        assert (again.re == beat.re).all() and (again.im == beat.im).all()


def test_overrun_prediction():
    case = gen_cases.build_case('all_zero')
    timing = fm.StageTiming(handoff=30, stage_a=5000, stage_b=30000)
    records, _, _ = fm.run_case(SMALL, case.beats, case.descriptors, case.cfg, timing=timing)
    assert [r.kind for r in records] == [fm.CMPL_RESULT, fm.CMPL_OVERRUN]
    assert records[1].end_time == case.records[1].end_time


def handoff_records(build, sweeps, profiles, ends):
    """Records of 64-snapshot dwells that end on the given clocks, with exact stage timing.
    Profile 1 is a small grid, so that its search is short."""
    cfg = gen_cases.config(build)
    cfg.grids[1] = fm.Grid(az_start=24000, az_step=200, az_count=12, el_start=400,
                           el_step=400, el_count=5, fine_step=40, fine_size=3,
                           recentre_along=0)
    clocks = []
    for end in ends:
        clocks += [end - 4 * (63 - i) for i in range(64)]
    descriptors = [fm.Descriptor(index + 1, 64 * index, 64, sources=1, sweeps=count,
                                 profile=profile)
                   for index, (count, profile) in enumerate(zip(sweeps, profiles))]

    def timing(dwell):
        return fm.stage_timing(build, cfg.grids[dwell.desc.profile], dwell.desc.sweeps)
    records, _, _ = fm.run_case(build, beats_at(clocks, build.n), descriptors, cfg,
                                timing=timing)
    assert not any('stage timing' in r.margins for r in records)
    return [r.kind for r in records]


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
@pytest.mark.parametrize('offset', [-1, 0])
def test_stage_a_takes_a_handoff_from_its_bound(build, offset):
    first = fm.latency_terms(build, None, 8)['stage_a']
    assert fm.stage_a_early(build) == {'small': 58, 'large': 49}[build.name]
    ends = [256, 256 + first - fm.stage_a_early(build) + offset]
    kind = fm.CMPL_OVERRUN if offset < 0 else fm.CMPL_RESULT
    assert handoff_records(build, [8, 3], [1, 1], ends) == [fm.CMPL_RESULT, kind]


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
@pytest.mark.parametrize('offset', [-1, 0])
def test_stage_b_takes_a_start_from_its_bound(build, offset):
    cfg = gen_cases.config(build)
    first = fm.latency_terms(build, cfg.grids[0], 6)
    second = fm.latency_terms(build, None, 2)['stage_a']
    start = 256 + first['stage_a'] + first['stage_b'] + 2 + offset
    ends = [256, start - second]
    kind = fm.CMPL_OVERRUN if offset < 0 else fm.CMPL_RESULT
    assert handoff_records(build, [6, 2], [0, 1], ends) == [fm.CMPL_RESULT, kind]


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
def test_error_record_on_an_idle_path(build):
    b = fm.record_beats(build)
    assert fm.record_strobes(build, [('error', 100)]) == {(100 + b,)}
    assert fm.record_strobes(build, [('error', 100), ('error', 104)]) == \
        {(100 + b, 100 + 2 * b)}


def test_error_records_ready_together_in_either_order():
    b = fm.record_beats(SMALL)
    assert fm.record_strobes(SMALL, [('error', 100), ('error', 100)]) == \
        {(100 + b, 100 + 2 * b), (100 + 2 * b, 100 + 2 * b + 1)}


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
def test_overrun_clocks_against_the_result_ahead(build):
    b = fm.record_beats(build)
    # stage B start one clock before the bound, which is the result's strobe
    assert fm.record_strobes(build, [('result', 5000), ('error', 5001)]) == {(5000, 5000 + 2 * b)}
    # stage A refusal long before the result ahead
    assert fm.record_strobes(build, [('result', 5000), ('error', 3000)]) == {(5000, 5001)}
    # an error record behind an overrun that waits for the result ahead
    assert fm.record_strobes(build, [('result', 5000), ('error', 4000), ('error', 3000)]) == \
        {(5000, 5001, 5002)}


# An error record behind a result, ready some clocks before the result's strobe, and its
# strobe after that one. B is 10 in the small build and 13 in the large one.
@pytest.mark.parametrize('build, before, strobe', [
    (SMALL, 0, 20), (SMALL, 1, 20), (SMALL, 2, 19), (SMALL, 9, 12), (SMALL, 10, 11),
    (SMALL, 11, 1), (LARGE, 0, 26), (LARGE, 1, 26), (LARGE, 2, 25), (LARGE, 12, 15),
    (LARGE, 13, 14), (LARGE, 14, 1)])
def test_error_record_pauses_for_a_result(build, before, strobe):
    assert fm.record_strobes(build, [('result', 5000), ('error', 5000 - before)]) == \
        {(5000, 5000 + strobe)}


def test_error_records_around_a_pause():
    # ahead of the result, written before the pause
    assert fm.record_strobes(SMALL, [('error', 4989), ('result', 5000)]) == {(4999, 5000)}
    # the second starts in the pause and writes after the result
    assert fm.record_strobes(SMALL, [('result', 5000), ('error', 4989), ('error', 4996)]) == \
        {(5000, 5001, 5020)}
    # written between a result and the next, in sequence order
    assert fm.record_strobes(SMALL, [('result', 5000), ('error', 4998), ('result', 5020)]) \
        == {(5000, 5019, 5020)}
    # one beat, pause, two beats, pause, seven beats
    assert fm.record_strobes(SMALL, [('result', 5000), ('result', 5013), ('error', 4998)]) \
        == {(5000, 5013, 5030)}


def test_error_records_ready_in_one_pause_in_either_order():
    # both wait for the first free clock after the result, so either may go first
    assert fm.record_strobes(SMALL, [('result', 5000), ('error', 4999), ('error', 5003)]) == \
        {(5000, 5020, 5030), (5000, 5030, 5031)}


def test_record_path_cases_left_open():
    # an error record ahead of a result whose write delays it past the result
    with pytest.raises(ValueError):
        fm.record_strobes(SMALL, [('error', 4993), ('result', 5000)])
    # results whose writes overlap
    with pytest.raises(ValueError):
        fm.record_strobes(SMALL, [('result', 5000), ('result', 5006)])


@pytest.mark.parametrize('build', [SMALL, LARGE], ids=['small', 'large'])
def test_stage_clocks_of_a_refusal(build):
    first = fm.latency_terms(build, None, 8)['stage_a']
    ends = [256, 256 + first - fm.stage_a_early(build) - 1]
    cfg = gen_cases.config(build)
    clocks = []
    for end in ends:
        clocks += [end - 4 * (63 - i) for i in range(64)]
    descriptors = [fm.Descriptor(index + 1, 64 * index, 64, sources=1, sweeps=count)
                   for index, count in enumerate([8, 3])]

    def timing(dwell):
        return fm.stage_timing(build, cfg.grids[0], dwell.desc.sweeps)
    records, _, _ = fm.run_case(build, beats_at(clocks, build.n), descriptors, cfg,
                                timing=timing)
    front = fm.latency_terms(build, None, 8)['front']
    assert records[0].stages['handoff'] == 256 + front
    assert records[0].stages['strobe'] == 256 + fm.latency(build, cfg.grids[0], 8)
    assert records[1].stages['handoff'] == ends[1] + front
    assert (records[1].stages['refused'], records[1].stages['slack_a']) == ('a', -1)


# ACCURACY RUNS
def test_small_build_accuracy_target():
    import accuracy
    assert accuracy.run_trials()


def test_six_sweeps_meet_the_eigenvalue_target():
    import accuracy
    assert accuracy.eigen_run()


# COMMITTED STIMULUS
@pytest.mark.parametrize('name', [n for n in gen_cases.CASES if n not in gen_cases.TEST_TIME])
def test_committed_case_is_current(name, tmp_path):
    case = gen_cases.build_case(name)
    gen_cases.write(case, str(tmp_path / name))
    for suffix in ('.stream.txt', '.desc.txt', '.regs.txt', '.cfg.txt', '.cov.txt'):
        with open(os.path.join(gen_cases.CASE_DIR, name + suffix)) as handle:
            committed = handle.read()
        assert committed == (tmp_path / (name + suffix)).read_text(), suffix
    with open(os.path.join(gen_cases.CASE_DIR, name + '.expect.txt')) as handle:
        committed = [fm.parse_expected_line(case.build, line) for line in handle]
    for old, new in zip(committed, case.records):
        assert (old.seq, old.flags, old.sources, old.dim, old.exponent, old.end_time) == \
            (new.seq, new.flags, new.sources, new.dim, new.exponent, new.end_time)
        assert (old.az, old.el) == (new.az, new.el)
        assert all(abs(a - b) <= 1 for a, b in zip(old.eig, new.eig))
    assert len(committed) == len(case.records)


def test_configuration_per_descriptor():
    case = gen_cases.build_case('all_zero')
    other = gen_cases.config(SMALL, dead_floor=0)
    other.thresh.signal_floor = 0
    records, _, _ = fm.run_case(SMALL, case.beats, case.descriptors, [case.cfg, other])
    assert records[0].flags & (1 << fm.FLAG_ZERO)
    assert not records[1].flags & (1 << fm.FLAG_ZERO)


def test_start_inside_running_dwell_is_late_at_once():
    # A backward load shortens the time the running dwell covers, but a start that fell
    # inside it when queued is still late.
    beats = beats_at([4 * (i + 1) for i in range(400)])
    events = [fm.Event(0, fm.EVENT_ARM, 0), fm.Event(4 * 21, fm.EVENT_PPS)]
    trace = fm.run_ingest(beats, events)
    descs = [fm.Descriptor(1, 0, 101), fm.Descriptor(2, 90, 64, push_at=10)]
    dwells = fm.run_dwells(SMALL, trace, descs, dwell_config())
    assert dwells[0].end_time == 80
    assert dwells[1].late


# COVARIANCE EXPORT
def hand_dwell(re, im, **desc):
    """A dwell of the small build whose calibrated takes are given directly."""
    desc = fm.Descriptor(**dict(dict(dwell_id=0xABCD, start_time=(1 << 32) + 0x10,
                                     snapshots=len(re)), **desc))
    return fm.Dwell(5, desc, re=np.array(re), im=np.array(im),
                    flags=(1 << fm.FLAG_GAP) | (1 << fm.FLAG_DEAD) | (1 << fm.FLAG_OVERRUN),
                    end_time=(1 << 32) + 0x11)


def test_export_of_two_snapshots_by_hand():
    # y = (2, 0, 0, 0, 0, 0, 4, 0, 0, 0) and (-1, 0, 0, 0, -5, 3, 0, 0, 0, 0)
    re = np.zeros((2, 10), dtype=np.int64)
    im = np.zeros((2, 10), dtype=np.int64)
    re[0, 0], re[0, 5], im[0, 1] = 3, 1, -4
    re[1, 0], re[1, 9], im[1, 5] = -1, 5, -3
    dwell = hand_dwell(re, im)
    y = fm.real_transform(SMALL, dwell.re, dwell.im)
    assert y.tolist() == [[2, 0, 0, 0, 0, 0, 4, 0, 0, 0], [-1, 0, 0, 0, -5, 3, 0, 0, 0, 0]]
    # SIGNAL_FLOOR at its reset value of 1, so the largest diagonal of 25 is not zero
    words = fm.dwell_export(SMALL, dwell, fm.Config(alpha=[0] * 5))
    assert len(words) == fm.export_beats(SMALL) == 30
    text = ['%032x' % w for w in words]
    # seq 5, ID 0xABCD, gap and dead of the flags, e = 0, L = 2
    assert text[0] == '00000000000200000044abcd00000005'
    assert text[1] == '00000001000000110000000100000010'
    # R00 = 5, R04 = 5, R05 = -3, R06 = 8, R44 = 25, R45 = -15, R55 = 9, R66 = 16
    # at entries 0, 4, 5, 6, 34, 35, 40 and 45
    low = {2: 5, 4: 5, 5: 8, 19: 25, 22: 9}
    high = {4: (1 << 64) - 3, 19: (1 << 64) - 15, 24: 16}
    for beat in range(2, 30):
        assert words[beat] == low.get(beat, 0) | (high.get(beat, 0) << 64), beat


def test_export_exponent_and_sign_extension():
    re = np.zeros((1, 10), dtype=np.int64)
    im = np.zeros((1, 10), dtype=np.int64)
    re[0, 0], re[0, 5], im[0, 0], im[0, 5] = -32768, 32767, -32768, -32768
    dwell = hand_dwell(re, im, snapshots=1)
    words = fm.dwell_export(SMALL, dwell, dwell_config())
    # R55 = 2^32 needs e = 10, and R05 = -65535 * 65536 is entry 5
    assert (words[0] >> 72) & 0x3F == 10
    assert (words[0] >> 48) & 0xFFFF == 0x44
    assert words[4] >> 64 == (-65535 * 65536) & ((1 << 64) - 1)
    assert words[22] & ((1 << 64) - 1) == 1 << 32
    zero = hand_dwell(np.zeros((64, 10), dtype=np.int64), np.zeros((64, 10), dtype=np.int64))
    header = fm.dwell_export(SMALL, zero, dwell_config())[0]
    assert (header >> 48) & 0xFFFF == 0x44 | (1 << fm.FLAG_ZERO)
    assert (header >> 72) & 0x3F == 0


def header_macros():
    """Values of the register header's macros, evaluated in order."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'sw',
                        'fg_doa_regs.h')
    with open(path) as handle:
        text = re.sub(r'\\\n', ' ', re.sub(r'/\*.*?\*/', '', handle.read()))
    values = {}
    for name, body in re.findall(r'^#define\s+(FG_\w+)\s+(.+)$', text, re.MULTILINE):
        if '(' in name or not body.strip():
            continue
        body = re.sub(r'\b(0x[0-9A-Fa-f]+|\d+)(?:ull|u)\b', r'\1', body)
        body = re.sub(r'\bFG_\w+\b', lambda m: str(values.get(m.group(0), 'FG')), body)
        if re.fullmatch(r'[0-9A-Fa-fx()|<>&~+*\s-]+', body):
            values[name] = eval(body)
    return values


def test_register_header_matches_the_model_layouts():
    macros = header_macros()

    def mask(layout, name):
        low, width = layout[name]
        return ((1 << width) - 1) << low

    pol = fm.POL_FIELD
    assert macros['FG_POL_TILT_MASK'] == mask(pol, 'tilt')
    assert macros['FG_POL_MARKS_MASK'] == mask(pol, 'marks')
    assert macros['FG_POL_MARK_RATIO'] == 1 << (pol['marks'][0] + fm.MARK_RATIO)
    assert macros['FG_POL_MARK_SPREAD'] == 1 << (pol['marks'][0] + fm.MARK_SPREAD)
    assert macros['FG_POL_MARK_ELEVATION'] == 1 << (pol['marks'][0] + fm.MARK_ELEVATION)
    for name in ('mu1', 'mu2'):
        assert macros['FG_POL_%s_SHIFT' % name.upper()] == pol[name][0]
        assert macros['FG_POL_MU_MASK'] == mask(pol, name) >> pol[name][0]
    head = fm.EXPORT_HEADER
    assert 8 * macros['FG_EXP_SEQ'] == head['seq'][0]
    assert 8 * macros['FG_EXP_DWELL_ID'] == head['dwell_id'][0]
    assert 8 * macros['FG_EXP_FLAGS'] == head['flags'][0]
    assert macros['FG_EXP_FLAGS_MASK'] == fm.EXPORT_HEADER_FLAGS
    for name in ('exponent', 'snapshots'):
        assert macros['FG_EXP_%s_MASK' % name.upper()] << (8 * macros['FG_EXP_SCALE']) == \
            mask(head, name)


def test_export_bursts_and_slots():
    assert fm.export_beats(LARGE) == 70
    assert [b for _, b in fm.export_bursts(LARGE)] == [16, 16, 16, 16, 6]
    assert fm.export_bursts(SMALL) == [(0, 16), (16, 14)]
    assert fm.export_address(0xFF_FFFF_F000, 0x1000, 5, 2, 1) == 0x100
    assert fm.descriptor_writes(fm.Descriptor(1, 0, 64, export=1))[5][1] >> 17 == 1


def test_export_goes_with_the_stage_a_take():
    # A result, a stage A overrun 256 clocks behind it, a stage B overrun and a late record,
    # all asking for the export.
    beats = beats_at([4 * (i + 1) for i in range(400)])
    descs = [fm.Descriptor(1, 0, 64, sources=1, export=1),
             fm.Descriptor(2, 64, 64, sources=1, export=1),
             fm.Descriptor(3, 248, 64, sources=1, export=1),
             fm.Descriptor(4, 10, 64, sources=1, export=1, push_at=350)]
    timing = fm.StageTiming(handoff=42, stage_a=1000, stage_b=3000)
    records, details, _ = fm.run_case(SMALL, beats, descs, dwell_config(), timing=timing)
    assert [(r.kind, r.stages.get('refused')) for r in records] == [
        (fm.CMPL_RESULT, None), (fm.CMPL_OVERRUN, 'a'), (fm.CMPL_OVERRUN, 'b'),
        (fm.CMPL_LATE, None)]
    assert [r.export is not None for r in records] == [True, False, True, False]
    dwell, stage, _ = details[0]
    assert records[0].export == fm.export_words(SMALL, dwell, stage.r, stage.norm)
    assert (records[0].export[0] >> 72) & 0x3F == records[0].exponent
    # the refused dwell's header holds its own covariance exponent, not the record's zero
    assert (records[2].export[0] >> 72) & 0x3F > 0 and records[2].exponent == 0
    assert records[2].export[0] & 0xFFFFFFFF == 2
    assert records[2].export[1] >> 64 == records[2].end_time


# CALIBRATION
def test_calibration_rounds_half_up_and_saturates():
    cal = [(1 << 15, 0), (0, 1 << 16), (1 << 17, 0)] + [(1 << 16, 0)] * 7
    re = np.array([[-3, 5, 20000] + [7] * 7])
    im = np.array([[1, -2, 0] + [-7] * 7])
    out_re, out_im, saturated = fm.calibrate(re, im, cal)
    assert out_re[0, :3].tolist() == [-1, 2, 32767]  # -1.5 becomes -1
    assert out_im[0, :3].tolist() == [1, 5, 0]  # 0.5 becomes 1
    assert out_re[0, 3] == 7 and out_im[0, 3] == -7
    assert saturated.tolist() == [True]


def test_calibration_case_finds_the_emitter():
    case = gen_cases.build_case('calibration')
    record = case.records[0]
    assert abs(record.az[0] - 14000) <= 100 and abs(record.el[0] - 1800) <= 100
    uncalibrated = gen_cases.build_case('calibration')
    uncalibrated.cfg.cal = None
    records, _, _ = fm.run_case(SMALL, case.beats, case.descriptors, uncalibrated.cfg)
    assert records[0].eig != record.eig


# COUPLING CORRECTION
def test_identity_coupling_is_exact():
    rng = np.random.default_rng(5)
    for build in (SMALL, LARGE):
        re = rng.integers(-32768, 32768, size=(50, build.n))
        im = rng.integers(-32768, 32768, size=(50, build.n))
        re[0], im[0] = -32768, 32767
        for coefs in (None, fm.couple_identity(build.n)):
            out_re, out_im, saturated = fm.couple(re, im, coefs)
            assert (out_re == re).all() and (out_im == im).all() and not saturated.any()


def test_coupling_of_a_small_case_by_hand():
    # C = [[1, 0.5j], [-0.25, 0.75 - 0.5j]] and x = (3 + 1j, -5 + 2j) give
    # C x = (2 - 1.5j, -3.5 + 3.75j), rounded half up to (2 - 1j, -3 + 4j).
    coefs = [[(65536, 0), (0, 32768)], [(-16384, 0), (49152, -32768)]]
    out_re, out_im, saturated = fm.couple([[3, -5]], [[1, 2]], coefs)
    assert out_re.tolist() == [[2, -3]] and out_im.tolist() == [[-1, 4]]
    assert saturated.tolist() == [False]


def test_coupling_saturates_either_part():
    double = [[(1 << 17) - 1, 0], [0, 0]]
    coefs = [[tuple(double[0]), (0, 0)], [(0, 0), (1 << 16, 0)]]
    re = [[20000, 0], [0, 0], [-20000, 0], [16383, 0]]
    im = [[0, 0], [20000, 0], [0, 0], [0, 0]]
    out_re, out_im, saturated = fm.couple(re, im, coefs)
    assert out_re[:, 0].tolist() == [32767, 0, -32768, 32766]
    assert out_im[:, 0].tolist() == [0, 32767, 0, 0]
    assert saturated.tolist() == [True, True, True, False]
    # a sum of two parts in range overflows, and -32768 itself is in range
    both = [[(1 << 16, 0), (0, 1 << 16)], [(0, 0), (1 << 16, 0)]]
    out_re, out_im, saturated = fm.couple([[20000, 0], [-32768, 0]],
                                          [[0, -20000], [0, 0]], both)
    assert out_re[0, 0] == 32767 and saturated.tolist() == [True, False]
    assert out_re[1, 0] == -32768
    with pytest.raises(ValueError):
        fm.couple([[0, 0]], [[0, 0]], [[(1 << 17, 0), (0, 0)], [(0, 0), (0, 0)]])


def test_coupling_follows_calibration():
    cfg = dwell_config()
    cfg.cal = [(1 << 17, 0)] + [(1 << 16, 0)] * 9
    cfg.couple = fm.couple_identity(10)
    cfg.couple[1][0] = (1 << 15, 0)
    re = np.zeros((2, 10), dtype=np.int64)
    im = np.zeros((2, 10), dtype=np.int64)
    re[0, 0] = 1001  # 2002 after calibration, 1001 of it to channel 1
    re[1, 0] = 20000  # saturates in calibration, coupling gets 32767
    out_re, _, saturated = fm.front_end(re, im, cfg)
    assert out_re[0, :2].tolist() == [2002, 1001]
    assert out_re[1, :2].tolist() == [32767, 16384]
    assert saturated.tolist() == [False, True]


def test_coupling_saturation_sets_overrange_and_dead_sees_the_received_beat():
    beats = beats_at([4 * (i + 1) for i in range(80)])
    for beat in beats:
        beat.re[:] = 100
        beat.im[:] = 0
        beat.re[2] = 0  # dead as received, live after the correction
    beats[70].re[0] = 30000  # beyond the dwell's last take of 64
    beats[40].re[0:2] = 20000  # channel 0 gets 20000 + 20000
    cfg = dwell_config()
    cfg.thresh.dead_floor = 3
    cfg.couple = fm.couple_identity(10)
    cfg.couple[0][1] = (1 << 16, 0)
    cfg.couple[2][3] = (1 << 16, 0)
    dwell = fm.run_dwells(SMALL, fm.run_ingest(beats), [fm.Descriptor(1, 0, 64)], cfg)[0]
    assert dwell.flags == (1 << fm.FLAG_OVERRANGE) | (1 << fm.FLAG_DEAD)
    assert dwell.re[0, 2] == 100 and dwell.re[40, 0] == 32767
    cfg.couple = None
    dwell = fm.run_dwells(SMALL, fm.run_ingest(beats), [fm.Descriptor(1, 0, 64)], cfg)[0]
    assert dwell.flags == 1 << fm.FLAG_DEAD


def test_coupled_covariance_and_export_come_from_the_corrected_beats():
    beats = beats_at([4 * (i + 1) for i in range(80)])
    cfg = dwell_config()
    cfg.couple = fm.couple_identity(10)
    cfg.couple[0][5] = (-(1 << 15), 1 << 14)
    desc = fm.Descriptor(1, 0, 64, sources=1, export=1)
    timing = fm.StageTiming(handoff=42, stage_a=1000, stage_b=3000)
    coupled, details, _ = fm.run_case(SMALL, beats, [desc], cfg, timing=timing)
    dwell = details[0][0]
    takes = np.array([b.re for b in dwell.takes]), np.array([b.im for b in dwell.takes])
    re, im, _ = fm.couple(takes[0], takes[1], cfg.couple)
    r = fm.covariance(SMALL, fm.real_transform(SMALL, re, im))
    assert details[0][1].r == r
    plain = fm.run_case(SMALL, beats, [desc], dwell_config(), timing=timing)[0]
    assert coupled[0].export != plain[0].export


def test_coupling_writes_and_front_latency():
    assert fm.couple_writes(SMALL, None) == []
    coefs = fm.couple_identity(10)
    coefs[9][8] = (-1, 3)
    assert fm.couple_writes(SMALL, coefs) == [(0x800 + 8 * 98, 0x3FFFF), (0x804 + 8 * 98, 3)]
    assert fm.couple_writes(SMALL, None, coefs) == [(0x800 + 8 * 98, 0), (0x804 + 8 * 98, 0)]
    assert fm.couple_address(LARGE, 15, 15, True) == 0xFFC
    for build in (SMALL, LARGE):
        assert fm.latency_terms(build, None, 6)['front'] == 42


if __name__ == '__main__':
    sys.exit(pytest.main(['-q', '-p', 'no:cacheprovider', os.path.abspath(__file__)]))


# TRACK DWELLS
def result(seq, sources=0, flags=0, points=()):
    record = fm.Expected(fm.CMPL_RESULT, seq, seq, flags, sources=sources)
    record.az = [p[0] for p in points]
    record.el = [p[1] for p in points]
    return record


def test_seed_table_follows_the_rules():
    table = fm.SeedTable()
    assert (table.points, table.seq) == ([], 0)
    steps = [
        (result(1, 2, points=[(1000, 500), (2000, 700)]), False, [(1000, 500), (2000, 700)], 1),
        (result(2), True, [(1000, 500), (2000, 700)], 1),
        (result(3, flags=1 << fm.FLAG_DEAD), False, [(1000, 500), (2000, 700)], 1),
        (result(4, flags=1 << fm.FLAG_ZERO), False, [(1000, 500), (2000, 700)], 1),
        (result(5, flags=1 << fm.FLAG_DETG_LOW), False, [(1000, 500), (2000, 700)], 1),
        (fm.Expected(fm.CMPL_OVERRUN, 6, 6, 1 << fm.FLAG_OVERRUN), True,
         [(1000, 500), (2000, 700)], 1),
        (fm.Expected(fm.CMPL_LATE, 7, 7, 1 << fm.FLAG_LATE), False, [(1000, 500), (2000, 700)], 1),
        (result(8, 1, flags=1 << fm.FLAG_TRACK, points=[(35990, 8990)]), True, [(35990, 8990)], 8),
        (result(9, 1, flags=1 << fm.FLAG_GAP, points=[(10, 0)]), False, [(10, 0)], 9),
        (result(10, flags=1 << fm.FLAG_GAP), False, [], 10),
        (result(11, flags=(1 << fm.FLAG_TRACK) | (1 << fm.FLAG_SEEDS_EMPTY)), True, [], 10),
    ]
    for record, track, points, seq in steps:
        table.complete(record, track)
        assert (table.points, table.seq) == (points, seq), record.seq


def window_points(grid, seed):
    seen = []

    def value_fn(az, el):
        seen.extend(zip(np.atleast_1d(az).astype(int).tolist(),
                        np.atleast_1d(el).astype(int).tolist()))
        return np.ones(np.shape(az))
    fm.run_search(SMALL, grid, value_fn, seeds=[seed])
    return set(seen)


def lattice(az, el):
    return {(a % fm.FULL_CIRCLE, e) for a in az for e in el}


def test_track_window_off_the_coarse_grid():
    grid = fm.Grid()  # elevation 0 to 3000, 21 fine points at 20
    az = range(12145, 12546, 20)
    el = range(1034, 1435, 20)
    assert window_points(grid, (12345, 1234)) == lattice(az, el)
    assert fm.track_window(grid, (12345, 1234)) == (list(az), list(el))


def test_track_window_at_the_elevation_edges():
    grid = fm.Grid()
    assert window_points(grid, (5000, 50)) == lattice(range(4800, 5201, 20), range(0, 401, 20))
    assert window_points(grid, (5000, 2950)) == \
        lattice(range(4800, 5201, 20), range(2600, 3001, 20))
    # a seed above the track profile's range, from a seed dwell with a higher range
    assert window_points(grid, (5000, 8000)) == \
        lattice(range(4800, 5201, 20), range(2600, 3001, 20))


def test_track_window_across_the_seam():
    grid = fm.Grid()
    assert window_points(grid, (35990, 1500)) == \
        lattice(range(35790, 36191, 20), range(1300, 1701, 20))
    assert window_points(grid, (5, 1500)) == lattice(range(-195, 206, 20), range(1300, 1701, 20))


def test_track_stage_b_of_the_target_configuration():
    grid = gen_cases.large_grids()[0]
    terms = fm.latency_terms(LARGE, grid, 6, track=True)
    assert (terms['stage_a'], terms['stage_b'], terms['total']) == (11051, 13074, 24168)
    assert fm.latency(LARGE, grid, 6) == 32610
    search_b = fm.latency_terms(LARGE, grid, 6)['stage_b']
    assert search_b + fm.STAGE_B_GAP == 21518
    assert terms['stage_a'] - fm.stage_a_early(LARGE) == 11002
    assert terms['stage_b'] + fm.STAGE_B_GAP == 13076
    # A track dwell of 4,096 snapshots after a search dwell of the same sweeps
    assert search_b + fm.STAGE_B_GAP - 4 * (4096 - 1) == 5138
    assert -(-(search_b + fm.STAGE_B_GAP) // 4) == 5380


def test_track_with_dump_is_out_of_range():
    fm.check_descriptor(SMALL, fm.Descriptor(1, 0, 64, track=1))
    with pytest.raises(ValueError):
        fm.check_descriptor(SMALL, fm.Descriptor(1, 0, 64, track=1, dump=1))
    assert fm.descriptor_writes(fm.Descriptor(1, 0, 64, track=1))[5][1] >> 18 == 1


def test_track_results_follow_the_seeds():
    cfg = gen_cases.config(SMALL)
    first = [fm.Emitter(az=250.0, el=12.0), fm.Emitter(az=100.0, el=30.0)]
    moved = [fm.Emitter(az=250.5, el=12.3), fm.Emitter(az=100.4, el=29.7)]
    beats = []
    for index, emitters in enumerate([first, moved, moved]):
        re, im, over = gen_cases.emitter_samples(SMALL, 3072, cfg.alpha, emitters, 256, 20.0,
                                                 40 + index)
        beats += fm.beats_from_samples(re, im, over, first_delay=1 if index == 0 else 30000)
    descriptors = [fm.Descriptor(1, 0, 256, track=1), fm.Descriptor(2, 256, 256),
                   fm.Descriptor(3, 512, 256, track=1)]
    records, _, _ = fm.run_case(SMALL, beats, descriptors, cfg)
    empty, search, track = records
    assert empty.flags == (1 << fm.FLAG_TRACK) | (1 << fm.FLAG_SEEDS_EMPTY)
    assert (empty.sources, empty.seed_seq, empty.seeds) == (0, 0, [])
    assert search.seed_seq == 0 and search.seeds is None and search.sources == 2
    assert track.flags == 1 << fm.FLAG_TRACK and track.seed_seq == 1
    assert track.seeds == list(zip(search.az, search.el))
    truth = [(10040, 2970), (25050, 1230)]
    for (az, el), (true_az, true_el) in zip(sorted(zip(track.az, track.el)), truth):
        assert fm.angle_distance(az, true_az) <= 40 and abs(el - true_el) <= 40


def test_record_carries_the_seed_field():
    case = gen_cases.build_case('paper_small')
    fields = fm.expected_fields(SMALL, case.records[0])
    fields['seed_seq'] = 0x89ABCDEF
    words = fm.encode_memory(SMALL, fields).split()
    assert len(words) == 10 and words[9] == '%032x' % 0x89ABCDEF
    assert fm.decode_memory(SMALL, words)['seed_seq'] == 0x89ABCDEF
    assert fm.compare_record(SMALL, case.records[0], fm.decode_memory(SMALL, words)) == \
        ['seed_seq %d, expected 0' % 0x89ABCDEF]
    assert fm.decode_packed(fm.encode_packed(fields))['seed_seq'] == 0x89ABCDEF
