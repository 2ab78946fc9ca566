#!/usr/bin/env python3
import copy
import dataclasses
import itertools
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402
from gen_emitters import expect_float64  # noqa: E402
from gen_long import pace  # noqa: E402

RESULT, PROFILE = fm.CMPL_RESULT, fm.CMPL_PROFILE

# Idle clocks between dwells, longer than either stage of every profile used here.
SPACING = {'small': 20000, 'large': 40000}
SNAPSHOTS = 256
AMPLITUDE = 2500.0
SEEDS = {'small': 7000, 'large': 7400}
EDGE_NAMES = dict(low='lowest row', high='highest row', first='first column',
                  last='last column')

# A reported source counts as the emitter's own when it lies within three fine steps of it
# in azimuth, because noise splits one valley into fine valleys up to two fine steps apart
# in azimuth and the lattice adds one. Near the array plane the valley is long in elevation,
# so in elevation the bound is the merge separation, within which the merge takes valleys
# for one emitter.
TRUTH_AZ_STEPS = 3

AZIMUTHS = [11.3 + 45.0 * k for k in range(8)]


# PROFILES
def target(build):
    return ft.config(build).grids[0]


def narrow(build):
    """The target coarse grid with a fine window of seven points at 0.2 degree, which ends
    0.6 degree from the coarse valley. An emitter 0.9 degree from a coarse point then lies
    beyond the window, on the side the offset gives."""
    return dataclasses.replace(target(build), fine_size=7, fine_step=20)


def low_range(build):
    """The narrow window over elevations 0 to 30 degrees, so that a re-centre window near
    either end of the range is shifted."""
    return dataclasses.replace(narrow(build), el_count=16)


def sized(grid, along, across):
    return dataclasses.replace(grid, recentre_along=along, recentre_across=across)


def setup(test, cfg):
    test.script.add('jitter', 20)
    test.script.add('bp', 20, 20, 20)
    test.program(cfg)
    test.ring(4)
    test.reader(True)


def new_test(work, grids):
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids = list(grids) + [target(build)] * (4 - len(grids))
    test = ft.TopTest(work, build)
    setup(test, cfg)
    return build, cfg, test


# STIMULUS
@dataclasses.dataclass
class Case:
    label: str
    emitters: list
    profile: int = 0
    sources: int = 1
    edge: str = None  # edge of the triggering fine window that the case aims at
    snr_db: float = 30.0
    track: int = 0
    scene: str = 'normal'  # normal or zero
    same: bool = False  # the stimulus of the case before


def point(emitter):
    return int(round(emitter.az * 100)) % fm.FULL_CIRCLE, int(round(emitter.el * 100))


def samples(build, cfg, case, seed):
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, 3072, cfg.alpha, case.emitters, SNAPSHOTS, case.snr_db, AMPLITUDE,
                      rng)
    re, im, over = fm.quantize_samples(x)
    if case.scene == 'zero':
        re[:] = 0
        im[:] = 0
    return re, im, over


def stimulus(build, cfg, cases, seed):
    """Dwells one after the other, case i from seed + i, or from the stimulus of the case
    before where it says so."""
    stream = gc.Stream(build)
    for index, case in enumerate(cases):
        if not case.same:
            re, im, over = samples(build, cfg, case, seed + index)
        stream.dwell(re, im, over, dict(profile=case.profile, sources=case.sources, sweeps=6,
                                        track=case.track),
                     delay=None if index == 0 else SPACING[build.name])
    return stream


# TRIGGERS
@dataclasses.dataclass
class Trigger:
    window: int
    edge: str  # low, high, first or last, as the model names them
    corner: bool
    az: int  # lowest point E of the inner edges
    el: int
    columns: list
    rows: list
    unshifted: int  # lowest row before the shift into the elevation range


def value_function(build, stage, desc):
    return lambda az, el: fm.pcode(fm.spectrum(build, stage.sub, desc.rho, az, el, 'ref'))


def unshifted_row(build, grid, az, el, edge):
    along, across = fm.recentre_sizes(build, grid)
    if edge == 'low':
        return el - (along - 2) * grid.fine_step
    if edge == 'high':
        return el - grid.fine_step
    return el - (across - 1) // 2 * grid.fine_step


def window_triggers(build, grid, value_fn, centres):
    """Fine windows that trigger their re-centre window, with the re-centre window each one
    gives."""
    along, across = fm.recentre_sizes(build, grid)
    if along == 0:
        return []
    found = []
    for index, centre in enumerate(centres):
        wa, we, wv = fm.window(grid, value_fn, centre, grid.fine_size, grid.fine_step)
        point = fm.recentre_trigger(grid, wa, we, wv)
        if point is None:
            continue
        az, el, edge = point
        corner = edge in ('low', 'high') and az in (int(wa[0, 0]), int(wa[-1, 0]))
        columns, rows = fm.recentre_lattice(grid, point, along, across)
        found.append(Trigger(index, edge, corner, az, el, [int(c) for c in columns],
                             [int(r) for r in rows], unshifted_row(build, grid, az, el, edge)))
    return found


def triggers(build, cfg, details, record):
    """Triggers of a result, from the model's own codes."""
    dwell, stage, search = details[record.seq]
    grid = fm.config_of(cfg, dwell).grids[dwell.desc.profile]
    return window_triggers(build, grid, value_function(build, stage, dwell.desc),
                           search.centres)


def quick_search(build, cfg, case, seed):
    """The model's search of a case on its own, without code ranges."""
    re, im, over = samples(build, cfg, case, seed)
    desc = fm.Descriptor(0, 0, SNAPSHOTS, profile=case.profile, sources=case.sources)
    trace = fm.run_ingest(fm.beats_from_samples(re, im, over))
    dwell = fm.run_dwells(build, trace, [desc], cfg)[0]
    stage = fm.stage_a(build, dwell, cfg)
    value_fn = value_function(build, stage, desc)
    grid = cfg.grids[case.profile]
    return value_fn, fm.run_search(build, grid, value_fn, cfg.thresh.merge_sep)


def choose(build, cfg, label, profile, candidates, aim, seed):
    """The first candidate emitter whose own fine window triggers a re-centre window that
    meets the aim and holds the emitter, and whose lowest merged valley is the emitter's."""
    grid = cfg.grids[profile]
    for emitter in candidates:
        case = Case(label, [emitter], profile=profile)
        value_fn, search = quick_search(build, cfg, case, seed)
        own = own_trigger(window_triggers(build, grid, value_fn, search.centres), emitter, grid)
        if own is not None and aim(own) and search.fine and \
                near_point(search.fine[0], emitter, grid):
            print('%s: emitter at (%.2f, %.2f)' % (label, emitter.az, emitter.el))
            return case
    raise SystemExit('%s: no candidate emitter meets the aim' % label)


def window_valleys(build, grid, value_fn, search):
    """Valleys of each fine window and of each re-centre window it triggers, as sets of
    points."""
    fine, recentred = [], []
    along, across = fm.recentre_sizes(build, grid)
    for centre in search.centres:
        wa, we, wv = fm.window(grid, value_fn, centre, grid.fine_size, grid.fine_step)
        fine.append(fm.scan_window(grid, wa, we, wv, None, None, {}, None))
        point = fm.recentre_trigger(grid, wa, we, wv)
        if point is not None:
            ra, rl, rv = fm.recentre_window(grid, value_fn, point, along, across)
            recentred.append(fm.scan_window(grid, ra, rl, rv, None, None, {}, None))
    return fine, recentred


def describe(trigger):
    return 'window %d, E (%d, %d) on its %s%s, re-centre columns %d to %d, rows %d to %d' % (
        trigger.window, trigger.az, trigger.el, EDGE_NAMES[trigger.edge],
        ' (corner)' if trigger.corner else '', trigger.columns[0], trigger.columns[-1],
        trigger.rows[0], trigger.rows[-1])


def own_trigger(found, emitter, grid):
    """The trigger whose re-centre window holds the emitter's lattice point."""
    az, el = point(emitter)
    for trigger in found:
        span_az = [fm.angle_distance(az, c) for c in trigger.columns]
        if min(span_az) <= grid.fine_step // 2 and \
                trigger.rows[0] <= el <= trigger.rows[-1] + grid.fine_step // 2:
            return trigger
    return None


# CHECKS
def require(condition, text):
    if not condition:
        raise SystemExit(text)


def near_point(valley, emitter, grid):
    tol_az, tol_el = truth_bounds(grid)
    az, el = point(emitter)
    return fm.angle_distance(az, valley.az) <= tol_az and abs(el - valley.el) <= tol_el


def near(record, emitter, grid):
    """Whether a source of the record lies within the truth bounds of the emitter."""
    tol_az, tol_el = truth_bounds(grid)
    az, el = point(emitter)
    return any(fm.angle_distance(az, a) <= tol_az and abs(el - e) <= tol_el
               for a, e in zip(record.az[:record.sources], record.el[:record.sources]))


def truth_bounds(grid):
    return TRUTH_AZ_STEPS * grid.fine_step, fm.Thresh().merge_sep * grid.fine_step


def add_truth(test, record, emitters, grid):
    tol_az, tol_el = truth_bounds(grid)
    test.positions[id(record)] = (tol_az, tol_el, [point(e) for e in emitters])


def recentre_term(build, grid):
    """T_R of the specification's latency, zero with the pass off."""
    along, across = fm.recentre_sizes(build, grid)
    if along == 0:
        return 0
    pipeline = 56 + 4 * (build.spec_ii - 1) + fm.clog2(build.n) + fm.clog2(build.k)
    return pipeline + build.m_max + 12 + build.spec_ii * build.m_max * along * across


def latency(build, grid, sweeps=6, track=False):
    """The model's latency, held to the latency of the pass off plus the re-centre term."""
    total = fm.latency(build, grid, sweeps, track)
    off = fm.latency(build, sized(grid, 0, 0), sweeps, track)
    require(total == off + recentre_term(build, grid),
            'the model gives latency %d, the pass off %d and T_R %d'
            % (total, off, recentre_term(build, grid)))
    return total


def latency_reads(test, cfg, records):
    """LATENCY after each result, at the specification's figure for its profile."""
    for record in records:
        if record.kind == RESULT:
            dwell = test.details[record.seq][0]
            desc = dwell.desc
            grid = fm.config_of(cfg, dwell).grids[desc.profile]
            test.script.add('wait_strobes', record.seq + 1)
            test.script.rd(REG['LATENCY'], latency(test.build, grid, desc.sweeps,
                                                    bool(desc.track)))


def model(test, cfg, stream):
    pace(stream.beats, stream.descriptors)
    records, details, _ = test.run_case(stream.beats, stream.descriptors, cfg)
    test.details = details
    return records, details


def close(test, cfg, records):
    latency_reads(test, cfg, records)
    test.wait_all()
    test.final_checks()
    test.save()


def show(records):
    for record in records:
        print('seq %d: kind %d flags 0x%04x M %d r %d sources %s'
              % (record.seq, record.kind, record.flags, record.sources, record.dim,
                 list(zip(record.az[:record.sources], record.el[:record.sources]))))


def report_triggers(build, cfg, details, records, cases):
    found = {}
    for record, case in zip(records, cases):
        if record.kind != RESULT:
            continue
        found[record.seq] = triggers(build, cfg, details, record)
        print('seq %d (%s): %s' % (record.seq, case.label, '; '.join(
            describe(t) for t in found[record.seq]) or 'no trigger'))
    return found


# TESTS
def elevations(work):
    """One emitter at 1, 3 and 5 degrees elevation at eight azimuths on the target profile
    with the pass at its reset size, each source within one fine step of the float64 model
    and near the emitter."""
    build, cfg, test = new_test(work, [target(ft.build_of(work))])
    grid = cfg.grids[0]
    cases = [Case('el %g az %g' % (el, az), [fm.Emitter(az=az, el=el, gamma=45.0, eta=15.0)],
                  snr_db=25.0)
             for el in (1.0, 3.0, 5.0) for az in AZIMUTHS]
    stream = stimulus(build, cfg, cases, SEEDS[build.name])
    records, details = model(test, cfg, stream)
    report_triggers(build, cfg, details, records, cases)
    expect_float64(test, records, details, cfg)
    misses = []
    for record, case in zip(records, cases):
        add_truth(test, record, case.emitters, grid)
        if not near(record, case.emitters[0], grid):
            misses.append('seq %d (%s)' % (record.seq, case.label))
    show(records)
    if misses:
        # The truth lines stay, so the simulation fails on these as well.
        print('the float64 model reports no source near the emitter: %s' % ', '.join(misses))
    close(test, cfg, records)


def offsets(centre, directions, distances=(0.9, 0.8, 1.0, 0.7, 1.1)):
    """Emitters at distances (degrees) from coarse points near a centre, along each
    direction (azimuth, elevation sign)."""
    az0, el0 = centre
    return [fm.Emitter(az=(az0 + shift + d_az * distance) % 360.0, el=el0 + d_el * distance,
                       gamma=45.0, eta=15.0)
            for shift in (0.0, 40.0, 120.0, 220.0) for distance in distances
            for d_az, d_el in directions]


# edge aimed at, corner, direction of the emitter from its coarse point
EDGE_AIMS = [('low', False, (0, -1)), ('high', False, (0, 1)), ('first', False, (-1, 0)),
             ('last', False, (1, 0)), (None, True, (1, 1)), (None, True, (-1, -1))]


def edge_cases(build, cfg, seed, profile=1):
    cases = []
    for index, (edge, corner, direction) in enumerate(EDGE_AIMS):
        label = 'corner' if corner else EDGE_NAMES[edge]

        def aim(trigger, edge=edge, corner=corner):
            return trigger.corner if corner else trigger.edge == edge and not trigger.corner
        case = choose(build, cfg, label, profile, offsets((100.0, 20.0), [direction]), aim,
                      seed + index)
        case.edge = edge
        cases.append(case)
    return cases


def edges(work):
    """Emitters near a coarse point, beyond the seven-point fine window on each edge and
    on two corners, each found by the re-centre window of the window that misses it."""
    build = ft.build_of(work)
    build, cfg, test = new_test(work, [target(build), narrow(build)])
    seed = SEEDS[build.name] + 100
    cases = edge_cases(build, cfg, seed)
    stream = stimulus(build, cfg, cases, seed)
    records, details = model(test, cfg, stream)
    found = report_triggers(build, cfg, details, records, cases)
    for record, case in zip(records, cases):
        grid = cfg.grids[case.profile]
        own = own_trigger(found[record.seq], case.emitters[0], grid)
        require(own is not None and (case.edge is None or own.edge == case.edge),
                'seq %d: the emitter is in no re-centre window of its aim' % record.seq)
        require(near(record, case.emitters[0], grid), 'seq %d: the model misses the emitter'
                % record.seq)
        add_truth(test, record, case.emitters, grid)
    show(records)
    close(test, cfg, records)


def crosses_seam(trigger):
    return any(b < a for a, b in zip(trigger.columns, trigger.columns[1:]))


def shifted_to(row):
    return lambda trigger: trigger.rows[0] != trigger.unshifted and row in trigger.rows


def seam(work):
    """Re-centre windows across the 0/360 seam, one placed beyond a row and one beyond a
    column, and re-centre windows shifted at both ends of the elevation range, at the
    bottom from the valley of a low emitter in the target profile."""
    build = ft.build_of(work)
    build, cfg, test = new_test(work, [target(build), narrow(build), low_range(build)])
    grid = cfg.grids[2]
    seed = SEEDS[build.name] + 200
    rows = offsets((0.0, 20.0), [(0, -1), (0, 1)])
    columns = offsets((358.0, 20.0), [(1, 0)]) + offsets((2.0, 20.0), [(-1, 0)])
    top = offsets((200.0, 28.0), [(0, 1)], (0.8, 0.9, 0.7, 0.95))
    bottom = [fm.Emitter(az=az, el=el, gamma=45.0, eta=15.0) for el in (1.0, 2.0, 3.0)
              for az in AZIMUTHS]
    aims = [('across the seam beyond a row', 1, rows,
             lambda t: crosses_seam(t) and t.edge in ('low', 'high')),
            ('across the seam beyond a column', 1, columns,
             lambda t: crosses_seam(t) and t.edge in ('first', 'last')),
            ('shifted at the top of the range', 2, top, shifted_to(grid.el_max)),
            ('shifted at the bottom of the range', 0, bottom, shifted_to(grid.el_min))]
    cases = [choose(build, cfg, label, profile, candidates, aim, seed + index)
             for index, (label, profile, candidates, aim) in enumerate(aims)]
    stream = stimulus(build, cfg, cases, seed)
    records, details = model(test, cfg, stream)
    found = report_triggers(build, cfg, details, records, cases)
    for record, case, (_, _, _, aim) in zip(records, cases, aims):
        grid = cfg.grids[case.profile]
        own = own_trigger(found[record.seq], case.emitters[0], grid)
        require(own is not None and aim(own), 'seq %d: %s, not seen in the run'
                % (record.seq, case.label))
        require(near(record, case.emitters[0], grid), 'seq %d: the model misses the emitter'
                % record.seq)
        add_truth(test, record, case.emitters, grid)
    show(records)
    close(test, cfg, records)


# Low emitters tried for a valley in two windows, first a direction found for the large
# build, whose two valleys there are different points
TWO_WINDOW_CANDIDATES = [(311.0, 8.0)] + [(az, el) for el in (1.0, 2.0, 3.0, 4.0, 5.0)
                                           for az in AZIMUTHS + [5.0 + 34.0 * k
                                                                 for k in range(10)]]


def two_window_case(build, cfg, seed, shared):
    """A low emitter with a valley in a fine window and one in a re-centre window, at the
    same point where shared is set and at different points otherwise."""
    grid = cfg.grids[0]
    # A deep valley gives one lattice minimum in both windows, so the case of two points
    # may need the flatter valley of a weaker emitter.
    for snr_db, (az, el) in itertools.product((30.0, 25.0), TWO_WINDOW_CANDIDATES):
        emitter = fm.Emitter(az=az, el=el, gamma=45.0, eta=15.0)
        case = Case('two windows, %s point' % ('one' if shared else 'another'), [emitter],
                    sources=0, snr_db=snr_db)
        value_fn, search = quick_search(build, cfg, case, seed)
        fine, recentred = window_valleys(build, grid, value_fn, search)
        direct = {p for points in fine for p in points
                  if near_point(fm.Valley(*p, 0), emitter, grid)}
        again = {p for points in recentred for p in points
                 if near_point(fm.Valley(*p, 0), emitter, grid)}
        if direct and again and (direct == again) == shared:
            print('%s: emitter at (%.2f, %.2f), %.0f dB, fine valleys %s, re-centre valleys %s'
                  % (case.label, az, el, snr_db, sorted(direct), sorted(again)))
            return case
    raise SystemExit('no emitter gives valleys in both kinds of window')


def two_windows(work):
    """Low emitters whose valley lies in a fine window and in a re-centre window, once at
    one point (a duplicate in the pool) and once at two points within the separation, each
    reported once with the automatic count."""
    build = ft.build_of(work)
    build, cfg, test = new_test(work, [target(build)])
    grid = cfg.grids[0]
    seed = SEEDS[build.name] + 300
    cases = [two_window_case(build, cfg, seed + index, shared)
             for index, shared in enumerate((False, True))]
    stream = stimulus(build, cfg, cases, seed)
    records, details = model(test, cfg, stream)
    report_triggers(build, cfg, details, records, cases)
    for record, case in zip(records, cases):
        require(record.sources == 1 and near(record, case.emitters[0], grid),
                'seq %d: the emitter is not reported exactly once: M %d'
                % (record.seq, record.sources))
        add_truth(test, record, case.emitters, grid)
    show(records)
    close(test, cfg, records)


def zenith(work):
    """A search on an emitter at the zenith, then a track dwell on its seed there, whose
    window triggers nothing and reports the source at its centre column, and an all-zero
    dwell. The grid starts at azimuth 123 degrees, so the centre column is not azimuth 0."""
    build = ft.build_of(work)
    if build.name == 'large':
        full = dataclasses.replace(target(build), az_start=12300)
    else:
        full = fm.Grid(az_start=12300, az_step=300, az_count=120, el_start=0, el_step=600,
                       el_count=16, fine_step=30, fine_size=21)
    build, cfg, test = new_test(work, [full])
    emitter = fm.Emitter(az=200.0, el=90.0, gamma=45.0, eta=15.0)
    cases = [Case('search at the zenith', [emitter]),
             Case('track at the zenith', [emitter], track=1),
             Case('all zero', [emitter], scene='zero', sources=0)]
    stream = stimulus(build, cfg, cases, SEEDS[build.name] + 400)
    records, details = model(test, cfg, stream)
    found = report_triggers(build, cfg, details, records, cases)
    search, track, zero = records
    require(search.sources == 1 and (search.az[0], search.el[0]) == (full.az_start, fm.ZENITH),
            'the search misses the zenith')
    require(track.seeds == [(full.az_start, fm.ZENITH)], 'the track is not seeded at the zenith')
    require(not found[track.seq], 'the zenith window triggers')
    require(track.sources == 1 and (track.az[0], track.el[0]) == (full.az_start, fm.ZENITH),
            'the track source is not at its centre column')
    require(zero.flags & (1 << fm.FLAG_ZERO) and zero.sources == 0,
            'the all-zero dwell has sources')
    show(records)
    close(test, cfg, records)


def size_cases(limited, wide):
    """(label, grid, RECENTRE_ALONG, RECENTRE_ACROSS, valid). The elevation span of the
    limited grid holds 31 points at its fine step, that of the wide grid more than 63."""
    return [('off, across 0', limited, 0, 0, True),
            ('off, across even', limited, 0, 20, True),
            ('off, across past the range', limited, 0, 33, True),
            ('off, across 127', limited, 0, 127, True),
            ('3 x 3', limited, 3, 3, True),
            ('63 x 63', wide, 63, 63, True),
            ('along fills the range', limited, 31, 3, True),
            ('across fills the range', limited, 3, 31, True),
            ('along even', limited, 20, 11, False),
            ('across even', limited, 21, 10, False),
            ('along 1', limited, 1, 11, False),
            ('across 1', limited, 21, 1, False),
            ('across 0', limited, 21, 0, False),
            ('along 65', wide, 65, 11, False),
            ('across 65', wide, 21, 65, False),
            ('along 127', wide, 127, 3, False),
            ('along past the range', limited, 33, 3, False),
            ('across past the range', limited, 3, 33, False)]


def sizes(work):
    """Re-centre sizes at and past each bound refused or taken at the push, then commits
    between push and start that make a queued profile invalid, each giving a profile record
    on the start beat, with a valid dwell on the next beat."""
    build = ft.build_of(work)
    limited = sized(dataclasses.replace(target(build), el_count=16, fine_step=100, fine_size=21),
                    3, 3)
    wide = sized(target(build), 3, 3)
    build, cfg, test = new_test(work, [target(build), limited, wide])
    test.profile_checks = True
    s = test.script

    # PUSH CHECK
    queued = fm.Descriptor(dwell_id=0x700, start_time=1 << 40, snapshots=64, sources=1,
                           sweeps=6)
    refusals = 0
    for label, grid, along, across, valid in size_cases(limited, wide):
        grid = sized(grid, along, across)
        profile = 1 if grid.fine_step == limited.fine_step else 2
        require(fm.profile_valid(grid, build) == valid, 'the model decides %s otherwise' % label)
        print('%s: %d x %d %s' % (label, along, across, 'taken' if valid else 'refused'))
        s.note('recentre %s' % label)
        test.write_recentre(profile, grid)
        s.wr(REG['CFG_COMMIT'], 1)
        queued = dataclasses.replace(queued, dwell_id=queued.dwell_id + 1, profile=profile)
        if valid:
            test.push(queued)
        else:
            test.push(queued, resp=ft.PUSH_RANGE)
            refusals += 1
    s.rd(REG['CNT_PUSH_REFUSED'], refusals)
    bits = 1 << ft.ERROR_BITS['PUSH_RANGE']
    s.rd(REG['ERROR'], bits, bits)
    s.rd(REG['CNT_PROFILE'], 0)

    # The taken pushes start far ahead, so a reset clears them.
    test.reset(3)
    setup(test, cfg)

    # CHECK AT START
    breaks = [('along past the range', sized(limited, 33, 3)),
              ('across even', sized(limited, 3, 10))]
    emitters = [fm.Emitter(az=140.0, el=20.0, gamma=40.0, eta=20.0)]
    beats = []
    descriptors = []
    sets = []
    for index, (label, grid) in enumerate(breaks):
        broken = copy.deepcopy(cfg)
        broken.grids[1] = grid
        split = len(beats)
        part = stimulus(build, cfg, [Case(label, emitters)] * 2, SEEDS[build.name] + 500 + index)
        part.beats[0].delay = 1 if index == 0 else SPACING[build.name]
        part.beats[SNAPSHOTS].delay = fm.BEAT_SPACING
        beats += part.beats
        stamp = fm.run_ingest(beats).accepted[split].stamp
        pair = [fm.Descriptor(dwell_id=0x720 + 2 * index, start_time=stamp,
                              snapshots=SNAPSHOTS, sources=1, sweeps=6, profile=1,
                              push_at=split),
                fm.Descriptor(dwell_id=0x721 + 2 * index, start_time=stamp + 1,
                              snapshots=SNAPSHOTS, sources=1, sweeps=6, profile=0,
                              push_at=split)]
        s.note('profile broken after the push: %s' % label)
        if index:
            test.program(cfg)
        for desc in pair:
            test.push(desc)
        test.program(broken)
        test.stream(beats[split:], wait=index + 1 < len(breaks))
        descriptors += pair
        sets += [broken, broken]
    records, details, trace = fm.run_case(build, beats, descriptors, sets)
    test.details = details
    kinds = [r.kind for r in records]
    require(kinds == [PROFILE, RESULT] * len(breaks), 'records of kinds %s' % kinds)
    test.expect(records, details, cfg=sets)
    test.drops += len(trace.drops)
    show(records)
    latency_reads(test, sets, records)
    test.wait_all()
    test.final_checks()
    test.save()


def off(work):
    """The pass off (RECENTRE_ALONG = 0 with a nonzero ACROSS) beside the same stimulus
    with the pass at its reset size, on the target profile and on the narrow window. The
    pass must change at least one result, and the latency without it is that of the
    release before the pass."""
    build = ft.build_of(work)
    on = target(build)
    build, cfg, test = new_test(work, [on, sized(on, 0, 11), narrow(build),
                                       sized(narrow(build), 0, 5)])
    seed = SEEDS[build.name] + 600
    cases = []
    for az, el in ((11.3, 3.0), (101.3, 5.0), (146.3, 3.0)):
        cases.append(Case('pass on', [fm.Emitter(az=az, el=el, gamma=45.0, eta=15.0)]))
        cases.append(Case('pass off', cases[-1].emitters, profile=1, same=True))
    for edge, direction in (('low', (0, -1)), ('last', (1, 0))):
        cases.append(choose(build, cfg, 'pass on, %s' % EDGE_NAMES[edge], 2,
                            offsets((100.0, 20.0), [direction]),
                            lambda t, edge=edge: t.edge == edge, seed + len(cases)))
        cases.append(Case('pass off', cases[-1].emitters, profile=3, same=True))
    stream = stimulus(build, cfg, cases, seed)
    records, details = model(test, cfg, stream)
    report_triggers(build, cfg, details, records, cases)
    differ = 0
    for index in range(0, len(records), 2):
        with_pass, without = records[index], records[index + 1]
        if (with_pass.sources, with_pass.az, with_pass.el) != \
                (without.sources, without.az, without.el):
            differ += 1
        grid = cfg.grids[cases[index + 1].profile]
        require(latency(build, grid) == fm.latency(build, sized(grid, 0, 0), 6),
                'the latency without the pass depends on RECENTRE_ACROSS')
        print('pair %d: latency %d with the pass, %d without' % (
            index // 2, latency(build, cfg.grids[cases[index].profile]), latency(build, grid)))
    require(differ, 'the pass changes no result')
    show(records)
    close(test, cfg, records)


# Starts of the moving emitter and its moves between dwells, in window reaches
TRACK_STARTS = [(60.0, 5.0), (60.0, 10.0), (60.0, 20.0)]
TRACK_MOVES = [(1.2, 0.0), (-1.2, 0.0), (1.5, 0.0), (0.0, -1.2), (0.0, 1.2), (1.2, -0.6)]
TRACK_STEPS = 2


def track_cases(build, cfg, seed):
    """A search on two emitters, then track dwells while one of them moves beyond its fine
    window at every step: the first start and move for which the model's own search
    follows it with a re-centre window each time."""
    grid = cfg.grids[0]
    reach = (grid.fine_size - 1) // 2 * grid.fine_step / 100.0
    still = fm.Emitter(az=250.0, el=30.0, gamma=60.0, eta=0.0)
    for (az, el), (d_az, d_el) in [(s, m) for s in TRACK_STARTS for m in TRACK_MOVES]:
        cases = []
        for step in range(TRACK_STEPS + 1):
            moving = fm.Emitter(az=az + d_az * reach * step, el=el + d_el * reach * step,
                                gamma=40.0, eta=20.0)
            cases.append(Case('track %d' % step if step else 'search', [moving, still],
                              sources=2, track=int(step > 0)))
        if quick_track(build, cfg, cases, seed):
            print('moving emitter from (%.1f, %.1f) by (%.2f, %.2f) degrees a dwell'
                  % (az, el, d_az * reach, d_el * reach))
            return cases
    raise SystemExit('no move of the emitter is followed by the re-centre windows')


def quick_track(build, cfg, cases, seed):
    grid = cfg.grids[0]
    seeds = None
    for index, case in enumerate(cases):
        value_fn, _ = quick_search(build, cfg, case, seed + index)
        search = fm.run_search(build, grid, value_fn, cfg.thresh.merge_sep, seeds=seeds)
        if not all(any(near_point(v, e, grid) for v in search.fine[:2]) for e in case.emitters):
            return False
        found = window_triggers(build, grid, value_fn, search.centres)
        if case.track and own_trigger(found, case.emitters[0], grid) is None:
            return False
        seeds = [(v.az, v.el) for v in search.fine[:2]]
    return True


def track(work):
    """Track dwells that follow an emitter beyond its fine window with the re-centre
    window, each seeded from the dwell before."""
    build = ft.build_of(work)
    build, cfg, test = new_test(work, [target(build)])
    grid = cfg.grids[0]
    seed = SEEDS[build.name] + 700
    cases = track_cases(build, cfg, seed)
    stream = stimulus(build, cfg, cases, seed)
    records, details = model(test, cfg, stream)
    found = report_triggers(build, cfg, details, records, cases)
    for record, case in zip(records, cases):
        require(all(near(record, e, grid) for e in case.emitters),
                'seq %d: the model loses an emitter' % record.seq)
        if case.track:
            require(own_trigger(found[record.seq], case.emitters[0], grid) is not None,
                    'seq %d: the moving emitter is in no re-centre window' % record.seq)
            require(record.seed_seq == record.seq - 1, 'seq %d is not seeded from the one '
                    'before' % record.seq)
        add_truth(test, record, case.emitters, grid)
    show(records)
    close(test, cfg, records)


TESTS = {
    'top_recentre_elevations': elevations,
    'top_recentre_elevations_large': elevations,
    'top_recentre_edges': edges,
    'top_recentre_edges_large': edges,
    'top_recentre_seam': seam,
    'top_recentre_seam_large': seam,
    'top_recentre_two_windows': two_windows,
    'top_recentre_two_windows_large': two_windows,
    'top_recentre_zenith': zenith,
    'top_recentre_zenith_large': zenith,
    'top_recentre_sizes': sizes,
    'top_recentre_sizes_large': sizes,
    'top_recentre_off': off,
    'top_recentre_off_large': off,
    'top_recentre_track': track,
    'top_recentre_track_large': track,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
