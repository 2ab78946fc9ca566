#!/usr/bin/env python3
import argparse
import concurrent.futures
import dataclasses
import itertools
import json
import math
import multiprocessing
import os
import struct
import sys
from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np
import scipy.linalg

# BUILDS AND FORMATS
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
ACC_W = 50
MANT_W = 24
MANT_LIMIT = (1 << (MANT_W - 1)) - 1
JAC_FRAC = 4
EIG_W = 32
EVEC_W = 26
EVEC_FRAC = 24
VEC_W = 18  # steering terms, pointing cosines and sines
VEC_FRAC = 17
VEC_LIMIT = (1 << VEC_FRAC) - 1
G_FRAC = 21  # pointing terms cos^2, cos sin, sin^2
COL_FRAC = 24  # folded subspace columns
COL_W = COL_FRAC + 1
GUARD_SHIFT = 19  # folded products are scaled by 1 - 2^-GUARD_SHIFT
RECIP_W = 32
PCODE_W = 32
PCODE_FRAC = 24
PCODE_BIAS = 160
PCODE_MAX = (1 << PCODE_W) - 1
PCODE_MIN = 1 << PCODE_FRAC  # smallest nonzero code, E = 1 and F = 0
RHO_FRAC = 12
COEF_W = 18
COEF_FRAC = 16
FULL_CIRCLE = 36000
ZENITH = 9000
BEAT_SPACING = 4
CAL_LATENCY = 7
COUPLE_LATENCY = 13
N_LIMIT = 16
M_LIMIT = 6

FLAG_LATE = 0
FLAG_OVERRUN = 1
FLAG_GAP = 2
FLAG_OVERRANGE = 3
FLAG_TIME_LOAD = 4
FLAG_RATE = 5
FLAG_DEAD = 6
FLAG_ZERO = 7
FLAG_DUMP_CUT = 8
FLAG_DETG_LOW = 9
FLAG_NOISE_FORM = 10
FLAG_PROFILE = 11
FLAG_EXPORT_SKIP = 12
FLAG_EXPORT_ERROR = 13
FLAG_TRACK = 14
FLAG_SEEDS_EMPTY = 15
# results with M = 0 and one of these flags leave the seed table as it is
SEED_KEEP_FLAGS = (1 << FLAG_DEAD) | (1 << FLAG_ZERO) | (1 << FLAG_DETG_LOW)

CMPL_RESULT = 0
CMPL_LATE = 1
CMPL_OVERRUN = 2
CMPL_PROFILE = 3

TUSER_GAP = 1
TUSER_OVERRANGE = 2

EVENT_ARM = 1
EVENT_DISARM = 2
EVENT_PPS = 3


@dataclass(frozen=True)
class Build:
    name: str
    n: int
    m_max: int
    cov_macs: int
    spec_ii: int
    recentre_along: int  # reset RECENTRE[p]
    recentre_across: int

    @property
    def k(self):
        return self.n // 2

    @property
    def noise_count(self):
        return self.n - 2 * self.m_max


BUILDS = {
    'small': Build('small', 10, 3, 14, 2, 33, 5),
    'large': Build('large', 16, 6, 34, 1, 63, 7),
}


# CONFIGURATION
@dataclass
class Grid:
    az_start: int = 0
    az_step: int = 200
    az_count: int = 180
    el_start: int = 0
    el_step: int = 200
    el_count: int = 16
    mid_step: int = 0
    mid_size: int = 0
    fine_step: int = 20
    fine_size: int = 21
    recentre_along: Optional[int] = None  # None keeps the build's reset value
    recentre_across: Optional[int] = None

    @property
    def full_circle(self):
        return self.az_step * self.az_count == FULL_CIRCLE

    @property
    def el_min(self):
        return self.el_start

    @property
    def el_max(self):
        return self.el_start + (self.el_count - 1) * self.el_step


@dataclass
class Thresh:
    auto_thresh: int = 0x400  # unsigned Q8.8
    noise_floor: int = 0x10000  # eigenvalue field LSB
    signal_floor: int = 1  # y^2 per snapshot
    dead_floor: int = 0
    depth_thresh: int = 0x98000000  # spectrum code of P = 2^-8
    count_rule: int = 0
    merge_sep: int = 24  # fine steps
    pol_ratio: int = 0x4000  # largest mu1 / mu2 of a determined polarization, 2^-16 units
    pol_el_min: int = 500  # lowest elevation of a determined polarization


@dataclass
class Config:
    alpha: List[int]  # first K elements, 0.01 degree
    thresh: Thresh = field(default_factory=Thresh)
    grids: List[Grid] = field(default_factory=lambda: [Grid() for _ in range(4)])
    cal: Optional[List[tuple]] = None  # (real, imaginary) per channel, 16 fraction bits
    couple: Optional[List[List[tuple]]] = None  # c_mn as (real, imaginary), None is the identity


@dataclass
class Descriptor:
    dwell_id: int
    start_time: int
    snapshots: int
    decim: int = 1
    rho: int = 3072  # Q4.12 wavelengths
    profile: int = 0
    sources: int = 0  # 0 is automatic
    sweeps: int = 6
    dump: int = 0
    push_at: int = 0  # stream line before which the descriptor is queued
    export: int = 0
    track: int = 0  # fine windows on the seed table, no coarse or middle pass


@dataclass
class Beat:
    delay: int  # clocks since the previous line
    tuser: int
    re: np.ndarray
    im: np.ndarray


@dataclass
class Event:
    clock: int  # stream clock
    kind: int
    value: int = 0


@dataclass
class Emitter:
    az: float  # degrees
    el: float
    gamma: float = 45.0
    eta: float = 15.0
    power_db: float = 0.0


@dataclass
class StageTiming:
    handoff: int  # last snapshot on the port to bank handoff
    stage_a: int  # handoff to stage B start request
    stage_b: int  # stage B start to result
    margin: int = 0  # closer decisions are reported as margins


def recentre_sizes(build, grid):
    """RECENTRE_ALONG and RECENTRE_ACROSS of a profile, the build's reset value where the
    grid leaves a field at None."""
    if build is None:
        if grid.recentre_along is None or grid.recentre_across is None:
            raise ValueError('the reset re-centre sizes need the build')
        return grid.recentre_along, grid.recentre_across
    along = build.recentre_along if grid.recentre_along is None else grid.recentre_along
    across = build.recentre_across if grid.recentre_across is None else grid.recentre_across
    return along, across


def profile_valid(grid, build=None):
    """The profile check of a push and of a dwell start. The build is needed unless the grid
    sets both re-centre sizes."""
    span = (grid.el_count - 1) * grid.el_step
    along, across = recentre_sizes(build, grid)

    def window(size, step):
        return size % 2 == 1 and 3 <= size <= 63 and step >= 1 and (size - 1) * step <= span
    return (grid.az_count >= 1 and grid.az_step >= 1 and grid.az_start <= FULL_CIRCLE - 1
            and grid.az_count * grid.az_step <= FULL_CIRCLE
            and 1 <= grid.el_count <= 64 and (grid.el_step >= 1 or grid.el_count == 1)
            and grid.el_start + span <= 9000
            and window(grid.fine_size, grid.fine_step)
            and (grid.mid_size == 0 or window(grid.mid_size, grid.mid_step))
            and (along == 0 or (window(along, grid.fine_step)
                                and window(across, grid.fine_step))))


def dump_beats(grid):
    """Beats of a whole coarse-spectrum dump."""
    return -(-grid.az_count * grid.el_count // 4)


# LATENCY
def clog2(value):
    return (value - 1).bit_length()


def latency_terms(build, grid, sweeps, track=False):
    """Terms of the specification's latency, last beat to result strobe. Without a grid
    only the front end and stage A are given."""
    front = 4 + CAL_LATENCY + COUPLE_LATENCY + 1 + 2 + 11 + clog2(build.n)
    stage_a = (build.n * (build.n + 1) // 2 + sweeps * (build.n - 1) * (build.n + 98) + 1
               + 72 * build.k + 78)
    if grid is None:
        return dict(front=front, stage_a=stage_a)
    if track:
        stage_b = track_stage_b(build, grid)
        return dict(front=front, stage_a=stage_a, stage_b=stage_b, commit=1,
                    total=front + stage_a + stage_b + 1)
    full = int(grid.full_circle)
    middle = int(grid.mid_size > 0)
    pipeline = 56 + 4 * (build.spec_ii - 1) + clog2(build.n) + clog2(build.k)
    stage_b = (2 * pipeline + 5 * build.m_max + 33
               + build.spec_ii * ((grid.az_count + 2 * full) * grid.el_count
                                  + build.m_max * grid.fine_size ** 2)
               + (1 - full) * grid.el_count
               + middle * (pipeline + build.m_max + 10
                           + build.spec_ii * build.m_max * grid.mid_size ** 2)
               + recentre_pass(build, grid) + polar_pass(build))
    return dict(front=front, stage_a=stage_a, stage_b=stage_b, commit=1,
                total=front + stage_a + stage_b + 1)


def track_stage_b(build, grid):
    """T_B of a track dwell: fine windows on the seeds, with no coarse or middle pass."""
    pipeline = 56 + 4 * (build.spec_ii - 1) + clog2(build.n) + clog2(build.k)
    return (pipeline + 5 * build.m_max + 26 + build.spec_ii * build.m_max * grid.fine_size ** 2
            + recentre_pass(build, grid) + polar_pass(build))


def recentre_pass(build, grid):
    """c T_R, the re-centre pass after the fine pass."""
    along, across = recentre_sizes(build, grid)
    if along == 0:
        return 0
    pipeline = 56 + 4 * (build.spec_ii - 1) + clog2(build.n) + clog2(build.k)
    return pipeline + build.m_max + 12 + build.spec_ii * build.m_max * along * across


def polar_pass(build):
    """T_P, the polarization pass at the end of stage B."""
    pipeline = 56 + 4 * (build.spec_ii - 1) + clog2(build.n) + clog2(build.k)
    state = pipeline + 72 - 2 * build.spec_ii
    return build.spec_ii * (build.m_max - 1) + state + 4


def latency(build, grid, sweeps, track=False):
    return latency_terms(build, grid, sweeps, track)['total']


# Stage A frees D_A clocks before the end of T_A, stage B two clocks after T_B.
STAGE_B_GAP = 2


def stage_a_early(build):
    return max(8, 75 - 3 * build.k) - 2


def near_decision(slack, margin):
    """A stage takes a dwell at a slack of 0 or more. Timing known to within margin
    clocks leaves that open only for slacks from -margin to margin - 1, so exact timing
    (margin 0) leaves nothing open."""
    return -margin <= slack < margin


def stage_timing(build, grid, sweeps, margin=0, track=False):
    terms = latency_terms(build, grid, sweeps, track)
    return StageTiming(terms['front'], terms['stage_a'], terms['stage_b'], margin)


def dwell_timing(build, cfg, margin=0):
    """Stage durations of every dwell from its own set, profile, sweeps and track bit."""
    def timing(dwell):
        grid = config_of(cfg, dwell).grids[dwell.desc.profile]
        return stage_timing(build, grid, dwell.desc.sweeps, margin, bool(dwell.desc.track))
    return timing


def check_descriptor(build, desc, grid=None):
    ok = (64 <= desc.snapshots <= 65536 and 1 <= desc.decim <= 256
          and 2 <= desc.sweeps <= 8 and 0 <= desc.sources <= build.m_max
          and 0 <= desc.profile < 4 and (grid is None or profile_valid(grid, build))
          and not (desc.dump and desc.track))
    if not ok:
        raise ValueError('descriptor %d out of range' % desc.dwell_id)


# NUMBER HELPERS
def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, limit):
    return max(-limit, min(limit, value))


def to_hex(value, bits):
    return '%0*x' % ((bits + 3) // 4, value & ((1 << bits) - 1))


def from_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def quantize_trig(angle_rad):
    # Round half up, then clip to the symmetric range of the 18-bit tables.
    return saturate(int(math.floor(math.cos(angle_rad) * (1 << VEC_FRAC) + 0.5)), VEC_LIMIT), \
        saturate(int(math.floor(math.sin(angle_rad) * (1 << VEC_FRAC) + 0.5)), VEC_LIMIT)


def angle_rad(units):
    return np.asarray(units, dtype=np.float64) * (math.pi / 18000.0)


# SIGNAL MODEL
def element_alpha(build, alpha):
    half = np.asarray(alpha, dtype=np.float64)
    return np.concatenate([half, half + 18000.0])


def steering_response(build, rho_units, alpha, az_deg, el_deg, gamma_deg, eta_deg):
    n = np.arange(build.n)
    az = math.radians(az_deg)
    el = math.radians(el_deg)
    rho = rho_units / float(1 << RHO_FRAC)
    psi = 2.0 * math.pi * rho * math.cos(el) * np.cos(az - 2.0 * math.pi * n / build.n)
    pointing = angle_rad(element_alpha(build, alpha))
    dipole = np.stack([np.cos(pointing), np.sin(pointing)], axis=1)
    xi = np.array([[-math.sin(az), math.sin(el) * math.cos(az)],
                   [math.cos(az), math.sin(el) * math.sin(az)]])
    gamma = math.radians(gamma_deg)
    eta = math.radians(eta_deg)
    pol = np.array([math.cos(gamma), math.sin(gamma) * np.exp(1j * eta)])
    return np.exp(-1j * psi) * (dipole @ xi @ pol)


def synthesize(build, rho_units, alpha, emitters, count, snr_db, amplitude, rng):
    noise_power = amplitude ** 2 / (10.0 ** (snr_db / 10.0))
    x = np.zeros((count, build.n), dtype=np.complex128)
    for emitter in emitters:
        a = steering_response(build, rho_units, alpha, emitter.az, emitter.el,
                              emitter.gamma, emitter.eta)
        power = amplitude ** 2 * 10.0 ** (emitter.power_db / 10.0)
        s = (rng.standard_normal(count) + 1j * rng.standard_normal(count)) * math.sqrt(power / 2)
        x += np.outer(s, a)
    x += (rng.standard_normal((count, build.n)) + 1j * rng.standard_normal((count, build.n))) \
        * math.sqrt(noise_power / 2)
    return x


def quantize_samples(x):
    re = np.floor(x.real + 0.5)
    im = np.floor(x.imag + 0.5)
    outside = (re > SAMPLE_MAX) | (re < SAMPLE_MIN) | (im > SAMPLE_MAX) | (im < SAMPLE_MIN)
    over = outside.any(axis=1)
    re = np.clip(re, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    im = np.clip(im, SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
    return re, im, over


def beats_from_samples(re, im, over, spacing=BEAT_SPACING, first_delay=1, gaps=()):
    beats = []
    for index in range(re.shape[0]):
        tuser = (TUSER_OVERRANGE if over[index] else 0) | (TUSER_GAP if index in gaps else 0)
        delay = first_delay if index == 0 else spacing
        beats.append(Beat(delay, tuser, re[index].copy(), im[index].copy()))
    return beats


# INGEST
@dataclass
class Accepted:
    line: int
    clock: int
    stamp: int
    tuser: int
    re: np.ndarray
    im: np.ndarray
    counter: int  # time counter in the clock of the beat, before it steps


@dataclass
class IngestTrace:
    accepted: List[Accepted]
    drops: List[int]  # clocks of dropped beats
    loads: List[tuple]  # (clock, counter after the load)
    next_time: int  # time counter after the stream


def line_clocks(beats):
    clocks = []
    clock = 0
    for beat in beats:
        clock += beat.delay
        clocks.append(clock)
    return clocks


def pps_after_line(beats, line, offset=0):
    return Event(line_clocks(beats)[line] + offset, EVENT_PPS)


def run_ingest(beats, events=(), initial_time=0):
    clocks = line_clocks(beats)
    per_clock = {}
    for event in events:
        per_clock.setdefault(event.clock, []).append(event)
    beat_at = {c: i for i, c in enumerate(clocks)}
    if len(beat_at) != len(clocks):
        raise ValueError('two beats in one clock')
    now = initial_time
    armed = False
    pending = 0
    last = None
    accepted, drops, loads = [], [], []
    for clock in sorted(set(clocks) | set(per_clock)):
        arm = disarm = pps = False
        written = pending
        for event in per_clock.get(clock, []):
            if event.kind == EVENT_ARM:
                arm = True
                written = event.value
            elif event.kind == EVENT_DISARM:
                disarm = True
            elif event.kind == EVENT_PPS:
                pps = True
        load = pps and armed
        take = False
        if clock in beat_at:
            take = last is None or clock - last >= BEAT_SPACING
            if not take:
                drops.append(clock)
        if take:
            line = beat_at[clock]
            beat = beats[line]
            stamp = pending if load else now
            accepted.append(Accepted(line, clock, stamp, beat.tuser, beat.re, beat.im, now))
            last = clock
        if load:
            now = pending + (1 if take else 0)
            loads.append((clock, now))
        elif take:
            now += 1
        armed = arm or (armed and not pps and not disarm)
        pending = written
    return IngestTrace(accepted, drops, loads, now)


# CALIBRATION
def calibrate(re, im, cal):
    """Calibrated samples and, per beat, whether any part saturated."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if cal is None:
        return re, im, np.zeros(re.shape[0], dtype=bool)
    coef_re = np.array([c[0] for c in cal], dtype=np.int64)
    coef_im = np.array([c[1] for c in cal], dtype=np.int64)
    half = 1 << (COEF_FRAC - 1)
    out_re = (re * coef_re - im * coef_im + half) >> COEF_FRAC
    out_im = (re * coef_im + im * coef_re + half) >> COEF_FRAC
    low, high = SAMPLE_MIN, SAMPLE_MAX
    saturated = ((out_re < low) | (out_re > high) | (out_im < low) | (out_im > high)).any(axis=1)
    return np.clip(out_re, low, high), np.clip(out_im, low, high), saturated


# COUPLING CORRECTION
def couple_identity(n):
    return [[(1 << COEF_FRAC if m == k else 0, 0) for k in range(n)] for m in range(n)]


def couple(re, im, coefs):
    """Coupled samples x' = C x of calibrated ones and, per beat, whether any part of any
    output channel saturated. Products and sums are exact in int64, since every term is
    below 2^35."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if coefs is None:
        return re, im, np.zeros(re.shape[0], dtype=bool)
    n = re.shape[-1]
    if len(coefs) != n or any(len(row) != n for row in coefs):
        raise ValueError('a coupling set must be %d x %d' % (n, n))
    coef_re = np.array([[c[0] for c in row] for row in coefs], dtype=np.int64)
    coef_im = np.array([[c[1] for c in row] for row in coefs], dtype=np.int64)
    limit = 1 << (COEF_W - 1)
    if (coef_re < -limit).any() or (coef_re >= limit).any() or \
            (coef_im < -limit).any() or (coef_im >= limit).any():
        raise ValueError('a coupling coefficient is outside 18 bits')
    half = 1 << (COEF_FRAC - 1)
    out_re = (re @ coef_re.T - im @ coef_im.T + half) >> COEF_FRAC
    out_im = (im @ coef_re.T + re @ coef_im.T + half) >> COEF_FRAC
    low, high = SAMPLE_MIN, SAMPLE_MAX
    saturated = ((out_re < low) | (out_re > high) | (out_im < low) | (out_im > high)).any(axis=1)
    return np.clip(out_re, low, high), np.clip(out_im, low, high), saturated


def front_end(re, im, cfg):
    """Calibrated and coupled samples of received ones under a configuration set, and per
    beat whether either step saturated."""
    re, im, cal_saturated = calibrate(re, im, cfg.cal)
    re, im, couple_saturated = couple(re, im, cfg.couple)
    return re, im, cal_saturated | couple_saturated


# DWELL SEQUENCER
@dataclass
class Dwell:
    seq: int
    desc: Descriptor
    first_seq: int = 0
    late: bool = False
    refused: bool = False  # profile not valid at the start beat
    takes: List[Accepted] = field(default_factory=list)
    flags: int = 0
    end_time: int = 0
    end_clock: int = 0
    end_line: int = 0
    re: Optional[np.ndarray] = None  # calibrated and coupled takes
    im: Optional[np.ndarray] = None


def dwell_flags(takes, trace, thresh, n, cfg):
    """Gap and overrange look at every accepted beat of the dwell's span, taken or not, and
    a PPS load in the clock of the first beat counts as a load during the dwell. The dead
    test looks at the received samples of the takes."""
    flags = 0
    start_clock, end_clock = takes[0].clock, takes[-1].clock
    span = [b for b in trace.accepted if start_clock <= b.clock <= end_clock]
    for beat in span:
        if beat.tuser & TUSER_GAP:
            flags |= 1 << FLAG_GAP
        if beat.tuser & TUSER_OVERRANGE:
            flags |= 1 << FLAG_OVERRANGE
    _, _, saturated = front_end([b.re for b in span], [b.im for b in span], cfg)
    if saturated.any():
        flags |= 1 << FLAG_OVERRANGE
    if any(start_clock <= c <= end_clock for c in trace.drops):
        flags |= 1 << FLAG_RATE
    if any(start_clock <= c <= end_clock for c, _ in trace.loads):
        flags |= 1 << FLAG_TIME_LOAD
    re = np.array([b.re for b in takes])
    im = np.array([b.im for b in takes])
    peak = np.maximum(np.abs(re), np.abs(im)).max(axis=0)
    if (peak[:n] <= thresh.dead_floor).any():
        flags |= 1 << FLAG_DEAD
    return flags


def config_of(cfg, dwell):
    """A case has one configuration set, or one per descriptor in push order."""
    return cfg[dwell.seq - dwell.first_seq] if isinstance(cfg, (list, tuple)) else cfg


def run_dwells(build, trace, descriptors, cfg, first_seq=0):
    """Dwells and late rejections in sequence order. A descriptor is queued before the beat
    of its push_at line. Every queued descriptor is compared with the time counter plus the
    beats still to come in the running dwell."""
    # A profile is checked at the start beat against the dwell's own set, where a profile
    # that fails gives a profile record, so only the descriptor's own fields are checked here.
    for desc in descriptors:
        check_descriptor(build, desc)
    dwells = [Dwell(first_seq + i, d, first_seq=first_seq) for i, d in enumerate(descriptors)]
    waiting = sorted(dwells, key=lambda d: (d.desc.push_at, d.seq))
    queue = []
    done = []

    def reject(counter):
        while queue and queue[0].desc.start_time < counter:
            late = queue.pop(0)
            late.late = True
            done.append(late)

    def remaining():
        if active is None:
            return 0
        return (active.desc.snapshots - 1) * active.desc.decim - position + 1

    timeline = [(b.clock, 1, b) for b in trace.accepted] + \
        [(clock, 0, value) for clock, value in trace.loads]
    timeline.sort(key=lambda item: (item[0], item[1]))
    active = None
    position = 0
    for clock, kind, item in timeline:
        if kind == 0:
            if not any(b.clock == clock for b in trace.accepted):
                reject(item + remaining())
            continue
        beat = item
        while waiting and waiting[0].desc.push_at <= beat.line:
            queue.append(waiting.pop(0))
        reject(beat.stamp + remaining())
        if active is None and queue and queue[0].desc.start_time == beat.stamp:
            head = queue.pop(0)
            grid = config_of(cfg, head).grids[head.desc.profile]
            if not profile_valid(grid, build):
                # The head completes as a profile record and the beat goes to no dwell.
                head.refused = True
                head.end_clock = beat.clock
                head.end_line = beat.line
                done.append(head)
                continue
            active = head
            position = 0
        if active is not None:
            if position % active.desc.decim == 0:
                active.takes.append(beat)
            position += 1
            if len(active.takes) == active.desc.snapshots:
                dwell_cfg = config_of(cfg, active)
                active.re, active.im, _ = front_end(
                    [b.re for b in active.takes], [b.im for b in active.takes], dwell_cfg)
                active.flags = dwell_flags(active.takes, trace, dwell_cfg.thresh, build.n,
                                           dwell_cfg)
                active.end_time = active.takes[-1].stamp
                active.end_clock = active.takes[-1].clock
                active.end_line = active.takes[-1].line
                done.append(active)
                active = None
    queue.extend(waiting)
    reject(trace.next_time + remaining())
    return sorted(done, key=lambda d: d.seq)


# TRANSFORM AND COVARIANCE
def real_transform(build, re, im):
    k = build.k
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    upper = re[..., :k] - re[..., k:]
    lower = -(im[..., :k] + im[..., k:])
    return np.concatenate([upper, lower], axis=-1)


def covariance(build, y):
    # Every |y| is at most 2^16 and L at most 2^16, so int64 sums stay exact.
    y = np.asarray(y, dtype=np.int64)
    assert y.shape[0] <= 65536 and np.abs(y).max(initial=0) <= 65536
    r = (y.T @ y).tolist()
    limit = 1 << (ACC_W - 1)
    assert all(-limit <= v < limit for row in r for v in row)
    return r


def covariance_reference(build, y):
    n = build.n
    r = [[0] * n for _ in range(n)]
    for row in y:
        row = [int(v) for v in row]
        for i in range(n):
            for j in range(i, n):
                r[i][j] += row[i] * row[j]
    for i in range(n):
        for j in range(i):
            r[i][j] = r[j][i]
    return r


@dataclass
class Normalized:
    exponent: int
    mant: List[List[int]]
    zero: bool
    peak: int


def normalize(build, r, signal_floor, snapshots):
    n = build.n
    peak = max(r[i][i] for i in range(n))
    exponent = 0
    while round_shift(peak, exponent) > MANT_LIMIT:
        exponent += 1
    mant = [[round_shift(r[i][j], exponent) for j in range(n)] for i in range(n)]
    assert all(-MANT_LIMIT - 1 <= v <= MANT_LIMIT for row in mant for v in row)
    zero = peak < signal_floor * snapshots
    return Normalized(exponent, mant, zero, peak)


def upper_stream(build, mant):
    return [(i, j, mant[i][j]) for i in range(build.n) for j in range(i, build.n)]


# COVARIANCE EXPORT
EXPORT_BURST = 16  # beats of a full export burst
EXPORT_HEADER_FLAGS = 0xFC  # flags 2 to 7 of the record
EXPORT_HEADER = dict(seq=(0, 32), dwell_id=(32, 16), flags=(48, 16), exponent=(72, 6),
                     snapshots=(80, 17))  # beat 0: low bit and width of each field
EXPORT_ENTRY_W = 64


def pack_fields(layout, **values):
    """One word from named fields of a layout of (low bit, width) pairs."""
    word = 0
    for name, value in values.items():
        low, width = layout[name]
        word |= (value & ((1 << width) - 1)) << low
    return word


def unpack_field(layout, name, word):
    low, width = layout[name]
    return (word >> low) & ((1 << width) - 1)


def export_beats(build):
    return 2 + -(-build.n * (build.n + 1) // 4)


def export_bursts(build):
    """(first beat, beats) of every burst of an export, in address order."""
    total = export_beats(build)
    return [(first, min(EXPORT_BURST, total - first))
            for first in range(0, total, EXPORT_BURST)]


def export_address(base, stride, seq, log2, burst=0):
    slot = seq % (1 << log2)
    return (base + slot * stride + burst * EXPORT_BURST * 16) % (1 << 40)


def export_words(build, dwell, r, norm):
    """The export of a dwell as 128-bit beats: the header of its record, then the upper
    triangle of the accumulators, two to a beat."""
    desc = dwell.desc
    flags = (dwell.flags | (int(norm.zero) << FLAG_ZERO)) & EXPORT_HEADER_FLAGS
    header = pack_fields(EXPORT_HEADER, seq=dwell.seq, dwell_id=desc.dwell_id, flags=flags,
                         exponent=norm.exponent, snapshots=desc.snapshots)
    times = (desc.start_time & ((1 << 64) - 1)) | ((dwell.end_time & ((1 << 64) - 1)) << 64)
    words = [header, times] + [0] * (export_beats(build) - 2)
    mask = (1 << EXPORT_ENTRY_W) - 1
    for k, (i, j, value) in enumerate(upper_stream(build, r)):
        words[2 + k // 2] |= (value & mask) << (EXPORT_ENTRY_W * (k % 2))
    return words


def dwell_export(build, dwell, cfg):
    """Export of a dwell that stage A took but stage B refused, from its own covariance."""
    r = covariance(build, real_transform(build, dwell.re, dwell.im))
    norm = normalize(build, r, cfg.thresh.signal_floor, dwell.desc.snapshots)
    return export_words(build, dwell, r, norm)


# EIGENDECOMPOSITION
def jacobi_pairs(n):
    positions = list(range(n))
    steps = []
    for _ in range(n - 1):
        steps.append([(positions[2 * k], positions[2 * k + 1]) for k in range(n // 2)])
        moved = [0] * n
        moved[0] = positions[0]
        moved[1] = positions[3] if n > 2 else positions[1]
        for index in range(2, n, 2):
            moved[index] = positions[1] if index == 2 else positions[index - 2]
        for index in range(3, n - 1, 2):
            moved[index] = positions[index + 2]
        moved[n - 1] = positions[n - 2] if n > 2 else positions[n - 1]
        positions = moved
    return steps, positions


def jacobi_float(a, sweeps):
    a = np.array(a, dtype=np.float64)
    n = a.shape[0]
    v = np.eye(n)
    steps, _ = jacobi_pairs(n)
    for _ in range(sweeps):
        for pairs in steps:
            rotation = np.eye(n)
            for p, q in pairs:
                if a[p, q] == 0.0:
                    continue
                diff = a[q, q] - a[p, p]
                if diff == 0.0:
                    theta = math.copysign(math.pi / 4, a[p, q])
                else:
                    theta = 0.5 * math.atan(2.0 * a[p, q] / diff)
                c, s = math.cos(theta), math.sin(theta)
                rotation[p, p] = c
                rotation[p, q] = s
                rotation[q, p] = -s
                rotation[q, q] = c
            a = rotation.T @ a @ rotation
            v = v @ rotation
    return np.diag(a).copy(), v


@dataclass
class Eigen:
    values: np.ndarray  # original index order, mantissa units
    vectors: np.ndarray  # columns
    fields: List[int]  # 32-bit, JAC_FRAC fraction bits


def eigen(mant, solver='eigh', sweeps=6):
    a = np.array(mant, dtype=np.float64)
    if solver == 'eigh':
        values, vectors = scipy.linalg.eigh(a)
    else:
        values, vectors = jacobi_float(a * (1 << JAC_FRAC), sweeps)
        values = values / (1 << JAC_FRAC)
    fields = [int(math.floor(v * (1 << JAC_FRAC) + 0.5)) for v in values]
    return Eigen(values, vectors, fields)


def descending_order(fields):
    n = len(fields)
    rank = [sum(1 for j in range(n) if fields[j] > fields[i] or (fields[j] == fields[i] and j < i))
            for i in range(n)]
    order = [0] * n
    for i, position in enumerate(rank):
        order[position] = i
    return order


# RANKING AND SUBSPACE
@dataclass
class Ranked:
    order: List[int]
    eig_sorted: List[int]
    q: int
    q_count: int
    sources_max: int
    dim: int
    noise_form: bool
    flags: int
    margins: List[str]


def eig_tolerance(sorted_fields):
    """The eigenvalue bound in field units, with one LSB for the field rounding."""
    return math.ldexp(max(abs(v) for v in sorted_fields), -EIG_BOUND_SHIFT) + 1


def count_above(sorted_fields, smallest, auto_thresh, noise_floor, tolerance=0):
    """Count of eigenvalues above the threshold, and its range when each field may be off by
    tolerance."""
    def count(offset_value, offset_sum):
        total = sum(sorted_fields[-smallest:]) + smallest * offset_sum
        floored = max(total, smallest * noise_floor)
        return sum(1 for value in sorted_fields
                   if (value + offset_value) * smallest * 256 > auto_thresh * floored)
    return count(0, 0), count(-tolerance, tolerance), count(tolerance, -tolerance)


def subspace_size(build, desc, q, q_count):
    if desc.sources == 0:
        return min(q_count, build.m_max), min(q, 2 * build.m_max)
    return desc.sources, min(max(q, desc.sources), 2 * desc.sources)


def rank(build, eig, desc, thresh, zero, dead):
    order = descending_order(eig.fields)
    eig_sorted = [eig.fields[i] for i in order]
    tolerance = eig_tolerance(eig_sorted)
    q_all = count_above(eig_sorted, build.noise_count, thresh.auto_thresh, thresh.noise_floor,
                        tolerance)
    if thresh.count_rule:
        count_all = count_above(eig_sorted, build.n - build.m_max, thresh.auto_thresh,
                                thresh.noise_floor, tolerance)
    else:
        count_all = q_all
    q, q_count = q_all[0], count_all[0]
    sources_max, dim = subspace_size(build, desc, q, q_count)
    outcomes = {subspace_size(build, desc, a, b) for a in range(q_all[1], q_all[2] + 1)
                for b in range(count_all[1], count_all[2] + 1)}
    margins = ['count threshold'] if len(outcomes) > 1 else []
    # Columns on either side of the subspace boundary must not be able to swap.
    if 0 < dim < build.n and eig_sorted[dim - 1] - eig_sorted[dim] <= 2 * tolerance:
        margins.append('subspace boundary')
    flags = 0
    if zero or dead:
        sources_max = 0
        dim = 0
        margins = []
    if zero:
        flags |= 1 << FLAG_ZERO
    noise_form = dim > build.k
    if noise_form:
        flags |= 1 << FLAG_NOISE_FORM
    return Ranked(order, eig_sorted, q, q_count, sources_max, dim, noise_form, flags, margins)


@dataclass
class Subspace:
    columns: np.ndarray  # [K][N] eigenvectors as used, unfolded
    col: np.ndarray  # [K][K][4] folded integers
    gcoef: np.ndarray  # [K][3] integers
    trig: np.ndarray  # [K][2] cos, sin of the pointing angles, integers
    recip: int
    recip_shift: int
    det_g0: float
    noise_form: bool
    flags: int
    alpha_units: np.ndarray
    col_frac: int = COL_FRAC
    g_frac: int = G_FRAC


def pointing_tables(alpha, g_frac=G_FRAC):
    trig = np.array([quantize_trig(float(angle_rad(a))) for a in alpha], dtype=np.int64)
    cos_q, sin_q = trig[:, 0], trig[:, 1]
    shift = 2 * VEC_FRAC - g_frac
    half = 1 << (shift - 1)
    gcoef = np.stack([(cos_q * cos_q + half) >> shift,
                      (cos_q * sin_q + half) >> shift,
                      (sin_q * sin_q + half) >> shift], axis=1)
    limit = (1 << g_frac) - 1
    gcoef = np.clip(gcoef, -limit, limit)
    return trig, gcoef


def reciprocal(gcoef, g_frac=G_FRAC):
    g00 = int(gcoef[:, 0].sum())
    g01 = int(gcoef[:, 1].sum())
    g11 = int(gcoef[:, 2].sum())
    det = g00 * g11 - g01 * g01  # 2^(-2 g_frac) units
    if det <= 0:
        return (1 << RECIP_W) - 1, 0, 0.0
    # recip = floor(2^shift / det) with its MSB set
    shift = 0
    while (1 << (shift + 2 * g_frac)) // det < (1 << (RECIP_W - 1)):
        shift += 1
    recip = (1 << (shift + 2 * g_frac)) // det
    assert (1 << (RECIP_W - 1)) <= recip < (1 << RECIP_W)
    return recip, shift, math.ldexp(det, -2 * g_frac)


def fold(build, eig, ranked, alpha, exact=False, col_frac=COL_FRAC, guard_shift=GUARD_SHIFT,
         g_frac=G_FRAC, scale_product=True):
    """Subspace columns folded with the pointing angles. The guard scale applies to the exact
    product of the eigenvector and the pointing term, or with scale_product=False to the
    eigenvector ahead of the product, as the 18-bit fold of earlier releases did."""
    k = build.k
    if ranked.noise_form:
        ranks = list(range(ranked.dim, build.n))
    else:
        ranks = list(range(ranked.dim))
    columns = np.zeros((k, build.n))
    for slot, position in enumerate(ranks):
        columns[slot] = eig.vectors[:, ranked.order[position]]
    trig, gcoef = pointing_tables(alpha, g_frac)
    col = np.zeros((k, k, 4), dtype=np.int64)
    if not exact:
        limit = (1 << (EVEC_W - 1)) - 1
        shift = EVEC_FRAC + VEC_FRAC - col_frac
        half = 1 << (shift - 1)
        col_limit = (1 << col_frac) - 1
        for slot in range(len(ranks)):
            v = np.clip(np.floor(columns[slot] * (1 << EVEC_FRAC) + 0.5), -limit - 1, limit)
            v = v.astype(np.int64)
            if not scale_product:
                v = v - (v >> guard_shift)
            for n in range(k):
                products = [int(v[n]) * int(trig[n, 0]), int(v[n]) * int(trig[n, 1]),
                            int(v[k + n]) * int(trig[n, 0]), int(v[k + n]) * int(trig[n, 1])]
                if scale_product:
                    products = [p - (p >> guard_shift) for p in products]
                col[slot, n] = [saturate((p + half) >> shift, col_limit) for p in products]
    recip, shift, det = reciprocal(gcoef, g_frac)
    flags = 0
    if det < 1.0 / 16:
        flags |= 1 << FLAG_DETG_LOW
    return Subspace(columns, col, gcoef, trig, recip, shift, det, ranked.noise_form, flags,
                    np.asarray(alpha, dtype=np.float64), col_frac, g_frac)


# SPECTRUM
def phases(build, rho_units, az, el):
    az = angle_rad(az)[..., None]
    el = angle_rad(el)[..., None]
    element = 2.0 * np.pi * np.arange(build.k) / build.n
    rho = rho_units / float(1 << RHO_FRAC)
    return rho * np.cos(el) * np.cos(az - element)  # turns


def steering_trig(build, rho_units, az, el, rounded):
    u = phases(build, rho_units, az, el)
    c = np.cos(2.0 * np.pi * u)
    s = np.sin(2.0 * np.pi * u)
    if rounded:
        c = np.clip(np.floor(c * (1 << VEC_FRAC) + 0.5), -VEC_LIMIT, VEC_LIMIT) / (1 << VEC_FRAC)
        s = np.clip(np.floor(s * (1 << VEC_FRAC) + 0.5), -VEC_LIMIT, VEC_LIMIT) / (1 << VEC_FRAC)
    return c, s


def spectrum(build, sub, rho_units, az, el, mode='ref'):
    """P at each (az, el). Modes: 'ref', 'fixed' (rounded c and s, G per point), 'fixed_g0'
    (rounded c and s, constant G) and 'float'."""
    az = np.atleast_1d(np.asarray(az, dtype=np.float64))
    el = np.atleast_1d(np.asarray(el, dtype=np.float64))
    c, s = steering_trig(build, rho_units, az, el, rounded=mode.startswith('fixed'))
    k = build.k
    if mode == 'float':
        pointing = angle_rad(sub.alpha_units)
        cos_a, sin_a = np.cos(pointing), np.sin(pointing)
        cols = sub.columns
        fold0 = cols[:, :k] * cos_a
        fold1 = cols[:, :k] * sin_a
        fold2 = cols[:, k:] * cos_a
        fold3 = cols[:, k:] * sin_a
        gco = np.stack([cos_a * cos_a, cos_a * sin_a, sin_a * sin_a], axis=1)
        g0 = gco.sum(axis=0)
        inverse = 1.0 / (g0[0] * g0[2] - g0[1] * g0[1])
    else:
        scale = float(1 << sub.col_frac)
        fold0 = sub.col[:, :, 0] / scale
        fold1 = sub.col[:, :, 1] / scale
        fold2 = sub.col[:, :, 2] / scale
        fold3 = sub.col[:, :, 3] / scale
        gco = sub.gcoef / float(1 << sub.g_frac)
        inverse = math.ldexp(sub.recip, -sub.recip_shift)
    w0 = c @ fold0.T + s @ fold2.T  # [points][K]
    w1 = c @ fold1.T + s @ fold3.T
    h00 = (w0 * w0).sum(axis=1)
    h01 = (w0 * w1).sum(axis=1)
    h11 = (w1 * w1).sum(axis=1)
    if mode == 'fixed':
        weight = c * c + s * s
        g00 = weight @ gco[:, 0]
        g01 = weight @ gco[:, 1]
        g11 = weight @ gco[:, 2]
    else:
        g00 = np.full_like(h00, gco[:, 0].sum())
        g01 = np.full_like(h00, gco[:, 1].sum())
        g11 = np.full_like(h00, gco[:, 2].sum())
    if sub.noise_form:
        num = h00 * h11 - h01 * h01
    else:
        num = (g00 - h00) * (g11 - h11) - (g01 - h01) ** 2
    num = np.maximum(num, 0.0)
    return num * inverse


# SPECTRUM CODE
def pcode(p):
    """Spectrum codes of P: 0 for P = 0, otherwise exponent E over a 24-bit fraction F,
    P = 2^(E - 160) (1 + F 2^-24), the fraction truncated."""
    p = np.asarray(p, dtype=np.float64)
    mantissa, exponent = np.frexp(np.maximum(p, 0.0))  # mantissa in [0.5, 1)
    e = exponent.astype(np.int64) - 1 + PCODE_BIAS
    f = np.floor((2.0 * mantissa - 1.0) * (1 << PCODE_FRAC)).astype(np.int64)
    code = (e << PCODE_FRAC) | f
    code = np.where(e < 1, PCODE_MIN, code)
    code = np.where(e > (1 << (PCODE_W - PCODE_FRAC)) - 1, PCODE_MAX, code)
    code = np.where(p > 0.0, code, 0)
    return code.astype(np.int64)


def pcode_value(code):
    """P of a spectrum code."""
    code = np.asarray(code, dtype=np.int64)
    e = code >> PCODE_FRAC
    f = code & ((1 << PCODE_FRAC) - 1)
    value = np.ldexp(1.0 + f / float(1 << PCODE_FRAC), (e - PCODE_BIAS).astype(np.int64))
    return np.where(code == 0, 0.0, value)


def code_of(p):
    """Spectrum code of one value, for register settings."""
    return int(pcode(float(p)))


# SPECTRUM BOUND
# The block's P is held to a float64 evaluation with the same folded columns and exact c_n
# and s_n: a relative error, plus the effect T of steering terms that are off by up to one
# LSB, plus a floor F of the arithmetic, both in units of det A and divided by det G0.
SPECTRUM_RELATIVE = 2.0 ** -16
STEER_ERROR = 2.0 ** -17  # largest error of c_n and s_n
FLOOR_SQUARE = 2.0 ** -32  # F = FLOOR_SQUARE t^2 (+ FLOOR_LINEAR t in the signal form)
FLOOR_LINEAR = 2.0 ** -33


def spectrum_bound(p_ref, absolute=0.0):
    """Allowed distance of the block's P from p_ref, given (T + F) / det G0 at the point."""
    p_ref = np.asarray(p_ref, dtype=np.float64)
    return SPECTRUM_RELATIVE * np.abs(p_ref) + (1.0 + SPECTRUM_RELATIVE) * absolute


def spectrum_forms(build, sub):
    """Quadratic forms S_ij of A_ij = z^T S_ij z in z = (c, s), for the folded columns."""
    k = build.k
    scale = float(1 << sub.col_frac)
    u0 = np.concatenate([sub.col[:, :, 0], sub.col[:, :, 2]], axis=1) / scale  # [K][2K]
    u1 = np.concatenate([sub.col[:, :, 1], sub.col[:, :, 3]], axis=1) / scale
    forms = {}
    for name, first, second in (('00', u0, u0), ('11', u1, u1), ('01', u0, u1)):
        product = first.T @ second
        form = (product + product.T) / 2
        if not sub.noise_form:
            column = {'00': 0, '11': 2, '01': 1}[name]
            g = np.tile(sub.gcoef[:, column] / float(1 << sub.g_frac), 2)
            form = np.diag(g) - form
        forms[name] = form
    return forms


def spectrum_absolute(build, sub, rho_units, az, el, column_error=0.0, turn=0.0):
    """(T + F) / det G0 of every point, from the float64 terms of A. With column_error, every
    folded column value may be off by that much as well, and with turn the subspace may be
    turned by an angle of that sine, which both add to the errors of A."""
    terms, errors = spectrum_terms(build, sub, rho_units, az, el, column_error)
    a00, a11, a01 = np.abs(terms['00']), np.abs(terms['11']), np.abs(terms['01'])
    d00, d11, d01 = errors['00'], errors['11'], errors['01']
    t = a00 + a11 + a01 + d00 + d11 + d01
    if turn:
        # det A does not change with the frame, so its error is bounded in A's own frame.
        values, moved, turned = turned_terms(sub, terms, errors, turn)
        a00, a11, a01 = np.abs(values['00']), np.abs(values['11']), 0.0
        d00, d11, d01 = (moved[name] + turned[name] for name in ('00', '11', '01'))
        t = t + turned['00'] + turned['11'] + turned['01']
    effect = a00 * d11 + a11 * d00 + 2 * a01 * d01 + d00 * d11 + d01 ** 2
    floor = FLOOR_SQUARE * t ** 2 + (0.0 if sub.noise_form else FLOOR_LINEAR * t)
    det_g0 = sub.det_g0 if sub.det_g0 > 0 else math.inf
    return (effect + floor) / det_g0


def spectrum_terms(build, sub, rho_units, az, el, column_error=0.0):
    """Signed terms A_ij of every point, and the error bound d_ij of each."""
    az = np.atleast_1d(np.asarray(az, dtype=np.float64))
    el = np.atleast_1d(np.asarray(el, dtype=np.float64))
    c, s = steering_trig(build, rho_units, az, el, rounded=False)
    z = np.concatenate([c, s], axis=1)  # [points][2K]
    scale = float(1 << sub.col_frac)
    u0 = np.concatenate([sub.col[:, :, 0], sub.col[:, :, 2]], axis=1) / scale
    u1 = np.concatenate([sub.col[:, :, 1], sub.col[:, :, 3]], axis=1) / scale
    w = {'0': np.abs(z @ u0.T), '1': np.abs(z @ u1.T)}  # [points][K]
    spread = column_error * np.abs(z).sum(axis=1)[:, None]  # bound of every W error
    terms, errors = {}, {}
    for name, form in spectrum_forms(build, sub).items():
        product = z @ form
        terms[name] = (product * z).sum(axis=1)
        errors[name] = 2 * STEER_ERROR * np.abs(product).sum(axis=1) \
            + STEER_ERROR ** 2 * np.abs(form).sum() \
            + (spread * (w[name[0]] + w[name[1]]) + spread ** 2).sum(axis=1)
    return terms, errors


def turned_terms(sub, terms, errors, turn):
    """Terms of A in the frame of A's own eigenvectors r_k (diagonal), the bound of the errors
    moved into that frame, and the bound of the change that a subspace turned by an angle of
    sine t adds. A is D^T Pn D in both forms, so with x_k = D r_k, n_k = |Pn x_k| =
    sqrt(A'_kk) and s_k = |Ps x_k| = sqrt(G0'_kk - A'_kk), A'_kl moves by at most
    t^2 (s_k s_l + n_k n_l) + t (s_k n_l + n_k s_l). At a valley n_k is small in one
    direction, so the change there is of second order in t. The column scale of the signal
    form makes n_k a little larger and s_k a little smaller than for exact columns, and H
    moves by the square of that scale less, so the bound still holds."""
    a00, a11, a01 = terms['00'], terms['11'], terms['01']
    angle = 0.5 * np.arctan2(2 * a01, a00 - a11)
    cos_r, sin_r = np.cos(angle), np.sin(angle)
    frame = [(cos_r, sin_r), (-sin_r, cos_r)]
    g0 = gram(sub)
    values, noise, signal = [], [], []
    for first, second in frame:
        value = first * first * a00 + 2 * first * second * a01 + second * second * a11
        gram_value = (first * first * g0[0, 0] + 2 * first * second * g0[0, 1]
                      + second * second * g0[1, 1])
        values.append(value)
        noise.append(np.sqrt(np.maximum(value, 0.0)))
        signal.append(np.sqrt(np.maximum(gram_value - value, 0.0)))
    e00, e11, e01 = errors['00'], errors['11'], errors['01']
    moved = {}
    for name, (k, l) in (('00', (0, 0)), ('11', (1, 1)), ('01', (0, 1))):
        (fk, sk), (fl, sl) = [(np.abs(u), np.abs(v)) for u, v in (frame[k], frame[l])]
        moved[name] = fk * fl * e00 + sk * sl * e11 + (fk * sl + sk * fl) * e01
    turned = {}
    for name, (k, l) in (('00', (0, 0)), ('11', (1, 1)), ('01', (0, 1))):
        turned[name] = (turn ** 2 * (signal[k] * signal[l] + noise[k] * noise[l])
                        + turn * (signal[k] * noise[l] + noise[k] * signal[l]))
    return {'00': values[0], '11': values[1], '01': np.zeros_like(a00)}, moved, turned


def spectrum_interval(build, sub, rho_units, az, el, column_error=0.0, turn=0.0):
    """Lowest and highest P the block may give at each point."""
    ref = spectrum(build, sub, rho_units, az, el, 'ref')
    bound = spectrum_bound(ref, spectrum_absolute(build, sub, rho_units, az, el, column_error,
                                                  turn))
    return np.maximum(0.0, ref - bound), ref + bound


# The block's folded columns come from its own eigensolver and differ from the model's,
# which the spectrum bound, given for the same columns, does not cover. Records are
# therefore compared with every folded value off by up to COLUMN_ERROR, beside the turn of
# the subspace below. With the 25-bit fold the eigensolver's columns, not the fold's half
# LSB, set it: they depart from orthonormal by about 2^-23 per element.
COLUMN_ERROR = max(0.5 * 2.0 ** -COL_FRAC, 2.0 ** -22)

# The block's subspace may also be turned off a reference by the eigensolver's error, which
# the eigenvalue bound eps (2^-14 of the largest eigenvalue) bounds as a backward error: by
# the sin-theta theorem of Davis and Kahan, sin(theta) <= eps / (gap - eps) at the gap below
# the subspace. Below a gap of 2^-8 of the largest eigenvalue the subspace is not held. This
# takes in every gap within twice the bound, where any subspace of the cluster of eigenvalues
# around r is as good as the reference.
EIG_BOUND_SHIFT = 14
SUBSPACE_GAP_SHIFT = 8


def subspace_turn(eig_sorted, dim):
    """Sine of the largest angle by which the block's subspace of dimension dim may be turned
    off a reference with these sorted eigenvalue fields, or None where it is not held."""
    if not 0 < dim < len(eig_sorted):
        return 0.0
    largest = max(abs(v) for v in eig_sorted)
    gap = eig_sorted[dim - 1] - eig_sorted[dim]
    if gap < math.ldexp(largest, -SUBSPACE_GAP_SHIFT):
        return None
    eps = eig_tolerance(eig_sorted)
    return eps / (gap - eps)


def reference_turn(ranked, jac):
    """The larger turn of the converged and the Jacobi solver's subspaces of ranked's count,
    or None where either is not held."""
    turns = [subspace_turn(eig_sorted, ranked.dim)
             for eig_sorted in (ranked.eig_sorted, jac.ranked.eig_sorted)]
    return None if None in turns else max(turns)


def code_ranges(build, subs, rho_units, az, el, column_error=COLUMN_ERROR, turn=0.0):
    """Code range of every point over several subspaces (the model's eigensolvers)."""
    lows, highs = zip(*(spectrum_interval(build, sub, rho_units, az, el, column_error, turn)
                        for sub in subs))
    return pcode(np.minimum.reduce(lows)), pcode(np.maximum.reduce(highs))


# POLARIZATION STATE
# The pencil (Q, G0) at a reported point: Q is the spectrum's A at the point with exact c_n
# and s_n, G0 the Gram matrix of the g terms. The block's mu are the pencil's eigenvalues less
# the offset that the column scale 1 - 2^-GUARD_SHIFT adds in the signal form.
POL_EPS = 2.0 ** -GUARD_SHIFT
POL_OFFSET = 2 * POL_EPS - POL_EPS ** 2
POL_TERM = 2.0 ** -20  # E_ij = d_ij + POL_TERM t
POL_FLOOR = 2.0 ** -20  # F_pol = POL_FLOOR K tr(G0^-1)
POL_HELD = 2.0 ** -60  # the block holds its eigenvalues at 62 fraction bits
POL_RATIO_FRAC = 16
TILT_UNITS = 18000  # 180 degrees in 0.01 degree
TILT_SLACK = 0.02  # degrees, the tilt's rounding
MARK_RATIO = 0
MARK_SPREAD = 1
MARK_ELEVATION = 2
MARKS_ALL = 7
POL_FIELD = dict(tilt=(0, 16), marks=(16, 3), zero=(19, 13), mu1=(32, 16),
                 mu2=(48, 16))  # polarization field of a source: low bit and width
MUCODE_FRAC = 10
MUCODE_BIAS = 63
MUCODE_MAX = 0xFFFF
MUCODE_LOW = 2.0 ** -62  # smallest nonzero value


def mucode(value):
    """16-bit codes of pencil eigenvalues: 0 below 2^-62, 0xFFFF from 2 up, otherwise
    2^(E - 63) (1 + F 2^-10) with the fraction truncated."""
    value = np.asarray(value, dtype=np.float64)
    mantissa, exponent = np.frexp(np.clip(value, MUCODE_LOW, 1.5))  # mantissa in [0.5, 1)
    e = exponent.astype(np.int64) - 1 + MUCODE_BIAS
    f = np.floor((2.0 * mantissa - 1.0) * (1 << MUCODE_FRAC)).astype(np.int64)
    code = np.where(value < MUCODE_LOW, 0, (e << MUCODE_FRAC) | f)
    above = np.floor((np.clip(value, 1.0, 2.0) - 1.0) * (1 << MUCODE_FRAC)).astype(np.int64)
    code = np.where(value >= 1.0, (MUCODE_BIAS << MUCODE_FRAC) | above, code)
    return np.where(value >= 2.0, MUCODE_MAX, code).astype(np.int64)


def mucode_value(code):
    code = np.asarray(code, dtype=np.int64)
    e = code >> MUCODE_FRAC
    f = code & ((1 << MUCODE_FRAC) - 1)
    value = np.ldexp(1.0 + f / float(1 << MUCODE_FRAC), (e - MUCODE_BIAS).astype(np.int64))
    return np.where(code == 0, 0.0, value)


def mucode_range(low, high):
    """Lowest and highest code whose value lies in [low, high]."""
    low = np.asarray(low, dtype=np.float64)
    high = np.asarray(high, dtype=np.float64)
    first = mucode(low)
    first = np.where(mucode_value(first) < low, first + 1, first)
    first = np.where(low <= 0.0, 0, first)
    return first.astype(np.int64), mucode(high)


def gram(sub):
    """G0 from the g terms, as a 2x2 matrix."""
    g = sub.gcoef.sum(axis=0) / float(1 << sub.g_frac)
    return np.array([[g[0], g[1]], [g[1], g[2]]])


def polarization_factor(az_units, el_units):
    az = float(angle_rad(az_units))
    el = float(angle_rad(el_units))
    return np.array([[-math.sin(az), math.sin(el) * math.cos(az)],
                     [math.cos(az), math.sin(el) * math.sin(az)]])


def tilt_of(field, az_units, el_units):
    """Tilt in degrees, 0 to 180, of a field in the array plane seen in the frame of a
    direction: Xi^-1 field times sin el."""
    az = angle_rad(az_units)
    el = angle_rad(el_units)
    x0, x1 = np.asarray(field[0], dtype=np.float64), np.asarray(field[1], dtype=np.float64)
    h_h = np.sin(el) * (-np.sin(az) * x0 + np.cos(az) * x1)
    h_v = np.cos(az) * x0 + np.sin(az) * x1
    return np.degrees(np.arctan2(h_v, h_h)) % 180.0


def tilt_units(degrees):
    return np.floor(np.asarray(degrees) * 100.0 + 0.5).astype(np.int64) % TILT_UNITS


def tilt_distance(a, b):
    """Distance of two tilts in 0.01 degree, the short way modulo 180 degrees."""
    d = abs(float(a) - float(b)) % TILT_UNITS
    return min(d, TILT_UNITS - d)


def emitter_field(emitter):
    """Real and imaginary part of an emitter's field in the array plane."""
    xi = polarization_factor(emitter.az * 100.0, emitter.el * 100.0)
    gamma = math.radians(emitter.gamma)
    eta = math.radians(emitter.eta)
    field = xi @ np.array([math.cos(gamma), math.sin(gamma) * np.exp(1j * eta)])
    return field.real, field.imag


def true_tilt(emitter, az_units, el_units):
    """Tilt of a linear emitter in the frame of a reported direction, in degrees."""
    real, imaginary = emitter_field(emitter)
    field = real if np.abs(real).sum() >= np.abs(imaginary).sum() else imaginary
    return float(tilt_of(field, az_units, el_units))


def major_axis_tilt(emitter):
    """Tilt of the major axis of an emitter's polarization ellipse, in degrees."""
    gamma = math.radians(emitter.gamma)
    eta = math.radians(emitter.eta)
    return math.degrees(0.5 * math.atan2(math.sin(2 * gamma) * math.cos(eta),
                                         math.cos(2 * gamma))) % 180.0


def dominant_tilt(emitter):
    """Noise-free tilt of an elliptical emitter when only its stronger real dimension is in
    the subspace, for pointing angles that give G0 proportional to the identity: the angle
    of S^-1 f, f the leading eigenvector of S C S, S = diag(1, sin el)."""
    gamma = math.radians(emitter.gamma)
    eta = math.radians(emitter.eta)
    h = np.array([math.cos(gamma), math.sin(gamma) * np.exp(1j * eta)])
    c = np.outer(h.real, h.real) + np.outer(h.imag, h.imag)
    scale = np.diag([1.0, math.sin(math.radians(emitter.el))])
    _, vectors = np.linalg.eigh(scale @ c @ scale)
    f = np.linalg.solve(scale, vectors[:, 1])
    return math.degrees(math.atan2(f[1], f[0])) % 180.0


@dataclass
class PolarRef:
    """Reference of the polarization field at one point, with what the bounds allow."""
    dim: int
    az: int
    el: int
    tilt: float  # tau_ref, 0.01 degree
    tilt_low: int  # allowed tilts of a determined source, an arc modulo 18000
    tilt_high: int
    marks: int  # the model's own marks
    open: int  # marks that may go either way
    mu1_low: int  # allowed codes
    mu1_high: int
    mu2_low: int
    mu2_high: int
    mu1: float = 0.0
    mu2: float = 0.0
    bound: float = 0.0  # e
    want: int = 0  # 0 as the model, 1 determined near the truth, 2 marked
    truth_low: int = 0
    truth_high: int = TILT_UNITS - 1
    ratio: int = 0  # POL_RATIO
    floor: float = 0.0  # F_pol


WANT_MODEL = 0
WANT_TRUTH = 1  # determined, and near the emitter's own tilt
WANT_MARKED = 2
WANT_NEAR = 3  # near the emitter's own tilt when determined


def pencil(build, sub, rho_units, az, el, turn=0.0):
    """Pencil eigenvalues less the offset (mu1 <= mu2), tau in degrees and the bound e of
    every point, in float64 with exact c_n and s_n."""
    az = np.atleast_1d(np.asarray(az, dtype=np.float64))
    el = np.atleast_1d(np.asarray(el, dtype=np.float64))
    terms, errors = spectrum_terms(build, sub, rho_units, az, el, COLUMN_ERROR)
    q = np.stack([np.stack([terms['00'], terms['01']], axis=-1),
                  np.stack([terms['01'], terms['11']], axis=-1)], axis=-2)
    g0 = gram(sub)
    lower = np.linalg.cholesky(g0)
    inverse = np.linalg.inv(lower)
    whitened = inverse @ q @ inverse.T
    whitened = (whitened + np.swapaxes(whitened, -1, -2)) / 2
    values, vectors = np.linalg.eigh(whitened)
    null = vectors[:, :, 0] @ inverse  # x = L^-T u, one row per point
    offset = 0.0 if sub.noise_form else POL_OFFSET
    tilt = tilt_of((null[:, 0], null[:, 1]), az, el)
    t = sum(np.abs(terms[name]) + errors[name] for name in ('00', '11', '01'))
    spread = {name: errors[name] + POL_TERM * t for name in errors}
    norm = np.sqrt(spread['00'] ** 2 + spread['11'] ** 2 + 2 * spread['01'] ** 2)
    if turn:
        # The Frobenius norm does not change with the frame, so the change of a turned
        # subspace is bounded in A's own frame and added.
        _, _, turned = turned_terms(sub, terms, errors, turn)
        norm = norm + np.sqrt(turned['00'] ** 2 + turned['11'] ** 2 + 2 * turned['01'] ** 2)
    g_values = np.linalg.eigvalsh(g0)
    e = norm / g_values[0] + POL_HELD
    return values[:, 0] - offset, values[:, 1] - offset, tilt, e


def pol_floor(build, sub):
    g0 = gram(sub)
    return POL_FLOOR * build.k * (g0[0, 0] + g0[1, 1]) / np.linalg.det(g0)


def polar_refs(build, sub, dim, rho_units, thresh, points, turn=0.0):
    """PolarRef of every point, for one subspace."""
    if not points:
        return []
    az = np.array([p[0] for p in points], dtype=np.float64)
    el = np.array([p[1] for p in points], dtype=np.float64)
    mu1, mu2, tilt, e = pencil(build, sub, rho_units, az, el, turn)
    g_values = np.linalg.eigvalsh(gram(sub))
    floor = pol_floor(build, sub)
    ratio = thresh.pol_ratio / float(1 << POL_RATIO_FRAC)
    refs = []
    for index, (point_az, point_el) in enumerate(points):
        m1, m2, bound = float(mu1[index]), float(mu2[index]), float(e[index])
        spread = m2 - m1
        marks = open_marks = 0
        if m1 > ratio * m2:
            marks |= 1 << MARK_RATIO
        if (m1 + bound - ratio * (m2 - bound) > 0) != (m1 - bound - ratio * (m2 + bound) > 0):
            open_marks |= 1 << MARK_RATIO
        if spread < floor:
            marks |= 1 << MARK_SPREAD
        if abs(spread - floor) <= 2 * bound:
            open_marks |= 1 << MARK_SPREAD
        if point_el < thresh.pol_el_min or point_el == 0:
            marks |= 1 << MARK_ELEVATION
        sine = math.sin(math.radians(point_el / 100.0))
        if sine > 0 and spread > 0:
            kappa = math.sqrt(g_values[1] / g_values[0]) / sine
            angle = min(90.0, 90.0 / math.pi * kappa * math.asin(min(1.0, 2 * bound / spread)))
        else:
            angle = 90.0
        width = 100.0 * (angle + TILT_SLACK)
        centre = 100.0 * float(tilt[index])
        if width >= TILT_UNITS / 2:
            low, high = 0, TILT_UNITS - 1
        else:
            low = int(math.ceil(centre - width)) % TILT_UNITS
            high = int(math.floor(centre + width)) % TILT_UNITS
        mu1_low, mu1_high = mucode_range(max(0.0, m1 - bound) * (1 - 2.0 ** -MUCODE_FRAC)
                                         - MUCODE_LOW, max(0.0, m1 + bound))
        mu2_low, mu2_high = mucode_range(max(0.0, m2 - bound) * (1 - 2.0 ** -MUCODE_FRAC)
                                         - MUCODE_LOW, max(0.0, m2 + bound))
        refs.append(PolarRef(dim, int(point_az), int(point_el), centre, low, high, marks,
                             open_marks, int(mu1_low), int(mu1_high), int(mu2_low),
                             int(mu2_high), m1, m2, bound, ratio=thresh.pol_ratio,
                             floor=float(floor)))
    return refs


def code_interval(code):
    """Values that a code can stand for, as (low, high): code 0 holds everything below
    2^-62 and 0xFFFF everything from its own value up."""
    if code == 0:
        return -math.inf, MUCODE_LOW
    high = math.inf if code == MUCODE_MAX else float(mucode_value(code + 1))
    return float(mucode_value(code)), high


def coded_marks(mu1, mu2, ratio, floor):
    """Ratio and spread marks that the codes of the block's own mu1 and mu2 force, as (set,
    clear) masks. The rules use the values before coding, which lie in the codes' intervals."""
    low1, high1 = code_interval(mu1)
    low2, high2 = code_interval(mu2)
    factor = ratio / float(1 << POL_RATIO_FRAC)
    forced_set = forced_clear = 0
    if low1 > factor * high2:
        forced_set |= 1 << MARK_RATIO
    if high1 <= factor * low2:
        forced_clear |= 1 << MARK_RATIO
    if high2 - low1 <= floor:
        forced_set |= 1 << MARK_SPREAD
    if low2 - high1 >= floor:
        forced_clear |= 1 << MARK_SPREAD
    return forced_set, forced_clear


def polar_fields(ref):
    """The model's own polarization field of a source: tilt, marks and codes."""
    tilt = 0 if ref.marks else int(tilt_units(ref.tilt / 100.0))
    return (tilt, ref.marks, int(mucode(ref.mu1)), int(mucode(ref.mu2)))


def polar_word(fields):
    tilt, marks, mu1, mu2 = fields
    return pack_fields(POL_FIELD, tilt=tilt, marks=marks, mu1=mu1, mu2=mu2)


def unite(first, second):
    """One PolarRef that allows what either allows."""
    merged = dataclasses.replace(first)
    merged.open |= second.open | (first.marks ^ second.marks)
    for name in ('mu1_low', 'mu2_low'):
        setattr(merged, name, min(getattr(first, name), getattr(second, name)))
    for name in ('mu1_high', 'mu2_high'):
        setattr(merged, name, max(getattr(first, name), getattr(second, name)))
    lengths = [((r.tilt_high - r.tilt_low) % TILT_UNITS, r.tilt_low) for r in (first, second)]
    (n1, l1), (n2, l2) = lengths
    # the shorter of the two arcs that start at one arc and reach over the other
    end, low = min((max(n1, (l2 - l1) % TILT_UNITS + n2), l1),
                   (max(n2, (l1 - l2) % TILT_UNITS + n1), l2))
    if end >= TILT_UNITS - 1:
        merged.tilt_low, merged.tilt_high = 0, TILT_UNITS - 1
    else:
        merged.tilt_low, merged.tilt_high = low, (low + end) % TILT_UNITS
    return merged


def source_points(record, grid):
    """Every point at which a source of the record may be reported: the points of every
    outcome and their further points, each with its neighbours within the angle tolerance."""
    anchors = set()
    outcomes = [(record.sources, record.dim, record.az, record.el, record.regions)]
    outcomes += [(o.sources, o.dim, o.az, o.el, o.regions) for o in record.outcomes or []]
    points = {}
    for sources, dim, az, el, regions in outcomes:
        for index in range(sources):
            anchors = {(az[index], el[index])}
            if index < len(regions):
                anchors |= {(p[0], p[1]) for p in regions[index]}
            reach = max(1, record.angle_tol // max(1, grid.fine_step))
            for point_az, point_el in anchors:
                for d_az in range(-reach, reach + 1):
                    for d_el in range(-reach, reach + 1):
                        near = ((point_az + d_az * grid.fine_step) % FULL_CIRCLE,
                                point_el + d_el * grid.fine_step)
                        if grid.el_min <= near[1] <= grid.el_max:
                            points.setdefault(dim, set()).add(near)
    return {dim: sorted(p) for dim, p in points.items()}


def polar_table(build, dwell, cfg, a, jac, record, solver='eigh'):
    """PolarRef of every point and subspace dimension at which the record's sources may be
    reported, over every count and column order that the model leaves open. The solver is
    the model's own eigensolver ('eigh'), its Jacobi solver at the dwell's sweep count
    ('jacobi'), or none ('open'), where only the elevation mark and the rules that need no
    reference are held."""
    grid = cfg.grids[dwell.desc.profile]
    table = {}
    if record.kind != CMPL_RESULT or record.dim == 0:
        return table
    wanted = source_points(record, grid)
    stage = a if solver == 'eigh' else jac
    try:
        variants = subspace_variants(build, dwell.desc, cfg.thresh, stage, jac)
    except Uncallable:
        variants = [(stage.ranked, stage.sub, jac.sub)]
    if solver == 'open':
        variants = [(dataclasses.replace(stage.ranked, dim=dim), stage.sub, jac.sub)
                    for dim in wanted]
    for ranked, sub, _ in variants:
        points = wanted.get(ranked.dim, [])
        for ref in polar_refs(build, sub, ranked.dim, dwell.desc.rho, cfg.thresh, points):
            if solver == 'open':
                ref.open = MARKS_ALL & ~(1 << MARK_ELEVATION)
                ref.tilt_low, ref.tilt_high = 0, TILT_UNITS - 1
                ref.mu1_low = ref.mu2_low = 0
                ref.mu1_high = ref.mu2_high = MUCODE_MAX
            key = (ref.dim, ref.az, ref.el)
            table[key] = unite(table[key], ref) if key in table else ref
    return table


def polar_problems(table, dim, az, el, word):
    """Problems of one source's polarization field against the table."""
    ref = table.get((dim, az, el))
    if ref is None:
        return ['no polarization reference at (%d, %d) with r %d' % (az, el, dim)]
    problems = []
    tilt, marks, zero, mu1, mu2 = (unpack_field(POL_FIELD, name, word)
                                   for name in ('tilt', 'marks', 'zero', 'mu1', 'mu2'))
    if zero:
        problems.append('polarization bits [31:19] 0x%x' % zero)
    if (marks ^ ref.marks) & ~ref.open:
        problems.append('marks %d, expected %d (open %d)' % (marks, ref.marks, ref.open))
    forced_set, forced_clear = coded_marks(mu1, mu2, ref.ratio, ref.floor)
    if (forced_set & ~marks) or (forced_clear & marks):
        problems.append('marks %d against the codes 0x%04x 0x%04x, which force %d set and %d '
                        'clear' % (marks, mu1, mu2, forced_set, forced_clear))
    if not ref.mu1_low <= mu1 <= ref.mu1_high:
        problems.append('mu1 code 0x%04x, expected 0x%04x to 0x%04x'
                        % (mu1, ref.mu1_low, ref.mu1_high))
    if not ref.mu2_low <= mu2 <= ref.mu2_high:
        problems.append('mu2 code 0x%04x, expected 0x%04x to 0x%04x'
                        % (mu2, ref.mu2_low, ref.mu2_high))
    if marks and tilt:
        problems.append('tilt %d with marks %d' % (tilt, marks))
    if not marks and not on_arc(tilt, ref.tilt_low, ref.tilt_high):
        problems.append('tilt %d, expected %d to %d' % (tilt, ref.tilt_low, ref.tilt_high))
    if ref.want == WANT_TRUTH and marks:
        problems.append('marks %d, the emitter must be determined' % marks)
    if ref.want in (WANT_TRUTH, WANT_NEAR) and not marks and \
            not on_arc(tilt, ref.truth_low, ref.truth_high):
        problems.append('tilt %d, the emitter gives %d to %d'
                        % (tilt, ref.truth_low, ref.truth_high))
    if ref.want == WANT_MARKED and not marks:
        problems.append('tilt %d determined, the emitter must be marked' % tilt)
    return problems


def on_arc(value, low, high):
    return value < TILT_UNITS and (value - low) % TILT_UNITS <= (high - low) % TILT_UNITS


def paper_spectrum(build, rho_units, alpha, columns, noise_form, az, el):
    """The reference paper's form: D_R = U D with the polarization factor, ratio of determinants."""
    n = build.n
    k = build.k
    index = np.arange(n)
    pointing = angle_rad(element_alpha(build, alpha))
    dipole = np.stack([np.cos(pointing), np.sin(pointing)], axis=1)
    used = columns[[i for i in range(k) if np.any(columns[i])]].T if np.any(columns) else \
        np.zeros((n, 0))
    projector = used @ used.T
    if not noise_form:
        projector = np.eye(n) - projector
    result = []
    rho = rho_units / float(1 << RHO_FRAC)
    for a_units, e_units in zip(np.atleast_1d(az), np.atleast_1d(el)):
        a_rad = float(angle_rad(a_units))
        e_rad = float(angle_rad(e_units))
        psi = 2.0 * np.pi * rho * math.cos(e_rad) * np.cos(a_rad - 2.0 * np.pi * index / n)
        xi = np.array([[-math.sin(a_rad), math.sin(e_rad) * math.cos(a_rad)],
                       [math.cos(a_rad), math.sin(e_rad) * math.sin(a_rad)]])
        d = np.exp(-1j * psi)[:, None] * (dipole @ xi)
        d_real = np.concatenate([d[:k].real - d[k:].real, -(d[:k].imag + d[k:].imag)])
        top = np.linalg.det(d_real.T @ projector @ d_real)
        result.append(top / np.linalg.det(d_real.T @ d_real))
    return np.array(result)


# SEARCH
POOL_DEPTH = 4  # pool entries per source


@dataclass
class Valley:
    az: int
    el: int
    value: float  # pcode, or P in float mode
    key: int = 0
    low: int = 0  # code range, where the search was given one
    high: int = 0
    sure: bool = True  # a valley whatever the codes within their ranges
    members: list = field(default_factory=list)  # points of a cluster of possible valleys
    group: tuple = ()  # every point of its group, where the parts of a group may be absent


def shifted_row(grid, low, rows, step):
    """Lowest row of a window of rows at step, shifted to stay inside the elevation range."""
    return max(grid.el_min, min(low, grid.el_max - (rows - 1) * step))


def window_el_start(grid, centre, size, step):
    return shifted_row(grid, centre - (size // 2) * step, size, step)


def grid_valleys(values, keys, wrap, az_edges, el_low_edge, el_high_edge):
    columns, rows = values.shape
    valley = np.ones_like(values, dtype=bool)
    for shift_az in (-1, 0, 1):
        for shift_el in (-1, 0, 1):
            if shift_az == 0 and shift_el == 0:
                continue
            other_v = np.full_like(values, np.inf, dtype=np.float64)
            other_k = np.full_like(keys, -1)
            present = np.zeros_like(values, dtype=bool)
            for i in range(columns):
                ni = i + shift_az
                if wrap:
                    ni %= columns
                elif ni < 0 or ni >= columns:
                    continue
                for j in range(rows):
                    nj = j + shift_el
                    if nj < 0 or nj >= rows:
                        continue
                    other_v[i, j] = values[ni, nj]
                    other_k[i, j] = keys[ni, nj]
                    present[i, j] = True
            smaller = (values < other_v) | ((values == other_v) & (keys < other_k))
            valley &= ~present | smaller
    if az_edges:
        valley[0, :] = False
        valley[-1, :] = False
    if not el_low_edge:
        valley[:, 0] = False
    if not el_high_edge:
        valley[:, -1] = False
    return valley


def shifted(values, shift_az, shift_el, wrap):
    """Neighbour values at an offset, and where the neighbour exists."""
    columns, rows = values.shape
    az_index = np.arange(columns) + shift_az
    if wrap:
        az_index %= columns
    el_index = np.arange(rows) + shift_el
    valid_az = (az_index >= 0) & (az_index < columns)
    valid_el = (el_index >= 0) & (el_index < rows)
    other = np.zeros_like(values)
    present = np.zeros(values.shape, dtype=bool)
    other[np.ix_(valid_az, valid_el)] = values[np.ix_(az_index[valid_az], el_index[valid_el])]
    present[np.ix_(valid_az, valid_el)] = True
    return other, present


def possible_valleys(low, high, wrap, az_edges, el_low_edge, el_high_edge):
    """Points that can be valleys for some codes within their ranges, and points that are
    valleys for all of them."""
    possible = np.ones(low.shape, dtype=bool)
    sure = np.ones(low.shape, dtype=bool)
    for shift_az in (-1, 0, 1):
        for shift_el in (-1, 0, 1):
            if shift_az == 0 and shift_el == 0:
                continue
            other_low, present = shifted(low, shift_az, shift_el, wrap)
            other_high, _ = shifted(high, shift_az, shift_el, wrap)
            possible &= ~present | (low <= other_high)
            sure &= ~present | (high < other_low)
    for mask in (possible, sure):
        if az_edges:
            mask[0, :] = False
            mask[-1, :] = False
        if not el_low_edge:
            mask[:, 0] = False
        if not el_high_edge:
            mask[:, -1] = False
    return possible, sure


@dataclass
class Search:
    coarse: List[Valley]
    centres: List[Valley]
    fine: List[Valley]  # merged list
    coarse_values: np.ndarray
    pool: List[Valley] = field(default_factory=list)
    candidates: List[Valley] = field(default_factory=list)  # every fine valley, in order
    coarse_all: List[Valley] = field(default_factory=list)
    coarse_possible: List[Valley] = field(default_factory=list)  # with range_fn only
    fine_possible: List[Valley] = field(default_factory=list)
    # valleys of the model's re-centre windows whose trigger or E the ranges leave open
    open_points: set = field(default_factory=set)


def evaluate(value_fn, az, el):
    return value_fn(np.asarray(az, dtype=np.float64), np.asarray(el, dtype=np.float64))


def run_search(build, grid, value_fn, merge_sep=4, entries=None, range_fn=None, seeds=None):
    """Coarse, middle and fine passes and the merge. entries replaces the coarse list. With
    range_fn, which gives the code range of each point, the valleys that the ranges allow
    are listed too. With seeds, a list of (az, el), the fine windows of a track dwell are
    centred on them and nothing else runs."""
    az_index = np.arange(grid.az_count)
    el_index = np.arange(grid.el_count)
    az = (grid.az_start + az_index * grid.az_step) % FULL_CIRCLE
    el = grid.el_start + el_index * grid.el_step
    az_grid, el_grid = np.meshgrid(az, el, indexing='ij')
    values = None
    coarse_all = []
    if seeds is not None:
        entries = []
    if entries is None:
        values = evaluate(value_fn, az_grid.ravel(), el_grid.ravel()).reshape(az_grid.shape)
        keys = az_index[:, None] * grid.el_count + el_index[None, :]
        valley = grid_valleys(values, keys, grid.full_circle, False, True, True)
        coarse_all = sorted([Valley(int(az[i]), int(el[j]), values[i, j], int(keys[i, j]))
                             for i, j in zip(*np.nonzero(valley))],
                            key=lambda v: (v.value, v.key))
    coarse = coarse_all[:build.m_max] if entries is None else list(entries)
    coarse_possible = []
    if range_fn is not None and entries is None:
        low, high = (r.reshape(az_grid.shape) for r in range_fn(az_grid.ravel(), el_grid.ravel()))
        possible, sure = possible_valleys(low, high, grid.full_circle, False, True, True)
        coarse_possible = sorted(
            [Valley(int(az[i]), int(el[j]), values[i, j], int(keys[i, j]), int(low[i, j]),
                    int(high[i, j]), bool(sure[i, j])) for i, j in zip(*np.nonzero(possible))],
            key=lambda v: (v.value, v.key))
    centres = []
    if seeds is not None:
        centres = [Valley(int(az), int(el), 0) for az, el in seeds]
    for entry in coarse:
        if grid.mid_size > 0:
            wa, we, wv = window(grid, value_fn, entry, grid.mid_size, grid.mid_step)
            best = min(zip(wv.ravel(), wa.ravel(), we.ravel()))
            centres.append(Valley(int(best[1]), int(best[2]), best[0]))
        else:
            centres.append(entry)
    found = {}
    found_possible = {}
    settled, unsettled = set(), set()
    along, across = recentre_sizes(build, grid)
    for centre in centres:
        wa, we, wv = window(grid, value_fn, centre, grid.fine_size, grid.fine_step)
        low = high = None
        if range_fn is not None:
            low, high = (r.reshape(wa.shape) for r in range_fn(wa.ravel(), we.ravel()))
        settled |= scan_window(grid, wa, we, wv, low, high, found, found_possible)
        if along == 0:
            continue

        # RE-CENTRE WINDOW
        choices, sure = [], True
        if range_fn is not None:
            choices, sure = recentre_choices(grid, wa, we, low, high)
        point = recentre_trigger(grid, wa, we, wv)
        if point is not None:
            ra, rl, rv = recentre_window(grid, value_fn, point, along, across)
            points = scan_window(grid, ra, rl, rv, None, None, found, None)
            if sure and len(choices) <= 1:
                settled |= points
            else:
                unsettled |= points
        for choice in choices:
            ra, rl, rv = recentre_window(grid, value_fn, choice, along, across)
            r_low, r_high = (r.reshape(ra.shape) for r in range_fn(ra.ravel(), rl.ravel()))
            scan_window(grid, ra, rl, rv, r_low, r_high, {}, found_possible,
                        sure and len(choices) == 1)
    candidates = sorted([Valley(a, e, v) for (a, e), v in found.items()],
                        key=lambda v: (v.value, v.az, v.el))
    pool = candidates[:POOL_DEPTH * build.m_max]
    fine = merge(pool, merge_sep * grid.fine_step, build.m_max)
    fine_possible = sorted(found_possible.values(), key=lambda v: (v.value, v.az, v.el))
    return Search(coarse, centres, fine, values, pool, candidates, coarse_all, coarse_possible,
                  fine_possible, unsettled - settled)


def scan_window(grid, wa, we, wv, low, high, found, found_possible, sure_ok=True):
    """Valleys of a fine or re-centre window into found, and with code ranges its possible
    valleys into found_possible. Returns the points of the valleys found."""
    columns, rows = wv.shape
    wkeys = np.arange(columns)[:, None] * rows + np.arange(rows)[None, :]
    low_edge = we[0, 0] == grid.el_min
    high_edge = we[0, -1] == grid.el_max
    zenith = we[0, -1] == ZENITH
    mask = grid_valleys(wv, wkeys, False, True, low_edge, high_edge)
    if zenith:
        zenith_row(mask, wv, wkeys)
    points = set()
    for i, j in zip(*np.nonzero(mask)):
        point = (int(wa[i, j]), int(we[i, j]))
        found[point] = wv[i, j]
        points.add(point)
    if low is None or found_possible is None:
        return points
    possible, sure = possible_valleys(low, high, False, True, low_edge, high_edge)
    if zenith:
        zenith_row(possible, low, None, high)
        zenith_row(sure, high, None, low, strict=True)
    for i, j in zip(*np.nonzero(possible)):
        point = (int(wa[i, j]), int(we[i, j]))
        known = found_possible.get(point)
        found_possible[point] = Valley(point[0], point[1], wv[i, j], 0, int(low[i, j]),
                                       int(high[i, j]),
                                       (bool(sure[i, j]) and sure_ok) or bool(known and known.sure))
    return points


def inner_edges(grid, we):
    """Inner edges of a window: its first and last column, and its lowest and highest row
    unless that row is the elevation range's own edge."""
    edges = np.zeros(we.shape, dtype=bool)
    edges[0, :] = edges[-1, :] = True
    if we[0, 0] != grid.el_min:
        edges[:, 0] = True
    if we[0, -1] != grid.el_max:
        edges[:, -1] = True
    return edges


def edge_of(grid, we, i, j):
    """Edge of a window that holds point (i, j) for the placement of a re-centre window. On a
    corner the elevation edge decides."""
    if j == 0 and we[0, 0] != grid.el_min:
        return 'low'
    if j == we.shape[1] - 1 and we[0, -1] != grid.el_max:
        return 'high'
    return 'first' if i == 0 else 'last'


def recentre_trigger(grid, wa, we, wv):
    """(az, el, edge) of E when a fine window of a real entry triggers its re-centre window,
    or None."""
    edges = inner_edges(grid, we)
    i, j = min(zip(*np.nonzero(edges)), key=lambda p: (wv[p], wa[p], we[p]))
    if not wv[i, j] < wv[~edges].min() or we[i, j] == ZENITH:
        return None
    return int(wa[i, j]), int(we[i, j]), edge_of(grid, we, i, j)


def recentre_choices(grid, wa, we, low, high):
    """Placements of E that the code ranges allow, and whether the window triggers for every
    code within them. A trigger is open when the ranges of the edge minimum and of the lowest
    point off the edges overlap, and E may be any edge point whose range reaches the lowest
    edge point's."""
    edges = inner_edges(grid, we)
    inside_low, inside_high = low[~edges].min(), high[~edges].min()
    edge_low, edge_high = low[edges].min(), high[edges].min()
    if not edge_low < inside_high:
        return [], True
    choices = []
    sure = edge_high < inside_low
    for i, j in zip(*np.nonzero(edges)):
        if low[i, j] <= edge_high and low[i, j] < inside_high:
            if we[i, j] == ZENITH:
                sure = False
            else:
                choices.append((int(wa[i, j]), int(we[i, j]), edge_of(grid, we, i, j)))
    return choices, sure


def recentre_lattice(grid, point, along, across):
    """Columns and rows of the re-centre window beyond the edge that holds E, with E one row
    or column inside and the rows shifted into the elevation range."""
    az_e, el_e, edge = point
    step = grid.fine_step
    if edge in ('low', 'high'):
        columns, rows = across, along
        first = az_e - (across - 1) // 2 * step
        lowest = el_e - (along - 2) * step if edge == 'low' else el_e - step
    else:
        columns, rows = along, across
        first = az_e - (along - 2) * step if edge == 'first' else az_e - step
        lowest = el_e - (across - 1) // 2 * step
    lowest = shifted_row(grid, lowest, rows, step)
    return (first + np.arange(columns) * step) % FULL_CIRCLE, lowest + np.arange(rows) * step


def recentre_window(grid, value_fn, point, along, across):
    return lattice_values(value_fn, *recentre_lattice(grid, point, along, across))


def lattice_values(value_fn, az, el):
    """Points of a window's columns and rows, and their values, indexed [column, row]."""
    wa, we = np.meshgrid(az, el, indexing='ij')
    wv = evaluate(value_fn, wa.ravel(), we.ravel()).reshape(wa.shape)
    return wa, we, wv


def zenith_row(mask, values, keys, others=None, strict=False):
    """Valleys of a fine window's zenith row: only the centre column, against its three
    neighbours in the row below. With others, the centre is compared as values <= others
    below (or < when strict), for code ranges."""
    top = mask.shape[1] - 1
    centre = mask.shape[0] // 2
    mask[:, top] = False
    below = [(centre + d, top - 1) for d in (-1, 0, 1)]
    if others is None:
        mask[centre, top] = all((values[centre, top], keys[centre, top]) < (values[b], keys[b])
                                for b in below)
    elif strict:
        mask[centre, top] = all(values[centre, top] < others[b] for b in below)
    else:
        mask[centre, top] = all(values[centre, top] <= others[b] for b in below)


def within_separation(first, second, separation):
    if first.el == ZENITH and second.el == ZENITH:
        return True  # one direction
    return angle_distance(first.az, second.az) < separation and \
        abs(first.el - second.el) < separation


def merge(pool, separation, limit):
    """Read the pool in order and accept every valley that has no accepted one within the
    separation."""
    accepted = []
    for candidate in pool:
        if len(accepted) == limit:
            break
        if not any(within_separation(candidate, other, separation) for other in accepted):
            accepted.append(candidate)
    return accepted


def window(grid, value_fn, centre, size, step):
    half = size // 2
    offsets = (np.arange(size) - half) * step
    az = (centre.az + offsets) % FULL_CIRCLE
    el = window_el_start(grid, centre.el, size, step) + np.arange(size) * step
    return lattice_values(value_fn, az, el)


def report_count(desc, ranked, fine, depth_thresh):
    if desc.sources == 0:
        below = sum(1 for v in fine if v.value < depth_thresh)
        return min(below, ranked.sources_max)
    return min(ranked.sources_max, len(fine))


# SEED TABLE
@dataclass
class SeedTable:
    points: List[tuple] = field(default_factory=list)  # (az, el) in record order
    seq: int = 0

    def copy(self):
        return SeedTable(list(self.points), self.seq)

    def complete(self, record, track):
        """Update on a result that completes at stage B."""
        if record.kind != CMPL_RESULT:
            return
        if record.sources >= 1:
            self.points = list(zip(record.az[:record.sources], record.el[:record.sources]))
            self.seq = record.seq
        elif not track and not record.flags & SEED_KEEP_FLAGS:
            self.points = []
            self.seq = record.seq


def track_window(grid, seed):
    """Azimuth columns and elevation rows of the fine window on a seed."""
    half = grid.fine_size // 2
    az = [(seed[0] + (i - half) * grid.fine_step) % FULL_CIRCLE for i in range(grid.fine_size)]
    low = window_el_start(grid, seed[1], grid.fine_size, grid.fine_step)
    return az, [low + j * grid.fine_step for j in range(grid.fine_size)]


# DWELL PROCESSING
@dataclass
class Expected:
    kind: int
    seq: int
    dwell_id: int
    flags: int
    sources: int = 0
    dim: int = 0
    exponent: int = 0
    snapshots: int = 0
    start_time: int = 0
    end_time: int = 0
    end_clock: int = 0
    end_line: int = 0
    group: int = 0
    az: List[int] = field(default_factory=list)
    el: List[int] = field(default_factory=list)
    depth: List[int] = field(default_factory=list)
    depth_low: List[int] = field(default_factory=list)
    depth_high: List[int] = field(default_factory=list)
    eig: List[int] = field(default_factory=list)
    angle_tol: int = 0
    eig_tol: int = 0
    margins: List[str] = field(default_factory=list)
    dump_beats: int = 0
    # Other outcomes accepted on the margin rule. None when the record is not callable.
    outcomes: Optional[list] = field(default_factory=list)
    regions: List[list] = field(default_factory=list)  # as in Outcome
    stages: dict = field(default_factory=dict)  # handoff, stage B start, slacks, refusing stage
    polar: List[tuple] = field(default_factory=list)  # (tilt, marks, mu1 code, mu2 code)
    polar_table: dict = field(default_factory=dict)  # (r, az, el) -> PolarRef
    export: Optional[list] = None  # beats of the covariance export, where stage A took one
    seed_seq: int = 0  # seed field of the record
    seeds: Optional[list] = None  # (az, el) of the seeds a track result was computed from
    refined: bool = False  # taken from the Jacobi solver at the dwell's sweep count


@dataclass
class StageA:
    y: np.ndarray
    r: list
    norm: Normalized
    eig: Eigen
    ranked: Ranked
    sub: Subspace


def stage_a(build, dwell, cfg, solver='eigh'):
    y = real_transform(build, dwell.re, dwell.im)
    r = covariance(build, y)
    norm = normalize(build, r, cfg.thresh.signal_floor, dwell.desc.snapshots)
    eig = eigen(norm.mant, solver, dwell.desc.sweeps)
    dead = bool(dwell.flags & (1 << FLAG_DEAD))
    # Pointing angles with det G0 < 1/16 give a no-source record, like a dead channel.
    _, _, det_g0 = reciprocal(pointing_tables(cfg.alpha)[1])
    ranked = rank(build, eig, dwell.desc, cfg.thresh, norm.zero, dead or det_g0 < 1.0 / 16)
    sub = fold(build, eig, ranked, cfg.alpha)
    return StageA(y, r, norm, eig, ranked, sub)


def neighbourhood_range(build, subs, rho, grid, az, el, mode='ref', turn=0.0):
    """Code range over the 3x3 fine neighbourhood of a valley, for every subspace given, each
    turned by up to an angle of sine turn, or every code where turn is None."""
    if turn is None:
        return 0, PCODE_MAX
    offsets = np.array([-1, 0, 1]) * grid.fine_step
    points_az, points_el = np.meshgrid((az + offsets) % FULL_CIRCLE, el + offsets, indexing='ij')
    points_az = points_az.ravel()
    points_el = points_el.ravel()
    keep = (points_el >= grid.el_min) & (points_el <= grid.el_max)
    low, high = code_ranges(build, subs, rho, points_az[keep], points_el[keep], turn=turn)
    return int(low.min()), int(high.max())


def process_result(build, dwell, cfg, mode='ref', outcomes=True, table=None):
    """Expected result of a dwell. A track dwell needs the seed table at its stage B start.
    Without OUTCOME_LISTS the other outcomes and the polarization table are left out."""
    desc = dwell.desc
    grid = cfg.grids[desc.profile]
    seeds = None
    if desc.track:
        if table is None:
            raise ValueError('track dwell %d without a seed table' % dwell.seq)
        seeds = list(table.points)
    a = stage_a(build, dwell, cfg)
    sub = a.sub
    search = run_search(build, grid,
                        lambda az, el: pcode(spectrum(build, sub, desc.rho, az, el, mode)),
                        cfg.thresh.merge_sep, seeds=seeds)
    count = report_count(desc, a.ranked, search.fine, cfg.thresh.depth_thresh)
    margins = list(a.ranked.margins)
    flags = dwell.flags | a.ranked.flags | sub.flags
    if desc.track:
        flags |= 1 << FLAG_TRACK
        if not seeds:
            flags |= 1 << FLAG_SEEDS_EMPTY
    expected = Expected(CMPL_RESULT, dwell.seq, desc.dwell_id, flags)
    if desc.track:
        expected.seed_seq = table.seq
        expected.seeds = seeds
    expected.sources = count
    expected.dim = a.ranked.dim
    expected.exponent = a.norm.exponent
    expected.snapshots = desc.snapshots
    expected.start_time = desc.start_time
    expected.end_time = dwell.end_time
    expected.end_clock = dwell.end_clock
    expected.end_line = dwell.end_line
    expected.group = desc.profile * 16 + desc.sweeps
    expected.eig = a.ranked.eig_sorted
    expected.angle_tol = grid.fine_step
    expected.eig_tol = int(math.ceil(math.ldexp(max(abs(v) for v in expected.eig), -14))) + 1
    # Depth ranges also cover an eigensolver of the specified sweep count.
    jac = stage_a(build, dwell, cfg, solver='jacobi')
    ranges = []
    for valley in search.fine:
        ranges.append(neighbourhood_range(build, [sub, jac.sub], desc.rho, grid, valley.az,
                                          valley.el, mode))
    for index in range(count):
        valley = search.fine[index]
        expected.az.append(valley.az)
        expected.el.append(valley.el)
        expected.depth.append(int(valley.value))
        expected.depth_low.append(ranges[index][0])
        expected.depth_high.append(ranges[index][1])
    if desc.sources == 0:
        for index in range(min(len(ranges), a.ranked.sources_max)):
            if ranges[index][0] < cfg.thresh.depth_thresh <= ranges[index][1]:
                margins.append('depth threshold')
    if 0 < count < len(ranges) and ranges[count][0] <= ranges[count - 1][1]:
        margins.append('last reported valley')
    expected.margins = margins
    if OUTCOME_LISTS and (margins or outcomes):
        expected.outcomes = record_outcomes(build, dwell, cfg, a, jac, expected, seeds)
        if not expected.margins and expected.outcomes:
            expected.margins.append('code order')
    points = list(zip(expected.az, expected.el))
    expected.polar = [polar_fields(ref) for ref in polar_refs(build, sub, a.ranked.dim, desc.rho,
                                                              cfg.thresh, points)]
    if OUTCOME_LISTS and expected.outcomes is not None:
        expected.polar_table = polar_table(build, dwell, cfg, a, jac, expected)
    return expected, a, search


# ACCEPTANCE
# The top-level tests check counts, sources and polarization on the block's own record
# after the simulation, so they turn the lists below off.
OUTCOME_LISTS = True

# Where a decision of the model is within its bounds, every outcome that the bounds allow is
# accepted. Orders are uncertain where the code ranges of two valleys overlap, depths where a
# range holds DEPTH_THRESH, and counts where an eigenvalue moved by its bound changes q or q_c.
OUTCOME_LIMIT = 128  # outcomes of one record, beyond which it is not callable
COARSE_LIMIT = 8  # coarse lists per subspace
AMBIGUOUS_LIMIT = 7  # coarse entries of open order, searched in every combination
NODE_LIMIT = 20000  # merge orders explored per coarse list


@dataclass
class Outcome:
    sources: int
    dim: int
    az: List[int]
    el: List[int]
    depth_low: List[int]
    depth_high: List[int]
    # further points at which each source is accepted, (az, el, code low, code high)
    regions: List[list] = field(default_factory=list)

    def key(self):
        return (self.sources, self.dim, tuple(sorted(zip(self.az, self.el))))


class Uncallable(Exception):
    pass


def lowest_sets(indices, size, low, high):
    """Subsets of indices that can be the size lowest, given code ranges."""
    indices = list(indices)
    if size >= len(indices):
        return [frozenset(indices)]
    bound = sorted(high[i] for i in indices)[size - 1] if size else -1
    possible = [i for i in indices if low[i] <= bound]
    sure = [i for i in possible if sum(1 for j in indices if low[j] <= high[i]) <= size]
    sets = []
    for rest in itertools.combinations([i for i in possible if i not in sure],
                                       size - len(sure)):
        chosen = set(sure) | set(rest)
        if all(low[a] <= high[b] for a in chosen for b in indices if b not in chosen):
            sets.append(frozenset(chosen))
        if len(sets) > COARSE_LIMIT * OUTCOME_LIMIT:
            raise Uncallable('too many orders')
    return sets


def merge_orders(candidates, separation, pool_size, limit):
    """Accepted sets of every pool that the code ranges allow. A candidate that is not sure
    may be absent."""
    results = set()
    seen = set()
    count = len(candidates)
    low = [v.low for v in candidates]
    high = [v.high for v in candidates]

    def visit(done, present, accepted):
        key = (done, present, accepted)
        if key in seen:
            return
        seen.add(key)
        if len(seen) > NODE_LIMIT:
            raise Uncallable('too many merge orders')
        remaining = [i for i in range(count) if i not in done]
        if len(accepted) == limit or present == pool_size or not remaining:
            results.add(accepted)
            return
        sure = sorted((high[i], i) for i in remaining if candidates[i].sure)
        if not sure:
            results.add(accepted)  # every remaining candidate absent
        for x in remaining:
            bound = [h for h, i in sure[:2] if i != x]
            if bound and low[x] > bound[0]:
                continue
            absent = {y for y in remaining
                      if y != x and not candidates[y].sure and high[y] < low[x]}
            near = any(within_separation(candidates[x], candidates[a], separation)
                       for a in accepted)
            visit(done | {x} | absent, present + 1, accepted if near else accepted | {x})

    visit(frozenset(), 0, frozenset())
    return results


def reported_sets(accepted, low, high, automatic, sources_max, depth_thresh):
    """Reported subsets of an accepted set, for the count rules."""
    accepted = list(accepted)
    sets = []
    if not automatic:
        return lowest_sets(accepted, min(sources_max, len(accepted)), low, high)
    for size in range(0, min(sources_max, len(accepted)) + 1):
        for chosen in lowest_sets(accepted, size, low, high):
            if not all(low[i] < depth_thresh for i in chosen):
                continue
            if size < sources_max and not all(high[i] >= depth_thresh
                                              for i in accepted if i not in chosen):
                continue
            sets.append(chosen)
    return sets


def subspace_variants(build, desc, thresh, a, jac):
    """(ranked, subspace, Jacobi subspace) for every count and column order within bounds."""
    ranked = a.ranked
    if ranked.dim == 0:
        return [(ranked, a.sub, jac.sub)]
    tolerance = eig_tolerance(ranked.eig_sorted)
    q_all = count_above(ranked.eig_sorted, build.noise_count, thresh.auto_thresh,
                        thresh.noise_floor, tolerance)
    if thresh.count_rule:
        count_all = count_above(ranked.eig_sorted, build.n - build.m_max, thresh.auto_thresh,
                                thresh.noise_floor, tolerance)
    else:
        count_all = q_all
    sizes = {subspace_size(build, desc, q, c) for q in range(q_all[1], q_all[2] + 1)
             for c in range(count_all[1], count_all[2] + 1)}
    variants = []
    for sources_max, dim in sorted(sizes, key=lambda item: item != (ranked.sources_max,
                                                                   ranked.dim)):
        for swap in (False, True):
            if swap and not (0 < dim < build.n and ranked.eig_sorted[dim - 1]
                             - ranked.eig_sorted[dim] <= 2 * tolerance):
                continue
            pair = []
            for base, stage in ((ranked, a), (jac.ranked, jac)):
                order = list(base.order)
                if swap:
                    order[dim - 1], order[dim] = order[dim], order[dim - 1]
                variant = dataclasses.replace(base, order=order, sources_max=sources_max,
                                              dim=dim, noise_form=dim > build.k)
                pair.append(variant)
                pair.append(fold(build, stage.eig, variant, stage.sub.alpha_units.tolist()))
            if pair[0].noise_form != ranked.noise_form:
                raise Uncallable('noise form at the count threshold')
            variants.append((pair[0], pair[1], pair[3]))
    return variants


def cluster_groups(valleys, step, el_step=None):
    """Possible valleys joined into groups of neighbouring points."""
    parent = list(range(len(valleys)))

    def root(i):
        while parent[i] != i:
            parent[i] = parent[parent[i]]
            i = parent[i]
        return i
    el_step = step if el_step is None else el_step
    index = {(v.az, v.el): i for i, v in enumerate(valleys)}
    for i, v in enumerate(valleys):
        for d_az in (-step, 0, step):
            for d_el in (-el_step, 0, el_step):
                j = index.get(((v.az + d_az) % FULL_CIRCLE, v.el + d_el))
                if j is not None:
                    parent[root(i)] = root(j)
    groups = {}
    for i in range(len(valleys)):
        groups.setdefault(root(i), []).append(valleys[i])
    return list(groups.values())


def nearest(point, anchors):
    """The anchor nearest a point, ties to the lower code."""
    return min(anchors, key=lambda o: (max(angle_distance(point[0], o.az),
                                           abs(point[1] - o.el)), o.value))


def cluster_parts(members, model_points, unsettled=frozenset()):
    """A group split among the model's valleys in it. The block's valley can lie anywhere in a
    part, whose code range runs from its lowest low to its lowest high. A part that holds a
    valley of the model's own codes is taken as present, unless the valley is unsettled (a
    re-centre window that the ranges may not trigger)."""
    own = [v for v in members if (v.az, v.el) in model_points]
    parts = {}
    for v in members:
        anchor = nearest((v.az, v.el), own) if own else None
        parts.setdefault(None if anchor is None else (anchor.az, anchor.el), []).append(v)
    result = []
    for part in parts.values():
        part.sort(key=lambda v: ((v.az, v.el) not in model_points, v.value, v.az, v.el))
        first = part[0]
        sure = any(v.sure or ((v.az, v.el) in model_points and (v.az, v.el) not in unsettled)
                   for v in part)
        result.append(Valley(first.az, first.el, first.value, first.key,
                             min(v.low for v in part), min(v.high for v in part), sure,
                             [(v.az, v.el) for v in part]))
    return result


def by_value(valleys):
    return sorted(valleys, key=lambda v: (v.value, v.az, v.el))


def clusters(valleys, step, model_points, el_step=None, optional=False, unsettled=frozenset()):
    """Possible valleys joined into groups of neighbouring points, each split among the model's
    valleys in it. With optional, a group that holds several of the model's valleys, such as a
    valley stretched along a ridge, is taken to give at least its lowest part's valley, and its
    parts note the group so that the points of an absent part can go to the parts present."""
    result = []
    for members in cluster_groups(valleys, step, el_step):
        parts = by_value(cluster_parts(members, model_points, unsettled))
        if optional and len(parts) > 1 and all(p.members[0] in model_points for p in parts):
            points = tuple((v.az, v.el) for v in members)
            certain = {(v.az, v.el) for v in members if v.sure}
            for index, part in enumerate(parts):
                part.sure = index == 0 or any(m in certain for m in part.members)
                part.group = points
        result += parts
    return by_value(result)


def present_region(valley, accepted):
    """Points of a valley's group nearer to it than to the other accepted valleys of the
    group, the valley first."""
    anchors = [v for v in accepted if v.group is valley.group]
    points = [p for p in valley.group if nearest(p, anchors) is valley]
    return sorted(points, key=lambda p: p != (valley.az, valley.el))


def report_bound(build, desc, ranked, thresh, candidates, separation):
    """A code at or above which no valley can be reported. Each sure valley of a set whose
    members are at least twice the separation apart is accepted or suppressed by a distinct
    accepted valley below it, so the limit-th of them bounds the reported codes."""
    limit = ranked.sources_max
    bound = thresh.depth_thresh if desc.sources == 0 else PCODE_MAX + 1
    spread = []
    for valley in sorted((v for v in candidates if v.sure), key=lambda v: v.high):
        if not any(within_separation(valley, other, 2 * separation) for other in spread):
            spread.append(valley)
    if 0 < limit <= len(spread):
        bound = min(bound, spread[limit - 1].high + 1)
    return bound


def window_low(build, grid, centre, range_fn):
    """Lowest code that the fine window of a coarse entry, or a re-centre window that it may
    trigger, can hold."""
    half = grid.fine_size // 2
    offsets = (np.arange(grid.fine_size) - half) * grid.fine_step
    az = (centre.az + offsets) % FULL_CIRCLE
    el = window_el_start(grid, centre.el, grid.fine_size, grid.fine_step) \
        + np.arange(grid.fine_size) * grid.fine_step
    wa, we = np.meshgrid(az, el, indexing='ij')
    low, high = (r.reshape(wa.shape) for r in range_fn(wa.ravel(), we.ravel()))
    lowest = int(low.min())
    along, across = recentre_sizes(build, grid)
    if along:
        for choice in recentre_choices(grid, wa, we, low, high)[0]:
            ra, rl = np.meshgrid(*recentre_lattice(grid, choice, along, across), indexing='ij')
            lowest = min(lowest, int(range_fn(ra.ravel(), rl.ravel())[0].min()))
    return lowest


def coarse_lists(build, grid, coarse, bound, range_fn):
    """Coarse lists that the code ranges allow, keeping only entries whose window can hold a
    valley below the report bound."""
    sure_in, ambiguous = [], []
    for entry in coarse:
        before_min = sum(1 for other in coarse if other is not entry and other.sure
                         and other.high < entry.low)
        if before_min >= build.m_max:
            continue
        if grid.mid_size == 0 and window_low(build, grid, entry, range_fn) >= bound:
            continue
        before_max = sum(1 for other in coarse if other is not entry and other.low <= entry.high)
        if entry.sure and before_max < build.m_max:
            sure_in.append(entry)
        else:
            ambiguous.append(entry)
    if len(ambiguous) > AMBIGUOUS_LIMIT:
        raise Uncallable('coarse list')
    lists = []
    for size in range(len(ambiguous) + 1):
        for extra in itertools.combinations(ambiguous, size):
            entries = sure_in + list(extra)
            if len(entries) <= build.m_max:
                lists.append(sorted(entries, key=lambda v: (v.value, v.key)))
    return lists


def search_outcomes(build, desc, cfg, ranked, sub, jsub, seeds=None):
    """Every outcome of the search of one subspace that the code ranges allow. A track dwell
    has one list of windows, its seeds."""
    grid = cfg.grids[desc.profile]
    thresh = cfg.thresh
    separation = thresh.merge_sep * grid.fine_step

    def value_fn(az, el):
        return pcode(spectrum(build, sub, desc.rho, az, el, 'ref'))

    def range_fn(az, el):
        return code_ranges(build, [sub, jsub], desc.rho, az, el)

    # The same valleys recur in many outcomes, so their neighbourhood ranges are kept.
    ranges = {}

    def region_of(az, el):
        if (az, el) not in ranges:
            ranges[(az, el)] = neighbourhood_range(build, [sub, jsub], desc.rho, grid, az, el)
        return ranges[(az, el)]

    base = run_search(build, grid, value_fn, thresh.merge_sep, range_fn=range_fn, seeds=seeds)
    fine = clusters(base.fine_possible, grid.fine_step, {(v.az, v.el) for v in base.candidates},
                    optional=True, unsettled=base.open_points)
    bound = report_bound(build, desc, ranked, thresh, fine, separation)
    if seeds is None:
        coarse = clusters(base.coarse_possible, grid.az_step,
                          {(v.az, v.el) for v in base.coarse_all}, grid.el_step)
        searches = (run_search(build, grid, value_fn, thresh.merge_sep, entry, range_fn)
                    for entry in coarse_lists(build, grid, coarse, bound, range_fn))
    else:
        searches = [base]
    outcomes = {}
    for search in searches:
        candidates = [v for v in clusters(search.fine_possible, grid.fine_step,
                                          {(v.az, v.el) for v in search.candidates},
                                          optional=True, unsettled=search.open_points)
                      if v.low < bound]
        low = [v.low for v in candidates]
        high = [v.high for v in candidates]
        accepted_sets = merge_orders(candidates, separation, POOL_DEPTH * build.m_max,
                                     build.m_max)
        for accepted in accepted_sets:
            present = [candidates[i] for i in accepted]
            for reported in reported_sets(accepted, low, high, desc.sources == 0,
                                          ranked.sources_max, thresh.depth_thresh):
                outcome = Outcome(len(reported), ranked.dim, [], [], [], [])
                for index in sorted(reported, key=lambda i: (candidates[i].value,
                                                             candidates[i].az,
                                                             candidates[i].el)):
                    valley = candidates[index]
                    points = present_region(valley, present) if valley.group else \
                        valley.members
                    region = [(az, el) + region_of(az, el) for az, el in points]
                    outcome.az.append(valley.az)
                    outcome.el.append(valley.el)
                    outcome.depth_low.append(region[0][2])
                    outcome.depth_high.append(region[0][3])
                    outcome.regions.append(region[1:])
                known = outcomes.setdefault(outcome.key(), outcome)
                if known is not outcome:
                    widen_regions(known, outcome)
                if len(outcomes) > OUTCOME_LIMIT:
                    raise Uncallable('too many outcomes')
    return list(outcomes.values())


def widen_regions(known, outcome):
    """Add the further points of an outcome found again, from another coarse list or another
    accepted set whose groups give their points to other parts."""
    further = {(az, el): region for az, el, region in zip(outcome.az, outcome.el,
                                                          outcome.regions)}
    for index, point in enumerate(zip(known.az, known.el)):
        have = {p[:2] for p in known.regions[index]} | {point}
        known.regions[index] += [p for p in further[point] if p[:2] not in have]


def record_outcomes(build, dwell, cfg, a, jac, expected, seeds=None):
    """Outcomes other than the model's own that a record may take, or None when there are
    too many to call."""
    desc = dwell.desc
    outcomes = {}
    try:
        for ranked, sub, jsub in subspace_variants(build, desc, cfg.thresh, a, jac):
            for outcome in search_outcomes(build, desc, cfg, ranked, sub, jsub, seeds):
                outcomes.setdefault(outcome.key(), outcome)
                if len(outcomes) > OUTCOME_LIMIT:
                    raise Uncallable('too many outcomes')
    except Uncallable as reason:
        expected.margins.append('not callable, %s' % reason)
        return None
    own = Outcome(expected.sources, expected.dim, expected.az, expected.el,
                  expected.depth_low, expected.depth_high)
    if own.key() not in outcomes:
        expected.margins.append('not callable, the model\'s outcome is not among its outcomes')
        return None
    found = outcomes.pop(own.key())
    regions = {(az, el): region for az, el, region in zip(found.az, found.el, found.regions)}
    expected.regions = [regions[(az, el)] for az, el in zip(expected.az, expected.el)]
    return list(outcomes.values())


def error_expected(dwell, kind, flag):
    desc = dwell.desc
    return Expected(kind, dwell.seq, desc.dwell_id, dwell.flags | (1 << flag),
                    snapshots=desc.snapshots, start_time=desc.start_time,
                    end_time=dwell.end_time if kind == CMPL_OVERRUN else 0,
                    end_clock=dwell.end_clock, end_line=dwell.end_line)


# Sweeps from which the eigenvalues meet the specification's bound, and the fewest sweeps
# whose float64 Jacobi schedule meets it (the model's accuracy run). Below the latter a
# result's polarization has no reference.
CONVERGED_SWEEPS = 6
SCHEDULE_SWEEPS = {'small': 4, 'large': 5}

# Results of a case are searched in worker processes once there are this many of them.
PARALLEL_RESULTS = 8


def map_results(function, jobs):
    """function of every job, in FG_MODEL_JOBS worker processes for a long case."""
    if len(jobs) < PARALLEL_RESULTS:
        return [function(job) for job in jobs]
    workers = int(os.environ.get('FG_MODEL_JOBS', os.cpu_count() or 1))
    context = multiprocessing.get_context('fork')
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, workers),
                                                mp_context=context) as pool:
        return list(pool.map(function, jobs))


def _process_dwell(job):
    build, dwell, dwell_cfg, mode = job
    return process_result(build, dwell, dwell_cfg, mode)


def process_results(build, jobs):
    """process_result of every job, in worker processes for a long case."""
    return map_results(_process_dwell, jobs)


def run_case(build, beats, descriptors, cfg, events=(), timing=None, mode='ref', table=None,
             refine=None):
    """Expected records of a case. Overruns are predicted only when timing is given, as a
    StageTiming or a function of the dwell that returns one. The seed table starts as
    after reset unless one is given, and follows the results in sequence order, each
    after refine(record, dwell, cfg) where that is given. A track result is computed from
    the seeds of the model's own earlier results."""
    trace = run_ingest(beats, events)
    dwells = run_dwells(build, trace, descriptors, cfg)
    outcomes = []  # (dwell, error record or None for a result, close, stage clocks)
    stage_a_free = stage_b_free = None
    for dwell in dwells:
        if dwell.late:
            outcomes.append((dwell, error_expected(dwell, CMPL_LATE, FLAG_LATE), False, {}))
            continue
        if dwell.refused:
            record = error_expected(dwell, CMPL_PROFILE, FLAG_PROFILE)
            outcomes.append((dwell, record, False, {}))
            continue
        close = False
        clocks = {}
        if timing is not None:
            stages = timing(dwell) if callable(timing) else timing
            handoff = dwell.end_clock + stages.handoff
            request = handoff + stages.stage_a
            clocks = dict(handoff=handoff, start=request, refused=None,
                          slack_a=None if stage_a_free is None else handoff - stage_a_free,
                          slack_b=None if stage_b_free is None else request - stage_b_free)
            if stage_a_free is not None:
                close |= near_decision(handoff - stage_a_free, stages.margin)
                if handoff < stage_a_free:
                    record = error_expected(dwell, CMPL_OVERRUN, FLAG_OVERRUN)
                    record.margins = ['stage timing'] if close else []
                    record.stages = dict(clocks, refused='a')
                    outcomes.append((dwell, record, False, {}))
                    continue
            stage_a_free = request - stage_a_early(build)
            if stage_b_free is not None:
                close |= near_decision(request - stage_b_free, stages.margin)
                if request < stage_b_free:
                    record = error_expected(dwell, CMPL_OVERRUN, FLAG_OVERRUN)
                    record.margins = ['stage timing'] if close else []
                    record.stages = dict(clocks, refused='b')
                    if dwell.desc.export:
                        record.export = dwell_export(build, dwell, config_of(cfg, dwell))
                    outcomes.append((dwell, record, False, {}))
                    continue
            stage_b_free = request + stages.stage_b + STAGE_B_GAP
            clocks['strobe'] = request + stages.stage_b + 1
        outcomes.append((dwell, None, close, clocks))

    jobs = [(build, dwell, config_of(cfg, dwell), mode)
            for dwell, record, _, _ in outcomes if record is None and not dwell.desc.track]
    results = iter(process_results(build, jobs))
    table = SeedTable() if table is None else table
    records, details = [], {}
    for dwell, record, close, clocks in outcomes:
        if record is not None:
            records.append(record)
            continue
        dwell_cfg = config_of(cfg, dwell)
        if dwell.desc.track:
            expected, a, search = process_result(build, dwell, dwell_cfg, mode,
                                                 table=table.copy())
        else:
            expected, a, search = next(results)
        if refine is not None:
            refine(expected, dwell, dwell_cfg)
        table.complete(expected, bool(dwell.desc.track))
        if dwell.desc.dump:
            expected.dump_beats = dump_beats(dwell_cfg.grids[dwell.desc.profile])
        if dwell.desc.export:
            expected.export = export_words(build, dwell, a.r, a.norm)
        if close:
            expected.margins.append('stage timing')
        expected.stages = clocks
        records.append(expected)
        details[dwell.seq] = (dwell, a, search)
    return records, details, trace


# RECORD PATH CLOCKS
# Ready clock of an error record, from its cause.
ERROR_READY = {'late': 2, 'profile': 2, 'a': -1, 'b': 1}


def record_strobes(build, path):
    """Strobe clocks of a record path by the specification's error record clocks, for
    every order in which error records that wait together may be written. path lists the
    slots in sequence order as ('result', strobe) or ('error', ready clock). A case that
    the rule leaves open (two results whose writes overlap, or a slot that strobes after
    a later result) raises ValueError."""
    beats = record_beats(build)
    results = sorted(clock for kind, clock in path if kind == 'result')
    for first, second in zip(results, results[1:]):
        if second < first + beats:
            raise ValueError('results at %d and %d are written together' % (first, second))

    # error records pause from the clock before a result's strobe to the result's last beat
    pauses = [(result - 1, result + beats) for result in results]

    def last_beat(start):
        clock, left = start, beats
        for low, high in pauses:
            if high <= clock:
                continue
            if clock + left <= low:
                break
            left -= max(0, low - clock)
            clock = high
        return clock + left - 1

    def first_free(clock):
        for low, high in pauses:
            if low <= clock < high:
                clock = high
        return clock

    # one record at a time, any of those waiting when one can start
    orders = []

    def write(waiting, free, ends):
        if not waiting:
            orders.append(dict(ends))
            return
        start = first_free(max(free, min(path[i][1] for i in waiting)))
        end = last_beat(start) + 1
        for index in sorted(waiting):
            if path[index][1] <= start:
                write(waiting - {index}, end, ends + ((index, end),))

    errors = frozenset(i for i, (kind, _) in enumerate(path) if kind == 'error')
    write(errors, min(clock for _, clock in path), ())

    # strobes in sequence order
    vectors = set()
    for ends in orders:
        strobes = []
        for index, (kind, clock) in enumerate(path):
            after = strobes[-1] + 1 if strobes else clock
            if kind == 'result':
                if after > clock:
                    raise ValueError('slot %d strobes after the result behind it' % (index - 1))
                strobes.append(clock)
            else:
                strobes.append(max(ends[index], after))
        vectors.add(tuple(strobes))
    return vectors


# RING CHECKS
def ring_room(seq, tail, log2):
    """Issue check of a record, and dump check of a dwell, on seq - RING_TAIL modulo 2^32."""
    return (seq - tail) % (1 << 32) < (1 << log2)


def ring_issue(issue, committed, tail, log2):
    """RING_ISSUE once the committed records below seq committed have gone out as far as
    the tail lets them."""
    while issue < committed and ring_room(issue, tail, log2):
        issue += 1
    return issue


def dump_not_written(record):
    record.flags |= 1 << FLAG_DUMP_CUT
    record.dump_beats = 0


# FILES
DESC_FIELDS = ['push_at', 'dwell_id', 'start_time', 'snapshots', 'decim', 'rho', 'profile',
               'sources', 'sweeps', 'dump']
GRID_FIELDS = ['az_start', 'az_step', 'az_count', 'el_start', 'el_step', 'el_count',
               'mid_step', 'mid_size', 'fine_step', 'fine_size']
THRESH_FIELDS = ['auto_thresh', 'noise_floor', 'signal_floor', 'dead_floor', 'depth_thresh',
                 'count_rule', 'merge_sep', 'pol_ratio', 'pol_el_min']

# Register offsets of the interface specification
REG_DESC_START_LO = 0x020
REG_DESC_START_HI = 0x024
REG_DESC_SNAPSHOTS = 0x028
REG_DESC_DECIM = 0x02C
REG_DESC_RHO = 0x030
REG_DESC_MODE = 0x034
REG_DESC_ID = 0x038
REG_DESC_PUSH = 0x03C
REG_PPS_TIME_LO = 0x058
REG_PPS_TIME_HI = 0x05C
REG_PPS_ARM = 0x060
REG_THRESH = {'auto_thresh': 0x070, 'noise_floor': 0x074, 'signal_floor': 0x078,
              'dead_floor': 0x07C, 'depth_thresh': 0x080, 'count_rule': 0x084,
              'merge_sep': 0x08C, 'pol_ratio': 0x0F0, 'pol_el_min': 0x0F4}
REG_CFG_COMMIT = 0x088
REG_GRID = 0x100
REG_GRID_PITCH = 0x20
REG_RECENTRE = 0x180
REG_ALPHA = 0x200
REG_CAL = 0x300
REG_CAL_PITCH = 8
REG_COUPLE_STATUS = 0x0F8
REG_COUPLE_SEQ = 0x0FC
REG_COUPLE = 0x800  # COUPLE_RE[m][n], COUPLE_IM[m][n] four bytes on
REG_COUPLE_PITCH = 8
COUPLE_ARMED = 1 << 0
COUPLE_WAITING = 1 << 1
COUPLE_FROZEN = 1 << 2
COUPLE_CLAIMED = 1 << 8

# Checks selected in an expected record
CHECK_HEADER = 0
CHECK_COUNTS = 1
CHECK_SOURCES = 2
CHECK_EIG = 3
CHECK_LATENCY = 4
CHECK_ZERO = 5
CHECKS_RESULT = 0x3F
CHECKS_ERROR = (1 << CHECK_HEADER) | (1 << CHECK_COUNTS) | (1 << CHECK_ZERO)


def beat_line(build, beat):
    words = []
    for n in reversed(range(build.n)):
        words.append(to_hex(int(beat.im[n]), 16) + to_hex(int(beat.re[n]), 16))
    return '%d %x %s' % (beat.delay, beat.tuser, ''.join(words))


def parse_beat_line(build, line):
    delay, tuser, data = line.split()
    value = int(data, 16)
    re = np.zeros(build.n, dtype=np.int64)
    im = np.zeros(build.n, dtype=np.int64)
    for n in range(build.n):
        word = (value >> (32 * n)) & 0xffffffff
        re[n] = from_signed(word, 16)
        im[n] = from_signed(word >> 16, 16)
    return Beat(int(delay), int(tuser, 16), re, im)


def register_writes(build, cfg):
    writes = []
    for index, value in enumerate(cfg.alpha):
        writes.append((REG_ALPHA + 4 * index, value))
    for name in THRESH_FIELDS:
        writes.append((REG_THRESH[name], getattr(cfg.thresh, name)))
    for profile, grid in enumerate(cfg.grids):
        base = REG_GRID + REG_GRID_PITCH * profile
        values = [grid.az_start, grid.az_step, grid.az_count, grid.el_start, grid.el_step,
                  grid.el_count, grid.fine_step | (grid.fine_size << 16),
                  grid.mid_step | (grid.mid_size << 16)]
        writes += [(base + 4 * i, v) for i, v in enumerate(values)]
        # RECENTRE[p] is written only where the grid leaves the reset value.
        if grid.recentre_along is not None or grid.recentre_across is not None:
            along, across = recentre_sizes(build, grid)
            writes.append((REG_RECENTRE + 4 * profile, along | (across << 16)))
    for channel, (real, imaginary) in enumerate(cfg.cal or []):
        writes.append((REG_CAL + REG_CAL_PITCH * channel, real & ((1 << COEF_W) - 1)))
        writes.append((REG_CAL + REG_CAL_PITCH * channel + 4, imaginary & ((1 << COEF_W) - 1)))
    writes += couple_writes(build, cfg.couple)
    writes.append((REG_CFG_COMMIT, 1))
    return writes


def couple_address(build, m, n, imaginary=False):
    return REG_COUPLE + REG_COUPLE_PITCH * (build.n * m + n) + (4 if imaginary else 0)


def couple_writes(build, coefs, pending=None):
    """Writes of a coupling set into the pending set, leaving out the coefficients that
    already hold their value. The pending set starts as the identity at reset, and None is
    the identity."""
    target = couple_identity(build.n) if coefs is None else coefs
    pending = couple_identity(build.n) if pending is None else pending
    writes = []
    mask = (1 << COEF_W) - 1
    for m in range(build.n):
        for n in range(build.n):
            for part in (0, 1):
                if target[m][n][part] != pending[m][n][part]:
                    writes.append((couple_address(build, m, n, part == 1),
                                   target[m][n][part] & mask))
    return writes


def descriptor_writes(desc):
    mode = desc.profile | (desc.sources << 4) | (desc.sweeps << 8) | (desc.dump << 16) | \
        (desc.export << 17) | (desc.track << 18)
    return [(REG_DESC_START_LO, desc.start_time & 0xffffffff),
            (REG_DESC_START_HI, desc.start_time >> 32),
            (REG_DESC_SNAPSHOTS, desc.snapshots), (REG_DESC_DECIM, desc.decim),
            (REG_DESC_RHO, desc.rho), (REG_DESC_MODE, mode), (REG_DESC_ID, desc.dwell_id),
            (REG_DESC_PUSH, 1)]


def script_lines(build, beats, descriptors, cfg, events):
    """Testbench commands that program the case, before its stream starts."""
    lines = ['wr %03x %x' % item for item in register_writes(build, cfg)]
    for desc in descriptors:
        if desc.push_at != 0:
            raise ValueError('a case for the testbench pushes every descriptor first')
        lines += ['wr %03x %x' % item for item in descriptor_writes(desc)]
    clocks = line_clocks(beats)
    for event in events:
        if event.kind == EVENT_ARM:
            if event.clock > 0:
                raise ValueError('arm the pending time before the stream')
            lines += ['wr %03x %x' % (REG_PPS_TIME_LO, event.value & 0xffffffff),
                      'wr %03x %x' % (REG_PPS_TIME_HI, event.value >> 32),
                      'wr %03x 1' % REG_PPS_ARM]
        elif event.kind == EVENT_PPS:
            line = max(i for i, c in enumerate(clocks) if c <= event.clock)
            lines.append('pps_beat %d %d' % (line, event.clock - clocks[line]))
        else:
            raise ValueError('no testbench command for event %d' % event.kind)
    return lines


def write_case(path_base, build, beats, descriptors, cfg, records, events=(), details=None):
    with open(path_base + '.stream.txt', 'w') as handle:
        for beat in beats:
            handle.write(beat_line(build, beat) + '\n')
    with open(path_base + '.desc.txt', 'w') as handle:
        for desc in descriptors:
            handle.write(' '.join('%x' % getattr(desc, name) for name in DESC_FIELDS) + '\n')
    with open(path_base + '.cfg.txt', 'w') as handle:
        handle.write('n %x\nm_max %x\n' % (build.n, build.m_max))
        for index, value in enumerate(cfg.alpha):
            handle.write('alpha%d %x\n' % (index, value))
        for name in THRESH_FIELDS:
            handle.write('%s %x\n' % (name, getattr(cfg.thresh, name)))
        for profile, grid in enumerate(cfg.grids):
            for name in GRID_FIELDS:
                handle.write('grid%d.%s %x\n' % (profile, name, getattr(grid, name)))
            handle.write('grid%d.full_circle %x\n' % (profile, int(grid.full_circle)))
            if grid.recentre_along is not None or grid.recentre_across is not None:
                along, across = recentre_sizes(build, grid)
                handle.write('grid%d.recentre_along %x\ngrid%d.recentre_across %x\n'
                             % (profile, along, profile, across))
        for channel, (real, imaginary) in enumerate(cfg.cal or []):
            handle.write('cal%d %s %s\n' % (channel, to_hex(real, COEF_W),
                                             to_hex(imaginary, COEF_W)))
        if cfg.couple is not None:
            for m, row in enumerate(cfg.couple):
                for n, (real, imaginary) in enumerate(row):
                    handle.write('couple%d.%d %s %s\n' % (m, n, to_hex(real, COEF_W),
                                                           to_hex(imaginary, COEF_W)))
    # Descriptors pushed during the stream have no place in a command list ahead of it.
    if all(desc.push_at == 0 for desc in descriptors):
        with open(path_base + '.regs.txt', 'w') as handle:
            for line in script_lines(build, beats, descriptors, cfg, events):
                handle.write(line + '\n')
    with open(path_base + '.expect.txt', 'w') as handle:
        for record in records:
            handle.write(expected_line(build, record) + '\n')
    if details is not None:
        with open(path_base + '.cov.txt', 'w') as handle:
            for seq in sorted(details):
                _, a, _ = details[seq]
                handle.write('%x %x %x\n' % (seq, a.norm.exponent, int(a.norm.zero)))
                for i, j, value in upper_stream(build, a.norm.mant):
                    handle.write('%s %s\n' % (to_hex(a.r[i][j], ACC_W), to_hex(value, MANT_W)))


def expected_line(build, record):
    checks = CHECKS_RESULT if record.kind == CMPL_RESULT else CHECKS_ERROR
    head = [record.kind, record.seq, record.dwell_id, record.flags, 0xffff, record.sources,
            record.dim, record.exponent, record.snapshots, record.start_time, record.end_time,
            record.end_line, record.group, checks, record.angle_tol, record.eig_tol]
    words = ['%x' % v for v in head]
    for m in range(build.m_max):
        if m < record.sources:
            words += ['%x' % record.az[m], '%x' % record.el[m], '%x' % record.depth_low[m],
                      '%x' % record.depth_high[m]]
        else:
            words += ['0', '0', '0', '0']
    eig = record.eig if record.eig else [0] * build.n
    words += [to_hex(v, EIG_W) for v in eig]
    for m in range(build.m_max):
        words += ['%x' % v for v in (record.polar[m] if m < len(record.polar) else (0, 0, 0, 0))]
    return ' '.join(words)


def parse_expected_line(build, line):
    values = [int(w, 16) for w in line.split()]
    record = Expected(*values[:3], flags=values[3])
    (record.sources, record.dim, record.exponent, record.snapshots, record.start_time,
     record.end_time, record.end_line, record.group, _, record.angle_tol,
     record.eig_tol) = values[5:16]
    position = 16
    for m in range(build.m_max):
        az, el, low, high = values[position:position + 4]
        position += 4
        if m < record.sources:
            record.az.append(az)
            record.el.append(el)
            record.depth.append((low + high) // 2)
            record.depth_low.append(low)
            record.depth_high.append(high)
    record.eig = [from_signed(v, EIG_W) for v in values[position:position + build.n]]
    position += build.n
    for m in range(record.sources):
        record.polar.append(tuple(values[position + 4 * m:position + 4 * m + 4]))
    return record


# RECORDS READ BACK FROM A SIMULATION
# A line holds either one fg_pkg::record_t as packed hex, or the B beats of a record in memory
# as 32-digit hex words, beat 0 first.
RECORD_LAYOUT = [
    ('end_cycle', 32, 1), ('seed_seq', 32, 1), ('dump_beats', 16, 1), ('polar', 64, M_LIMIT),
    ('eig', 32, N_LIMIT), ('depth', 32, M_LIMIT),
    ('el', 16, M_LIMIT), ('az', 16, M_LIMIT), ('end_time', 64, 1), ('start_time', 64, 1), ('snapshots', 17, 1),
    ('exponent', 6, 1), ('dim', 4, 1), ('sources', 4, 1), ('flags', 16, 1), ('dwell_id', 16, 1),
    ('seq', 32, 1)]
RECORD_BITS = sum(width * count for _, width, count in RECORD_LAYOUT)


def record_beats(build):
    return seed_beat(build) + 1


def seed_beat(build):
    return polar_beat(build) + (build.m_max + 1) // 2


def eig_beat(build):
    return 2 + (build.m_max + 1) // 2


def polar_beat(build):
    return eig_beat(build) + (build.n + 3) // 4


def decode_packed(text):
    value = int(text, 16)
    fields = {}
    position = RECORD_BITS
    for name, width, count in RECORD_LAYOUT:
        items = []
        for index in range(count):
            position -= width
            items.append((value >> position) & ((1 << width) - 1))
        items.reverse()  # element 0 is the least significant
        fields[name] = items if count > 1 else items[0]
    fields['eig'] = [from_signed(v, EIG_W) for v in fields['eig']]
    return fields


def encode_packed(fields):
    value = 0
    for name, width, count in RECORD_LAYOUT:
        items = fields.get(name, [0] * count if count > 1 else 0)
        if count == 1:
            items = [items]
        items = list(items) + [0] * (count - len(items))
        for index in reversed(range(count)):
            value = (value << width) | (items[index] & ((1 << width) - 1))
    return to_hex(value, RECORD_BITS)


def decode_memory(build, words):
    beats = [int(w, 16) for w in words]
    value = sum(b << (128 * i) for i, b in enumerate(beats))

    def bits(low, width):
        return (value >> low) & ((1 << width) - 1)
    fields = dict(seq=bits(0, 32), dwell_id=bits(32, 16), flags=bits(48, 16),
                  sources=bits(64, 4), dim=bits(68, 4), exponent=bits(72, 6),
                  snapshots=bits(80, 17), dump_beats=bits(112, 16), start_time=bits(128, 64),
                  end_time=bits(192, 64))
    fields['az'], fields['el'], fields['depth'] = [], [], []
    for j in range(build.m_max):
        low = 256 + 64 * j
        fields['az'].append(bits(low, 16))
        fields['el'].append(bits(low + 16, 16))
        fields['depth'].append(bits(low + 32, 32))
    eig_low = 128 * eig_beat(build)
    fields['eig'] = [from_signed(bits(eig_low + 32 * k, 32), EIG_W) for k in range(build.n)]
    fields['polar'] = [bits(128 * polar_beat(build) + 64 * j, 64) for j in range(build.m_max)]
    fields['seed_seq'] = bits(128 * seed_beat(build), 32)
    return fields


def encode_memory(build, fields):
    value = fields['seq'] | fields['dwell_id'] << 32 | fields['flags'] << 48 | \
        fields['sources'] << 64 | fields['dim'] << 68 | fields['exponent'] << 72 | \
        fields['snapshots'] << 80 | fields.get('dump_beats', 0) << 112 | \
        fields['start_time'] << 128 | fields['end_time'] << 192
    for j in range(build.m_max):
        low = 256 + 64 * j
        value |= fields['az'][j] << low | fields['el'][j] << (low + 16) | \
            fields['depth'][j] << (low + 32)
    eig_low = 128 * eig_beat(build)
    for k in range(build.n):
        value |= (fields['eig'][k] & 0xffffffff) << (eig_low + 32 * k)
    for j, word in enumerate(fields.get('polar', [])):
        value |= word << (128 * polar_beat(build) + 64 * j)
    value |= fields.get('seed_seq', 0) << (128 * seed_beat(build))
    return ' '.join('%032x' % ((value >> (128 * i)) & ((1 << 128) - 1))
                    for i in range(record_beats(build)))


def decode_record(build, line):
    words = line.split()
    if len(words) == record_beats(build):
        return decode_memory(build, words)
    return decode_packed(words[0])


def expected_fields(build, record):
    fields = dict(seq=record.seq, dwell_id=record.dwell_id, flags=record.flags,
                  sources=record.sources, dim=record.dim, exponent=record.exponent,
                  snapshots=record.snapshots, dump_beats=record.dump_beats,
                  start_time=record.start_time, end_time=record.end_time,
                  seed_seq=record.seed_seq)
    pad = build.m_max - record.sources
    fields['az'] = list(record.az) + [0] * pad
    fields['el'] = list(record.el) + [0] * pad
    fields['depth'] = list(record.depth) + [0] * pad
    fields['eig'] = list(record.eig) if record.eig else [0] * build.n
    fields['polar'] = [polar_word(p) for p in record.polar]
    fields['polar'] += [0] * (build.m_max - len(record.polar))
    return fields


def compare_record(build, expected, actual):
    """Problems of a decoded record against an expected one, as strings. Counts and sources
    may match the model's own outcome or any other outcome it accepts on its margins."""
    problems = []
    exact = [('seq', expected.seq), ('dwell_id', expected.dwell_id), ('flags', expected.flags),
             ('exponent', expected.exponent), ('snapshots', expected.snapshots),
             ('start_time', expected.start_time), ('end_time', expected.end_time),
             ('dump_beats', expected.dump_beats), ('seed_seq', expected.seed_seq)]
    for name, value in exact:
        if actual.get(name, 0) != value:
            problems.append('%s %d, expected %d' % (name, actual.get(name, 0), value))
    if expected.kind != CMPL_RESULT:
        for name, value in (('sources', expected.sources), ('dim', expected.dim)):
            if actual[name] != value:
                problems.append('%s %d, expected %d' % (name, actual[name], value))
        return problems
    for index, value in enumerate(expected.eig):
        if abs(actual['eig'][index] - value) > expected.eig_tol:
            problems.append('eig[%d] %d, expected %d' % (index, actual['eig'][index], value))
    own = Outcome(expected.sources, expected.dim, expected.az, expected.el, expected.depth_low,
                  expected.depth_high, expected.regions)
    found = source_problems(build, own, expected.angle_tol, actual)
    if found:
        for outcome in expected.outcomes or []:
            if not source_problems(build, outcome, expected.angle_tol, actual):
                found = []
                break
    return problems + found + record_polar_problems(build, expected, actual)


def record_polar_problems(build, expected, actual):
    """Polarization fields of every reported source against the table at the reported
    point, and zero fields beyond the count."""
    problems = []
    words = actual.get('polar', [])
    for m, word in enumerate(words):
        if m >= actual['sources']:
            if word:
                problems.append('polarization of source %d is 0x%016x' % (m, word))
        elif expected.polar_table:
            problems += ['source %d: %s' % (m, text) for text in polar_problems(
                expected.polar_table, actual['dim'], actual['az'][m], actual['el'][m], word)]
    return problems


def source_problems(build, outcome, tolerance, actual):
    """Count, dimension and source problems of a record against one outcome."""
    problems = []
    for name, value in (('sources', outcome.sources), ('dim', outcome.dim)):
        if actual[name] != value:
            problems.append('%s %d, expected %d' % (name, actual[name], value))
    unmatched = list(range(outcome.sources))
    for m in range(min(actual['sources'], build.m_max)):
        hit = None
        for index in unmatched:
            points = [(outcome.az[index], outcome.el[index], outcome.depth_low[index],
                       outcome.depth_high[index])]
            if index < len(outcome.regions):
                points += outcome.regions[index]
            if any(angle_distance(actual['az'][m], az) <= tolerance
                   and abs(actual['el'][m] - el) <= tolerance
                   and low <= actual['depth'][m] <= high for az, el, low, high in points):
                hit = index
                break
        if hit is None:
            problems.append('source %d (%d, %d, %d) matches no expected source'
                            % (m, actual['az'][m], actual['el'][m], actual['depth'][m]))
        else:
            unmatched.remove(hit)
    return problems


def angle_distance(a, b):
    d = abs(int(a) - int(b)) % FULL_CIRCLE
    return min(d, FULL_CIRCLE - d)


def record_json(record):
    fields = dataclasses.asdict(dataclasses.replace(record, polar_table={}))
    fields['polar_table'] = [dataclasses.asdict(ref) for ref in record.polar_table.values()]
    return fields


# COMMAND LINE
def main(argv=None):
    parser = argparse.ArgumentParser(
        description='Write the stimulus and expected records of a case.')
    parser.add_argument('case', nargs='?', help='case name, see --list')
    parser.add_argument('--out', default='.', help='output folder')
    parser.add_argument('--list', action='store_true')
    parser.add_argument('--json', action='store_true', help='also write the records as JSON')
    parser.add_argument('--check', metavar='RECORDS',
                        help='compare a file of record_t hex lines with the case')
    args = parser.parse_args(argv)
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import gen_cases
    if args.list or not args.case:
        for name in gen_cases.CASES:
            print(name)
        return 0
    case = gen_cases.build_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    base = os.path.join(args.out, args.case)
    gen_cases.write(case, base)
    if args.json:
        with open(base + '.expect.json', 'w') as handle:
            json.dump([record_json(r) for r in case.records], handle, indent=1, default=int)
    if args.check:
        return check_file(case.build, case.records, args.check)
    return 0


def check_file(build, records, path):
    with open(path) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    failures = 0
    if len(lines) != len(records):
        print('%d records, expected %d' % (len(lines), len(records)))
        failures += 1
    for expected, line in zip(records, lines):
        problems = compare_record(build, expected, decode_record(build, line))
        for problem in problems:
            print('seq %d: %s' % (expected.seq, problem))
        failures += bool(problems)
    print('%d records checked, %d failed' % (len(records), failures))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
