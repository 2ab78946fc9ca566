import copy
import dataclasses
import math
import os
import sys
import time

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_accept as fa  # noqa: E402
import fg_model as fm  # noqa: E402
import gen_cases  # noqa: E402

SMALL = fm.BUILDS['small']
LARGE = fm.BUILDS['large']


# MODEL CASES
def dwells(build, cfg, plans, seed):
    """Dwells of one stream, each from (emitters, descriptor fields)."""
    stream = gen_cases.Stream(build)
    for index, (emitters, fields) in enumerate(plans):
        re, im, over = gen_cases.emitter_samples(build, 3072, cfg.alpha, emitters, 1024, 25.0,
                                                 seed + index, amplitude=1500.0)
        stream.dwell(re, im, over, fields, delay=None if index == 0 else stream.gap())
    trace = fm.run_ingest(stream.beats)
    return fm.run_dwells(build, trace, stream.descriptors, cfg)


def model_record(build, dwell, cfg, seeds=None):
    """The model's own record of a result, and the context to judge the block's."""
    desc = dwell.desc
    grid = cfg.grids[desc.profile]
    a = fm.stage_a(build, dwell, cfg)
    jac = fm.stage_a(build, dwell, cfg, solver='jacobi')
    stage = a if desc.sweeps >= fm.CONVERGED_SWEEPS else jac
    sub = stage.sub
    search = fm.run_search(build, grid, lambda az, el: fm.pcode(fm.spectrum(
        build, sub, desc.rho, az, el)), cfg.thresh.merge_sep, seeds=seeds)
    count = fm.report_count(desc, stage.ranked, search.fine, cfg.thresh.depth_thresh)
    fine = search.fine[:count]
    refs = fm.polar_refs(build, sub, stage.ranked.dim, desc.rho, cfg.thresh,
                         [(v.az, v.el) for v in fine])
    pad = [0] * (build.m_max - count)
    record = dict(sources=count, dim=stage.ranked.dim, flags=dwell.flags | stage.ranked.flags,
                  az=[v.az for v in fine] + pad, el=[v.el for v in fine] + pad,
                  depth=[int(v.value) for v in fine] + pad,
                  polar=[fm.polar_word(fm.polar_fields(ref)) for ref in refs] + pad)
    return record, fa.result_context(build, dwell, cfg, a, jac)


def linear(az, el, gamma):
    return fm.Emitter(az=az, el=el, gamma=gamma, eta=0.0)


SMALL_EMITTERS = [linear(40.0, 12.0, 30.0), linear(160.0, 25.0, 60.0), linear(280.0, 20.0, 20.0)]
LARGE_EMITTERS = [linear(20.0, 10.0, 30.0), linear(95.0, 40.0, 60.0), linear(170.0, 25.0, 45.0),
                  linear(260.0, 60.0, 15.0)]


@pytest.fixture(scope='module')
def small_search():
    cfg = gen_cases.config(SMALL)
    dwell = dwells(SMALL, cfg, [(SMALL_EMITTERS, dict(sources=0, sweeps=6))], 21)[0]
    return model_record(SMALL, dwell, cfg)


@pytest.fixture(scope='module')
def large_search():
    cfg = gen_cases.config(LARGE)
    dwell = dwells(LARGE, cfg, [(LARGE_EMITTERS, dict(sources=4, sweeps=6))], 14)[0]
    return model_record(LARGE, dwell, cfg)


def changed(record, **fields):
    record = copy.deepcopy(record)
    record.update(fields)
    return record


def swapped(record, first, second):
    record = copy.deepcopy(record)
    for name in ('az', 'el', 'depth', 'polar'):
        values = record[name]
        values[first], values[second] = values[second], values[first]
    return record


# THE MODEL'S OWN RECORDS
def test_small_search_is_accepted(small_search):
    record, ctx = small_search
    assert record['sources'] == 3
    assert fa.check_result(ctx, record, None) == []


def test_large_search_is_accepted(large_search):
    record, ctx = large_search
    assert record['sources'] == 4
    assert fa.check_result(ctx, record, None) == []


TIMED = {
    'four emitters, fixed count': (LARGE_EMITTERS, 4, 14),
    'noise only, fixed count of four': ([], 4, 3),
    'five emitters near the zenith': ([linear(231.4, 84.6, 40.0), linear(262.2, 41.1, 40.0),
                                       linear(333.8, 66.4, 40.0), linear(317.6, 81.5, 40.0),
                                       linear(302.2, 65.7, 40.0)], 0, 5),
    'one emitter at 3 degrees elevation': ([linear(77.0, 3.0, 30.0)], 0, 14),
}


@pytest.mark.parametrize('name', sorted(TIMED))
def test_target_configuration_checks_in_time(name):
    emitters, sources, seed = TIMED[name]
    cfg = gen_cases.config(LARGE)
    dwell = dwells(LARGE, cfg, [(emitters, dict(sources=sources, sweeps=6))], seed)[0]
    record, ctx = model_record(LARGE, dwell, cfg)
    start = time.perf_counter()
    assert fa.check_result(ctx, record, None) == []
    spent = time.perf_counter() - start
    print('\n%s: M %d, checked in %.1f s' % (name, record['sources'], spent))
    assert spent < 30.0


def test_track_dwell_is_accepted():
    cfg = gen_cases.config(SMALL)
    moved = [linear(40.3, 12.2, 30.0), linear(160.2, 24.8, 60.0), linear(279.8, 20.1, 20.0)]
    search, track = dwells(SMALL, cfg, [(SMALL_EMITTERS, dict(sources=0, sweeps=6)),
                                        (moved, dict(sources=0, sweeps=6, track=1))], 31)
    first, _ = model_record(SMALL, search, cfg)
    seeds = list(zip(first['az'][:first['sources']], first['el'][:first['sources']]))
    record, ctx = model_record(SMALL, track, cfg, seeds)
    assert record['sources'] == 3
    assert fa.check_result(ctx, record, seeds) == []
    assert fa.check_result(ctx, record, None)
    far = [((az + 9000) % fm.FULL_CIRCLE, el) for az, el in seeds]
    assert fa.check_result(ctx, record, far)
    assert fa.check_result(ctx, changed(record, sources=0, dim=record['dim'],
                                        az=[0] * 3, el=[0] * 3, depth=[0] * 3, polar=[0] * 3),
                           []) == []


def test_zero_dwell_gives_no_sources():
    cfg = gen_cases.config(SMALL)
    stream = gen_cases.Stream(SMALL)
    zero = np.zeros((64, SMALL.n), dtype=np.int64)
    stream.dwell(zero, zero, np.zeros(64, dtype=bool), dict(sources=2, sweeps=6))
    dwell = fm.run_dwells(SMALL, fm.run_ingest(stream.beats), stream.descriptors, cfg)[0]
    record, ctx = model_record(SMALL, dwell, cfg)
    assert (record['sources'], record['dim']) == (0, 0)
    assert fa.check_result(ctx, record, None) == []
    assert fa.check_result(ctx, changed(record, dim=2), None)
    wrong = changed(record, sources=1, az=[100, 0, 0], el=[500, 0, 0], depth=[1 << 30, 0, 0])
    assert fa.check_result(ctx, wrong, None)


def test_five_sweeps_follow_the_jacobi_subspace():
    cfg = gen_cases.config(SMALL)
    dwell = dwells(SMALL, cfg, [(SMALL_EMITTERS, dict(sources=0, sweeps=5))], 21)[0]
    record, ctx = model_record(SMALL, dwell, cfg)
    assert not ctx.sweeps_ok and ctx.polar_held
    assert fa.check_result(ctx, record, None) == []
    moved = copy.deepcopy(record)
    moved['az'][0] = (moved['az'][0] + 2 * cfg.grids[0].fine_step) % fm.FULL_CIRCLE
    assert fa.check_result(ctx, moved, None)


# SUBSPACE BOUND
def test_turn_follows_the_gap():
    largest = 1 << 30
    fields = [largest, largest >> 2, largest >> 9, largest >> 12]
    eps = fm.eig_tolerance(fields)
    assert fm.subspace_turn(fields, 1) == pytest.approx(eps / (fields[0] - fields[1] - eps))
    assert fm.subspace_turn(fields, 2) is not None
    assert fm.subspace_turn(fields, 3) is None
    assert fm.subspace_turn(fields, 0) == 0.0


def turned(eig, order, dim, angle):
    """eig with the last column inside the subspace of dimension dim turned towards the first
    column outside it, which turns the subspace by exactly that angle."""
    vectors = eig.vectors.copy()
    inside, outside = order[dim - 1], order[dim]
    first, second = vectors[:, inside].copy(), vectors[:, outside].copy()
    vectors[:, inside] = math.cos(angle) * first + math.sin(angle) * second
    vectors[:, outside] = -math.sin(angle) * first + math.cos(angle) * second
    return fm.Eigen(eig.values, vectors, eig.fields)


@pytest.mark.parametrize('noise_form', [False, True])
def test_turned_subspace_stays_in_its_range(noise_form):
    cfg = gen_cases.config(SMALL)
    dwell = dwells(SMALL, cfg, [(SMALL_EMITTERS, dict(sources=0, sweeps=6))], 21)[0]
    a = fm.stage_a(SMALL, dwell, cfg)
    ranked = a.ranked
    if noise_form:
        ranked = dataclasses.replace(ranked, dim=SMALL.k + 1, noise_form=True)
    alpha = a.sub.alpha_units.tolist()
    reference = fm.fold(SMALL, a.eig, ranked, alpha)
    grid = cfg.grids[0]
    az, el = np.meshgrid(np.arange(0, 36000, 500), np.arange(grid.el_min, grid.el_max + 1, 100),
                         indexing='ij')
    for source in range(3):
        near_az, near_el = np.meshgrid(
            (dwell_points(SMALL_EMITTERS[source])[0] + np.arange(-10, 11) * 20) % 36000,
            dwell_points(SMALL_EMITTERS[source])[1] + np.arange(-10, 11) * 20, indexing='ij')
        az = np.concatenate([az.ravel(), near_az.ravel()])
        el = np.concatenate([el.ravel(), near_el.ravel()])
    outside = 0
    for angle in (2.0 ** -12, 2.0 ** -8, 2.0 ** -6):
        moved = fm.fold(SMALL, turned(a.eig, ranked.order, ranked.dim, angle), ranked, alpha)
        value = fm.spectrum(SMALL, moved, dwell.desc.rho, az, el)
        low, high = fm.spectrum_interval(SMALL, reference, dwell.desc.rho, az, el,
                                         fm.COLUMN_ERROR, math.sin(angle))
        assert (value >= low).all() and (value <= high).all()
        low, high = fm.spectrum_interval(SMALL, reference, dwell.desc.rho, az, el,
                                         fm.COLUMN_ERROR)
        outside += int(((value < low) | (value > high)).sum())

        # pencil eigenvalues within e
        mu1, mu2, _, _ = fm.pencil(SMALL, moved, dwell.desc.rho, az, el)
        ref1, ref2, _, bound = fm.pencil(SMALL, reference, dwell.desc.rho, az, el,
                                         math.sin(angle))
        assert (np.abs(mu1 - ref1) <= bound).all() and (np.abs(mu2 - ref2) <= bound).all()
    assert outside


def dwell_points(emitter):
    return int(round(emitter.az * 100)), int(round(emitter.el * 100))


# WRONG RECORDS
def problems_of(search, record):
    _, ctx = search
    problems = fa.check_result(ctx, record, None)
    assert problems
    return ' | '.join(problems)


@pytest.mark.parametrize('search', ['small_search', 'large_search'])
def test_source_moved_two_fine_steps_is_refused(search, request):
    search = request.getfixturevalue(search)
    record, ctx = search
    step = ctx.grid.fine_step
    for d_az, d_el in ((2, 0), (0, 2), (-2, -2)):
        moved = copy.deepcopy(record)
        moved['az'][1] = (moved['az'][1] + d_az * step) % fm.FULL_CIRCLE
        moved['el'][1] += d_el * step
        assert 'source 1' in problems_of(search, moved)


@pytest.mark.parametrize('search', ['small_search', 'large_search'])
def test_dropped_certain_source_is_refused(search, request):
    search = request.getfixturevalue(search)
    record, _ = search
    count = record['sources']
    dropped = changed(record, sources=count - 1)
    for name in ('az', 'el', 'depth', 'polar'):
        dropped[name][count - 1] = 0
    assert 'not reported' in problems_of(search, dropped)


def test_swapped_sources_are_refused(small_search):
    record, _ = small_search
    assert 'out of (code, az, el) order' in problems_of(small_search, swapped(record, 0, 1))


def test_source_inside_the_separation_is_refused(large_search):
    record, ctx = large_search
    near = copy.deepcopy(record)
    near['az'][1] = (near['az'][0] + 5 * ctx.grid.fine_step) % fm.FULL_CIRCLE
    near['el'][1] = near['el'][0]
    assert 'within the separation' in problems_of(large_search, near)


def test_code_outside_its_range_is_refused(small_search):
    record, ctx = small_search
    _, sub, jsub, turn = ctx.variants[0]
    ranges = fa.Ranges(fm.BUILDS[ctx.build], [sub, jsub], ctx.desc.rho, turn)
    low, high = ranges(record['az'][0], record['el'][0])
    for code in (int(low) - 1, int(high) + 1):
        wrong = copy.deepcopy(record)
        wrong['depth'][0] = code
        assert 'the point allows' in problems_of(small_search, wrong)


def test_wrong_r_is_refused(small_search):
    record, _ = small_search
    for dim in (record['dim'] - 1, record['dim'] + 1):
        assert 'r %d, expected' % dim in problems_of(small_search, changed(record, dim=dim))


def test_wrong_tilt_is_refused(small_search):
    record, _ = small_search
    word = record['polar'][0]
    assert (word >> 16) & fm.MARKS_ALL == 0
    wrong = copy.deepcopy(record)
    wrong['polar'][0] = (word & ~0xFFFF) | ((word & 0xFFFF) + 3000) % fm.TILT_UNITS
    assert 'tilt' in problems_of(small_search, wrong)


def test_fields_beyond_the_count_are_refused(large_search):
    record, _ = large_search
    wrong = copy.deepcopy(record)
    wrong['polar'][5] = 1
    assert 'beyond M' in problems_of(large_search, wrong)
    wrong = copy.deepcopy(record)
    wrong['depth'][5] = 1
    assert 'beyond M' in problems_of(large_search, wrong)


def test_context_pickles(small_search):
    import pickle
    _, ctx = small_search
    again = pickle.loads(pickle.dumps(ctx))
    assert again.variants[0][0].dim == ctx.variants[0][0].dim


if __name__ == '__main__':
    sys.exit(pytest.main(['-q', '-s', '-p', 'no:cacheprovider', os.path.abspath(__file__)]))
