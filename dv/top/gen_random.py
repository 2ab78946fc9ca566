#!/usr/bin/env python3
import copy
import dataclasses
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402

SEEDS = {'top_random_traffic': 7101, 'top_random_traffic_large': 7202}
if os.environ.get('FG_RANDOM_SEED'):  # seed of a run outside the table
    SEEDS = dict.fromkeys(SEEDS, int(os.environ['FG_RANDOM_SEED']))
DWELLS = {'small': 60, 'large': 80}
MARGIN = 2500  # clocks between a stage handoff and the end of the busy stage
ACCESS_CLOCKS = 12  # rough length of one register access, for the pauses
HANDOFF_RETRIES = 40
MARK_SEED = 1  # seed offset of the flag placement's own generator
EXPORT_SEED = 2  # seed offset of the export bits' own generator
TRACK_SEED = 3  # seed offset of the track bits and the track dwells' own generator
RECENTRE_SEED = 4  # seed word of the re-centre sizes' own generator
COUPLE_SEED = 5  # seed offset of the coupling sets' own generator
MID_COMMIT_SHARE = 0.4  # episodes with a push inside a dwell that commit a coupling set there
WRITE_CLOCKS = 24  # most clocks of one coupling write while the stream plays
FREEZE_CLEAR = 24  # clocks from a claiming start beat to the first coupling write after it
TRACK_SHARE = 0.45  # track dwells among the dwells without a dump
READ_CLOCKS = 1500  # a record from its commit to the reader's tail write past it
DRAIN_CLOCKS = 4000  # an export from its handoff to its last write response
WIDE_DECIM = 16  # decimation above this is drawn with a short dwell
WIDE_SPAN = 16384  # most beats a dwell of wide decimation spans
# dwell number -> (snapshots, decimation), drawn otherwise at random
DIRECTED = {'small': {11: (65536, 1), 30: (64, 256), 47: (64, 200)},
            'large': {11: (65536, 1), 38: (64, 256), 61: (80, 180)}}
WIDE_RESULTS = 3  # least results of decimation above WIDE_DECIM
# A draw of wide decimation can be lost to a directed dwell, a saturated dwell or a late
# start. Where the draws leave too few results, the traffic is planned again with this
# directed dwell added, so that the seeds that have enough keep their traffic.
SPARE_WIDE = {'small': (40, (96, 120)), 'large': (50, (96, 120))}


# CONFIGURATION SETS
def random_grid(rng):
    if rng.random() < 0.1:
        # the deepest elevation range, on a narrow sector
        el_step, el_count = 100, 64
        el_start = int(rng.integers(0, 27)) * 100
        az_step, az_count = int(rng.choice([300, 500])), int(rng.integers(4, 9))
        az_start = int(rng.integers(0, 360)) * 100
    else:
        el_step = int(rng.choice([200, 300, 400, 500, 800]))
        el_count = int(rng.integers(3, 11))
        top = 9000 - (el_count - 1) * el_step
        el_start = int(rng.integers(0, max(1, top // 100) + 1)) * 100
        if rng.random() < 0.6:
            az_step = int(rng.choice([400, 600, 900, 1200, 1800, 3600]))
            az_count = 36000 // az_step
            az_start = int(rng.integers(0, az_step))
        else:
            az_step = int(rng.choice([200, 300, 500, 700]))
            az_count = int(rng.integers(4, 31))
            az_start = int(rng.integers(0, 360)) * 100
    span = (el_count - 1) * el_step
    fine_step = int(rng.choice([10, 20, 25, 40, 50, 100]))
    sizes = [size for size in range(3, 16, 2) if (size - 1) * fine_step <= span]
    fine_size = int(rng.choice(sizes))
    mid_step = mid_size = 0
    if rng.random() < 0.3:
        mid_step = fine_step * int(rng.choice([2, 3, 4]))
        sizes = [size for size in range(3, 10, 2) if (size - 1) * mid_step <= span]
        if sizes:
            mid_size = int(rng.choice(sizes))
        else:
            mid_step = 0
    return fm.Grid(az_start=az_start, az_step=az_step, az_count=az_count, el_start=el_start,
                   el_step=el_step, el_count=el_count, mid_step=mid_step, mid_size=mid_size,
                   fine_step=fine_step, fine_size=fine_size)


def recentre_sizes(grid, build):
    """Re-centre sizes of a random profile: off, the build's reset sizes or odd sizes that fit.
    They come from a generator of their own, seeded by the profile, so that the rest of the
    traffic does not move with them."""
    rng = np.random.default_rng([grid.az_start, grid.el_start, grid.el_count, grid.fine_step,
                                 grid.fine_size, RECENTRE_SEED])
    span = (grid.el_count - 1) * grid.el_step
    roll = rng.random()
    if roll < 0.15:
        return 0, int(rng.integers(0, 128))
    if roll < 0.4 and fm.profile_valid(grid, build):
        return None, None
    sizes = [size for size in range(3, 64, 2) if (size - 1) * grid.fine_step <= span]
    # A narrow window keeps the pass's clocks near those of the reset sizes.
    return int(rng.choice(sizes)), int(rng.choice(sizes[:4]))


def random_set(rng, build):
    cfg = gc.config(build)
    cfg.grids = [random_grid(rng) for _ in range(4)]
    for grid in cfg.grids:
        grid.recentre_along, grid.recentre_across = recentre_sizes(grid, build)
    turn = int(rng.integers(0, 360)) * 100
    cfg.alpha = [(a + turn) % fm.FULL_CIRCLE for a in cfg.alpha]
    cfg.thresh.auto_thresh = int(rng.integers(640, 1025))
    cfg.thresh.count_rule = int(rng.random() < 0.2)
    if hasattr(cfg.thresh, 'merge_sep'):
        cfg.thresh.merge_sep = int(rng.integers(0, 7))
    gain = rng.uniform(0.92, 1.08, build.n) * np.exp(1j * np.radians(rng.uniform(-8, 8, build.n)))
    cfg.cal = [(int(round(g.real * 65536)), int(round(g.imag * 65536))) for g in gain]
    return cfg


# COUPLING SETS
def coefficient(value):
    """A complex coefficient as two signed 18-bit parts with 16 fraction bits."""
    limit = 1 << (fm.COEF_W - 1)
    parts = [int(round(part * (1 << fm.COEF_FRAC))) for part in (value.real, value.imag)]
    return tuple(min(max(part, -limit), limit - 1) for part in parts)


def full_couple(rng, build):
    """A random full complex set: every coefficient nonzero, the diagonal near 1, and now and
    then one coefficient at an end of the 18-bit range."""
    n = build.n
    rows = []
    for m in range(n):
        row = []
        for k in range(n):
            if m == k:
                value = rng.uniform(0.8, 1.2) * np.exp(1j * np.radians(rng.uniform(-20, 20)))
            else:
                value = rng.uniform(0.005, 0.3) * np.exp(1j * rng.uniform(0, 2 * np.pi))
            row.append(coefficient(value))
        rows.append(row)
    if rng.random() < 0.3:
        m, k = (int(v) for v in rng.integers(0, n, 2))
        limit = 1 << (fm.COEF_W - 1)
        rows[m][k] = (int(rng.choice([-limit, limit - 1])), int(rng.integers(-64, 65)))
    return rows


def near_couple(rng, build):
    """The identity moved by a few units of the last place on every coefficient."""
    n = build.n
    rows = []
    for m in range(n):
        row = []
        for k in range(n):
            re, im = (int(v) for v in rng.integers(-512, 513, 2))
            if re == 0 and im == 0:
                re = 1
            row.append(((1 << fm.COEF_FRAC) + re if m == k else re, im))
        rows.append(row)
    return rows


def partial_couple(rng, build, pending, count):
    """The pending set with count coefficients drawn again, for a commit whose writes have
    little time."""
    rows = [list(row) for row in (pending or fm.couple_identity(build.n))]
    for _ in range(count):
        m, k = (int(v) for v in rng.integers(0, build.n, 2))
        value = rng.uniform(0.8, 1.2) if m == k else rng.uniform(0.005, 0.3)
        rows[m][k] = coefficient(value * np.exp(1j * rng.uniform(0, 2 * np.pi)))
    return rows


def draw_couple(rng, build, pending):
    """A coupling set for a commit: a full complex set, a near-identity set, the identity,
    or the pending set kept."""
    roll = rng.random()
    if roll < 0.4:
        return full_couple(rng, build)
    if roll < 0.75:
        return near_couple(rng, build)
    if roll < 0.85:
        return None
    return pending


def outside_variant(cfg, profile, rng, build):
    """The set with one window of a profile one step past the elevation range."""
    broken = copy.deepcopy(cfg)
    grid = broken.grids[profile]
    span = (grid.el_count - 1) * grid.el_step
    if grid.mid_size and rng.random() < 0.5:
        grid.mid_step = span // (grid.mid_size - 1) + 1
    else:
        grid.fine_step = span // (grid.fine_size - 1) + 1
    assert not fm.profile_valid(grid, build)
    return broken


# STAGE DURATIONS FROM THE SPECIFICATION'S LATENCY FORMULA
def stage_a_clocks(build, sweeps):
    return fm.latency_terms(build, None, sweeps)['stage_a']


def stage_b_clocks(build, grid):
    return fm.latency_terms(build, grid, 2)['stage_b']


# PLAN
@dataclass
class Action:
    kind: str
    args: tuple = ()
    order: int = 0


@dataclass
class CouplePlan:
    mode: str  # 'pause', 'during', 'refused' or 'none'
    coefs: list = None  # coupling set written, or refused
    wait: int = 0  # clocks before the writes: after the launch ('during') or the stream
    claim: object = None  # dwell that claimed the commit ahead, or None
    segment: int = 0  # first line of the segment that carries 'during' writes


@dataclass
class Plan:
    build: fm.Build
    rng: np.random.Generator
    beats: list = field(default_factory=list)
    actions: dict = field(default_factory=dict)  # line -> actions before its beat
    concurrent: dict = field(default_factory=dict)  # line -> accesses while it plays
    pushes: list = field(default_factory=list)  # (line, order, descriptor, set index)
    refused: list = field(default_factory=list)  # (line, order, descriptor)
    commits: list = field(default_factory=list)  # (line, order, set index)
    arms: list = field(default_factory=list)  # (line, pending)
    pulses: list = field(default_factory=list)  # (line, offset)
    sets: list = field(default_factory=list)
    intended: dict = field(default_factory=dict)  # dwell ID -> first line
    order: int = 0
    marks: np.random.Generator = None  # flags on beats that no dwell takes
    exports: np.random.Generator = None  # export bits
    tracks: np.random.Generator = None  # track bits and the stimulus of track dwells
    last_emitters: list = field(default_factory=list)  # emitters of the last dwell with any
    couples: np.random.Generator = None  # coupling sets and the commits that carry them
    couple_commits: dict = field(default_factory=dict)  # set index -> 'episode' or 'inside'
    couple_plan: dict = field(default_factory=dict)  # (line, order) -> CouplePlan of a commit

    def act(self, line, kind, *args):
        self.order += 1
        self.actions.setdefault(line, []).append(Action(kind, args, self.order))

    def events(self, upto=None):
        clocks = fm.line_clocks(self.beats)
        events = [fm.Event(clocks[line] - 1, fm.EVENT_ARM, value) for line, value in self.arms
                  if upto is None or line < upto]
        events += [fm.Event(clocks[line] + offset, fm.EVENT_PPS) for line, offset in self.pulses
                   if upto is None or line < upto]
        return sorted(events, key=lambda e: (e.clock, e.kind))

    def stamps(self, with_pulses=True):
        """Stamp of every accepted line, and the counter after the stream."""
        events = self.events() if with_pulses else \
            [e for e in self.events() if e.kind != fm.EVENT_PPS]
        trace = fm.run_ingest(self.beats, events)
        return {a.line: a.stamp for a in trace.accepted}, trace

    def set_at(self, line, order):
        """Configuration set of a dwell starting, or a push, at a line: that of the latest
        commit ahead of it, whatever the order in which the commits were planned."""
        ahead = [c for c in self.commits if (c[0], c[1]) < (line, order)]
        return max(ahead)[2] if ahead else 0

    def pause_clocks(self, line):
        clocks = 0
        for action in self.actions.get(line, []):
            clocks += ACCESS_CLOCKS * dict(commit=60, push=10, push_refused=10, arm=4,
                                           time=3).get(action.kind, 0)
            if action.kind == 'time':
                clocks += 10
        return clocks


def scene(rng, build, cfg, profile, count):
    grid = cfg.grids[profile]
    emitters = []
    for index in range(count):
        if grid.full_circle:
            az = rng.uniform(0, 360)
        else:
            az = (grid.az_start + rng.uniform(0.1, 0.9) * (grid.az_count - 1) * grid.az_step) \
                / 100.0
        el = (grid.el_min + rng.uniform(0.15, 0.85) * (grid.el_max - grid.el_min)) / 100.0
        if index and grid.full_circle:
            az = (emitters[0].az + rng.uniform(60, 300)) % 360
        emitters.append(fm.Emitter(az=az % 360, el=el, gamma=float(rng.uniform(10, 80)),
                                   eta=float(rng.uniform(-90, 90)),
                                   power_db=float(rng.uniform(0, 6))))
    return emitters


# FLAGS
def saturate(cfg, beat, rng):
    """Full-scale samples on one channel that the calibration saturates, or the overrange
    bit where no channel's coefficient can saturate."""
    for channel in rng.permutation(len(beat.re)):
        for value in ((32767, 32767), (32767, -32768), (-32768, 32767), (-32768, -32768)):
            re, im = beat.re.copy(), beat.im.copy()
            re[channel], im[channel] = value
            if fm.calibrate([re], [im], cfg.cal)[2][0]:
                beat.re, beat.im = re, im
                return
    beat.tuser |= fm.TUSER_OVERRANGE


def mark(cfg, beat, what, rng):
    if what == 'gap':
        beat.tuser |= fm.TUSER_GAP
    elif what == 'overrange':
        beat.tuser |= fm.TUSER_OVERRANGE
    else:
        saturate(cfg, beat, rng)


def mark_skipped(plan, cfg, desc, beats, kind):
    """Flags on beats inside the dwell's span that it does not take."""
    rng = plan.marks
    skipped = [i for i in range(len(beats)) if i % desc.decim]
    if not skipped:
        return
    marks = ['gap'] if kind == 'gap' else []
    if rng.random() < 0.6:
        marks += list(rng.choice(['gap', 'overrange', 'saturate'], int(rng.integers(1, 3)),
                                 replace=False))
    for what in marks:
        mark(cfg, beats[int(rng.choice(skipped))], what, rng)


def outside_beats(plan, cfg, delay):
    """One to three flagged beats in a pause ahead of a dwell, taken by no dwell. The
    first takes the pause less the others' spacing."""
    build, rng = plan.build, plan.marks
    count = int(rng.integers(1, 4))
    beats = []
    for index in range(count):
        re = rng.integers(-3000, 3000, build.n)
        im = rng.integers(-3000, 3000, build.n)
        gap = delay - count * fm.BEAT_SPACING if index == 0 else fm.BEAT_SPACING
        beat = fm.Beat(gap, 0, re, im)
        mark(cfg, beat, str(rng.choice(['gap', 'overrange', 'saturate'])), rng)
        beats.append(beat)
    return beats


def dwell_beats(plan, cfg, desc, delay, kind):
    """Stimulus lines of one dwell: its snapshots with decimation, flags and drops."""
    build, rng = plan.build, plan.rng
    if kind == 'overrange':
        # Saturated dwells keep decimation 1, so that the traffic's draws stay as they
        # were. Skipped beats get their overrange from the marks below.
        desc.decim = 1
    count = (desc.snapshots - 1) * desc.decim + 1
    if kind == 'zero':
        re = np.zeros((count, build.n), dtype=np.int64)
        im = np.zeros((count, build.n), dtype=np.int64)
        over = np.zeros(count, dtype=bool)
    else:
        emitters = scene(rng, build, cfg, desc.profile, max(1, desc.sources) if desc.sources
                         else int(rng.integers(1, build.m_max + 1)))
        amplitude = 24000.0 if kind == 'overrange' else float(rng.uniform(1500, 4000))
        snr_db = float(rng.uniform(20, 30))
        x = fm.synthesize(build, desc.rho, cfg.alpha, emitters, count, snr_db, amplitude, rng)
        if desc.track and plan.last_emitters:
            # The track follows the emitters of the dwell before, moved by up to a third
            # of its window's reach. Its own generator keeps the draws of the other dwells.
            emitters = followed(plan, cfg.grids[desc.profile])
            x = fm.synthesize(build, desc.rho, cfg.alpha, emitters, count, snr_db, amplitude,
                              plan.tracks)
        plan.last_emitters = emitters
        re, im, over = fm.quantize_samples(x)
        if kind == 'dead':
            channel = int(rng.integers(0, build.n))
            re[:, channel] = 0
            im[:, channel] = 0
    gaps = set(int(g) * desc.decim for g in rng.integers(0, desc.snapshots, 2)) \
        if kind == 'gap' else ()
    beats = fm.beats_from_samples(re, im, over, first_delay=delay, gaps=gaps)
    mark_skipped(plan, cfg, desc, beats, kind)
    if kind == 'rate' and count > 8:
        # a beat dropped for spacing, between two taken ones
        at = int(rng.integers(2, count - 1))
        early = int(rng.integers(1, 4))
        extra = fm.Beat(early, int(rng.integers(0, 4)), beats[at].re.copy(), beats[at].im.copy())
        beats[at + 1].delay = fm.BEAT_SPACING - early
        beats.insert(at + 1, extra)
    return beats


def followed(plan, grid):
    third = (grid.fine_size - 1) // 2 * grid.fine_step / 300.0  # degrees
    emitters = []
    for emitter in plan.last_emitters:
        d_az, d_el = plan.tracks.uniform(-third, third, 2)
        el = min(max(emitter.el + d_el, grid.el_min / 100.0), grid.el_max / 100.0)
        emitters.append(dataclasses.replace(emitter, az=(emitter.az + d_az) % 360, el=el))
    return emitters


def random_descriptor(plan, cfg, dwell_id):
    build, rng = plan.build, plan.rng
    roll = rng.random()
    snapshots = int(rng.integers(64, 257)) if roll < 0.7 else \
        int(rng.integers(257, 1025)) if roll < 0.95 else int(rng.integers(1025, 2049))
    roll = rng.random()
    decim = 1 if roll < 0.6 else int(rng.integers(2, 5)) if roll < 0.84 else \
        int(rng.integers(5, WIDE_DECIM + 1)) if roll < 0.93 else \
        int(rng.integers(WIDE_DECIM + 1, 257))
    if decim > WIDE_DECIM:
        snapshots = int(rng.integers(64, max(64, WIDE_SPAN // decim) + 1))
    valid = [p for p in range(4) if fm.profile_valid(cfg.grids[p], build)]
    desc = fm.Descriptor(
        dwell_id=dwell_id, start_time=0, snapshots=snapshots, decim=decim,
        rho=int(rng.choice([3072, 2048, 3500])), profile=int(rng.choice(valid)),
        sources=int(rng.integers(1, build.m_max + 1)) if rng.random() < 0.5 else 0,
        sweeps=int(rng.integers(2, 9)), dump=int(rng.random() < 0.3),
        export=int(plan.exports.random() < 0.5))
    desc.track = int(plan.tracks.random() < TRACK_SHARE and not desc.dump)
    return desc


def idle_clocks(build, cfg):
    return stage_a_clocks(build, 8) + max(stage_b_clocks(build, g) for g in cfg.grids) + MARGIN


def idle_after_any(plan):
    """Clocks after which every stage is idle, whatever set the dwells ahead used."""
    return max(idle_clocks(plan.build, cfg) for cfg in plan.sets)


def plan_traffic(name, build, directed):
    rng = np.random.default_rng(SEEDS[name])
    plan = Plan(build, rng)
    plan.marks = np.random.default_rng(SEEDS[name] + MARK_SEED)
    plan.exports = np.random.default_rng(SEEDS[name] + EXPORT_SEED)
    plan.tracks = np.random.default_rng(SEEDS[name] + TRACK_SEED)
    plan.couples = np.random.default_rng(SEEDS[name] + COUPLE_SEED)
    plan.sets.append(random_set(rng, build))
    plan.couple_commits[0] = 'episode'
    current = 0
    dwell_id = 0x1000
    kinds = ['normal'] * 10 + ['gap', 'rate', 'overrange', 'dead', 'zero']
    special = {4: 'zero', 9: 'dead', 14: 'overrange', 19: 'rate', 24: 'gap'}
    made = 0
    kept = set()  # directed dwells, which must run to a result
    while made < DWELLS[build.name]:
        first = len(plan.beats)
        size = int(rng.integers(1, 5))
        # A new set for the episode, committed ahead of its pushes. The commits between
        # push and start can leave the current set without a valid profile.
        stale = not any(fm.profile_valid(g, build) for g in plan.sets[current].grids)
        # The commit may carry a coupling set, whose writes make the pause longer than
        # planned. The episode's first beat therefore comes after every stage is idle.
        lengthen = 0
        if made and (stale or rng.random() < 0.35):
            plan.sets.append(random_set(rng, build))
            current = len(plan.sets) - 1
            plan.act(first, 'commit', current)
            plan.commits.append((first, plan.order, current))
            plan.couple_commits[current] = 'episode'
            lengthen = max(0, idle_after_any(plan) - idle_clocks(build, plan.sets[current]))
        cfg = plan.sets[current]
        # A backward or forward load on an idle beat ahead of the episode, while the
        # queue is empty. The episode's descriptors are pushed after it.
        loaded = made and rng.random() < 0.15
        if loaded:
            _, trace = plan.stamps()
            pending = max(0, trace.next_time + int(rng.integers(-50000, 50000)))
            if rng.random() < 0.3:
                pending += 1 << 32
            plan.act(first, 'arm', pending)
            plan.arms.append((first, pending))
            plan.pulses.append((first, 0))
            zero = np.zeros(build.n, dtype=np.int64)
            idle = fm.Beat(idle_clocks(build, cfg) + lengthen, 0, zero, zero.copy())
            lengthen = 0
            if plan.marks.random() < 0.5:
                mark(cfg, idle, str(plan.marks.choice(['gap', 'overrange', 'saturate'])),
                     plan.marks)
            plan.beats.append(idle)
            first += 1
        episode = []
        for index in range(size):
            desc = random_descriptor(plan, cfg, dwell_id)
            dwell_id += 1
            if made in directed:
                desc.snapshots, desc.decim = directed[made]
                kept.add(desc.dwell_id)
            if index == 0 and loaded:
                delay = int(rng.integers(100, 3000))
            elif index == 0:
                delay = idle_clocks(build, cfg) + int(rng.integers(0, 3000)) + lengthen \
                    if made else 1
            else:
                roll = rng.random()
                delay = fm.BEAT_SPACING if roll < 0.25 else int(rng.integers(4, 1500)) \
                    if roll < 0.4 else int(rng.integers(2000, 12000)) if roll < 0.7 \
                    else idle_clocks(build, cfg)
            kind = special.get(made, kinds[int(rng.integers(0, len(kinds)))])
            if made in directed:
                kind = 'normal'
            if delay >= 200 and plan.marks.random() < 0.3:
                plan.beats += outside_beats(plan, cfg, delay)
                delay = fm.BEAT_SPACING
            line = len(plan.beats)
            plan.beats += dwell_beats(plan, cfg, desc, delay, kind)
            plan.intended[desc.dwell_id] = line
            episode.append((desc, line, kind))
            made += 1
        # A directed dwell is pushed at the start of its episode, and the episode gets
        # neither the load inside it nor the commit that invalidates a profile, because
        # a later push or either of these can make that dwell late or refuse its push.
        steady = not any(desc.dwell_id in kept for desc, _, _ in episode)
        # a forward load inside the episode makes the dwells pushed ahead of it late
        pulse_line = None
        if size > 1 and not loaded and rng.random() < 0.25 and steady:
            desc, line, _ = episode[int(rng.integers(0, size - 1))]
            pulse_line = line + int(rng.integers(1, desc.snapshots))
            if plan.beats[pulse_line].delay < fm.BEAT_SPACING:
                pulse_line += 1
            plan.act(first, 'arm', 0)  # value fixed below
            arm_action = plan.actions[first][-1]
        # pushes: at the episode's start, or at a split inside the previous dwell
        for index, (desc, line, _) in enumerate(episode):
            if index and rng.random() < 0.35 and desc.dwell_id not in kept:
                before, before_line, _ = episode[index - 1]
                push_line = before_line + int(rng.integers(1, max(2, before.snapshots // 2)))
                while plan.beats[push_line].delay < fm.BEAT_SPACING:
                    push_line += 1
            else:
                push_line = first
            plan.act(push_line, 'push', desc)
            plan.pushes.append((push_line, plan.order, desc))
        # a push that the profile check refuses
        if rng.random() < 0.15:
            invalid = copy.deepcopy(plan.sets[current])
            profile = int(rng.integers(0, 4))
            refused = fm.Descriptor(dwell_id=0xEE00 + made, start_time=1 << 40, snapshots=64,
                                    profile=profile, sources=1, sweeps=4)
            plan.sets.append(outside_variant(invalid, profile, rng, build))
            current = len(plan.sets) - 1
            plan.act(first, 'commit', current)
            plan.commits.append((first, plan.order, current))
            plan.act(first, 'push_refused', refused)
            plan.refused.append(refused)
            plan.sets.append(copy.deepcopy(cfg))
            current = len(plan.sets) - 1
            plan.act(first, 'commit', current)
            plan.commits.append((first, plan.order, current))
        # a commit between push and start that makes one dwell's profile invalid
        invalidated = rng.random() < 0.2 and steady
        if invalidated:
            desc, line, _ = episode[-1]
            plan.sets.append(outside_variant(plan.sets[current], desc.profile, rng, build))
            current = len(plan.sets) - 1
            commit_line = max(p for p, _, d in plan.pushes if d is desc)
            plan.act(commit_line, 'commit', current)
            plan.commits.append((commit_line, plan.order, current))
        # A coupling set committed at a push inside a dwell, which the next dwell claims.
        # Its writes go out while the dwell streams, so that the pause stays as planned.
        inside = sorted({p for p, _, d in plan.pushes
                         if p > first and any(d is e[0] for e in episode)})
        if inside and not invalidated and plan.couples.random() < MID_COMMIT_SHARE:
            commit_line = inside[int(plan.couples.integers(0, len(inside)))]
            plan.sets.append(copy.deepcopy(plan.sets[current]))
            current = len(plan.sets) - 1
            plan.act(commit_line, 'commit', current)
            plan.commits.append((commit_line, plan.order, current))
            plan.couple_commits[current] = 'inside'
        # a late push: its start passed before it is queued
        if rng.random() < 0.25:
            desc, line, _ = episode[-1]
            late_line = line + int(rng.integers(1, desc.snapshots))
            while plan.beats[late_line].delay < fm.BEAT_SPACING:
                late_line += 1
            late = random_descriptor(plan, cfg, dwell_id)
            dwell_id += 1
            late.start_time = -1  # the stamp of the dwell's first line, set below
            plan.act(late_line, 'push', late)
            plan.pushes.append((late_line, plan.order, late))
            plan.intended[late.dwell_id] = line
        # accesses while the stream plays, and reads at a pause
        desc, line, _ = episode[0]
        if desc.snapshots * desc.decim > 600 and rng.random() < 0.5:
            plan.concurrent.setdefault(line + 1, []).append('reads')
        if rng.random() < 0.3:
            plan.act(first, 'time')
        if rng.random() < 0.3:
            plan.act(first, 'bp', int(rng.integers(0, 60)), int(rng.integers(0, 60)),
                     int(rng.integers(0, 60)))
        if rng.random() < 0.3:
            plan.act(first, 'reader', int(rng.integers(0, 400)), int(rng.integers(5, 100)))
        # start times: software's view at the time of each push
        with_load, _ = plan.stamps()
        if pulse_line is not None:
            without, trace = plan.stamps()
            pending = max(without[line] for _, line, _ in episode) + 70000 + \
                int(rng.integers(200, 20000))
            arm_action.args = (pending,)
            plan.arms.append((first, pending))
            plan.pulses.append((pulse_line, int(rng.integers(0, 3))))
            with_load, _ = plan.stamps()
        for push_line, _, desc in plan.pushes:
            if desc.dwell_id in plan.intended and plan.intended[desc.dwell_id] >= first:
                known = without if pulse_line is not None and push_line <= pulse_line \
                    else with_load
                desc.start_time = known[plan.intended[desc.dwell_id]]
    return plan


def descriptors_in_order(plan):
    """Accepted pushes in push order. A push whose profile is not valid in the set that
    a dwell starting then would use is refused."""
    pushes = []
    for line, order, desc in sorted(plan.pushes, key=lambda item: (item[0], item[1])):
        if fm.profile_valid(plan.sets[plan.set_at(line, order)].grids[desc.profile],
                            plan.build):
            desc.push_at = line
            pushes.append((line, order, desc))
        else:
            plan.refused.append(desc)
    return [desc for _, _, desc in pushes], pushes


def set_list(plan, descriptors, pushes):
    """The set of every descriptor: the one committed last before its start, or its push."""
    sets = []
    for (line, order, desc) in pushes:
        start = plan.intended.get(desc.dwell_id, line)
        if start >= line:
            sets.append(plan.sets[plan.set_at(start, 1 << 30)])
        else:
            sets.append(plan.sets[plan.set_at(line, order)])
    return sets


def pause_before(plan):
    total = 0
    table = []
    for line in sorted(plan.actions):
        total += plan.pause_clocks(line)
        table.append((line, total))

    def before(line):
        value = 0
        for split, total in table:
            if split <= line:
                value = total
        return value
    return before


def timing_function(plan, sets, before):
    build = plan.build

    def timing(dwell):
        cfg = sets[dwell.seq]
        terms = fm.latency_terms(build, cfg.grids[dwell.desc.profile], dwell.desc.sweeps,
                                 bool(dwell.desc.track))
        return fm.StageTiming(handoff=terms['front'] + before(dwell.end_line),
                              stage_a=terms['stage_a'], stage_b=terms['stage_b'],
                              margin=MARGIN)
    return timing


def close_handoffs(plan, descriptors, sets, events, timing):
    """Dwells whose stage handoff falls within the margin of a busy stage's end."""
    trace = fm.run_ingest(plan.beats, events)
    dwells = fm.run_dwells(plan.build, trace, descriptors, sets)
    close = []
    a_free = b_free = None
    for dwell in dwells:
        if dwell.late or dwell.refused:
            continue
        stages = timing(dwell)
        handoff = dwell.end_clock + stages.handoff
        if a_free is not None:
            if abs(handoff - a_free) <= MARGIN:
                close.append(dwell)
            if handoff < a_free:
                continue
        request = handoff + stages.stage_a
        a_free = request - fm.stage_a_early(plan.build)
        if b_free is not None:
            if abs(request - b_free) <= MARGIN:
                close.append(dwell)
            if request < b_free:
                continue
        b_free = request + stages.stage_b + fm.STAGE_B_GAP
    return close, dwells, trace


def settle_handoffs(plan, descriptors, sets):
    """Move dwells away from every close stage decision by lengthening the gap ahead."""
    for _ in range(HANDOFF_RETRIES):
        events = plan.events()
        timing = timing_function(plan, sets, pause_before(plan))
        close, dwells, trace = close_handoffs(plan, descriptors, sets, events, timing)
        if not close:
            return dwells, trace, events, timing
        for dwell in close:
            first = dwell.takes[0].line
            plan.beats[first].delay += 2 * MARGIN + 1
    raise SystemExit('stage handoffs stay close to their decisions')


def segment_starts(plan):
    return sorted(set(plan.actions) | set(plan.concurrent) | {0})


def assign_couples(plan, dwells):
    """Give every commit the coupling set that is pending when it arms, and plan its writes.
    A commit's writes are accepted once the commit ahead of it has been claimed by a start
    and that start's first beat has loaded the set. Where no start has claimed it, the
    writes are refused with SLVERR and the pending set stays as it was."""
    build, rng = plan.build, plan.couples
    clocks = fm.line_clocks(plan.beats)
    starts = sorted((d.takes[0].line, d.seq, d) for d in dwells if not d.late and not d.refused)
    splits = segment_starts(plan)
    during_lines = set()
    pending = None
    before = None  # (line, order) of the commit ahead
    last_claim = None
    for line, order, index in [(0, 0, 0)] + sorted(plan.commits):
        claim = None
        if before is not None:
            claim = next((d for start, _, d in starts if before[0] <= start < line), None)
        last_claim = claim or last_claim
        kind = plan.couple_commits.get(index)
        if kind is None:
            couple_plan = CouplePlan('none')
        elif before is not None and claim is None and kind == 'inside':
            couple_plan = CouplePlan('none')
        elif before is not None and claim is None:
            coefs = draw_couple(rng, build, pending)
            couple_plan = CouplePlan('refused', coefs, claim=last_claim)
        else:
            segment = max(s for s in splits if s < line) if line else 0
            origin = clocks[segment] - plan.beats[segment].delay
            wait = 0
            if claim is not None and claim.takes[0].line >= segment:
                wait = clocks[claim.takes[0].line] - origin + FREEZE_CLEAR
            # accesses that fit in the segment after the wait, less the two status reads
            room = (clocks[line - 1] - origin - wait) // WRITE_CLOCKS - 2 if line else 0
            if segment in plan.concurrent:
                room -= 100 // WRITE_CLOCKS  # reads of the same segment
            room = room if segment not in during_lines else 0
            if kind == 'inside':
                coefs = draw_couple(rng, build, pending)
                if len(fm.couple_writes(build, coefs, pending)) > room:
                    coefs = partial_couple(rng, build, pending, max(0, room // 2)) \
                        if room >= 2 else pending
                changed = fm.couple_writes(build, coefs, pending)
                couple_plan = CouplePlan('during' if changed else 'none', coefs, wait,
                                         last_claim, segment)
            else:
                coefs = draw_couple(rng, build, pending)
                writes = len(fm.couple_writes(build, coefs, pending))
                if line and writes <= room and rng.random() < 0.5:
                    couple_plan = CouplePlan('during', coefs, wait, last_claim, segment)
                else:
                    # The stream stops at the pause, so the claim can only be late in it
                    # when its beat is among the last few.
                    late = 0 if claim is None else \
                        clocks[claim.takes[0].line] + FREEZE_CLEAR - clocks[line - 1]
                    couple_plan = CouplePlan('pause', coefs, max(0, late), last_claim)
            if couple_plan.mode == 'during':
                during_lines.add(segment)
            pending = couple_plan.coefs
        plan.sets[index].couple = pending
        plan.couple_plan[(line, order)] = couple_plan
        before = (line, order)
    claim = next((d for start, _, d in starts if start >= before[0]), None)
    return claim or last_claim, claim is None


def emit(work, plan):
    build = plan.build
    descriptors, pushes = descriptors_in_order(plan)
    sets = set_list(plan, descriptors, pushes)
    records, details, trace, events, flush, dwells, couple_end = \
        model_run(plan, descriptors, sets)
    for record in records:
        if 'stage timing' in record.margins:
            raise SystemExit('seq %d: stage handoff close to its decision' % record.seq)

    test = ft.TopTest(work, build)
    test.profile_checks = True
    test.dump_mode = ft.DUMP_CUT_ALLOWED
    s = test.script
    rng = plan.rng
    s.add('jitter', 20)
    s.add('bp', 20, 20, 20)
    couple_writes = len(fm.couple_writes(build, plan.sets[0].couple))
    test.program(plan.sets[0], couple_wait=False)
    ring_log2 = 2 if build.name == 'small' else 3
    test.ring(ring_log2)
    points = max(g.az_count * g.el_count for c in plan.sets for g in c.grids)
    test.dump(4096 * -(-points // 1024))
    test.export()
    test.reader(True, delay=int(rng.integers(0, 200)), poll=int(rng.integers(10, 80)))
    s.wr(REG['IRQ_ENABLE'], 0x7F)
    errors = sorted(set(int(e) for e in rng.integers(0, len(records), 4)))
    for ordinal in errors:
        s.add('err', ordinal, ft.RESP_SLVERR if ordinal % 2 else ft.RESP_DECERR)
    for line, offset in plan.pulses:
        s.add('pps_beat', line, offset)

    splits = sorted(set(plan.actions) | set(plan.concurrent) | {0})
    for index, line in enumerate(splits):
        for action in sorted(plan.actions.get(line, []), key=lambda a: a.order):
            if action.kind == 'commit':
                s.note('set %d' % action.args[0])
                couple_writes += commit(test, plan, plan.couple_plan[(line, action.order)],
                                        plan.sets[action.args[0]])
            elif action.kind == 'push' and action.args[0] in plan.refused:
                test.push(action.args[0], resp=ft.PUSH_RANGE)
            elif action.kind == 'push':
                test.push(action.args[0])
            elif action.kind == 'push_refused':
                test.push(action.args[0], resp=ft.PUSH_RANGE)
            elif action.kind == 'arm':
                test.arm_pps(action.args[0])
            elif action.kind == 'time':
                s.add('wait', 10)
                counter = next(a.counter for a in trace.accepted if a.line >= line) \
                    if line < len(plan.beats) else trace.next_time
                s.rd(REG['TIME_LO'], counter & 0xFFFFFFFF)
                s.rd(REG['TIME_HI'], counter >> 32)
            elif action.kind == 'bp':
                s.add('bp', *action.args)
            elif action.kind == 'reader':
                test.reader(True, delay=action.args[0], poll=action.args[1])
        end = splits[index + 1] if index + 1 < len(splits) else len(plan.beats)
        if end <= line:
            continue
        during = [c for c in plan.couple_plan.values() if c.mode == 'during' and c.segment == line]
        if line in plan.concurrent or during:
            test.stream(plan.beats[line:end], wait=False)
            if line in plan.concurrent:
                s.rd(REG['BUILD'], 0x46470000 | (build.m_max << 8) | build.n)
                s.rd(REG['IRQ_ENABLE'], 0x7F)
                s.rd(REG['CTRL'], 1)
                s.wr(REG['DESC_ID'], 0x5A5A)
                s.rd(REG['DESC_ID'], 0x5A5A)
                s.rd(REG['PUSH_SEQ'], test.pushed - 1)
            for couple_plan in during:
                # coupling writes while the dwell streams, once the freeze has ended
                if couple_plan.wait:
                    s.add('wait', couple_plan.wait)
                couple_status(test, couple_plan.claim, armed=False)
                couple_writes += test.write_couple(couple_plan.coefs, wait=False)
            s.add('wait_stream')
        else:
            test.stream(plan.beats[line:end])
    if flush is not None:
        s.add('wait', 20)
        test.arm_pps(flush)
        s.add('pps')
    export_plan(test, records, details, sets, ring_log2, errors)
    test.expect(records, details, cfg=sets)
    test.drops += len(trace.drops)
    test.clock_budget += sum(plan.pause_clocks(line) for line in plan.actions) + 200000
    held = held_records(records, descriptors, trace)
    for seq in held:
        s.add('strobe_at', seq, 'strobe', seq - 1, 1, 1)
    test.wait_all()
    if held:
        s.add('strobe_clocks')
    test.final_checks()
    s.rd(REG['CNT_PUSH_REFUSED'], len(plan.refused))
    s.rd(REG['CNT_BUS_ERR'], len(errors))
    bits = (1 << ft.ERROR_BITS['BUS']) | (1 << ft.ERROR_BITS['PUSH_RANGE'])
    s.rd(REG['ERROR'], (1 << ft.ERROR_BITS['BUS']) |
         ((1 << ft.ERROR_BITS['PUSH_RANGE']) if plan.refused else 0), bits)
    s.add('check_bus_error')
    s.add('irq', 1)
    last_claim, armed = couple_end
    couple_status(test, last_claim, armed)
    n = build.n
    test.read_couple(entries=[(0, 0), (n - 1, n - 1), (0, n - 1), (n - 1, 0), (n // 2, 1)])
    test.clock_budget += WRITE_CLOCKS * couple_writes
    print('dwells flagged by beats they skip: %d, flagged beats outside every dwell: %d'
          % skipped_flags(dwells, trace, sets))
    reach(build, records, details)
    track_summary(records)
    summary = {}
    for record in records:
        summary[record.kind] = summary.get(record.kind, 0) + 1
    print('records by kind (result, late, overrun, profile): %s, refused pushes %d, sets %d'
          % ([summary.get(k, 0) for k in range(4)], len(plan.refused), len(plan.sets)))
    couple_summary(plan, sets, records, dwells, trace, couple_writes)
    test.save()


def couple_status(test, claim, armed):
    """COUPLE_STATUS and COUPLE_SEQ where the generator knows them: a commit armed or not,
    no claimed set waiting for its load, and the dwell that claimed last."""
    s = test.script
    frozen = ft.COUPLE_ARMED | ft.COUPLE_FROZEN
    mask = frozen | ft.COUPLE_WAITING | ft.COUPLE_CLAIMED
    s.rd(REG['COUPLE_STATUS'], (frozen if armed else 0) |
         (ft.COUPLE_CLAIMED if claim is not None else 0), mask)
    s.rd(REG['COUPLE_SEQ'], claim.seq if claim is not None else 0)


def commit(test, plan, couple_plan, cfg):
    """A commit with its coupling writes: in the pause ahead of it, already written while
    the stream played, refused in a freeze, or none. Returns the writes made."""
    s = test.script
    build = test.build
    writes = 0
    if couple_plan.mode == 'pause':
        if couple_plan.wait:
            s.add('wait', couple_plan.wait)
        couple_status(test, couple_plan.claim, armed=False)
    elif couple_plan.mode == 'refused':
        couple_status(test, couple_plan.claim, armed=True)
        refused = fm.couple_writes(build, couple_plan.coefs, test.couple_pending)[:3]
        pending = test.couple_pending or fm.couple_identity(build.n)
        for address, value in refused:
            s.wrx(address, value, 0xF, ft.RESP_SLVERR)
            m, k = divmod((address - ft.COUPLE_BASE) // 8, build.n)
            s.rd(address, pending[m][k][1 if address & 4 else 0] & 0x3FFFF)
        writes += len(refused)
    planned = len(fm.couple_writes(build, cfg.couple, test.couple_pending))
    if couple_plan.mode != 'pause' and planned:
        raise SystemExit('a commit outside a pause would write coupling coefficients')
    test.program(cfg, couple_wait=False)
    return writes + planned


def couple_summary(plan, sets, records, dwells, trace, writes):
    """How the commits carried their coupling sets, and the results of each kind of set."""
    modes = {}
    for couple_plan in plan.couple_plan.values():
        modes[couple_plan.mode] = modes.get(couple_plan.mode, 0) + 1
    kinds = {}
    for record in records:
        if record.kind != fm.CMPL_RESULT:
            continue
        coefs = sets[record.seq].couple
        kind = 'identity' if not fm.couple_writes(plan.build, coefs, None) else 'coupled'
        kinds[kind] = kinds.get(kind, 0) + 1
    # dwells whose overrange flag only the coupling correction sets
    coupled_only = 0
    for dwell in dwells:
        if dwell.late or dwell.refused or not dwell.takes:
            continue
        cfg = sets[dwell.seq]
        span = [b for b in trace.accepted
                if dwell.takes[0].clock <= b.clock <= dwell.takes[-1].clock]
        if any(b.tuser & fm.TUSER_OVERRANGE for b in span):
            continue
        re, im = [b.re for b in span], [b.im for b in span]
        calibrated = fm.calibrate(re, im, cfg.cal)
        if not calibrated[2].any() and fm.front_end(re, im, cfg)[2].any():
            coupled_only += 1
    print('coupling commits (pause, during, refused, none): %s, %d coupling writes; results '
          'with the identity %d, with a coupled set %d; dwells flagged overrange by the '
          'coupling alone %d'
          % ([modes.get(m, 0) for m in ('pause', 'during', 'refused', 'none')], writes,
             kinds.get('identity', 0), kinds.get('coupled', 0), coupled_only))


def export_plan(test, records, details, sets, ring_log2, errors):
    """Check of every export. An export is written when the model shows, from stream clocks
    alone, that the reader has freed enough slots and the previous export has drained at
    its take. Elsewhere it may be written or skipped. The error ordinals count every burst,
    so an export can take an error only while the exports certainly written ahead of it
    and the records freed ahead of it hold too few bursts to reach the last ordinal."""
    build = test.build
    size = 1 << ring_log2
    front = fm.latency_terms(build, None, 2)['front']

    # latest commit of every slot: no later than the next result's strobe
    commit = {}
    bound = None
    for record in reversed(records):
        if record.kind == fm.CMPL_RESULT:
            desc = details[record.seq][0].desc
            bound = record.end_clock + fm.latency(build, sets[record.seq].grids[desc.profile],
                                                  desc.sweeps, bool(desc.track))
        commit[record.seq] = bound
    freed = []  # clock by which the reader has freed each slot, in order
    for record in records:
        if commit[record.seq] is None or (freed and freed[-1] is None):
            freed.append(None)
        else:
            freed.append(max([commit[record.seq]] + freed[-1:]) + READ_CLOCKS)

    drained = None
    bursts = 0
    for record in records:
        if record.export is None:
            continue
        handoff = record.end_clock + front
        tail = 0
        while tail < len(freed) and freed[tail] is not None and \
                freed[tail] <= handoff - 2:
            tail += 1
        if record.seq - tail < size and (drained is None or handoff >= drained):
            mode = ft.EXPORT_WRITTEN
        else:
            mode = ft.EXPORT_EITHER
            test.export_modes[record.seq] = mode
        # the records freed before the take were written ahead of the export
        if errors and bursts + tail <= max(errors):
            test.export_errors[record.seq] = ft.EXPORT_ERROR_MAY
        if mode == ft.EXPORT_WRITTEN:
            bursts += len(fm.export_bursts(build))
        drained = handoff + DRAIN_CLOCKS
    modes = [test.export_modes.get(r.seq, ft.EXPORT_WRITTEN) for r in records
             if r.export is not None]
    asked = sum(1 for r in records if r.export is not None)
    print('exports of %d dwells that stage A took: %d written, %d written or skipped, '
          '%d that may take an error' % (asked, modes.count(ft.EXPORT_WRITTEN),
                                        modes.count(ft.EXPORT_EITHER), len(test.export_errors)))


def model_run(plan, descriptors, sets):
    build = plan.build
    dwells, trace, events, timing = settle_handoffs(plan, descriptors, sets)
    for dwell in dwells:
        if not dwell.late and not dwell.refused and \
                dwell.takes[0].line != plan.intended[dwell.desc.dwell_id]:
            raise SystemExit('dwell %x starts on line %d, not %d'
                             % (dwell.desc.dwell_id, dwell.takes[0].line,
                                plan.intended[dwell.desc.dwell_id]))
    # descriptors still queued at the end are flushed by a load past all of them
    flush = None
    if len(dwells) < len(descriptors):
        flush = max(d.start_time for d in descriptors) + 1000
        events = events + [fm.Event(fm.line_clocks(plan.beats)[-1] + 20, fm.EVENT_ARM, flush),
                           fm.Event(fm.line_clocks(plan.beats)[-1] + 40, fm.EVENT_PPS)]
    couple_end = assign_couples(plan, dwells)
    records, details, trace = fm.run_case(build, plan.beats, descriptors, sets, events,
                                          timing=timing, refine=ft.refine_result(build))
    if len(records) != len(descriptors):
        raise SystemExit('%d records for %d descriptors' % (len(records), len(descriptors)))
    return records, details, trace, events, flush, dwells, couple_end


def track_summary(records):
    tracks = [r for r in records if r.kind == fm.CMPL_RESULT and r.seeds is not None]
    print('track results: %d, %d with an empty table, %d without sources, %d seeded from a '
          'track' % (len(tracks), sum(1 for r in tracks if not r.seeds),
                     sum(1 for r in tracks if r.seeds and not r.sources),
                     sum(1 for r in tracks
                         if any(o.seq == r.seed_seq and o.seeds is not None for o in tracks))))


def reach(build, records, details):
    """Print the results by snapshots, decimation and source count, and stop when the
    traffic misses the longest dwell, a fixed count, or wide decimation."""
    ran = [details[r.seq][0].desc for r in records if r.kind == fm.CMPL_RESULT]
    lengths = [(64, 256), (257, 1024), (1025, 2048), (2049, 65535), (65536, 65536)]
    decims = [(1, 1), (2, 4), (5, WIDE_DECIM), (WIDE_DECIM + 1, 255), (256, 256)]

    def spread(values, ranges):
        return ', '.join('%s: %d' % ('%d' % low if low == high else '%d-%d' % (low, high),
                                     sum(low <= v <= high for v in values))
                         for low, high in ranges)
    sources = ['%s: %d' % (count or 'auto', sum(d.sources == count for d in ran))
               for count in range(build.m_max + 1)]
    wide = sorted(d.decim for d in ran if d.decim > WIDE_DECIM)
    print('results by snapshots L: %s' % spread([d.snapshots for d in ran], lengths))
    print('results by decimation: %s (above %d: %s)'
          % (spread([d.decim for d in ran], decims), WIDE_DECIM,
             ' '.join(str(d) for d in wide)))
    print('results by source count: %s' % ', '.join(sources))
    missing = []
    if not any(d.snapshots == 65536 for d in ran):
        missing.append('65,536 snapshots')
    missing += ['sources %d' % count for count in range(build.m_max + 1)
                if not any(d.sources == count for d in ran)]
    if len(wide) < WIDE_RESULTS or 256 not in wide:
        missing.append('decimation above %d' % WIDE_DECIM)
    if missing:
        raise SystemExit('no result with %s' % ', '.join(missing))


def held_records(records, descriptors, trace):
    """Error records that are complete while the slot before them is still open, so
    that they commit in the clock after it: every overrun, and a record whose start had
    passed at its push while the dwell ahead of it had beats to come."""
    held = []
    for before, record in zip(records, records[1:]):
        desc = descriptors[record.seq]
        counter = next((a.counter for a in trace.accepted if a.line >= desc.push_at), None)
        pushed_late = record.kind == fm.CMPL_LATE and counter is not None and \
            desc.start_time < counter and \
            before.kind in (fm.CMPL_RESULT, fm.CMPL_OVERRUN) and before.end_line >= desc.push_at
        if record.kind == fm.CMPL_OVERRUN or pushed_late:
            held.append(record.seq)
    return held


def skipped_flags(dwells, trace, sets):
    """Dwells whose gap or overrange flag only their skipped beats set, and beats with a
    flag or a full-scale sample that no dwell spans."""
    flagged = set()
    for beat in trace.accepted:
        if beat.tuser & (fm.TUSER_GAP | fm.TUSER_OVERRANGE):
            flagged.add(beat.line)
    inside = set()
    only_skipped = 0
    for dwell in dwells:
        if dwell.late or dwell.refused:
            continue
        span = [b for b in trace.accepted
                if dwell.takes[0].clock <= b.clock <= dwell.takes[-1].clock]
        inside |= {b.line for b in span}
        taken = {b.line for b in dwell.takes}
        saturated = fm.front_end([b.re for b in span], [b.im for b in span], sets[dwell.seq])[2]
        marked = [b.line for b, hot in zip(span, saturated)
                  if hot or b.tuser & (fm.TUSER_GAP | fm.TUSER_OVERRANGE)]
        if marked and not taken & set(marked):
            only_skipped += 1
    outside = 0
    for beat in trace.accepted:
        full_scale = max(np.abs(beat.re).max(), np.abs(beat.im).max()) >= 32767
        if beat.line not in inside and (beat.line in flagged or full_scale):
            outside += 1
    return only_skipped, outside


def wide_starts(plan):
    """Decimation of the dwells above WIDE_DECIM that start, neither late nor refused."""
    plan = copy.deepcopy(plan)
    descriptors, pushes = descriptors_in_order(plan)
    sets = set_list(plan, descriptors, pushes)
    trace = fm.run_ingest(plan.beats, plan.events())
    dwells = fm.run_dwells(plan.build, trace, descriptors, sets)
    return [d.desc.decim for d in dwells
            if not d.late and not d.refused and d.desc.decim > WIDE_DECIM]


def main(work):
    name = ft.test_name(work)
    build = ft.build_of(work)
    directed = DIRECTED[build.name]
    plan = plan_traffic(name, build, directed)
    wide = wide_starts(plan)
    if len(wide) < WIDE_RESULTS:
        made, dwell = SPARE_WIDE[build.name]
        print('dwells of decimation above %d that start: %d, planned again with dwell %d '
              'directed to %d snapshots at decimation %d'
              % (WIDE_DECIM, len(wide), made, dwell[0], dwell[1]))
        plan = plan_traffic(name, build, {**directed, made: dwell})
    emit(work, plan)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
