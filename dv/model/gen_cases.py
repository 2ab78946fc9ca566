#!/usr/bin/env python3
import argparse
import os
import sys
from dataclasses import dataclass, field
from typing import List

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE_DIR = os.path.join(ROOT, 'dv', 'tests', 'cases')

# Idle clocks between dwells, longer than either stage of the build.
DWELL_GAP = {'small': 20000, 'large': 40000}


@dataclass
class Case:
    name: str
    build: fm.Build
    beats: List[fm.Beat]
    descriptors: List[fm.Descriptor]
    cfg: fm.Config
    events: List[fm.Event] = field(default_factory=list)
    records: list = field(default_factory=list)
    details: dict = field(default_factory=dict)
    trace: object = None


# CONFIGURATIONS
def default_alpha(build):
    return [(fm.FULL_CIRCLE * n // build.n + 4500) % fm.FULL_CIRCLE for n in range(build.k)]


def small_grids():
    paper = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=16,
                    fine_step=20, fine_size=21)
    middle = fm.Grid(az_start=0, az_step=400, az_count=90, el_start=0, el_step=400, el_count=9,
                     mid_step=100, mid_size=9, fine_step=20, fine_size=11)
    sector = fm.Grid(az_start=30000, az_step=200, az_count=60, el_start=1000, el_step=200,
                     el_count=11, fine_step=20, fine_size=21)
    return [paper, middle, sector, paper]


def large_grids():
    target = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=46,
                     fine_step=10, fine_size=41)
    return [target, target, target, target]


def config(build, **thresh):
    grids = small_grids() if build.name == 'small' else large_grids()
    values = dict(auto_thresh=768, noise_floor=1 << 16, signal_floor=16, dead_floor=0,
                  depth_thresh=fm.code_of(2.0 ** -6), count_rule=0)
    values.update(thresh)
    return fm.Config(default_alpha(build), fm.Thresh(**values), grids)


# STREAM ASSEMBLY
def stream_gap(build):
    return DWELL_GAP[build.name]


class Stream:
    """Snapshot lines and descriptors of one case, built dwell by dwell."""

    def __init__(self, build):
        self.build = build
        self.beats = []
        self.descriptors = []
        self.stamp = 0

    def dwell(self, re, im, over, desc_fields, delay=None, gaps=()):
        if delay is None:
            delay = fm.BEAT_SPACING if self.beats else 1
        beats = fm.beats_from_samples(re, im, over, first_delay=delay, gaps=gaps)
        desc = fm.Descriptor(dwell_id=len(self.descriptors) + 1, start_time=self.stamp,
                             snapshots=re.shape[0], **desc_fields)
        self.descriptors.append(desc)
        self.beats += beats
        self.stamp += len(beats)
        return desc

    def gap(self):
        return stream_gap(self.build)


def emitter_samples(build, rho, alpha, emitters, count, snr_db, seed, amplitude=3000.0):
    rng = np.random.default_rng(seed)
    x = fm.synthesize(build, rho, alpha, emitters, count, snr_db, amplitude, rng)
    return fm.quantize_samples(x)


# CASES
def case_paper(name, seed=1):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=123.4, el=17.3, gamma=45.0, eta=15.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 100, 20.0, seed)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_two(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=40.0, el=8.0, gamma=30.0, eta=0.0),
                fm.Emitter(az=200.0, el=22.0, gamma=60.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 256, 20.0, 2)
    stream.dwell(re, im, over, dict(sources=0, sweeps=5))
    return stream, cfg, []


def case_three(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=10.0, el=5.0, gamma=20.0, eta=0.0),
                fm.Emitter(az=130.0, el=15.0, gamma=50.0, eta=0.0),
                fm.Emitter(az=250.0, el=25.0, gamma=80.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 512, 25.0, 3,
                                   amplitude=2000.0)
    stream.dwell(re, im, over, dict(sources=3, sweeps=6))
    return stream, cfg, []


def case_circular_linear(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=75.0, el=12.0, gamma=45.0, eta=90.0),
                fm.Emitter(az=290.0, el=20.0, gamma=35.0, eta=0.0, power_db=6.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 256, 20.0, 4,
                                   amplitude=2500.0)
    stream.dwell(re, im, over, dict(sources=2, sweeps=6))
    return stream, cfg, []


def case_pair_minimum(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=300.0, el=10.0, gamma=45.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 256, 20.0, 5,
                                   amplitude=6000.0)
    # Full-scale negative I and Q on both elements of pair 0 in two snapshots.
    for index in (50, 180):
        for channel in (0, build.k):
            re[index, channel] = fm.SAMPLE_MIN
            im[index, channel] = fm.SAMPLE_MIN
        over[index] = True
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_calibration(name):
    """Channel gain and phase errors, undone by the calibration coefficients."""
    build = fm.BUILDS['small']
    cfg = config(build)
    rng = np.random.default_rng(16)
    errors = rng.uniform(0.7, 1.3, build.n) * np.exp(1j * rng.uniform(-0.6, 0.6, build.n))
    inverse = 1.0 / errors
    cfg.cal = [(int(round(c.real * 65536)), int(round(c.imag * 65536))) for c in inverse]
    stream = Stream(build)
    emitter = fm.Emitter(az=140.0, el=18.0, gamma=45.0, eta=0.0)
    x = fm.synthesize(build, 3072, cfg.alpha, [emitter], 256, 25.0, 2500.0,
                      np.random.default_rng(17))
    re, im, over = fm.quantize_samples(x * errors)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_all_zero(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    zero = np.zeros((64, build.n), dtype=np.int64)
    none = np.zeros(64, dtype=bool)
    stream.dwell(zero, zero, none, dict(sources=2, sweeps=4))
    stream.dwell(zero, zero, none, dict(sources=0, sweeps=4), delay=stream.gap())
    return stream, cfg, []


def case_dead_channel(name):
    build = fm.BUILDS['small']
    cfg = config(build, dead_floor=0)
    stream = Stream(build)
    emitter = fm.Emitter(az=150.0, el=10.0, gamma=45.0, eta=0.0)
    for index, sources in enumerate((2, 0)):
        re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 128, 20.0, 60 + index)
        re[:, 3] = 0
        im[:, 3] = 0
        stream.dwell(re, im, over, dict(sources=sources, sweeps=5),
                     delay=None if index == 0 else stream.gap())
    return stream, cfg, []


def case_high_snr(name):
    build = fm.BUILDS['small']
    cfg = config(build, noise_floor=1 << 16, depth_thresh=fm.code_of(2.0 ** -8))
    stream = Stream(build)
    emitters = [fm.Emitter(az=60.0, el=10.0, gamma=30.0, eta=0.0),
                fm.Emitter(az=220.0, el=20.0, gamma=70.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 256, 60.0, 7,
                                   amplitude=4000.0)
    stream.dwell(re, im, over, dict(sources=0, sweeps=6))
    return stream, cfg, []


def case_seam(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=359.7, el=14.9, gamma=45.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 256, 25.0, 8)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_seam_last_column(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=358.2, el=20.3, gamma=45.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 256, 25.0, 15)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_el_edge(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=210.0, el=0.0, gamma=10.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 256, 25.0, 9)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5))
    return stream, cfg, []


def case_one_cell(name):
    build = fm.BUILDS['small']
    # The pair is 1.2 degrees apart, well inside the reset separation, so the case programs
    # four fine steps.
    cfg = config(build, merge_sep=4)
    stream = Stream(build)
    emitters = [fm.Emitter(az=100.4, el=12.4, gamma=30.0, eta=0.0),
                fm.Emitter(az=101.6, el=13.6, gamma=70.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 2048, 45.0, 10,
                                   amplitude=2500.0)
    stream.dwell(re, im, over, dict(sources=2, sweeps=8))
    return stream, cfg, []


def case_middle_pass(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=33.3, el=7.7, gamma=45.0, eta=0.0),
                fm.Emitter(az=181.1, el=23.3, gamma=20.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 256, 25.0, 11)
    stream.dwell(re, im, over, dict(sources=2, sweeps=6, profile=1))
    return stream, cfg, []


def case_sector(name):
    build = fm.BUILDS['small']
    cfg = config(build)
    stream = Stream(build)
    emitter = fm.Emitter(az=330.0, el=20.0, gamma=45.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 128, 25.0, 12)
    stream.dwell(re, im, over, dict(sources=1, sweeps=5, profile=2))
    return stream, cfg, []


def case_sequencing(name):
    """Decimation, a late descriptor, back-to-back starts, a dropped beat, a gap and a PPS load."""
    build = fm.BUILDS['small']
    cfg = config(build, auto_thresh=2048)
    emitter = fm.Emitter(az=250.0, el=15.0, gamma=45.0, eta=0.0)
    re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 6400, 30.0, 13)
    beats = fm.beats_from_samples(re, im, over, gaps={70})
    # A beat two clocks after its predecessor is dropped and flags the dwell.
    beats.insert(101, fm.Beat(2, 0, re[100].copy(), im[100].copy()))
    beats[102].delay = 2
    beats[6140].delay = stream_gap(build)
    stream = Stream(build)
    stream.beats = beats
    # Back-to-back dwells last longer than either stage, so none overruns.
    stream.descriptors = [
        fm.Descriptor(1, 0, 64, decim=2, sources=1, sweeps=5),
        fm.Descriptor(2, 10, 64, sources=1, sweeps=5),
        fm.Descriptor(3, 127, 3000, sources=1, sweeps=5),
        fm.Descriptor(4, 3127, 3000, sources=1, sweeps=5),
        fm.Descriptor(5, 7000, 64, sources=1, sweeps=5),
        fm.Descriptor(6, 9001, 64, sources=1, sweeps=5),
    ]
    # Dwell 2 starts inside dwell 1 and is late. Pending time 9000 loads with the beat of
    # line 6200, which makes dwell 5 late and starts dwell 6 one beat later.
    events = [fm.Event(0, fm.EVENT_ARM, 9000), fm.pps_after_line(beats, 6200)]
    return stream, cfg, events


def case_overrun(name):
    """Dwells that end while a stage is still busy with an earlier one."""
    build = fm.BUILDS['small']
    cfg = config(build, auto_thresh=2048)
    stream = Stream(build)
    emitter = fm.Emitter(az=120.0, el=15.0, gamma=45.0, eta=0.0)
    delays = [None, None, 6744, stream.gap()]
    for index, delay in enumerate(delays):
        re, im, over = emitter_samples(build, 3072, cfg.alpha, [emitter], 64, 30.0, 40 + index)
        stream.dwell(re, im, over, dict(sources=1, sweeps=5), delay=delay)
    return stream, cfg, []


def case_large_target(name):
    build = fm.BUILDS['large']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=20.0, el=10.0, gamma=30.0, eta=0.0),
                fm.Emitter(az=95.0, el=40.0, gamma=60.0, eta=0.0),
                fm.Emitter(az=170.0, el=25.0, gamma=45.0, eta=0.0),
                fm.Emitter(az=260.0, el=60.0, gamma=15.0, eta=0.0)]
    re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 1024, 20.0, 14,
                                   amplitude=1500.0)
    stream.dwell(re, im, over, dict(sources=4, sweeps=6))
    return stream, cfg, []


def case_large_back_to_back(name):
    build = fm.BUILDS['large']
    cfg = config(build)
    stream = Stream(build)
    emitters = [fm.Emitter(az=20.0, el=10.0, gamma=30.0, eta=0.0),
                fm.Emitter(az=170.0, el=25.0, gamma=45.0, eta=0.0)]
    for index in range(20):
        re, im, over = emitter_samples(build, 3072, cfg.alpha, emitters, 8192, 20.0,
                                       100 + index, amplitude=2000.0)
        stream.dwell(re, im, over, dict(sources=2, sweeps=6))
    # The queue holds 16, so the last dwells are pushed while earlier ones run.
    for index, desc in enumerate(stream.descriptors[12:]):
        desc.push_at = 8192 * index + 4096
    return stream, cfg, []


CASES = {
    'paper_small': case_paper,
    'two_emitters': case_two,
    'three_emitters': case_three,
    'circular_linear': case_circular_linear,
    'pair_minimum': case_pair_minimum,
    'calibration': case_calibration,
    'all_zero': case_all_zero,
    'dead_channel': case_dead_channel,
    'high_snr_auto': case_high_snr,
    'seam_valley': case_seam,
    'seam_last_column': case_seam_last_column,
    'el_edge_valley': case_el_edge,
    'one_cell_pair': case_one_cell,
    'middle_pass': case_middle_pass,
    'sector_grid': case_sector,
    'sequencing': case_sequencing,
    'overrun': case_overrun,
    'large_target': case_large_target,
    'large_back_to_back': case_large_back_to_back,
}

# Generated at test time into the build folder, too large to commit.
TEST_TIME = {'large_back_to_back'}

# Stage timing of the small build with grid profile 0 and five sweeps: stage B from the
# search unit's duration formula, the re-centre pass at reset and the polarization pass, stage A
# the rest of the measured latency. A margin of 1,000 clocks keeps every overrun decision of a
# case clear of these estimates.
SMALL_PROFILE0 = fm.StageTiming(
    handoff=30, stage_a=5300,
    stage_b=8650 + fm.recentre_pass(fm.BUILDS['small'], small_grids()[0])
    + fm.polar_pass(fm.BUILDS['small']), margin=1000)
TIMING = {'overrun': SMALL_PROFILE0, 'sequencing': SMALL_PROFILE0}


def build_case(name):
    stream, cfg, events = CASES[name](name)
    build = stream.build
    case = Case(name, build, stream.beats, stream.descriptors, cfg, events)
    case.records, case.details, case.trace = fm.run_case(build, case.beats, case.descriptors,
                                                         cfg, events, TIMING.get(name))
    return case


def write(case, base):
    fm.write_case(base, case.build, case.beats, case.descriptors, case.cfg, case.records,
                  case.events, case.details)


def main(argv=None):
    parser = argparse.ArgumentParser(description='Write the committed stimulus cases.')
    parser.add_argument('names', nargs='*')
    parser.add_argument('--out', default=CASE_DIR)
    parser.add_argument('--all', action='store_true', help='include the test-time cases')
    args = parser.parse_args(argv)
    names = args.names or [n for n in CASES if args.all or n not in TEST_TIME]
    os.makedirs(args.out, exist_ok=True)
    status = 0
    for name in names:
        case = build_case(name)
        write(case, os.path.join(args.out, name))
        if len(case.records) != len(case.descriptors):
            print('%s: %d records for %d descriptors' % (name, len(case.records),
                                                        len(case.descriptors)))
            status = 1
        for record in case.records:
            if record.margins:
                print('%s seq %d: decision near its threshold (%s), %s'
                      % (name, record.seq, ', '.join(sorted(set(record.margins))),
                         'not callable' if record.outcomes is None
                         else '%d other outcomes' % len(record.outcomes)))
                status |= record.outcomes is None
        summary = ' '.join('%d:%s' % (r.seq, describe(r)) for r in case.records)
        print('%-20s %s' % (name, summary))
    return status


def describe(record):
    if record.kind == fm.CMPL_LATE:
        return 'late'
    if record.kind == fm.CMPL_OVERRUN:
        return 'overrun'
    sources = ','.join('(%d,%d)' % (a, e) for a, e in zip(record.az, record.el))
    return 'M=%d r=%d f=%x %s' % (record.sources, record.dim, record.flags, sources)


if __name__ == '__main__':
    sys.exit(main())
