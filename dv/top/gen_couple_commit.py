#!/usr/bin/env python3
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG, RESP_OKAY, RESP_SLVERR  # noqa: E402
from gen_commits import COMMIT_REACH, LEAD, broken  # noqa: E402
from gen_review import ReviewTest, half_gain, identity, received, with_cal  # noqa: E402

# Idle clocks between separate dwells, longer than both stages on the coarse grid.
SPACING = {'small': 12000, 'large': 20000}
SNAPSHOTS = 128

# Back-to-back dwells of two sweeps, each longer than either stage on the coarse grid.
CHAIN_SNAPSHOTS = 1600

# Clocks from a dwell's first beat on s_axis to the load of a claimed coupling set, and
# to the first clock in which a coupling write takes effect again.
LOAD_CLOCKS = 11
FREE_CLOCKS = 13

STATUS = REG['COUPLE_STATUS']
SEQ = REG['COUPLE_SEQ']
ARMED = ft.COUPLE_ARMED
WAITING = ft.COUPLE_WAITING
FROZEN = ft.COUPLE_FROZEN
CLAIMED = ft.COUPLE_CLAIMED
STATUS_MASK = ARMED | WAITING | FROZEN | CLAIMED
COEF_MASK = (1 << fm.COEF_W) - 1


# SETS
def coarse(build):
    """A coarse grid that keeps the search stage short in both builds."""
    cfg = ft.config(build)
    cfg.grids[0] = fm.Grid(az_start=0, az_step=300, az_count=120, el_start=0, el_step=300,
                           el_count=11, fine_step=20, fine_size=15)
    return cfg


def coupling_set(build, seed, spread=0.08):
    """A full complex set near a scaled identity: diagonal gains of 0.8 to 1.0 at up to
    30 degrees, and every other coefficient up to about spread in each part."""
    rng = np.random.default_rng(seed)
    scale = 1 << fm.COEF_FRAC
    rows = []
    for m in range(build.n):
        row = []
        for n in range(build.n):
            if m == n:
                value = rng.uniform(0.8, 1.0) * np.exp(1j * np.radians(rng.uniform(-30, 30)))
            else:
                value = complex(rng.uniform(-spread, spread), rng.uniform(-spread, spread))
            row.append((int(round(value.real * scale)), int(round(value.imag * scale))))
        rows.append(row)
    return rows


def with_couple(cfg, couple, cal=None):
    other = with_cal(cfg, cal if cal is not None else identity(cfg_build(cfg)))
    other.couple = None if couple is None else [list(row) for row in couple]
    return other


def cfg_build(cfg):
    return fm.BUILDS['large' if len(cfg.alpha) == fm.BUILDS['large'].k else 'small']


def changed(couple, m, n, part, value):
    """A copy of a coupling set with one part of one coefficient replaced."""
    other = [list(row) for row in couple]
    entry = list(other[m][n])
    entry[part] = value
    other[m][n] = tuple(entry)
    return other


def signed(value):
    value &= COEF_MASK
    return value - (1 << fm.COEF_W) if value >> (fm.COEF_W - 1) else value


class CoupleTest(ReviewTest):
    """Dwells with exports, one stream segment each, with timed accesses from the clock of
    each dwell's first beat."""

    def __init__(self, work, chain=False):
        build = ft.build_of(work)
        super().__init__(work, build)
        self.plain = coarse(build)
        self.descriptors = []
        self.dwell_sets = []
        self.chain = chain
        self.last_claim = 0
        self.rivals = []  # further coupling sets that each export must tell from its own
        self.segment_first = 0  # first line of the last segment
        self.segment_delay = LEAD  # clocks from that segment's launch to its first beat
        self.script.add('jitter', 0)

    def setup(self, cfg):
        self.program_set(cfg, commit=False)
        self.write_couple(cfg.couple, wait=False)
        self.script.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
        self.ring(5)
        self.export()
        self.reader(False)

    # TIMED ACCESSES
    def launch(self, line):
        """Clocks from the launch of the last segment to a line of it."""
        return self.segment_delay + sum(b.delay for b in self.beats[self.segment_first + 1:
                                                                     line + 1])

    def write_at(self, line, offset, addr, data, resp=RESP_OKAY, w_offset=None):
        w_offset = offset if w_offset is None else w_offset
        self.script.add('wr_at', line, self.launch(line), offset, w_offset, '%03x' % addr,
                        '%x' % (data & 0xFFFFFFFF), '%x' % resp)

    def read_at(self, line, offset, addr, expected, mask=0xFFFFFFFF, resp=RESP_OKAY):
        self.script.add('rd_at', line, self.launch(line), offset, '%03x' % addr,
                        '%x' % expected, '%x' % mask, '%x' % resp)

    def commit_at(self, line, offset):
        self.script.add('commit_at', line, self.launch(line), offset, offset)

    def play(self, part, first_delay):
        self.segment_first = len(self.beats)
        self.segment_delay = first_delay
        self.segment(part, wait=False, first_delay=first_delay)

    def entry_at(self, first, offset, m, n, part, value, resp):
        """A timed write of one part of a coefficient. A refused write leaves the pending set
        as it was."""
        self.write_at(first, offset, fm.couple_address(self.build, m, n, part == 1),
                      value & COEF_MASK, resp)
        if resp == RESP_OKAY:
            self.couple_pending = changed(self.pending(), m, n, part, signed(value))

    # COUPLING ENTRIES
    def pending(self):
        if self.couple_pending is None:
            return fm.couple_identity(self.build.n)
        return self.couple_pending

    def write_entry(self, m, n, part, value, resp=RESP_OKAY):
        self.script.wrx(fm.couple_address(self.build, m, n, part == 1), value & COEF_MASK, 0xF,
                        resp)
        if resp == RESP_OKAY:
            self.couple_pending = changed(self.pending(), m, n, part, signed(value))

    def read_entry(self, m, n, part):
        self.script.rd(fm.couple_address(self.build, m, n, part == 1),
                       self.pending()[m][n][part] & COEF_MASK)

    def status(self, value):
        self.script.rd(STATUS, value, STATUS_MASK)

    # DWELLS
    def dwell(self, used, timed=None, claims=True, snapshots=SNAPSHOTS, seed=None,
              wait=True, sweeps=6, desc=None):
        """A dwell with its export that uses the set used. timed(first) adds the accesses
        held to its first beat. claims says whether its start claims a coupling set. A
        descriptor given is already pushed."""
        build = self.build
        index = len(self.descriptors)
        first = len(self.beats)
        if desc is None:
            desc = fm.Descriptor(dwell_id=0x600 + index, start_time=first, snapshots=snapshots,
                                 sources=1, sweeps=sweeps, export=1, push_at=first)
            self.push(desc)
        self.descriptors.append(desc)
        self.dwell_sets.append(used)
        part = received(build, self.plain, desc.snapshots, 500 + index if seed is None else seed,
                        first_delay=1 if first == 0 else
                        (fm.BEAT_SPACING if self.chain else SPACING[build.name]))
        self.play(part, LEAD if not self.chain or first == 0 else fm.BEAT_SPACING)
        if timed is not None:
            timed(first)
        if claims:
            self.last_claim = index
        if wait:
            self.script.add('wait_stream')
            if not self.chain:
                self.script.add('wait', SPACING[build.name])
        return first

    def model_all(self, kinds=None):
        records, details, trace = fm.run_case(self.build, self.beats, self.descriptors,
                                              self.dwell_sets,
                                              refine=ft.refine_result(self.build))
        self.drops += len(trace.drops)
        found = [r.kind for r in records]
        want = kinds or [fm.CMPL_RESULT] * len(self.descriptors)
        if found != want:
            raise SystemExit('records %s, planned %s' % (found, want))
        self.expect_sets(records, details, self.dwell_sets)
        self.discriminate(records, details)
        return records, details

    def discriminate(self, records, details):
        """Every export must tell the dwell's coupling set from each other set of the test,
        or it shows nothing about which set the dwell used."""
        sets = []
        for couple in [cfg.couple for cfg in self.dwell_sets] + self.rivals:
            if couple not in sets:
                sets.append(couple)
        for record in records:
            if record.export is None:
                continue
            dwell = details[record.seq][0]
            used = self.dwell_sets[record.seq]
            raw = ([b.re for b in dwell.takes], [b.im for b in dwell.takes])
            own = fm.covariance(self.build, fm.real_transform(self.build, dwell.re, dwell.im))
            for couple in sets:
                if couple == used.couple:
                    continue
                other = copy.copy(used)
                other.couple = couple
                re, im, _ = fm.front_end(raw[0], raw[1], other)
                r = fm.covariance(self.build, fm.real_transform(self.build, re, im))
                if np.array_equal(np.asarray(r), np.asarray(own)):
                    raise SystemExit('the export of seq %d does not tell its coupling set '
                                     'from another' % record.seq)
        print('every export tells its coupling set from the %d others' % (len(sets) - 1))

    def close(self, kinds=None):
        self.model_all(kinds)
        self.reader(True)
        self.finish()


# COMMIT AT A DWELL'S FIRST BEAT
def commit_boundary(work):
    """CFG_COMMIT of a new calibration and coupling set with its later handshake at the
    last clock that still reaches the dwell, one clock later, and with the address and
    data handshakes apart. A commit that misses its dwell stays armed, keeps the coupling
    set frozen, and is claimed by the next dwell."""
    test = CoupleTest(work)
    build = test.build
    s = test.script
    sets = [with_couple(test.plain, coupling_set(build, 11)),
            with_couple(test.plain, coupling_set(build, 12), half_gain(build))]
    cases = [(0, 0), (1, 1), (-3, 0), (0, -3), (1, -2), (-2, 1), (0, 1)]

    test.setup(sets[0])
    test.dwell(sets[0])
    s.rd(SEQ, 0)
    current = 0
    for aw, w in cases:
        target = 1 - current
        reaches = max(aw, w) <= 0
        test.write_cal(sets[target].cal)
        test.write_couple(sets[target].couple, wait=False)
        s.note('commit handshakes %+d and %+d clocks from the boundary' % (aw, w))

        def timed(first, aw=aw, w=w):
            s.add('commit_at', first, test.launch(first), COMMIT_REACH + aw, COMMIT_REACH + w)
        index = len(test.descriptors)
        test.dwell(sets[target] if reaches else sets[current], timed, claims=reaches)
        if reaches:
            test.status(CLAIMED)
            s.rd(SEQ, index)
        else:
            # the missed commit is still armed and keeps the coupling set frozen
            s.rd(REG['CFG_COMMIT'], 1)
            test.status(ARMED | FROZEN | CLAIMED)
            s.rd(SEQ, test.last_claim)
            test.write_entry(0, 1, 0, 0x777, RESP_SLVERR)
            test.read_entry(0, 1, 0)
            test.dwell(sets[target])
            test.status(CLAIMED)
            s.rd(SEQ, index + 1)
        current = target
    test.close()


# COMMIT WHILE A DWELL RUNS
def commit_running(work):
    """A new coupling set written and committed while a dwell runs: the dwell keeps its set
    to its last beat and the next dwell takes the new one. Writes while a dwell runs without
    a commit reach only the pending set, and no dwell uses them until a commit."""
    test = CoupleTest(work)
    build = test.build
    s = test.script
    snapshots = 512 if build.name == 'small' else 1024
    late = 4 * snapshots - 200  # commit clocks after the first beat, ahead of the last
    sets = [with_couple(test.plain, coupling_set(build, 21)),
            with_couple(test.plain, coupling_set(build, 22), half_gain(build)),
            with_couple(test.plain, coupling_set(build, 23))]

    test.setup(sets[0])

    def rewrite(first):
        # after the load every write is taken, then the commit comes before the last beat
        s.add('wait', LEAD + FREE_CLOCKS + 20)
        test.write_cal(sets[1].cal)
        test.write_couple(sets[1].couple, wait=False)
        test.commit_at(first, late)
        test.status(ARMED | FROZEN | CLAIMED)
        test.write_entry(1, 0, 1, 0x1111, RESP_SLVERR)
        test.read_entry(1, 0, 1)
    test.dwell(sets[0], rewrite, snapshots=snapshots)
    s.rd(SEQ, 0)

    def no_commit(first):
        # the pending set changes while the dwell runs, with no commit
        s.add('wait', LEAD + FREE_CLOCKS + 20)
        test.write_couple(sets[2].couple, wait=False)
        test.status(CLAIMED)
    test.dwell(sets[1], no_commit, snapshots=snapshots)
    s.rd(SEQ, 1)
    test.read_couple()
    test.dwell(sets[1], claims=False, snapshots=snapshots)
    s.rd(SEQ, 1)
    test.write_cal(sets[2].cal)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(sets[2], snapshots=snapshots)
    s.rd(SEQ, 3)
    test.close()


# WRITES WHILE THE COUPLING SET IS FROZEN
def frozen_writes(work):
    """Coupling writes while a commit is armed and while a claimed set waits for its load
    are refused and change nothing. The load comes LOAD_CLOCKS after the first beat, a
    write that takes effect up to FREE_CLOCKS - 1 after it is refused, and one that takes
    effect FREE_CLOCKS after it is accepted. COUPLE_STATUS is read across that span, and a
    second commit before the load keeps the freeze until a later dwell claims it."""
    test = CoupleTest(work)
    build = test.build
    s = test.script
    a_set = coupling_set(build, 31)
    b_set = coupling_set(build, 32)
    c_set = coupling_set(build, 33)
    last = build.n - 1
    cfg = test.plain

    # armed before any start
    test.setup(with_couple(cfg, a_set))
    s.rd(REG['CFG_COMMIT'], 1)
    test.status(ARMED | FROZEN)
    s.rd(SEQ, 0)
    test.write_entry(0, 1, 0, 0x4321, RESP_SLVERR)
    test.write_entry(last, last, 1, -0x4321, RESP_SLVERR)
    test.read_entry(0, 1, 0)
    test.read_entry(last, last, 1)

    # armed before the start, claimed and waiting for the load, then loaded
    def waiting(first):
        test.read_at(first, 0, STATUS, ARMED | FROZEN, STATUS_MASK)
        test.read_at(first, 7, STATUS, WAITING | FROZEN | CLAIMED, STATUS_MASK)
        test.read_at(first, 16, STATUS, CLAIMED, STATUS_MASK)
    test.dwell(with_couple(cfg, a_set), waiting)
    test.status(CLAIMED)
    s.rd(SEQ, 0)
    s.rd(REG['CFG_COMMIT'], 0)

    # refused after the claim, in the middle, in the clock of the load and in the last
    # clock of the freeze
    test.write_couple(b_set, wait=False)
    entry = (2, 3, 0)
    value = 0x0ABCD
    for offset in (6, LOAD_CLOCKS - 1, FREE_CLOCKS - 2):
        s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
        test.dwell(with_couple(cfg, b_set),
                   lambda first, offset=offset: test.entry_at(first, offset, *entry, value,
                                                              RESP_SLVERR))
        test.read_entry(*entry)
        test.status(CLAIMED)

    # the first write taken, while the dwell that claimed the set keeps it
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(with_couple(cfg, b_set),
               lambda first: test.entry_at(first, FREE_CLOCKS - 1, *entry, value, RESP_OKAY))
    test.read_entry(*entry)
    test.status(CLAIMED)
    s.rd(SEQ, test.last_claim)
    b_written = test.pending()

    # the written value reaches no dwell until a commit
    test.dwell(with_couple(cfg, b_set), claims=False)
    s.rd(SEQ, test.last_claim)

    # a second commit before the load arms again: the writes stay refused after the load,
    # and the next dwell loads the same set once more
    def second(first):
        test.write_at(first, 6, REG['CFG_COMMIT'], ft.COMMIT_ARM)
        test.entry_at(first, FREE_CLOCKS + 2, *entry, 0x1357, RESP_SLVERR)
        test.read_at(first, FREE_CLOCKS + 10, STATUS, ARMED | FROZEN | CLAIMED, STATUS_MASK)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(with_couple(cfg, b_written), second)
    s.rd(REG['CFG_COMMIT'], 1)
    test.status(ARMED | FROZEN | CLAIMED)
    s.rd(SEQ, test.last_claim)
    test.read_entry(*entry)
    test.dwell(with_couple(cfg, b_written))
    test.status(CLAIMED)
    s.rd(SEQ, test.last_claim)

    # a write just before a commit is in the armed set, and one just after is refused
    test.write_couple(c_set, wait=False)
    test.write_entry(0, 0, 0, 0x0C000)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.write_entry(0, 0, 0, 0x0D000, RESP_SLVERR)
    test.dwell(with_couple(cfg, test.pending()))
    s.rd(SEQ, test.last_claim)
    test.read_couple()
    test.close()


# CANCEL
def cancel(work):
    """A cancel before any start claims the commit disarms it: the next dwell keeps the old
    calibration and coupling sets and coupling writes are taken again. A cancel after the
    claim does nothing, and the claimed set is loaded. A cancel that takes effect in the
    clock of the start finds nothing armed, and one a clock earlier disarms."""
    test = CoupleTest(work)
    build = test.build
    s = test.script
    a_set = coupling_set(build, 41)
    b_set = coupling_set(build, 42)
    old = with_couple(test.plain, a_set)

    test.setup(old)
    test.dwell(old)

    # before a claim
    test.write_cal(half_gain(build))
    test.write_couple(b_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.status(ARMED | FROZEN | CLAIMED)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_CANCEL)
    s.rd(REG['CFG_COMMIT'], 0)
    s.rd(REG['STATUS'], 0, 1 << 4)
    test.status(CLAIMED)
    test.write_entry(3, 1, 1, 0x2468)
    test.read_entry(3, 1, 1)
    test.dwell(old, claims=False)
    s.rd(SEQ, 0)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    new = with_couple(test.plain, test.pending(), half_gain(build))
    test.dwell(new)
    s.rd(SEQ, 2)

    # after a claim, before the load
    test.write_cal(identity(build))
    test.write_couple(a_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(old, lambda first: test.write_at(first, 6, REG['CFG_COMMIT'],
                                                 ft.COMMIT_CANCEL))
    s.rd(REG['CFG_COMMIT'], 0)
    test.status(CLAIMED)
    s.rd(SEQ, 3)

    # a cancel that takes effect in the clock of the start
    test.write_cal(half_gain(build))
    test.write_couple(b_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    other = with_couple(test.plain, b_set, half_gain(build))
    test.dwell(other, lambda first: test.write_at(first, COMMIT_REACH + 1, REG['CFG_COMMIT'],
                                                   ft.COMMIT_CANCEL))
    s.rd(REG['CFG_COMMIT'], 0)
    test.status(CLAIMED)
    s.rd(SEQ, 4)

    # and one a clock earlier, which disarms ahead of the start
    test.write_cal(identity(build))
    test.write_couple(a_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(other, lambda first: test.write_at(first, COMMIT_REACH, REG['CFG_COMMIT'],
                                                   ft.COMMIT_CANCEL), claims=False)
    s.rd(REG['CFG_COMMIT'], 0)
    test.status(CLAIMED)
    s.rd(SEQ, 4)
    test.read_couple()
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.dwell(old)
    s.rd(SEQ, 6)
    test.close()


# PROFILE RECORD AT A START
def profile_start(work):
    """A start whose profile is not valid in the armed set gives a profile record and
    claims nothing: the commit stays armed, no claimed set waits, and COUPLE_SEQ keeps its
    value. The next valid start claims the set. Once before any claim since reset, once
    after one."""
    test = CoupleTest(work)
    build = test.build
    s = test.script
    test.profile_checks = True
    good = test.plain
    good.grids[1] = copy.deepcopy(good.grids[0])
    bad = broken(build, good, 1)
    a_set = coupling_set(build, 51)
    b_set = coupling_set(build, 52)
    snapshots = SNAPSHOTS
    lead = 16  # beats from the refused start to the next dwell's first beat
    kinds = []

    def round_trip(couple, claimed, seq_before):
        """Push D on profile 1 while it is valid, break the profile with a second commit,
        and play D's start beat and, lead beats later, E on profile 0."""
        first = len(test.beats)
        part = received(build, good, lead + snapshots, 560 + first,
                        first_delay=1 if first == 0 else SPACING[build.name])
        index = len(test.descriptors)
        d = fm.Descriptor(dwell_id=0x680 + index, start_time=first, snapshots=64, profile=1,
                          sources=1, sweeps=6, export=1, push_at=first)
        e = fm.Descriptor(dwell_id=0x681 + index, start_time=first + lead, snapshots=snapshots,
                          sources=1, sweeps=6, export=1, push_at=first)
        test.push(d)
        test.push(e)
        test.write_grid(1, bad.grids[1])
        s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
        test.status(ARMED | FROZEN | claimed)
        test.play(part, LEAD)
        # between the refused start and E's start nothing is claimed
        test.read_at(first, 8, STATUS, ARMED | FROZEN | claimed, STATUS_MASK)
        test.read_at(first, 16, SEQ, seq_before)
        test.read_at(first + lead, 7, STATUS, WAITING | FROZEN | CLAIMED, STATUS_MASK)
        s.add('wait_stream')
        s.add('wait', SPACING[build.name])
        test.descriptors += [d, e]
        used = with_couple(bad, couple)
        test.dwell_sets += [used, used]
        kinds.extend([fm.CMPL_PROFILE, fm.CMPL_RESULT])
        test.status(CLAIMED)
        s.rd(SEQ, index + 1)
        s.rd(REG['CFG_COMMIT'], 0)

    # before any claim since reset
    test.program_set(with_couple(good, a_set), commit=False)
    test.write_couple(a_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    test.ring(5)
    test.export()
    test.reader(False)
    round_trip(a_set, 0, 0)

    # after a claim
    test.write_grid(1, good.grids[1])
    test.write_couple(b_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    round_trip(b_set, CLAIMED, 1)
    test.close(kinds)


# ALTERNATING SETS BACK TO BACK
def alternate(work):
    """Back-to-back dwells on two coupling sets in turn. After each load the next set is
    written and committed while the dwell runs, and the commit lands before the dwell's
    last beat, so the next dwell starts on the beat after it. COUPLE_SEQ is read after each
    claim."""
    test = CoupleTest(work, chain=True)
    build = test.build
    s = test.script
    sets = [with_couple(test.plain, coupling_set(build, 61)),
            with_couple(test.plain, coupling_set(build, 62))]
    count = 6
    commit = 4 * CHAIN_SNAPSHOTS - 100

    test.setup(sets[0])
    descriptors = [fm.Descriptor(dwell_id=0x6C0 + index, start_time=CHAIN_SNAPSHOTS * index,
                                 snapshots=CHAIN_SNAPSHOTS, sources=1, sweeps=2, export=1)
                   for index in range(count)]
    for desc in descriptors:
        test.push(desc)
    for index in range(count):
        used = sets[index % 2]
        following = sets[(index + 1) % 2]

        def timed(first, index=index, following=following):
            test.read_at(first, 20, SEQ, index)
            test.read_at(first, 28, STATUS, CLAIMED, STATUS_MASK)
            if index + 1 < count:
                test.write_couple(following.couple, wait=False)
                test.commit_at(first, commit)
        test.dwell(used, timed, desc=descriptors[index])
    test.close()


# RESET
def reset(work):
    """Accesses in the first clock after reset, to the coupling window, COUPLE_STATUS and
    CFG_COMMIT. Then a reset while a dwell runs, with one set active and another pending:
    both sets come back as the identity, read back and seen in the export of the next
    dwell."""
    build = ft.build_of(work)
    a_set = coupling_set(build, 71)
    b_set = coupling_set(build, 72)
    c_set = coupling_set(build, 73)
    first = CoupleTest(work)
    s = first.script
    window = fm.couple_address(build, 0, 0)
    entry = fm.couple_address(build, 2, 3, True)
    first.reset(4)
    s.rd(window, 1 << fm.COEF_FRAC)
    first.reset(5)
    s.wr(entry, 0x3FFFF)
    s.rd(entry, 0x3FFFF)
    s.rd(window, 1 << fm.COEF_FRAC)
    first.reset(3)
    s.rd(entry, 0)
    s.rd(STATUS, 0)
    first.reset(6)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    s.rd(STATUS, ARMED | FROZEN)
    s.wrx(entry, 0x12345, 0xF, RESP_SLVERR)
    s.rd(entry, 0)
    first.reset(2)
    s.rd(STATUS, 0)
    s.wr(entry, 0x12345)
    s.rd(entry, 0x12345)
    # random values on every input during reset, then the whole window
    first.reset(30, scramble=True)
    s.rd(STATUS, 0)
    first.read_couple()

    # a dwell on A, then B written and armed
    first.rivals = [None, b_set, c_set]
    first.setup(with_couple(first.plain, a_set))
    first.dwell(with_couple(first.plain, a_set))
    first.write_couple(b_set, wait=False)
    s.wr(REG['CFG_COMMIT'], ft.COMMIT_ARM)
    first.model_all()
    first.reader(True)
    first.wait_all()
    first.save_expected('expected0.txt')

    # B is claimed and loaded by a dwell that the reset cuts, after C was written
    test = CoupleTest(work)
    test.script.lines = first.script.lines
    test.clock_budget = first.clock_budget
    test.segments = first.segments
    test.beats = list(first.beats)
    test.pushed = first.pushed
    test.couple_pending = first.couple_pending
    s = test.script
    test.reader(False)
    test.push(fm.Descriptor(dwell_id=0x6E0, start_time=len(test.beats), snapshots=1024,
                            sources=1, sweeps=6, export=1))
    test.play(received(build, test.plain, 1024, 580), LEAD)
    s.add('wait', LEAD + 200)
    test.status(CLAIMED)
    s.rd(SEQ, 1)
    test.write_couple(c_set, wait=False)
    s.add('wait', 200)
    test.reset(10)
    test.descriptors = []
    test.dwell_sets = []
    test.rivals = [a_set, b_set, c_set]
    s.rd(window, 1 << fm.COEF_FRAC)
    test.status(0)
    s.rd(SEQ, 0)
    s.rd(REG['CFG_COMMIT'], 0)
    test.read_couple()
    test.setup(test.plain)
    test.status(ARMED | FROZEN)
    test.dwell(with_couple(test.plain, None))
    test.status(CLAIMED)
    s.rd(SEQ, 0)
    test.close()


TESTS = {
    'top_couple_commit_boundary': commit_boundary,
    'top_couple_commit_running': commit_running,
    'top_couple_frozen_writes': frozen_writes,
    'top_couple_cancel': cancel,
    'top_couple_profile_start': profile_start,
    'top_couple_alternate': alternate,
    'top_couple_reset': reset,
}


def main(work):
    name = ft.test_name(work)
    TESTS[name[:-len('_large')] if name.endswith('_large') else name](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
