#!/usr/bin/env python3
import copy
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
import gen_handoff as handoff  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import SPACING as IDLE, lines, stage_timing  # noqa: E402
from gen_review import (ReviewTest, SPACING, half_gain, identity, received,  # noqa: E402
                        small_search, with_cal)

# Clocks from a segment's launch to its first beat, room for a commit ahead of the beat.
LEAD = 40

# Latest clock of the later commit handshake, counted from the first beat's
# acceptance, that still applies the committed set to the dwell.
COMMIT_REACH = 2


# CONFIGURATION SET AT A DWELL'S FIRST BEAT
def commit_boundary(work):
    """CFG_COMMIT with its later handshake from three clocks before to three clocks after
    the last clock that still reaches the dwell, one offset per dwell, and four cases in
    which the address and data handshakes come in different clocks. A commit that misses
    its dwell is applied by the next one."""
    build = ft.build_of(work)
    plain = small_search(build)
    sets = [with_cal(plain, identity(build)), with_cal(plain, half_gain(build))]
    test = ReviewTest(work, build)
    s = test.script
    snapshots = 128

    # address and data handshake offsets from the boundary, each case in its own dwell
    cases = [(k, k) for k in range(-3, 4)]
    cases += [(0, -3), (-3, 0), (1, -2), (-2, 1)]

    # dwells: (committed set or None, its handshakes, set the dwell uses)
    dwells = [(None, None, 0)]
    current = 0
    for aw, w in cases:
        target = 1 - current
        reaches = max(aw, w) <= 0
        dwells.append((target, (aw, w), target if reaches else current))
        if not reaches:
            dwells.append((None, None, target))
        current = target

    ring_log2 = 5
    test.program_set(sets[0])
    test.ring(ring_log2)
    test.reader(False)
    descriptors = []
    beats = []
    for index, (commit, offsets, used) in enumerate(dwells):
        desc = fm.Descriptor(dwell_id=0x500 + index, start_time=snapshots * index,
                             snapshots=snapshots, sources=1, sweeps=6, push_at=len(beats))
        descriptors.append(desc)
        part = received(build, plain, snapshots, 140 + index,
                        cal=None if used == 0 else sets[1].cal,
                        first_delay=1 if index == 0 else SPACING[build.name])
        first = len(beats)
        beats += part
        test.push(desc)
        if commit is None:
            test.segment(part, first_delay=LEAD)
        else:
            aw, w = offsets
            test.write_cal(sets[commit].cal)
            s.note('dwell %d commit handshakes %+d and %+d clocks from the boundary'
                   % (index, aw, w))
            test.segment(part, wait=False, first_delay=LEAD)
            s.add('commit_at', first, LEAD, COMMIT_REACH + aw, COMMIT_REACH + w)
            s.add('wait_stream')
        # a set that missed its dwell is still pending
        s.rd(REG['CFG_COMMIT'], int(commit is not None and used != commit))
        s.add('wait', SPACING[build.name])
    dwell_sets = [sets[used] for _, _, used in dwells]
    records, details, _ = test.model(descriptors, dwell_sets)
    if any(r.kind != fm.CMPL_RESULT for r in records):
        raise SystemExit('a dwell of the sweep is not a result')
    test.expect_sets(records, details, dwell_sets)
    test.reader(True)
    test.finish()


# COMMIT CLOCKS OF LATE, OVERRUN AND PROFILE RECORDS
# Every record of these tests has a window of exactly one clock, from the specification's
# error record clocks: its cause (a dwell's start, the removal of late descriptors or a
# stage decision), its ready clock and the record path ahead of it. Records that wait
# together may be written in any order, so they get one window for every order.
START_CLOCKS = 4  # accepted beat to the dwell sequencer
LATE_CLOCKS = 3  # counter step to the removal of late descriptors
IN_FLIGHT_CLOCKS = 6  # acceptance of a beat still in flight at a load to the removal


def removal_offset(offset):
    """Clocks from a beat to the removal of the descriptors that a load offset clocks
    after it makes late. A load in the clock of the beat gives the beat its stamp, and a
    later one finds the beat still on its way to the sequencer."""
    if offset == 0:
        return LATE_CLOCKS
    return max(offset + LATE_CLOCKS, IN_FLIGHT_CLOCKS)


class ClockTest(ft.TopTest):
    """TopTest whose stream grows part by part, with strobe windows on its records."""

    def __init__(self, work):
        super().__init__(work)
        self.profile_checks = True
        self.stream_beats = []
        self.parts = []  # first line of every part
        self.descriptors = []
        self.sets = []
        self.events = []
        self.causes = {}  # seq -> (late or profile, line, clocks after the line)
        self.record_beats = fm.record_beats(self.build)

    def add(self, desc, cfg):
        desc.push_at = len(self.stream_beats)
        self.descriptors.append(desc)
        self.sets.append(cfg)
        self.push(desc)
        return desc

    def play(self, part):
        self.parts.append(len(self.stream_beats))
        self.stream_beats += part
        self.stream(part)

    def stamps(self, part):
        trace = fm.run_ingest(self.stream_beats + part, self.events)
        return {a.line: a.stamp for a in trace.accepted}, fm.line_clocks(self.stream_beats + part)

    def load(self, part, line, offset, pending):
        """A PPS load offset clocks after a beat of the part that is played next."""
        _, clocks = self.stamps(part)
        first = len(self.stream_beats)
        self.events += [fm.Event(clocks[first] - 1, fm.EVENT_ARM, pending),
                        fm.Event(clocks[line] + offset, fm.EVENT_PPS)]
        self.arm_pps(pending)
        self.script.add('pps_beat', line, offset)

    def late_run(self, part, line, offset, count, ident, cfg):
        """count descriptors that a load offset clocks after a beat makes late."""
        stamps, _ = self.stamps(part)
        first = len(self.stream_beats)
        self.load(part, line, offset, stamps[first] + 100000)
        for index in range(count):
            self.late(line, offset)
            self.add(fm.Descriptor(dwell_id=ident + index, start_time=stamps[line] + 50 + index,
                                   snapshots=64, sources=1, sweeps=4), cfg)

    def late(self, line, offset):
        """The next descriptor is removed as late by a load offset clocks after a beat."""
        self.causes[len(self.descriptors)] = ('late', line, removal_offset(offset))

    def profile(self, line):
        """The next descriptor would start on a beat, and its profile is refused there."""
        self.causes[len(self.descriptors)] = ('profile', line, START_CLOCKS)

    def anchor(self, record, clocks):
        """Beat line and record path slot of a record, in the clocks of the model's stream."""
        if record.kind in (fm.CMPL_LATE, fm.CMPL_PROFILE):
            kind, line, offset = self.causes[record.seq]
            return line, ('error', clocks[line] + offset + fm.ERROR_READY[kind])
        if not record.stages:
            raise SystemExit('seq %d has no stage clocks' % record.seq)
        return record.end_line, handoff.stage_slot(record)

    def strobe_windows(self, records):
        """Exact windows of every record, part by part. The record path must be idle at
        the start of each part, so the pauses between parts change no clock."""
        clocks = fm.line_clocks(self.stream_beats)
        anchors = [self.anchor(record, clocks) for record in records]
        parts = {}
        for record, (line, slot) in zip(records, anchors):
            part = max(index for index, first in enumerate(self.parts) if first <= line)
            parts.setdefault(part, []).append((record, line, slot))
        idle = None
        for part, slots in sorted(parts.items()):
            path = [slot for _, _, slot in slots]
            try:
                vectors = sorted(fm.record_strobes(self.build, path))
            except ValueError as reason:
                raise SystemExit('part %d: %s' % (part, reason))
            if idle is not None and min(clock for _, clock in path) < idle:
                raise SystemExit('part %d starts before the record path is idle' % part)
            idle = max(max(v) for v in vectors) + self.record_beats
            for (kind, ready), strobe in zip(path, vectors[0]):
                if kind == 'error' and ready > strobe - self.record_beats:
                    raise SystemExit('a strobe at %d comes sooner than B clocks after its '
                                     'ready clock %d' % (strobe, ready))
            for position, (record, line, _) in enumerate(slots):
                offsets = {v[position] - clocks[line] for v in vectors}
                if len(offsets) == 1:
                    offset = offsets.pop()
                    self.script.add('strobe_at', record.seq, 'beat', line, offset, offset)
                    continue
                for order, vector in enumerate(vectors):
                    self.script.add('strobe_order', record.seq, line, vector[position]
                                    - clocks[line], part, order)

    def model(self, timing=None, kinds=None, check=None):
        records, details, trace = fm.run_case(self.build, self.stream_beats, self.descriptors,
                                              self.sets, self.events, timing=timing)
        found = [r.kind for r in records]
        if kinds is not None and found != kinds:
            raise SystemExit('records %s, planned %s' % (found, kinds))
        if any('stage timing' in r.margins for r in records):
            raise SystemExit('a stage handoff lies near its decision')
        if check is not None:
            check(records)
        self.expect(records, details, cfg=self.sets)
        self.drops += len(trace.drops)
        self.strobe_windows(records)
        self.wait_all()
        self.script.add('strobe_clocks')
        self.final_checks()
        self.save()


def broken(build, cfg, profile):
    """The set with the fine window of a profile one step past the elevation range."""
    other = copy.deepcopy(cfg)
    other.grids = [copy.copy(g) for g in other.grids]
    grid = other.grids[profile]
    grid.fine_step = (grid.el_count - 1) * grid.el_step // (grid.fine_size - 1) + 1
    if fm.profile_valid(grid, build):
        raise SystemExit('the broken profile is valid')
    return other


def error_clocks(work):
    """Commit clocks of profile, late and overrun records against their causes: profile
    records on consecutive beats, late records of PPS loads in the clock of a beat and in
    the clock before the next, late records held behind a result, and overruns of the
    search and the eigen stage."""
    build = ft.build_of(work)
    good = ft.config(build)
    bad = broken(build, good, 1)
    test = ClockTest(work)
    test.program(good)
    test.ring(5)
    test.reader(True)
    spacing = IDLE[build.name]
    kinds = []

    # profile records on the first two beats, then a dwell on the third
    for index in range(2):
        test.profile(index)
        test.add(fm.Descriptor(dwell_id=0x700 + index, start_time=index, snapshots=64,
                               profile=1, sources=1, sweeps=4), bad)
    test.add(fm.Descriptor(dwell_id=0x702, start_time=2, snapshots=64, sources=1, sweeps=4),
             bad)
    kinds += [fm.CMPL_PROFILE, fm.CMPL_PROFILE, fm.CMPL_RESULT]
    test.program(bad)
    test.play(lines(build, good, 66, 301))

    # late records of a load in the clock of a beat, and of one in the clock before the next
    for load, offset in enumerate((0, fm.BEAT_SPACING - 1)):
        part = lines(build, good, 200, 310 + load, first_delay=spacing)
        test.late_run(part, len(test.stream_beats) + 100, offset, 3, 0x710 + 4 * load, good)
        kinds += [fm.CMPL_LATE] * 3
        test.play(part)

    # late records of a load while a result is open commit right after it
    first = len(test.stream_beats)
    part = lines(build, good, 300, 320, first_delay=spacing)
    stamps, _ = test.stamps(part)
    test.add(fm.Descriptor(dwell_id=0x720, start_time=stamps[first], snapshots=64,
                           sources=1, sweeps=2), good)
    test.load(part, first + 150, 1, stamps[first] + 100000)
    for index in range(3):
        test.late(first + 150, 1)
        test.add(fm.Descriptor(dwell_id=0x721 + index, start_time=stamps[first + 200] + index,
                               snapshots=64, sources=1, sweeps=4), good)
    kinds += [fm.CMPL_RESULT] + [fm.CMPL_LATE] * 3
    test.play(part)

    # overruns: a handoff to the busy search stage, then one to the busy eigen stage
    timing = stage_timing(build, good.grids[0], 1000)
    stage_a = timing(fm.Dwell(0, fm.Descriptor(0, 0, 64, sweeps=2))).stage_a
    second = (stage_a + 1500) // fm.BEAT_SPACING
    third = stage_a // 8
    first = len(test.stream_beats)
    part = lines(build, good, 64 + second + third, 330, first_delay=spacing)
    stamps, _ = test.stamps(part)
    stamp = stamps[first]
    for index, length in enumerate((64, second, third)):
        test.add(fm.Descriptor(dwell_id=0x730 + index, start_time=stamp, snapshots=length,
                               sources=1, sweeps=2), good)
        stamp += length
    kinds += [fm.CMPL_RESULT, fm.CMPL_OVERRUN, fm.CMPL_OVERRUN]
    test.play(part)
    test.model(timing, kinds)


def late_load_phase(work):
    """Late records of PPS loads one and two clocks after a beat, held against a load in
    the clock of a beat: those of a load while the beat is still on its way to the
    sequencer are removed six clocks after the beat."""
    build = ft.build_of(work)
    good = ft.config(build)
    test = ClockTest(work)
    test.program(good)
    test.ring(5)
    test.reader(True)
    for load, offset in enumerate((0, 1, 2)):
        part = lines(build, good, 200, 340 + load,
                     first_delay=1 if load == 0 else IDLE[build.name])
        test.late_run(part, len(test.stream_beats) + 100, offset, 2, 0x740 + 4 * load, good)
        test.play(part)
    test.model(kinds=[fm.CMPL_LATE] * 6)


# A stage B start one clock before the bound meets the result ahead on the record path,
# and a handoff one clock before the stage A bound finds the dwell ahead open. Each
# refusal is followed by a dwell that the refusing stage would have refused.
OVERRUN_STEPS = [
    handoff.Step(6, 0, 'first'),
    handoff.Step(3, 3, 'stage_b', -1, handoff.OVERRUN),
    handoff.Step(2, 1, 'stage_a', handoff.FOLLOW),
    handoff.Step(3, 2, 'stage_a', -1, handoff.OVERRUN),
    handoff.Step(2, 2, 'stage_a', handoff.FOLLOW),
]


def play_plan(test, cfg, steps, ident, seed, first_delay=1):
    """Descriptors and beats of a handoff plan, played as one part. Returns a check of
    the model's handoffs, slacks and refusals against the plan."""
    build = test.build
    ends = handoff.plan(build, cfg, steps)
    beats = handoff.beats_of(build, cfg, ends, seed)
    beats[0].delay = first_delay
    first = len(test.descriptors)
    line = len(test.stream_beats)
    stamps, clocks = test.stamps(beats)
    for index, step in enumerate(steps):
        test.add(fm.Descriptor(dwell_id=ident + index,
                               start_time=stamps[line] + handoff.SNAPSHOTS * index,
                               snapshots=handoff.SNAPSHOTS, sources=1, sweeps=step.sweeps,
                               profile=step.profile), cfg)
    test.play(beats)

    # the plan counts from its first beat at clock 1
    shift = clocks[line] - 1
    front = fm.latency_terms(build, None, 2)['front']

    def check(records):
        for record, step, end in zip(records[first:], steps, ends):
            stages = record.stages
            if stages['handoff'] != end + shift + front:
                raise SystemExit('seq %d hands off at %d, planned %d'
                                 % (record.seq, stages['handoff'], end + shift + front))
            if step.place in ('stage_a', 'stage_b'):
                slack = stages['slack_' + step.place[-1]]
                if slack != step.offset:
                    raise SystemExit('seq %d has a slack of %s at %s, planned %d'
                                     % (record.seq, slack, step.place, step.offset))
            refused = step.place[-1] if step.kind == handoff.OVERRUN else None
            if stages['refused'] != refused:
                raise SystemExit('seq %d refused by stage %s, planned %s'
                                 % (record.seq, stages['refused'], refused))
    return check


def overrun_clocks(work):
    """Strobe clocks of overruns at both stages, one clock before each bound."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids = handoff.grids(build)
    test = ClockTest(work)
    test.program(cfg)
    test.ring(5)
    test.reader(True)
    check = play_plan(test, cfg, OVERRUN_STEPS, 0x760, handoff.SEEDS[build.name])
    test.model(handoff.plan_timing(build, cfg), [step.kind for step in OVERRUN_STEPS], check)


# A stage B start 2 to B + 3 clocks before the bound gives an overrun that is ready from
# the clock of the result ahead's strobe back to B + 1 clocks before it, so the pause
# falls at every point of its write. Each refusal is followed by a dwell on a long grid,
# which is the result ahead of the next refusal. Every descriptor of a part is pushed
# before it plays, so a part has at most six refusals (13 descriptors).
PAUSE_PART = 6
PAUSE_SWEEPS = 2  # sweeps of the result ahead of a late or profile record


def pause_steps(offsets):
    steps = [handoff.Step(6, 0, 'first')]
    for offset in offsets:
        steps += [handoff.Step(3, 3, 'stage_b', offset, handoff.OVERRUN),
                  handoff.Step(2, 0, 'stage_a', handoff.FOLLOW)]
    return steps


def behind_result(test, cfg, grid, lead, seed, first_delay):
    """Part of a short dwell and the beats after it, moved so that a beat comes lead
    clocks before the dwell's strobe. Returns the part, its first line and that beat's
    line."""
    total = fm.latency(test.build, cfg.grids[grid], PAUSE_SWEEPS)
    part = lines(test.build, cfg, 64 + total // fm.BEAT_SPACING + 40, seed,
                 first_delay=first_delay)
    first = len(test.stream_beats)
    _, clocks = test.stamps(part)
    end = clocks[first + 63]
    after, extra = divmod(total - lead, fm.BEAT_SPACING)
    part[64].delay += extra
    line = first + 63 + after
    _, clocks = test.stamps(part)
    if clocks[line] != end + total - lead:
        raise SystemExit('beat %d comes at %d, planned %d' % (line, clocks[line],
                                                              end + total - lead))
    return part, first, line


def late_before(test, cfg, before, count, ident, seed, first_delay):
    """count descriptors made late by a PPS load, whose records are ready before clocks
    ahead of the strobe of the result queued ahead of them."""
    lead = before + fm.ERROR_READY['late'] + removal_offset(0)
    part, first, line = behind_result(test, cfg, 1, lead, seed, first_delay)
    stamps, _ = test.stamps(part)
    test.add(fm.Descriptor(dwell_id=ident, start_time=stamps[first], snapshots=64, sources=1,
                           sweeps=PAUSE_SWEEPS, profile=1), cfg)
    test.late_run(part, line, 0, count, ident + 1, cfg)
    test.play(part)
    return [fm.CMPL_RESULT] + [fm.CMPL_LATE] * count


def profile_before(test, good, bad, before, ident, seed, first_delay):
    """A profile record ready before clocks ahead of the strobe of the result ahead of
    it. The result's start applies a set that breaks the next descriptor's profile."""
    lead = before + fm.ERROR_READY['profile'] + START_CLOCKS
    part, first, line = behind_result(test, good, 2, lead, seed, first_delay)
    stamps, _ = test.stamps(part)
    test.program(good)
    test.add(fm.Descriptor(dwell_id=ident, start_time=stamps[first], snapshots=64, sources=1,
                           sweeps=PAUSE_SWEEPS, profile=2), bad)
    test.profile(line)
    test.add(fm.Descriptor(dwell_id=ident + 1, start_time=stamps[line], snapshots=64,
                           profile=1, sources=1, sweeps=4), bad)
    test.program(bad)
    test.play(part)
    return [fm.CMPL_RESULT, fm.CMPL_PROFILE]


def overrun_pause(work):
    """Strobe clocks of overruns and late records that are ready around the strobe of the
    result ahead of them."""
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids = handoff.grids(build)
    test = ClockTest(work)
    test.program(cfg)
    test.ring(5)
    test.reader(True)
    beats = test.record_beats

    # overruns
    offsets = list(range(-2, -beats - 4, -1))
    kinds = []
    checks = []
    for part, index in enumerate(range(0, len(offsets), PAUSE_PART)):
        steps = pause_steps(offsets[index:index + PAUSE_PART])
        checks.append(play_plan(test, cfg, steps, 0x780 + 0x10 * part,
                                handoff.SEEDS[build.name] + 20 * part,
                                1 if part == 0 else IDLE[build.name]))
        kinds += [step.kind for step in steps]

    # late records, one load a part, two records waiting together in the last
    delay = IDLE[build.name]
    for index, before in enumerate([0, 1, 2, beats - 1, beats, beats + 1, 3]):
        count = 2 if before == 3 else 1
        kinds += late_before(test, cfg, before, count, 0x7C0 + 4 * index, 360 + index, delay)
        delay = 1000

    # profile records, last because they leave the broken set active
    bad = broken(build, cfg, 1)
    for index, before in enumerate([0, 2, beats]):
        kinds += profile_before(test, cfg, bad, before, 0x7E0 + 4 * index, 370 + index, delay)

    def check(records):
        for step_check in checks:
            step_check(records)
    test.model(handoff.plan_timing(build, cfg), kinds, check)


TESTS = {
    'top_commit_boundary': commit_boundary,
    'top_error_clocks': error_clocks,
    'top_error_clocks_large': error_clocks,
    'top_late_load_phase': late_load_phase,
    'top_overrun_clocks': overrun_clocks,
    'top_overrun_clocks_large': overrun_clocks,
    'top_overrun_pause': overrun_pause,
    'top_overrun_pause_large': overrun_pause,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
