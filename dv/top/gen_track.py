#!/usr/bin/env python3
import dataclasses
import math
import os
import sys
from typing import List

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402
from gen_dwells import SPACING, standard  # noqa: E402
from gen_long import pace  # noqa: E402
from gen_recentre import describe, triggers  # noqa: E402

RESULT, OVERRUN = fm.CMPL_RESULT, fm.CMPL_OVERRUN
CLEAR = 100  # least slack of every stage decision that a dwell does not aim at
AMPLITUDE = 2500.0
SEEDS = {'small': 3100, 'large': 3300}


# PROFILES
def grids(build):
    """Profile 0 is the search of gen_cases, 1 a second profile whose range starts at 10
    degrees, 2 the full elevation range and 3 the smallest window."""
    search = gc.config(build).grids[0]
    if build.name == 'small':
        other = dataclasses.replace(search, el_start=1000, el_count=11, fine_step=30,
                                    fine_size=15)
        full = fm.Grid(az_start=0, az_step=300, az_count=120, el_start=0, el_step=600,
                       el_count=16, fine_step=30, fine_size=21)
    else:
        other = dataclasses.replace(search, el_start=1000, el_count=41, fine_step=20,
                                    fine_size=21)
        full = search
    smallest = dataclasses.replace(search, fine_size=3)
    return [search, other, full, smallest]


def reach(grid):
    return (grid.fine_size - 1) // 2 * grid.fine_step


def truth_tolerance(grid, elevations):
    """Tolerance of a reported source against the true emitter. Between dwells an emitter
    moves by up to a third of the reach, so a source left at the seed misses the emitter
    by up to that much. Half of it, plus one fine step for the lattice and the model's own
    bound, still catches such a source after a move of a third of the reach. In azimuth
    the tolerance grows as 1/cos(el) with the emitter's elevation, because the array sees
    azimuth foreshortened, and it never exceeds half a circle."""
    tol_el = reach(grid) // 6 + grid.fine_step
    top = max(elevations)
    across = math.cos(math.radians(top / 100.0))
    tol_az = fm.FULL_CIRCLE // 2 if across < 1e-3 else \
        min(fm.FULL_CIRCLE // 2, int(math.ceil(tol_el / across)))
    return tol_az, tol_el


# DWELLS
@dataclasses.dataclass
class Dwell:
    emitters: List[fm.Emitter]
    track: int = 0
    profile: int = 0
    sources: int = 0
    sweeps: int = 6
    snapshots: int = 256
    place: str = 'idle'  # first, idle, back, stage_a or stage_b
    offset: int = 0  # clocks after the bound of the stage named by place
    kind: int = RESULT
    scene: str = 'normal'  # normal, dead or noise
    snr_db: float = 25.0
    truth: bool = False  # emit the true positions for the checker


@dataclasses.dataclass
class Taken:
    handoff: int
    timing: fm.StageTiming

    @property
    def start(self):
        return self.handoff + self.timing.stage_a


def plan(build, cfg, dwells):
    """Last-beat clock of every dwell, with the outcome of each placement checked against
    the stage rules of the specification, track dwells at their own stage B duration."""
    front = fm.latency_terms(build, None, 2)['front']
    early = fm.stage_a_early(build)
    ends = []
    stage_a = stage_b = None
    for index, dwell in enumerate(dwells):
        timing = fm.stage_timing(build, cfg.grids[dwell.profile], dwell.sweeps,
                                 track=bool(dwell.track))
        span = 4 * (dwell.snapshots - 1)
        if dwell.place == 'first':
            end = 1 + span
        elif dwell.place == 'idle':
            end = ends[-1] + SPACING[build.name] + span
        elif dwell.place == 'back':
            end = ends[-1] + 4 + span
        elif dwell.place == 'stage_a':
            end = stage_a.start - early + dwell.offset - front
        else:
            end = (stage_b.start + stage_b.timing.stage_b + fm.STAGE_B_GAP + dwell.offset
                   - timing.stage_a - front)
        if ends and end - span - ends[-1] < 4:
            raise SystemExit('dwell %d starts %d clocks after the one before'
                             % (index, end - span - ends[-1]))
        ends.append(end)

        handoff = end + front
        slack_a = None if stage_a is None else handoff - (stage_a.start - early)
        slack_b = None if stage_b is None else \
            handoff + timing.stage_a - (stage_b.start + stage_b.timing.stage_b + fm.STAGE_B_GAP)
        refused = 'a' if slack_a is not None and slack_a < 0 else \
            'b' if slack_b is not None and slack_b < 0 else None
        if (OVERRUN if refused else RESULT) != dwell.kind:
            raise SystemExit('dwell %d: planned kind %d, the stage rules give %s'
                             % (index, dwell.kind, refused))
        for name, slack in (('stage_a', slack_a), ('stage_b', slack_b)):
            aimed = name == dwell.place
            if slack is None or (name == 'stage_b' and refused == 'a'):
                continue
            if aimed and slack != dwell.offset:
                raise SystemExit('dwell %d: slack %d, aimed at %d' % (index, slack, dwell.offset))
            if not aimed and abs(slack) < CLEAR:
                raise SystemExit('dwell %d: %s decision within %d clocks' % (index, name, CLEAR))
        here = Taken(handoff, timing)
        if refused != 'a':
            stage_a = here
        if refused is None:
            stage_b = here
    return ends


def dwell_beats(build, cfg, dwell, seed):
    emitters = [] if dwell.scene == 'noise' else dwell.emitters
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, 3072, cfg.alpha, emitters, dwell.snapshots, dwell.snr_db, AMPLITUDE,
                      rng)
    re, im, over = fm.quantize_samples(x)
    if dwell.scene == 'dead':
        re[:, 3] = 0
        im[:, 3] = 0
    return fm.beats_from_samples(re, im, over)


def stimulus(build, cfg, dwells, ends, seed, first_id):
    beats = []
    descriptors = []
    previous = 0
    for index, (dwell, end) in enumerate(zip(dwells, ends)):
        lines = dwell_beats(build, cfg, dwell, seed + index)
        lines[0].delay = end - 4 * (dwell.snapshots - 1) - previous
        descriptors.append(fm.Descriptor(
            dwell_id=first_id + index, start_time=len(beats), snapshots=dwell.snapshots,
            profile=dwell.profile, sources=dwell.sources, sweeps=dwell.sweeps,
            track=dwell.track))
        beats += lines
        previous = end
    return beats, descriptors


def point(emitter):
    return int(round(emitter.az * 100)) % fm.FULL_CIRCLE, int(round(emitter.el * 100))


def add_truth(test, cfg, dwells, records):
    """Truth lines of the dwells that ask for them, after holding the model's own result
    to them, so that a tolerance the model misses stops the generator."""
    for dwell, record in zip(dwells, records):
        if not dwell.truth or record.kind != RESULT:
            continue
        grid = cfg.grids[dwell.profile]
        points = [point(e) for e in dwell.emitters]
        tol_az, tol_el = truth_tolerance(grid, [p[1] for p in points])
        reported = list(zip(record.az, record.el))
        for az, el in points:
            if not any(fm.angle_distance(az, r_az) <= tol_az and abs(el - r_el) <= tol_el
                       for r_az, r_el in reported):
                raise SystemExit('seq %d: the model reports no source within (%d, %d) of the '
                                 'emitter at (%d, %d): %s'
                                 % (record.seq, tol_az, tol_el, az, el, reported))
        test.positions[id(record)] = (tol_az, tol_el, points)


def latency_reads(test, cfg, dwells, records):
    for dwell, record in zip(dwells, records):
        if record.kind == RESULT:
            test.script.add('wait_strobes', record.seq + 1)
            test.script.rd(REG['LATENCY'], fm.latency(test.build, cfg.grids[dwell.profile],
                                                      dwell.sweeps, bool(dwell.track)))


def run(test, cfg, dwells, first_id, seed, paced=False, with_details=False):
    build = test.build
    ends = plan(build, cfg, dwells)
    beats, descriptors = stimulus(build, cfg, dwells, ends, seed, first_id)
    if paced:
        pace(beats, descriptors)
    records, details, _ = test.run_case(beats, descriptors, cfg,
                                        timing=fm.dwell_timing(build, cfg))
    kinds = [r.kind for r in records]
    if kinds != [d.kind for d in dwells]:
        raise SystemExit('the model gives kinds %s' % kinds)
    for record in records:
        if 'stage timing' in record.margins:
            raise SystemExit('seq %d lies near a stage decision' % record.seq)
    add_truth(test, cfg, dwells, records)
    if not paced:
        latency_reads(test, cfg, dwells, records)
    show(records)
    return (records, details) if with_details else records


def show(records):
    for record in records:
        print('seq %d: kind %d flags 0x%04x M %d r %d seeds %s from seq %d, sources %s'
              % (record.seq, record.kind, record.flags, record.sources, record.dim,
                 record.seeds, record.seed_seq, list(zip(record.az, record.el))))


def require(condition, text):
    if not condition:
        raise SystemExit(text)


def tracked(record, seed_seq, count=None):
    """A track result seeded from seq seed_seq, with count sources where given."""
    return record.kind == RESULT and record.flags & (1 << fm.FLAG_TRACK) and \
        record.seed_seq == seed_seq and (count is None or record.sources == count)


def close(test, records):
    test.wait_all()
    test.final_checks()
    test.save()


def new_test(work):
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids = grids(build)
    test = ft.TopTest(work, build)
    standard(test, cfg)
    return build, cfg, test


def moved(emitters, d_az, d_el):
    return [dataclasses.replace(e, az=(e.az + d_az) % 360, el=e.el + d_el) for e in emitters]


# TESTS
def follow(work):
    """A search, then track dwells on two emitters that move by up to a third of the reach
    between dwells, each result held to the true positions."""
    build, cfg, test = new_test(work)
    step = reach(cfg.grids[0]) / 3.0 / 100.0  # degrees
    emitters = [fm.Emitter(az=123.4, el=14.3, gamma=40.0, eta=20.0),
                fm.Emitter(az=251.7, el=17.9, gamma=60.0, eta=0.0, power_db=2.0)]
    dwells = [Dwell(emitters, place='first', truth=True)]
    moves = [(0.9, -0.5), (-0.6, 0.9), (0.3, 0.95), (0.95, 0.2), (-0.4, -0.8)]
    for index, (az, el) in enumerate(moves):
        emitters = [moved([e], az * step * (1 if n == 0 else -1), el * step)[0]
                    for n, e in enumerate(emitters)]
        dwells.append(Dwell(emitters, track=1, truth=True))
    records = run(test, cfg, dwells, 0x3000, SEEDS[build.name])
    for record in records[1:]:
        require(tracked(record, record.seq - 1, 2), 'seq %d does not follow' % record.seq)
    close(test, records)


def spacing(work):
    """The first track dwell behind a search one clock inside the search-to-track spacing
    (an overrun at stage B), then a track dwell seeded from the search, and behind a second
    search a track dwell exactly at the spacing."""
    build, cfg, test = new_test(work)
    emitters = [fm.Emitter(az=40.2, el=21.1)]
    dwells = [Dwell(emitters, place='first'),
              Dwell(emitters, track=1, place='stage_b', offset=-1, kind=OVERRUN),
              Dwell(emitters, track=1, place='stage_a', offset=3 * CLEAR + 400),
              Dwell(emitters),
              Dwell(emitters, track=1, place='stage_b', offset=0)]
    records = run(test, cfg, dwells, 0x3100, SEEDS[build.name] + 20)
    require(records[1].flags == (1 << fm.FLAG_OVERRUN), 'the overrun carries a track flag')
    require(tracked(records[2], 0, 1), 'seq 2 is not seeded from the search')
    require(tracked(records[4], 3, 1), 'seq 4 is not seeded from the second search')
    close(test, records)


def edges(work):
    """Seeds near the low edge of the track profile's range and just short of the seam,
    whose emitter then crosses it, near the top of the range and at the zenith, then a
    track at 85 degrees that moves half its reach in azimuth (held), then one reach past
    the end of its re-centre window (lost, coasting on its seeds), then back inside its
    window."""
    build, cfg, test = new_test(work)
    full = cfg.grids[2]
    r = reach(full) / 100.0
    # A window's re-centre window reaches RECENTRE_ALONG fine steps further.
    along, _ = fm.recentre_sizes(build, full)
    lost = 2.0 * r + along * full.fine_step / 100.0
    low = [fm.Emitter(az=359.6, el=11.0, gamma=45.0, eta=15.0)]
    if build.name == 'small':
        low.append(fm.Emitter(az=95.5, el=29.6, gamma=30.0, eta=0.0))
    top = [fm.Emitter(az=171.3, el=89.8, gamma=50.0, eta=10.0)]
    high = [fm.Emitter(az=300.0, el=85.0, gamma=45.0, eta=0.0)]
    dwells = [Dwell(low, profile=0, place='first', sources=len(low)),
              Dwell(moved(low, 0.2, 0.1), track=1, profile=1, sources=len(low)),
              Dwell(moved(low, 0.6, 0.1), track=1, profile=1, sources=len(low)),
              Dwell(top, profile=2, sources=len(top)),
              Dwell(moved(top, 0.0, -0.1), track=1, profile=2, sources=len(top)),
              Dwell(high, profile=2, truth=True),
              Dwell(moved(high, 0.5 * r, 0.0), track=1, profile=2, truth=True),
              Dwell(moved(high, lost, 0.0), track=1, profile=2),
              Dwell(moved(high, 0.6 * r, 0.1), track=1, profile=2, truth=True)]
    records = run(test, cfg, dwells, 0x3200, SEEDS[build.name] + 40)
    require(tracked(records[1], 0, len(low)) and tracked(records[2], 1, len(low)),
            'the seeds near the low edge are not followed')
    require(any(az > 35000 for az in records[0].az), 'no seed short of the seam')
    require(any(az < 1000 for az in records[2].az), 'the emitter is not followed across the seam')
    require(any(el == 9000 for el in records[3].el), 'no seed at the zenith')
    require(tracked(records[4], 3, len(top)), 'the seeds near the zenith are not followed')
    require(tracked(records[6], 5, 1), 'the track at 85 degrees within its reach is lost')
    require(tracked(records[7], 6, 0), 'the emitter beyond the reach is still found')
    require(tracked(records[8], 6, 1), 'the track does not coast on its seeds')
    close(test, records)


def low_edge_zero(work):
    """A search, then track dwells on profile 0, whose range starts at 0 degrees, with the
    re-centre pass at its reset sizes. The emitters start near the low edge, and one of
    them moves down onto the edge, where its window rests on the range's first row, up by
    more than a reach and down again. At least one track window places its re-centre
    window on the first row."""
    build, cfg, test = new_test(work)
    grid = cfg.grids[0]
    require(grid.el_start == 0 and grid.recentre_along is None and
            fm.recentre_sizes(build, grid)[0] > 0, 'profile 0 is not a range from 0 degrees '
            'with the re-centre pass on')
    r = reach(grid) / 100.0
    emitters = [fm.Emitter(az=140.3, el=3.1, gamma=45.0, eta=15.0)]
    if build.name == 'large':
        emitters.append(fm.Emitter(az=262.5, el=4.6, gamma=30.0, eta=0.0, power_db=2.0))
    count = len(emitters)
    moves = [(0.2, -0.4 * r), (0.3, -0.5 * r), (-0.2, -0.3 * r), (0.1, 0.0), (-0.3, 1.2 * r),
             (0.2, -1.2 * r)]
    dwells = [Dwell(emitters, place='first', sources=count, snapshots=1024)]
    for d_az, d_el in moves:
        first = moved(emitters[:1], d_az, d_el)[0]
        first.el = max(0.0, first.el)
        emitters = [first] + emitters[1:]
        dwells.append(Dwell(emitters, track=1, sources=count, snapshots=1024))
    records, details = run(test, cfg, dwells, 0x3700, SEEDS[build.name] + 160,
                           with_details=True)
    found = {r.seq: triggers(build, cfg, details, r) for r in records}
    for record in records:
        print('seq %d: %s' % (record.seq, '; '.join(describe(t) for t in found[record.seq])
                                or 'no re-centre window'))
    for record in records[1:]:
        require(tracked(record, record.seq - 1, count),
                'seq %d is not seeded from the one before' % record.seq)
    require(any(seed[1] < reach(grid) for r in records[1:] for seed in r.seeds),
            'no track window rests on the first row of the range')
    require(any(t.edge == 'low' and t.rows[0] == grid.el_start
                for r in records[1:] for t in found[r.seq]),
            'no track window places a re-centre window on the first row of the range')
    close(test, records)


def profiles(work):
    """Seeds from a search of another profile, fewer seeds than M_MAX, a fixed count, and
    track results of both spectrum forms."""
    build, cfg, test = new_test(work)
    two = [fm.Emitter(az=210.5, el=14.2, gamma=45.0, eta=15.0),
           fm.Emitter(az=30.3, el=22.7, gamma=70.0, eta=0.0)]
    count = build.m_max if build.name == 'small' else 5
    spread = [fm.Emitter(az=20.0 + 360.0 / count * i, el=12.0 + 3.0 * i, gamma=45.0,
                         eta=40.0 + 10.0 * i) for i in range(count)]
    dwells = [Dwell(two, profile=0, place='first', truth=True),
              Dwell(moved(two, 0.2, 0.1), track=1, profile=1, truth=True),
              Dwell(moved(two, 0.3, -0.1), track=1, profile=1, sources=2, truth=True),
              Dwell(spread, profile=1, sources=count),
              Dwell(moved(spread, 0.1, 0.1), track=1, profile=0, sources=count),
              Dwell(moved(spread, 0.2, 0.1), track=1, profile=0)]
    records = run(test, cfg, dwells, 0x3300, SEEDS[build.name] + 60)
    require(tracked(records[1], 0, 2) and tracked(records[2], 1, 2), 'two seeds not followed')
    noise = [r for r in records[4:] if r.flags & (1 << fm.FLAG_NOISE_FORM)]
    signal = [r for r in records[1:3] if not r.flags & (1 << fm.FLAG_NOISE_FORM)]
    require(noise and signal, 'track results of both spectrum forms are missing')
    close(test, records)


def smallest(work):
    """Track dwells on windows of three points, with the polarization state checked."""
    build, cfg, test = new_test(work)
    # emitters on the fine lattice of both profiles, so that their valleys stay at the seeds
    emitters = [fm.Emitter(az=77.8, el=19.4, gamma=30.0, eta=0.0),
                fm.Emitter(az=197.2, el=24.0, gamma=70.0, eta=180.0)]
    dwells = [Dwell(emitters, profile=0, place='first', snapshots=2048, snr_db=35.0),
              Dwell(emitters, track=1, profile=3, snapshots=2048, snr_db=35.0),
              Dwell(emitters, track=1, profile=3, snapshots=2048, snr_db=35.0, sources=2)]
    records = run(test, cfg, dwells, 0x3400, SEEDS[build.name] + 80)
    require(tracked(records[1], 0, 2) and tracked(records[2], 1, 2),
            'the three-point windows lose a source')
    require(all(r.polar and all(p[1] == 0 for p in r.polar) for r in records[1:]),
            'a track source has no determined polarization')
    close(test, records)


def empty(work):
    """A reset behind a search empties the table. Then a track dwell with the dump bit is
    refused, and the track dwells see the table emptied by the reset and by a search
    without sources, and kept by a track without sources, a dead-channel search and
    overruns at stage A and stage B."""
    build, cfg, test = new_test(work)
    emitters = [fm.Emitter(az=300.3, el=15.5, gamma=45.0, eta=15.0)]
    run(test, cfg, [Dwell(emitters, place='first')], 0x3500, SEEDS[build.name] + 100)
    test.wait_all()
    test.save_expected('expected0.txt')

    after = ft.TopTest(work, build)
    s = after.script
    s.lines = test.script.lines
    after.clock_budget = test.clock_budget
    after.segments = test.segments  # keeps the stimulus files of the first part
    after.reset(3)
    standard(after, cfg)
    refused = fm.Descriptor(dwell_id=0x35FF, start_time=0, snapshots=64, track=1, dump=1)
    after.push(refused, resp=ft.PUSH_RANGE)
    far = moved(emitters, 120.0, 0.0)
    dwells = [Dwell(emitters, track=1, place='first'),
              Dwell(emitters),
              Dwell(far, track=1),
              Dwell(emitters, track=1),
              Dwell(emitters, scene='dead'),
              Dwell(emitters, track=1),
              Dwell(emitters, scene='noise'),
              Dwell(emitters, track=1),
              Dwell(emitters),
              Dwell(emitters, snapshots=64, place='back', kind=OVERRUN),
              Dwell(emitters, track=1, place='stage_a', offset=2000, kind=OVERRUN),
              Dwell(emitters, track=1)]
    records = run(after, cfg, dwells, 0x3510, SEEDS[build.name] + 120)
    seeds_empty = (1 << fm.FLAG_TRACK) | (1 << fm.FLAG_SEEDS_EMPTY)
    require(records[0].flags & seeds_empty == seeds_empty and records[0].seed_seq == 0,
            'the track after the reset does not find the table empty')
    require(tracked(records[2], 1, 0), 'the track on a departed emitter finds a source')
    require(tracked(records[3], 1, 1), 'the track after a track without sources')
    require(records[4].flags & (1 << fm.FLAG_DEAD) and records[4].sources == 0,
            'the dead dwell has sources')
    require(tracked(records[5], 3, 1), 'the track after the dead dwell')
    require(records[6].sources == 0 and not records[6].flags & fm.SEED_KEEP_FLAGS,
            'the noise dwell')
    require(records[7].flags & seeds_empty == seeds_empty and records[7].seed_seq == 6,
            'the track after a search without sources')
    require(tracked(records[11], 8, 1), 'the track after the overruns')
    after.wait_all()
    after.final_checks()
    s.rd(REG['CNT_PUSH_REFUSED'], 1)
    s.rd(REG['ERROR'], 1 << ft.ERROR_BITS['PUSH_RANGE'], 1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['IRQ_STATUS'], 1 << ft.IRQ_BITS['PUSH'], 1 << ft.IRQ_BITS['PUSH'])
    after.save()


def back_to_back(work):
    """Twenty track dwells of 4,096 snapshots back to back behind a search, each seeded
    from the one before, none lost, and one latency for all."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    test = ft.TopTest(work, build)
    test.program(cfg)
    test.ring(6)
    test.reader(True)
    emitters = [fm.Emitter(az=20.0, el=10.0, gamma=30.0, eta=0.0),
                fm.Emitter(az=170.0, el=25.0, gamma=45.0, eta=0.0)]
    step = reach(cfg.grids[0]) / 8.0 / 100.0
    # Where the search's stage B ends within a dwell of 4,096 snapshots, the first track
    # dwell follows it back to back, otherwise at the stage B bound.
    search_b = fm.stage_timing(build, cfg.grids[0], 6).stage_b
    first_track = Dwell(emitters, track=1, place='stage_b', offset=CLEAR, snapshots=4096)
    if search_b + fm.STAGE_B_GAP + CLEAR <= 4 * 4096:
        first_track.place = 'back'
    dwells = [Dwell(emitters, place='first', snapshots=4096), first_track]
    for _ in range(19):
        emitters = moved(emitters, step, step / 2)
        dwells.append(Dwell(emitters, track=1, place='back', snapshots=4096, truth=True))
    records = run(test, cfg, dwells, 0x3600, SEEDS[build.name] + 140, paced=True)
    for record in records[1:]:
        require(tracked(record, record.seq - 1, 2), 'seq %d is not seeded from the one before'
                % record.seq)
    test.wait_all()
    # every track result reads the same latency
    total = fm.latency(build, cfg.grids[0], 6, track=True)
    test.script.rd(REG['LATENCY'], total)
    test.final_checks()
    print('track latency %d clocks' % total)
    test.save()


TESTS = {
    'top_track_follow': follow,
    'top_track_follow_large': follow,
    'top_track_spacing': spacing,
    'top_track_spacing_large': spacing,
    'top_track_edges': edges,
    'top_track_edges_large': edges,
    'top_track_low_edge_zero': low_edge_zero,
    'top_track_low_edge_zero_large': low_edge_zero,
    'top_track_profiles': profiles,
    'top_track_profiles_large': profiles,
    'top_track_smallest': smallest,
    'top_track_smallest_large': smallest,
    'top_track_empty': empty,
    'top_track_empty_large': empty,
    'top_track_back_to_back': back_to_back,
    'top_track_back_to_back_large': back_to_back,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
