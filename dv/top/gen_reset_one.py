#!/usr/bin/env python3
import os
import random
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, REG  # noqa: E402
from gen_dwells import lines  # noqa: E402
from gen_ring import dump_stride, write_dump  # noqa: E402

EMITTERS = [fm.Emitter(az=30.0, el=20.0)]  # on a coarse point of the short profile
SNR_DB = 25.0
LENGTH = 64
SWEEPS = 2
DWELLS = 4
RING_LOG2 = 4
IDENT = 0xB00
SEEDS = {'small': 1700, 'large': 1800}
SWEEP_SEEDS = {'small': 41, 'large': 43}

# The stream command takes one clock, and a reset command drives rst_ni low at
# the edge after it starts, so the edge that samples it low is the second.
STREAM_CLOCKS = 1
RESET_LEAD = 2

# Reset of the clean pause between a checked dwell and the next traffic.
PAUSE_RESET = 4

# First register read in the first clock after each reset, in turn, then the rest.
FIRST_READS = [
    ('STATUS', 0, 0x1F), ('LEVELS', 32 << 16, 0xFFFFFFFF), ('RING_HEAD', 0, 0xFFFFFFFF),
    ('RING_ISSUE', 0, 0xFFFFFFFF), ('CNT_EXPORT_SKIP', 0, 0xFFFFFFFF),
    ('CNT_RECORDS', 0, 0xFFFFFFFF), ('TIME_LO', 0, 0xFFFFFFFF), ('LATENCY', 0, 0xFFFFFFFF),
    ('DESC_PUSH', 0, 0x107), ('PUSH_SEQ', 0, 0xFFFFFFFF), ('CTRL', 0, 0xFFFFFFFF),
    ('ERROR', 0, 0xFFFFFFFF), ('IRQ_STATUS', 0, 0xFFFFFFFF), ('EXPORT_BASE_LO', 0, 0xFFFFFFFF),
    ('DUMP_STRIDE', 0, 0xFFFFFFFF), ('RING_TAIL', 0, 0xFFFFFFFF),
    ('COUPLE_STATUS', 0, 0x107), ('AUTO_THRESH', 0x400, 0xFFFFFFFF)]
LATER_READS = ['STATUS', 'LEVELS', 'RING_ISSUE', 'CNT_EXPORT_SKIP']


@dataclass
class Bus:
    """Write channel knobs of the traffic ahead of a reset."""
    aw: int = 0
    w: int = 0
    b: int = 0
    latency: int = 0


@dataclass
class Point:
    clock: int  # stream clock whose edge samples rst_ni low
    what: str
    bus: Bus


def short_profile(build):
    cfg = ft.config(build)
    cfg.grids[0] = fm.Grid(az_start=1000, az_step=1000, az_count=6, el_start=1000,
                           el_step=1000, el_count=4, fine_step=100, fine_size=3,
                           recentre_along=0)
    if not fm.profile_valid(cfg.grids[0], build):
        raise SystemExit('the short profile is not valid')
    return cfg


def descriptor(seq, start):
    return fm.Descriptor(dwell_id=IDENT + seq, start_time=start, snapshots=LENGTH, sources=1,
                         sweeps=SWEEPS, dump=1, export=1)


# TRAFFIC AHEAD OF A RESET
class Traffic:
    """Four dwells pushed before the first beat, their starts spaced by the stage A
    bound, and the stage clocks of each counted from the launch of the stream."""

    def __init__(self, build, cfg):
        self.build = build
        self.grid = cfg.grids[0]
        self.terms = fm.latency_terms(build, cfg.grids[0], SWEEPS)
        bound = max(self.terms['stage_a'] - fm.stage_a_early(build),
                    self.terms['stage_b'] + fm.STAGE_B_GAP)
        spacing = -(-bound // fm.BEAT_SPACING)
        count = (DWELLS - 1) * spacing + LENGTH
        self.beats = lines(build, cfg, count, SEEDS[build.name], first_delay=fm.BEAT_SPACING,
                           emitters=EMITTERS, snr_db=SNR_DB)
        self.descriptors = [descriptor(seq, seq * spacing) for seq in range(DWELLS)]
        self.records, self.details, _ = fm.run_case(build, self.beats, self.descriptors, cfg,
                                                    timing=fm.dwell_timing(build, cfg))
        if [r.kind for r in self.records] != [fm.CMPL_RESULT] * DWELLS:
            raise SystemExit('the traffic is not %d results' % DWELLS)
        self.clocks = fm.line_clocks(self.beats)

    def first_beat(self, seq):
        return self.clocks[self.descriptors[seq].start_time]

    def last_beat(self, seq):
        return self.records[seq].end_clock

    def take(self, seq):
        return self.last_beat(seq) + self.terms['front'] - 3

    def handoff(self, seq):
        return self.records[seq].stages['handoff']

    def stage_b(self, seq):
        return self.records[seq].stages['start']

    def strobe(self, seq):
        return self.records[seq].stages['strobe']

    def step(self, seq, index):
        """First clock of a Jacobi step, after the load window that opens at the handoff."""
        n = self.build.n
        return self.handoff(seq) + n * (n + 1) // 2 + index * (n + 98)

    def jacobi_end(self, seq):
        return self.step(seq, SWEEPS * (self.build.n - 1))

    def coarse(self, seq):
        """First and last clock of the coarse codes, which the dump follows."""
        build, grid = self.build, self.grid
        pipeline = 56 + 4 * (build.spec_ii - 1) + fm.clog2(build.n) + fm.clog2(build.k)
        first = self.stage_b(seq) + 1 + pipeline
        codes = (grid.az_count + 2 * int(grid.full_circle)) * grid.el_count
        return first, first + build.spec_ii * codes

    def polarization(self, seq):
        return self.strobe(seq) - 1 - fm.polar_pass(self.build)


# SEGMENTS OF ONE SCRIPT
def follow(previous):
    """A test that carries on the script of the one before, for the records after a reset."""
    test = ft.TopTest(previous.work, previous.build)
    test.script = previous.script
    test.clock_budget = previous.clock_budget
    test.segments = previous.segments
    return test


def setup(test, cfg, bus=None):
    """Registers of the short profile, the ring, dump and export areas. Traffic ahead of a
    reset runs with the reader off and without bus jitter, so that nothing moves the clock
    of the reset."""
    s = test.script
    if bus is None:
        s.add('jitter', 20)
        s.add('bp', 10, 10, 10)
        s.add('blat', 0)
    else:
        s.add('jitter', 0)
        s.add('bp', bus.aw, bus.w, bus.b)
        s.add('blat', bus.latency)
    test.program(cfg)
    test.ring(RING_LOG2)
    test.dump(dump_stride(cfg))
    test.export()
    test.reader(bus is None)


def run_traffic(test, cfg, traffic, point):
    s = test.script
    setup(test, cfg, point.bus)
    for desc in traffic.descriptors:
        test.push(desc)
    s.note('reset at clock %d: %s' % (point.clock, point.what))
    test.stream(traffic.beats, wait=False)
    s.add('wait', point.clock - STREAM_CLOCKS - RESET_LEAD)
    # The strobes ahead of the reset are still checked, and the results the reset cuts
    # add nothing to the clock budget.
    budget = test.clock_budget + point.clock
    test.expect(traffic.records, traffic.details)
    test.clock_budget = budget


def reads_after_reset(test, index):
    s = test.script
    first = FIRST_READS[index % len(FIRST_READS)]
    s.rd(REG[first[0]], first[1], first[2])
    for name, value, mask in FIRST_READS:
        if name in LATER_READS and name != first[0]:
            s.rd(REG[name], value, mask)
    s.add('irq', 0)


def checked_dwell(build, cfg, seed):
    """Beats and model run of a clean dwell on the first seed from the one given whose
    result is one source clear of every threshold, and the seed after it."""
    desc = descriptor(0, 0)
    while True:
        beats = lines(build, cfg, LENGTH, seed, first_delay=fm.BEAT_SPACING,
                      emitters=EMITTERS, snr_db=SNR_DB)
        records, details, trace = fm.run_case(build, beats, [desc], cfg,
                                              timing=fm.dwell_timing(build, cfg),
                                              refine=ft.refine_result(build))
        record = records[0]
        seed += 1
        if record.kind == fm.CMPL_RESULT and record.sources == 1 and not record.margins:
            return desc, beats, records, details, trace, seed
        print('seed %d skipped: %d sources, margins %s'
              % (seed - 1, record.sources, record.margins))


def run_checked(test, cfg, index, seed, final):
    """One clean dwell after a reset, with its record, export and dump checked. Counts
    and sources of the last one are held to the acceptance conditions after the run. The
    check after the run reads only the records after the last reset, so the dwells before
    it are held to the model's own count and sources, which are clear of every threshold.
    Returns the next seed."""
    desc, beats, records, details, trace, seed = checked_dwell(test.build, cfg, seed)
    setup(test, cfg)
    test.push(desc)
    test.stream(beats, wait=False)
    test.expect(records, details, cfg=cfg if final else None)
    test.drops += len(trace.drops)
    test.wait_all()
    write_dump(test, cfg, details, 0, name='dump%d.txt' % index)
    test.final_checks()
    return seed


def run_points(work, cfg, traffic, points):
    """Traffic up to each reset of exactly one clock, then a checked dwell. A reset of a
    few clocks separates a checked dwell from the next traffic, so every traffic starts
    from reset with its own stream clocks."""
    build = traffic.build
    test = ft.TopTest(work, build)
    seed = SEEDS[build.name] + 100
    for index, point in enumerate(points):
        if index:
            test = follow(test)
            test.reset(PAUSE_RESET)
            test.script.rd(REG['LEVELS'], 32 << 16)
        run_traffic(test, cfg, traffic, point)
        test.save_expected('expected_traffic%d.txt' % index)
        test = follow(test)
        test.reset(1)
        reads_after_reset(test, index)
        final = index == len(points) - 1
        seed = run_checked(test, cfg, index, seed, final)
        if not final:
            test.save_expected('expected_dwell%d.txt' % index)
    test.save()
    for point in points:
        print('reset at clock %6d: %s' % (point.clock, point.what))


# RESET POINTS
def vectoring_points(traffic, seq, steps):
    """Points 4 to 28 clocks into each listed Jacobi step, six clocks apart. The
    vectoring runs in step clocks 2 to 30, so at least four points fall inside it even
    with the step two clocks off the estimate from the load window."""
    return [Point(traffic.step(seq, step) + offset,
                  'seq %d, Jacobi step %d, step clock %d' % (seq, step, offset), Bus())
            for step in steps for offset in range(4, 29, 6)]


def held_points(traffic, seq):
    """Points from the take of a dwell to 310 clocks after its strobe while its export is
    still being written, most of them with its record committed and held. Either every
    response comes 2,000 clocks after the record could go, or the address channel never
    opens."""
    build = traffic.build
    beats = fm.record_beats(build)
    strobe = traffic.strobe(seq)
    late = Bus(latency=strobe - traffic.take(seq) + beats + 2000)
    closed = Bus(aw=100)
    points = [Point(traffic.take(seq) + 60, 'seq %d export accepted, responses owed' % seq,
                    late),
              Point(strobe - 10, 'seq %d export open ahead of the strobe' % seq, late)]
    for bus, kind in ((late, 'responses owed'), (closed, 'address channel closed')):
        for offset in (0, beats // 2, beats + 2, beats + 40, beats + 300):
            points.append(Point(strobe + offset, 'seq %d strobe %+d, record held, %s'
                                % (seq, offset, kind), bus))
    return points


def pinned(work):
    """Resets of one clock with the vectoring of the second dwell part-way through a
    pair, in the first step of each sweep and the last step, and with the first dwell's
    export open and its record held. Each is followed by a checked dwell."""
    build = ft.build_of(work)
    cfg = short_profile(build)
    traffic = Traffic(build, cfg)
    steps = build.n - 1
    points = vectoring_points(traffic, 1, [0, steps, SWEEPS * steps - 1])
    points += held_points(traffic, 0)
    run_points(work, cfg, traffic, points)


def sweep_points(traffic, seed):
    """Points over the life of the second dwell: its beats, the front end, the export
    writes after the take, the load window, the Jacobi steps, ranking, the search of
    stage B, its coarse codes and dump writes, the polarization pass and the record write
    and burst. The third dwell accumulates and the first is searched and written
    meanwhile. Each phase gets its edges and three clocks drawn from a fixed seed."""
    build = traffic.build
    rng = random.Random(seed)
    seq = 1
    beats = fm.record_beats(build)
    phases = [
        ('accumulate', traffic.first_beat(seq) - 1, traffic.last_beat(seq)),
        ('front end', traffic.last_beat(seq) + 1, traffic.handoff(seq) - 1),
        ('export', traffic.take(seq), traffic.take(seq) + 160),
        ('load', traffic.handoff(seq), traffic.step(seq, 0) - 1),
        ('Jacobi', traffic.step(seq, 0), traffic.jacobi_end(seq) - 1),
        ('ranking', traffic.jacobi_end(seq), traffic.stage_b(seq) - 1),
        ('search', traffic.stage_b(seq), traffic.polarization(seq) - 1),
        ('dump', traffic.coarse(seq)[0], traffic.coarse(seq)[1] + 80),
        ('polarization', traffic.polarization(seq), traffic.strobe(seq) - 1),
        ('record', traffic.strobe(seq), traffic.strobe(seq) + beats + 60)]
    points = []
    for name, first, last in phases:
        clocks = {first, last} | {rng.randint(first, last) for _ in range(3)}
        for clock in sorted(clocks):
            points.append(Point(clock, 'seq %d %s' % (seq, name), Bus()))
    return points


def sweep(work):
    build = ft.build_of(work)
    cfg = short_profile(build)
    traffic = Traffic(build, cfg)
    run_points(work, cfg, traffic, sweep_points(traffic, SWEEP_SEEDS[build.name]))


TESTS = {
    'top_reset_one_clock': pinned,
    'top_reset_one_clock_large': pinned,
    'top_reset_one_sweep': sweep,
    'top_reset_one_sweep_large': sweep,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
