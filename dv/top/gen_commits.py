#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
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
        s.add('wait', SPACING[build.name])
    dwell_sets = [sets[used] for _, _, used in dwells]
    records, details, _ = test.model(descriptors, dwell_sets)
    if any(r.kind != fm.CMPL_RESULT for r in records):
        raise SystemExit('a dwell of the sweep is not a result')
    test.expect_sets(records, details, dwell_sets)
    test.reader(True)
    test.finish()


TESTS = {
    'top_commit_boundary': commit_boundary,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
