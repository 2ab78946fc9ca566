#!/usr/bin/env python3
import dataclasses
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import SPACING, finish, lines, standard  # noqa: E402

SNAPSHOTS = 64
EMITTER = fm.Emitter(az=250.0, el=12.0)
SEEDS = {'small': 1300, 'large': 1400}
CLEAR = 100  # least slack of every decision that a step does not aim at
FOLLOW = 300  # slack of a follow-up dwell against the stage A bound

RESULT, OVERRUN = fm.CMPL_RESULT, fm.CMPL_OVERRUN


@dataclasses.dataclass
class Step:
    sweeps: int
    profile: int
    place: str  # first, idle, stage_a or stage_b
    offset: int = 0  # clocks after the bound of the stage named by place
    kind: int = RESULT


def grids(build):
    """Two long searches (profiles 0 and 3) and two short ones (1 and 2) around the
    emitter."""
    if build.name == 'small':
        long_search = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200,
                              el_count=16, fine_step=20, fine_size=21)
        other = dataclasses.replace(long_search, fine_size=15)
    else:
        long_search = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200,
                              el_count=46, fine_step=10, fine_size=41)
        other = dataclasses.replace(long_search, fine_size=31)
    # The short searches take the smallest re-centre window, which keeps their stage B
    # shorter than stage A and fits their elevation spans.
    near = fm.Grid(az_start=24000, az_step=200, az_count=12, el_start=400, el_step=400,
                   el_count=5, fine_step=40, fine_size=3, recentre_along=3, recentre_across=3)
    wide = fm.Grid(az_start=22000, az_step=300, az_count=14, el_start=0, el_step=300,
                   el_count=6, fine_step=30, fine_size=5, recentre_along=3, recentre_across=3)
    return [long_search, near, wide, other]


# STAGE RULES
@dataclasses.dataclass
class Taken:
    handoff: int
    timing: fm.StageTiming

    @property
    def request(self):
        return self.handoff + self.timing.stage_a


def slacks(build, handoff, timing, stage_a, stage_b):
    """Clocks by which a handoff clears the stage A bound and its stage B start clears the
    stage B bound. A stage that took no dwell yet gives no slack."""
    slack_a = slack_b = None
    if stage_a is not None:
        slack_a = handoff - (stage_a.request - fm.stage_a_early(build))
    if stage_b is not None:
        slack_b = handoff + timing.stage_a - (stage_b.request + stage_b.timing.stage_b
                                              + fm.STAGE_B_GAP)
    return slack_a, slack_b


def outcome(slack_a, slack_b):
    if slack_a is not None and slack_a < 0:
        return OVERRUN, 'a'
    if slack_b is not None and slack_b < 0:
        return OVERRUN, 'b'
    return RESULT, None


def plan(build, cfg, steps):
    """Last-beat clock of every dwell, with each placement checked against the stage rules.
    A dwell that follows a refused one must give an overrun if the refusing stage had
    taken that dwell instead."""
    front = fm.latency_terms(build, None, 2)['front']
    ends = []
    stage_a = stage_b = None
    refused = None  # (stage, dwell) of the last refusal
    for index, step in enumerate(steps):
        timing = fm.stage_timing(build, cfg.grids[step.profile], step.sweeps)

        # handoff clock
        if step.place == 'first':
            handoff = 1 + 4 * (SNAPSHOTS - 1) + front
        elif step.place == 'idle':
            handoff = ends[-1] + SPACING[build.name] + front
        elif step.place == 'stage_a':
            handoff = stage_a.request - fm.stage_a_early(build) + step.offset
        else:
            handoff = (stage_b.request + stage_b.timing.stage_b + fm.STAGE_B_GAP + step.offset
                       - timing.stage_a)
        end = handoff - front
        if ends and end - ends[-1] < 4 * SNAPSHOTS:
            raise SystemExit('step %d ends %d clocks after the previous dwell'
                             % (index, end - ends[-1]))
        ends.append(end)

        # outcome and the slack of every other decision
        slack_a, slack_b = slacks(build, handoff, timing, stage_a, stage_b)
        kind, stage = outcome(slack_a, slack_b)
        if kind != step.kind:
            raise SystemExit('step %d: outcome %d, planned %d' % (index, kind, step.kind))
        aimed = {'stage_a': slack_a, 'stage_b': slack_b}.get(step.place)
        at_bound = step.place in ('stage_a', 'stage_b') and abs(step.offset) < CLEAR
        if at_bound and aimed != step.offset:
            raise SystemExit('step %d: slack %s, aimed at %d' % (index, aimed, step.offset))
        others = [s for name, s in (('stage_a', slack_a), ('stage_b', slack_b))
                  if s is not None and (name != step.place or not at_bound)]
        if stage != 'a' and any(s < CLEAR for s in others):
            raise SystemExit('step %d: another decision lies within %d clocks' % (index, CLEAR))
        if refused is not None:
            held, dwell = refused
            witness = slacks(build, handoff, timing, dwell if held == 'a' else stage_a,
                             dwell if held == 'b' else stage_b)
            if witness[0 if held == 'a' else 1] > -CLEAR:
                raise SystemExit('step %d does not show the refusal before it' % index)

        # the stages that took the dwell
        here = Taken(handoff, timing)
        refused = (stage, here) if stage else None
        if stage != 'a':
            stage_a = here
        if stage is None:
            stage_b = here
    return ends


def plan_timing(build, cfg):
    """Stage durations of a dwell from its own profile and sweeps."""
    def timing(dwell):
        return fm.stage_timing(build, cfg.grids[dwell.desc.profile], dwell.desc.sweeps)
    return timing


def stage_slot(record):
    """Record path slot of a result or an overrun, from the model's stage clocks."""
    stages = record.stages
    if record.kind == RESULT:
        return 'result', stages['strobe']
    cause = stages['handoff'] if stages['refused'] == 'a' else stages['start']
    return 'error', cause + fm.ERROR_READY[stages['refused']]


def beats_of(build, cfg, ends, seed):
    beats = []
    previous = 0
    for index, end in enumerate(ends):
        first = end - 4 * (SNAPSHOTS - 1)
        dwell = lines(build, cfg, SNAPSHOTS, seed + index, emitters=[EMITTER])
        dwell[0].delay = first - previous
        beats += dwell
        previous = end
    return beats


# TESTS
def handoff_test(work, steps, dwell_id):
    build = ft.build_of(work)
    cfg = ft.config(build)
    cfg.grids = grids(build)
    ends = plan(build, cfg, steps)
    beats = beats_of(build, cfg, ends, SEEDS[build.name])
    descriptors = [fm.Descriptor(dwell_id=dwell_id + index, start_time=SNAPSHOTS * index,
                                 snapshots=SNAPSHOTS, sources=1, sweeps=step.sweeps,
                                 profile=step.profile)
                   for index, step in enumerate(steps)]

    test = ft.TopTest(work, build)
    standard(test, cfg)
    records, _, _ = test.run_case(beats, descriptors, cfg, timing=plan_timing(build, cfg))
    kinds = [r.kind for r in records]
    if kinds != [step.kind for step in steps]:
        raise SystemExit('the model gives %s' % kinds)
    for record in records:
        if 'stage timing' in record.margins:
            raise SystemExit('seq %d lies near a decision (%s)'
                             % (record.seq, ', '.join(record.margins)))

    # latency of every result
    for record in records:
        if record.kind == RESULT:
            step = steps[record.seq]
            test.script.add('wait_strobes', record.seq + 1)
            test.script.rd(REG['LATENCY'], fm.latency(build, cfg.grids[step.profile],
                                                      step.sweeps))

    # strobe clock of every record, from its last beat
    try:
        vectors = fm.record_strobes(build, [stage_slot(record) for record in records])
    except ValueError as reason:
        raise SystemExit(str(reason))
    if len(vectors) != 1:
        raise SystemExit('overruns wait together for the record path')
    clocks = fm.line_clocks(beats)
    for record, strobe in zip(records, vectors.pop()):
        offset = strobe - clocks[record.end_line]
        test.script.add('strobe_at', record.seq, 'beat', record.end_line, offset, offset)
    test.wait_all()
    test.script.add('strobe_clocks')
    finish(test)


# Stage A alone, on short searches. The second dwell hands off one clock before the
# bound in the first sequence and on it in the second. Every refusal is followed by a
# dwell that overruns only if stage A had taken the refused one.
STAGE_A = [
    Step(8, 1, 'first'),
    Step(3, 2, 'stage_a', -1, OVERRUN),
    Step(2, 1, 'stage_a', FOLLOW),
    Step(8, 1, 'idle'),
    Step(3, 2, 'stage_a', 0),
    Step(6, 1, 'stage_a', -1, OVERRUN),
    Step(2, 2, 'stage_a', FOLLOW),
]

# Stage B, with stage A free. The follow-up after each refusal starts its search inside
# the search that the refused dwell would have run.
STAGE_B = [
    Step(6, 0, 'first'),
    Step(3, 3, 'stage_b', -1, OVERRUN),
    Step(2, 1, 'stage_a', FOLLOW),
    Step(6, 0, 'idle'),
    Step(3, 3, 'stage_b', 0),
    Step(2, 0, 'stage_b', -1, OVERRUN),
    Step(4, 1, 'stage_a', FOLLOW),
]

TESTS = {
    'top_handoff_stage_a': lambda work: handoff_test(work, STAGE_A, 0x900),
    'top_handoff_stage_a_large': lambda work: handoff_test(work, STAGE_A, 0x900),
    'top_handoff_stage_b': lambda work: handoff_test(work, STAGE_B, 0x980),
    'top_handoff_stage_b_large': lambda work: handoff_test(work, STAGE_B, 0x980),
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
