#!/usr/bin/env python3
"""Stimulus and expected traces for the front-end testbench.

The golden model follows the interface specification: beat spacing, the
snapshot time counter and its PPS load, the descriptor queue with its range
checks and late rejection, decimated takes, per-dwell flags, the calibration
with its configuration-set commit rule, the coupling correction at its
identity reset set, and the real-valued transform. The work folder's name
selects the scenario and the build, for example frontend_late_four_small.
"""
import os
import random
import sys
import zlib

BUILDS = {'small': (10, 3), 'large': (16, 6)}

SPACING = 4
LATENCY = 4          # beat on s_axis to the dwell sequencer
CAL_LATENCY = 7      # presented beat to calibrated beat
COUPLE_LATENCY = 13  # calibrated beat to coupled beat
TAKE_DELAY = CAL_LATENCY + COUPLE_LATENCY + 1  # dwell sequencer to the take and the closed context
VEC_DELAY = TAKE_DELAY + 2
DEPTH = 16
SLOTS = 32
EL_ROWS_MAX = 64

FLAG_LATE = 0
FLAG_PROFILE = 11
KIND_LATE = 1
KIND_PROFILE = 3
FLAG_GAP = 2
FLAG_OVERRANGE = 3
FLAG_TIME_LOAD = 4
FLAG_RATE = 5
FLAG_DEAD = 6

RESP_OK = 0
RESP_FULL = 1
RESP_NO_SLOT = 2
RESP_RANGE = 3


COEF_FRAC = 16
COEF_MIN = -(1 << 17)
COEF_MAX = (1 << 17) - 1


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def unity_set(n):
    return [(1 << COEF_FRAC, 0) for _ in range(n)]


def sat16(value):
    """Limit to signed 16 bits; also report whether it had to."""
    if value > 32767:
        return 32767, True
    if value < -32768:
        return -32768, True
    return value, False


def calibrate(samples, coefs):
    """Calibrated samples of a beat and whether any part saturated."""
    out = []
    saturated = False
    for (i, q), (cr, ci) in zip(samples, coefs):
        half = 1 << (COEF_FRAC - 1)
        re, sat_re = sat16((i * cr - q * ci + half) >> COEF_FRAC)
        im, sat_im = sat16((i * ci + q * cr + half) >> COEF_FRAC)
        saturated = saturated or sat_re or sat_im
        out.append((re, im))
    return out, saturated


def identity_matrix(n):
    return [[(1 << COEF_FRAC, 0) if m == col else (0, 0) for col in range(n)] for m in range(n)]


def couple(samples, matrix):
    """Coupled samples x' = C x of a beat and whether any part saturated."""
    out = []
    saturated = False
    half = 1 << (COEF_FRAC - 1)
    for row in matrix:
        acc_re = sum(cr * i - ci * q for (cr, ci), (i, q) in zip(row, samples))
        acc_im = sum(cr * q + ci * i for (cr, ci), (i, q) in zip(row, samples))
        re, sat_re = sat16((acc_re + half) >> COEF_FRAC)
        im, sat_im = sat16((acc_im + half) >> COEF_FRAC)
        saturated = saturated or sat_re or sat_im
        out.append((re, im))
    return out, saturated


class Ambiguous(Exception):
    """The scenario leaves an outcome to timing the specification leaves free."""


class Stimulus:
    """Events by clock, written as the testbench reads them."""

    def __init__(self, n):
        self.n = n
        self.events = []

    def add(self, cycle, kind, *fields):
        self.events.append((cycle, len(self.events), kind, fields))

    def beat(self, cycle, samples, gap=0, overrange=0):
        self.add(cycle, 'B', (overrange << 1) | gap, samples)

    def pps(self, cycle):
        self.add(cycle, 'P')

    def arm(self, cycle, pending):
        self.add(cycle, 'R', pending)

    def disarm(self, cycle):
        self.add(cycle, 'X')

    def push(self, cycle, desc):
        self.add(cycle, 'Q', desc)

    def grid(self, cycle, profile, **fields):
        self.add(cycle, 'G', profile, fields)

    def working_grid(self, cycle, profile, **fields):
        self.add(cycle, 'H', profile, fields)

    def thresh(self, cycle, dead_floor):
        self.add(cycle, 'T', dead_floor)

    def alpha(self, cycle, k, value):
        self.add(cycle, 'A', k, value)

    def slots(self, cycle, free):
        self.add(cycle, 'S', free)

    def cal(self, cycle, channel, real, imag):
        self.add(cycle, 'C', channel, real, imag)

    def commit(self, cycle):
        self.add(cycle, 'M')

    def couple(self, cycle, index, imag, value):
        self.add(cycle, 'K', index, imag, value & 0x3FFFF)

    def reset(self, cycle, length):
        self.add(cycle, 'Z', length)

    def end(self, cycle):
        self.add(cycle, 'E')

    def sorted(self):
        return sorted(self.events)

    def write(self, path):
        with open(path, 'w') as out:
            for cycle, _, kind, fields in self.sorted():
                if kind == 'B':
                    tuser, samples = fields
                    word = 0
                    for ch, (i, q) in enumerate(samples):
                        word |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * ch)
                    out.write('B %d %d %x\n' % (cycle, tuser, word))
                elif kind == 'R':
                    out.write('R %d %x\n' % (cycle, fields[0]))
                elif kind == 'Q':
                    d = fields[0]
                    out.write('Q %d %x %d %d %d %d %d %d %d %d %d\n' % (
                        cycle, d['start'], d['snapshots'], d['decim'], d['rho'], d['profile'],
                        d['sources'], d['sweeps'], d['dump'], d['id'], d['track']))
                elif kind in ('G', 'H'):
                    p, g = fields
                    out.write('%s %d %d %d %d %d %d %d %d %d %d %d %d %d\n' % (
                        kind, cycle, p, g['az_start'], g['az_step'], g['az_count'], g['el_start'],
                        g['el_step'], g['el_count'], g['mid_step'], g['mid_size'],
                        g['fine_step'], g['fine_size'], g['full_circle']))
                elif kind == 'T':
                    out.write('T %d 1024 1 1 %d 16777216 0\n' % (cycle, fields[0]))
                else:
                    out.write(' '.join([kind, str(cycle)] + [str(f) for f in fields]) + '\n')


def descriptor(start, snapshots=64, decim=1, ident=0, profile=0, sources=0, sweeps=6):
    return dict(start=start, snapshots=snapshots, decim=decim, rho=0x0800, profile=profile,
                sources=sources, sweeps=sweeps, dump=0, id=ident, track=0)


class Golden:
    """Clock-by-clock model of the front end from the specification."""

    def __init__(self, n, m_max):
        self.n = n
        self.k = n // 2
        self.m_max = m_max
        self.resp = []
        self.takes = []
        self.closed = []
        self.late = []
        self.grids = [dict(az_count=0, el_count=0, fine_size=0) for _ in range(4)]
        self.grids_working = [dict(g) for g in self.grids]
        self.grids_pending = [dict(g) for g in self.grids]
        self.dead_floor = 0
        self.alpha = [0] * 8
        self.free = SLOTS
        self.reset_until = -1
        self.clear()

    def clear(self):
        self.counter = 0
        self.armed = False
        self.pending = 0
        self.last_accept = None
        self.inflight = []        # (accept cycle, stamp, samples, gap, overrange)
        self.events_at = {}       # dwell-side clock -> set of 'rate', 'load'
        self.queue = []
        self.next_seq = 0
        self.active = False
        self.span = 0
        self.next_bank = 0
        self.removed_at = []
        self.cal_working = unity_set(self.n)
        self.cal_pending = unity_set(self.n)
        self.cal_active = unity_set(self.n)
        self.cal_armed = False
        self.couple_pending = identity_matrix(self.n)
        self.couple_active = identity_matrix(self.n)
        self.claim_cycle = None

    # CONFIGURATION SETS
    # Calibration and grids share the commit rule. The next set is the
    # pending one while it is armed.
    def next_grid(self, profile):
        return (self.grids_pending if self.cal_armed else self.grids)[profile]

    @staticmethod
    def profile_valid(g):
        def fits(size, step):
            return (size - 1) * step <= (g['el_count'] - 1) * g['el_step']
        mid = g.get('mid_size', 0)
        return (g['az_count'] >= 1 and g['az_step'] >= 1 and g['az_start'] <= 35999
                and g['az_count'] * g['az_step'] <= 36000
                and 1 <= g['el_count'] <= EL_ROWS_MAX
                and (g['el_count'] == 1 or g['el_step'] >= 1)
                and g['el_start'] + (g['el_count'] - 1) * g['el_step'] <= 9000
                and g['fine_size'] % 2 == 1 and 3 <= g['fine_size'] < EL_ROWS_MAX
                and g['fine_step'] >= 1
                and (mid == 0 or (mid % 2 == 1 and 3 <= mid < EL_ROWS_MAX
                                  and g['mid_step'] >= 1))
                and fits(g['fine_size'], g['fine_step'])
                and (mid == 0 or fits(mid, g['mid_step'])))

    # QUEUE
    def range_ok(self, d):
        return (64 <= d['snapshots'] <= 65536 and 1 <= d['decim'] <= 256
                and 2 <= d['sweeps'] <= 8 and 0 <= d['sources'] <= self.m_max
                and not (d['track'] and d['dump'])
                and self.profile_valid(self.next_grid(d['profile'])))

    def push(self, cycle, d):
        recent = [c for c in self.removed_at if cycle - c < 300]
        if recent and len(self.queue) + len(recent) >= DEPTH:
            raise Ambiguous('push while late records may still hold the queue')
        if len(self.queue) >= DEPTH:
            resp = RESP_FULL
        elif self.free == 0:
            resp = RESP_NO_SLOT
        elif not self.range_ok(d):
            resp = RESP_RANGE
        else:
            resp = RESP_OK
        seq = self.next_seq
        if resp == RESP_OK:
            self.queue.append(dict(seq=seq, desc=d))
            self.next_seq += 1
            self.free -= 1
        self.resp.append((cycle + 1, resp, seq))

    def remove_late(self, cycle, earliest):
        while self.queue and self.queue[0]['desc']['start'] < earliest:
            entry = self.queue.pop(0)
            d = entry['desc']
            self.late.append((entry['seq'], d['id'], d['start'], d['snapshots'], KIND_LATE))
            self.removed_at.append(cycle)

    # DWELL SIDE
    def quiet(self, samples, floor):
        return [abs(i) <= floor and abs(q) <= floor for i, q in samples]

    def take(self, cycle, samples, first, last):
        y = [0] * self.n
        for m in range(self.k):
            y[m] = samples[m][0] - samples[m + self.k][0]
            y[self.k + m] = -(samples[m][1] + samples[m + self.k][1])
        self.takes.append((cycle + VEC_DELAY, int(first), int(last), self.bank, y))

    def window_flags(self, cycle, beat):
        flags = 0
        events = self.events_at.get(cycle, set())
        if 'rate' in events:
            flags |= 1 << FLAG_RATE
        if 'load' in events:
            flags |= 1 << FLAG_TIME_LOAD
        if beat is not None:
            if beat[3]:
                flags |= 1 << FLAG_GAP
            if beat[4]:
                flags |= 1 << FLAG_OVERRANGE
        return flags

    def apply_set(self, cycle):
        self.starts_at.append(cycle)
        if self.cal_armed:
            self.cal_active = list(self.cal_pending)
            self.grids = [dict(g) for g in self.grids_pending]
            self.cal_armed = False
            # The claimed coupling set is frozen until its load, so the set
            # the start beat meets in the correction is the pending one now.
            self.couple_active = [list(row) for row in self.couple_pending]
            self.claim_cycle = cycle

    def dwell_clock(self, cycle):
        beat = None
        if self.inflight and self.inflight[0][0] + LATENCY == cycle:
            beat = self.inflight.pop(0)
        was_active = self.active
        flags_now = self.window_flags(cycle, beat)
        if beat is not None:
            stamp, raw = beat[1], beat[2]
            self.remove_late(cycle, stamp + self.span)
            starting = (not self.active and self.queue
                        and self.queue[0]['desc']['start'] == stamp)
            if starting and not self.profile_valid(
                    self.next_grid(self.queue[0]['desc']['profile'])):
                # refused on its beat: no set applied, the beat is taken by no dwell
                entry = self.queue.pop(0)
                d = entry['desc']
                self.late.append((entry['seq'], d['id'], d['start'], d['snapshots'],
                                  KIND_PROFILE))
                self.removed_at.append(cycle)
                self.profile_at.append(cycle)
                starting = False
            if starting:
                self.apply_set(cycle)
            samples, saturated = calibrate(raw, self.cal_active)
            samples, coupled_saturated = couple(samples, self.couple_active)
            saturated = saturated or coupled_saturated
            if saturated:
                flags_now |= 1 << FLAG_OVERRANGE
            self.calibrated += 1
            self.saturated += int(saturated)
            if starting:
                entry = self.queue.pop(0)
                d = entry['desc']
                self.active = True
                self.ctx = dict(seq=entry['seq'], desc=d, grid=dict(self.grids[d['profile']]),
                                dead_floor=self.dead_floor, alpha0=self.alpha[0])
                self.left = d['snapshots'] - 1
                self.phase = d['decim'] - 1
                self.span = (d['snapshots'] - 1) * d['decim']
                self.bank = self.next_bank
                self.next_bank ^= 1
                self.flags = flags_now
                self.dead = self.quiet(raw, self.dead_floor)
                self.take(cycle, samples, True, False)
                return
            if self.active:
                self.span -= 1
                if self.phase == 0:
                    last = self.left == 1
                    self.left -= 1
                    self.phase = self.ctx['desc']['decim'] - 1
                    quiet = self.quiet(raw, self.ctx['dead_floor'])
                    self.dead = [a and b for a, b in zip(self.dead, quiet)]
                    self.take(cycle, samples, False, last)
                    if last:
                        flags = self.flags | flags_now
                        if any(self.dead):
                            flags |= 1 << FLAG_DEAD
                        c = self.ctx
                        self.closed.append((cycle + TAKE_DELAY, c['seq'], c['desc']['id'],
                                            c['desc']['start'],
                                            stamp, (cycle - LATENCY) & 0xFFFFFFFF, flags,
                                            c['desc']['snapshots'], c['desc']['decim'],
                                            c['desc']['profile'], c['grid']['az_count'],
                                            c['grid']['el_count'], c['grid']['fine_size'],
                                            c['dead_floor'], c['alpha0'], c['desc']['track']))
                        self.active = False
                        self.span = 0
                        return
                else:
                    self.phase -= 1
        if was_active:
            self.flags |= flags_now

    # PORT SIDE
    def port_clock(self, cycle, events):
        pps = any(k == 'P' for k, _ in events)
        arm = any(k == 'R' for k, _ in events)
        disarm = any(k == 'X' for k, _ in events)
        for kind, fields in events:
            if kind == 'R':
                self.pending = fields[0]
        load = pps and self.armed
        stamp = self.pending if load else self.counter
        accepted = False
        for kind, fields in events:
            if kind != 'B':
                continue
            tuser, samples = fields
            if self.last_accept is None or cycle - self.last_accept >= SPACING:
                accepted = True
                self.last_accept = cycle
                self.inflight.append((cycle, stamp, samples, tuser & 1, (tuser >> 1) & 1))
            else:
                self.events_at.setdefault(cycle + LATENCY, set()).add('rate')
                self.rate_drops_at.append(cycle + LATENCY)
        self.counter = (self.pending if load else self.counter) + int(accepted)
        if load:
            self.events_at.setdefault(cycle + LATENCY, set()).add('load')
            self.time_loads_at.append(cycle + LATENCY)
        self.armed = arm or (self.armed and not pps and not disarm)

    # COUPLING SET
    # The testbench writes the correction directly, so a write while the
    # register block would refuse it is a fault of the scenario. A claim
    # loads COUPLE_LOAD clocks after its start and the freeze ends then.
    COUPLE_LOAD = CAL_LATENCY + 1

    def couple_write(self, cycle, index, imag, value):
        claimed = self.claim_cycle is not None and cycle <= self.claim_cycle + self.COUPLE_LOAD
        if self.cal_armed or claimed:
            raise SystemExit('coupling write while the set is frozen at %d' % cycle)
        if value & 0x20000:
            value -= 0x40000
        row, col = divmod(index, self.n)
        entry = list(self.couple_pending[row][col])
        entry[imag] = value
        self.couple_pending[row][col] = tuple(entry)

    def next_time(self, cycle):
        ahead = [b for b in self.inflight if b[0] >= cycle - (LATENCY - 1)]
        return ahead[0][1] if ahead else self.counter

    def run(self, stim):
        by_cycle = {}
        for cycle, _, kind, fields in stim.sorted():
            by_cycle.setdefault(cycle, []).append((kind, fields))
        end = max(by_cycle)
        self.rate_drops_at = []
        self.time_loads_at = []
        self.profile_at = []
        self.starts_at = []
        resets = []
        self.calibrated = 0
        self.saturated = 0
        cycle = 0
        while cycle <= end:
            events = by_cycle.get(cycle, [])
            for kind, fields in events:
                if kind == 'Z':
                    self.reset_until = cycle + fields[0]
                    resets.append((cycle, self.reset_until))
            if cycle < self.reset_until:
                if any(k not in ('Z',) for k, _ in events):
                    raise SystemExit('events inside reset at %d' % cycle)
                self.clear()
                cycle += 1
                continue
            for kind, fields in events:
                if kind == 'C':
                    self.cal_working[fields[0]] = (fields[1], fields[2])
                elif kind == 'T':
                    self.dead_floor = fields[0]
                elif kind == 'A':
                    self.alpha[fields[0]] = fields[1]
                elif kind == 'S':
                    self.free = fields[0]
            self.dwell_clock(cycle)
            for kind, fields in events:
                if kind == 'K':
                    self.couple_write(cycle, *fields)
            for kind, fields in events:
                if kind == 'Q':
                    self.push(cycle, fields[0])
                elif kind == 'M':
                    self.cal_pending = list(self.cal_working)
                    self.grids_pending = [dict(g) for g in self.grids_working]
                    self.cal_armed = True
            # grids written in this clock count from the next
            for kind, fields in events:
                if kind in ('G', 'H'):
                    self.grids_working[fields[0]] = dict(fields[1])
                if kind == 'G':
                    self.grids[fields[0]] = dict(fields[1])
                    self.grids_pending[fields[0]] = dict(fields[1])
            self.remove_late(cycle, self.next_time(cycle) + self.span)
            self.port_clock(cycle, events)
            cycle += 1
        self.resets = resets

    def write(self, folder):
        def keep(when, birth=None):
            for start, stop in self.resets:
                if birth is not None and birth < start <= when:
                    return False
                if start <= when < stop:
                    return False
            return True

        with open(os.path.join(folder, 'exp_resp.txt'), 'w') as out:
            for when, resp, seq in self.resp:
                if keep(when, when - 1):
                    out.write('%d %d\n' % (resp, seq))
        with open(os.path.join(folder, 'exp_take.txt'), 'w') as out:
            for when, first, last, bank, y in self.takes:
                if keep(when, when - VEC_DELAY):
                    out.write('%d %d %d %s\n' % (first, last, bank, ' '.join(str(v) for v in y)))
        with open(os.path.join(folder, 'exp_closed.txt'), 'w') as out:
            for item in self.closed:
                when = item[0]
                if keep(when, when - TAKE_DELAY):
                    out.write('%d %d %x %x %d %x %d %d %d %d %d %d %d %d %d\n' % item[1:])
        with open(os.path.join(folder, 'exp_late.txt'), 'w') as out:
            for seq, ident, start, snapshots, kind in self.late:
                out.write('%d %d %x %d %d\n' % (seq, ident, start, snapshots, kind))
        with open(os.path.join(folder, 'exp_count.txt'), 'w') as out:
            drops = sum(1 for c in self.rate_drops_at if keep(c))
            loads = sum(1 for c in self.time_loads_at if keep(c))
            profiles = sum(1 for c in self.profile_at if keep(c + 1))
            starts = sum(1 for c in self.starts_at if keep(c))
            out.write('%d %d %d %d\n' % (drops, loads, profiles, starts))


# SCENARIOS

def samples_for(rng, n):
    return [(rng.randint(-32768, 32767), rng.randint(-32768, 32767)) for _ in range(n)]


def setup(stim, n):
    stim.grid(0, 0, az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=46,
              mid_step=0, mid_size=0, fine_step=20, fine_size=41, full_circle=1)
    stim.grid(0, 1, az_start=100, az_step=100, az_count=10, el_start=0, el_step=100, el_count=64,
              mid_step=50, mid_size=5, fine_step=10, fine_size=3, full_circle=0)
    stim.grid(0, 2, az_start=0, az_step=1000, az_count=36, el_start=0, el_step=1000, el_count=9,
              mid_step=0, mid_size=0, fine_step=100, fine_size=9, full_circle=1)
    stim.grid(0, 3, az_start=0, az_step=0, az_count=0, el_start=0, el_step=0, el_count=0,
              mid_step=0, mid_size=0, fine_step=0, fine_size=0, full_circle=0)
    stim.thresh(0, 0)
    for k in range(n // 2):
        stim.alpha(0, k, 1500 * k + 700)


def beats(stim, rng, first, count, period=SPACING, shape=None):
    """A run of beats; shape(i) may return (samples, gap, overrange)."""
    cycle = first
    for i in range(count):
        if shape is not None:
            samples, gap, overrange = shape(i)
        else:
            samples, gap, overrange = samples_for(rng, stim.n), 0, 0
        stim.beat(cycle, samples, gap, overrange)
        cycle += period
    return cycle


def sc_exact_start(stim, rng):
    stim.push(10, descriptor(20, ident=1))
    track = descriptor(100, decim=3, ident=2)
    track['track'] = 1
    stim.push(14, track)
    stim.push(18, descriptor(400, snapshots=70, decim=2, ident=3, profile=1))
    end = beats(stim, rng, 40, 600)
    stim.end(end + 40)


def sc_decimation(stim, rng):
    start = 10
    stamp = 30
    plan = [(1, 64), (2, 64), (7, 65), (256, 64), (3, 100), (1, 300)]
    total = 0
    for i, (decim, length) in enumerate(plan):
        stim.push(start + 4 * i, descriptor(stamp, snapshots=length, decim=decim, ident=10 + i))
        stamp += (length - 1) * decim + 1 + 5
        total = stamp
    end = beats(stim, rng, 100, total + 20)
    stim.end(end + 40)


def sc_late_single(stim, rng):
    end = beats(stim, rng, 20, 40)
    # stamps 0..39 have passed; the counter is 40
    stim.push(end + 20, descriptor(25, ident=7))
    stim.push(end + 40, descriptor(60, ident=8))
    end = beats(stim, rng, end + 80, 120)
    stim.end(end + 40)


def sc_late_four(stim, rng):
    s0 = 50
    stim.push(5, descriptor(s0, ident=100))
    for i in range(4):
        stim.push(9 + 4 * i, descriptor(s0 + 5 + 15 * i, ident=101 + i))
    stim.push(30, descriptor(s0 + 64, ident=105))
    stim.push(34, descriptor(s0 + 128, decim=2, ident=106))
    end = beats(stim, rng, 60, 400)
    stim.end(end + 40)


def sc_late_pps(stim, rng):
    for i in range(DEPTH):
        stim.push(5 + 3 * i, descriptor(5000 + 100 * i, ident=200 + i))
    stim.push(60, descriptor(9000, ident=216))          # full
    end = beats(stim, rng, 80, 30)
    stim.arm(end + 10, 1000000)
    stim.pps(end + 20)
    end = beats(stim, rng, end + 21, 20)
    stim.push(end + 400, descriptor(1000000 + 20 + 40, ident=217))
    end = beats(stim, rng, end + 500, 120)
    stim.end(end + 40)


def sc_back_to_back(stim, rng):
    stamp = 40
    for i in range(5):
        stim.push(5 + 4 * i, descriptor(stamp, ident=300 + i))
        stamp += 64
    for i in range(2):
        stim.push(30 + 4 * i, descriptor(stamp, decim=2, ident=305 + i))
        stamp += 63 * 2 + 1
    end = beats(stim, rng, 60, stamp + 20)
    stim.end(end + 40)


def sc_rate_drop(stim, rng):
    stim.push(5, descriptor(10, ident=400))
    stim.push(9, descriptor(200, ident=401))
    cycle = 40
    for i in range(320):
        stim.beat(cycle, samples_for(rng, stim.n))
        if i in (20, 21, 90, 230):
            stim.beat(cycle + 1 + (i % 3), samples_for(rng, stim.n))
        cycle += SPACING if i % 7 else SPACING + 3
    stim.end(cycle + 40)


def sc_pps_beat(stim, rng):
    stim.push(5, descriptor(20, ident=500))
    stim.push(9, descriptor(7000, ident=501))
    stim.push(13, descriptor(7064, ident=502))
    end = beats(stim, rng, 40, 30)
    # armed load while dwell 500 runs, in the same clock as a beat
    stim.arm(end + 2, 6000)
    end = beats(stim, rng, end + 8, 10)
    stim.pps(end - SPACING)
    end = beats(stim, rng, end, 60)
    # pps while not armed is ignored
    stim.pps(end + 1)
    # arm and pps in one clock: the pulse sees the old state
    stim.arm(end + 6, 6990)
    stim.pps(end + 6)
    end = beats(stim, rng, end + 10, 20)
    stim.pps(end + 3)
    end = beats(stim, rng, end + 4, 40)
    # arm then disarm: a later pps is ignored
    stim.arm(end + 5, 123456)
    stim.disarm(end + 9)
    stim.pps(end + 13)
    end = beats(stim, rng, end + 20, 140)
    stim.end(end + 40)


def sc_rvt_min(stim, rng):
    n = stim.n
    k = n // 2

    def shape(i):
        samples = samples_for(rng, n)
        pair = i % k
        samples[pair] = (-32768, -32768)
        samples[pair + k] = (-32768, -32768)
        other = (pair + 1) % k
        samples[other] = (32767, 32767)
        samples[other + k] = (-32768, 32767)
        return samples, 0, 0

    stim.push(5, descriptor(10, ident=600))
    end = beats(stim, rng, 30, 90, shape=shape)
    stim.end(end + 40)


def sc_push_refusals(stim, rng):
    m_max = BUILDS[stim.build][1]
    cycle = 5
    bad = [dict(snapshots=63), dict(snapshots=65537), dict(decim=0), dict(decim=257),
           dict(sweeps=1), dict(sweeps=9), dict(sources=m_max + 1), dict(profile=3),
           dict(track=1, dump=1)]
    for i, change in enumerate(bad):
        d = descriptor(100000, ident=700 + i)
        d.update(change)
        stim.push(cycle, d)
        cycle += 2
    # profile 3 made defined but with an even fine window, then too many rows
    for fields in (dict(az_count=4, el_count=4, fine_size=4), dict(az_count=4, el_count=65,
                                                                    fine_size=5),
                   dict(az_count=4, el_count=4, fine_size=1), dict(az_count=0, el_count=4,
                                                                   fine_size=5),
                   dict(az_count=4, el_count=4, fine_size=65),
                   dict(az_count=4, el_count=4, fine_size=5, mid_size=4),
                   dict(az_count=4, el_count=4, fine_size=5, mid_size=65)):
        g = dict(az_start=0, az_step=1, mid_step=0, mid_size=0, fine_step=1, full_circle=0,
                 el_start=0, el_step=1)
        g.update(fields)
        stim.grid(cycle, 3, **g)
        stim.push(cycle + 2, descriptor(100000, ident=720, profile=3))
        cycle += 6
    # boundary values are accepted
    good = [dict(snapshots=64, decim=256, sweeps=8, sources=m_max),
            dict(snapshots=65536, decim=1, sweeps=2, sources=0, track=1)]
    for i, change in enumerate(good):
        d = descriptor(300 + 100 * i, ident=730 + i)
        d.update(change)
        stim.push(cycle, d)
        cycle += 2
    # no slot: the record buffer is exhausted
    stim.slots(cycle, 0)
    stim.push(cycle + 3, descriptor(500000, ident=740))
    cycle += 6
    # one slot left and two pushes in a row: the second finds none
    stim.slots(cycle, 1)
    stim.push(cycle + 3, descriptor(500001, ident=741))
    stim.push(cycle + 4, descriptor(500002, ident=742))
    cycle += 8
    # fill to sixteen, one more is refused as full
    stim.slots(cycle, SLOTS)
    cycle += 3
    for i in range(13):
        stim.push(cycle, descriptor(600000 + i, ident=750 + i))
        cycle += 1
    stim.push(cycle, descriptor(700000, ident=770))
    cycle += 3
    end = beats(stim, rng, cycle + 20, 10)
    # a pps jump makes all sixteen late at once
    stim.arm(end, 10 ** 7)
    stim.pps(end + 4)
    end = beats(stim, rng, end + 5, 10)
    stim.push(end + 402, descriptor(10 ** 7 + 20 + 60, ident=771))
    end = beats(stim, rng, end + 460, 150)
    stim.push(end + 20, descriptor(2 * 10 ** 7 - 1, ident=772))
    stim.arm(end + 30, 2 * 10 ** 7 + 500)
    stim.pps(end + 40)
    end = beats(stim, rng, end + 44, 10)
    stim.end(end + 400)


def sc_flags(stim, rng):
    n = stim.n
    stim.thresh(1, 100)

    def shape_dead(i):
        samples = samples_for(rng, n)
        samples[3] = (rng.randint(-100, 100), rng.randint(-100, 100))
        samples[n - 1] = (rng.randint(-100, 100), -100)
        return samples, int(i == 17), 0

    def shape_alive(i):
        samples = samples_for(rng, n)
        samples[2] = (rng.randint(-100, 100), rng.randint(-100, 100))
        if i == 63:
            samples[2] = (-101, 0)
        return samples, 0, int(i == 40)

    def shape_skip(i):
        samples = samples_for(rng, n)
        samples[0] = (5, 5) if i % 2 == 0 else (30000, 30000)
        return samples, 0, 0

    stim.push(5, descriptor(10, ident=800))
    stim.push(9, descriptor(100, ident=801))
    stim.push(13, descriptor(200, decim=2, ident=802))
    end = beats(stim, rng, 30, 10)
    end = beats(stim, rng, end, 64, shape=shape_dead)
    end = beats(stim, rng, end, 26)
    end = beats(stim, rng, end, 64, shape=shape_alive)
    end = beats(stim, rng, end, 36)
    end = beats(stim, rng, end, 140, shape=shape_skip)
    stim.end(end + 40)


def sc_reset(stim, rng):
    stim.push(5, descriptor(10, ident=900))
    stim.push(9, descriptor(90, ident=901))
    end = beats(stim, rng, 30, 110)
    reset_at = end + 1
    stim.reset(reset_at, 6)
    after = reset_at + 6
    # first clock after reset: a push and a beat
    stim.push(after, descriptor(0, ident=902))
    stim.beat(after, samples_for(rng, stim.n))
    stim.push(after + 1, descriptor(20, ident=903))
    end = beats(stim, rng, after + 4, 120)
    # reset in mid-dwell with a beat inside the pipeline
    last_beat = end - SPACING
    stim.reset(last_beat + 2, 3)
    after = last_beat + 5
    stim.push(after + 1, descriptor(40, ident=904))
    end = beats(stim, rng, after + 2, 140)
    stim.end(end + 40)


def sc_random(stim, rng):
    cycle = 10
    stamp = 0
    ident = 1000
    while cycle < 60000:
        # a burst of beats, with the odd drop and a rare pps
        count = rng.randint(20, 300)
        for _ in range(count):
            gap = int(rng.random() < 0.01)
            overrange = int(rng.random() < 0.01)
            stim.beat(cycle, samples_for(rng, stim.n), gap, overrange)
            if rng.random() < 0.02:
                stim.beat(cycle + rng.randint(1, 3), samples_for(rng, stim.n))
            cycle += SPACING + (rng.randint(0, 6) if rng.random() < 0.2 else 0)
            stamp += 1
        cycle += 12
        stim.slots(cycle, SLOTS)
        cycle += 4
        roll = rng.random()
        if roll < 0.15:
            target = stamp + rng.randint(-50, 400)
            stim.arm(cycle, max(target, 0))
            stim.pps(cycle + rng.randint(2, 6))
            stamp = max(target, 0)
            cycle += 12
        for _ in range(rng.randint(0, 3)):
            start = stamp + rng.randint(-30, 600)
            d = descriptor(max(start, 0), snapshots=rng.randint(64, 90), decim=rng.choice(
                [1, 1, 2, 3]), ident=ident, profile=rng.randint(0, 2))
            ident += 1
            stim.push(cycle, d)
            cycle += rng.randint(2, 5)
        # A track dwell with a dump is out of range. The push draws nothing
        # and enters nothing, so the traffic around it stays as it was.
        bad = descriptor(stamp + 1000, ident=0xFFFF)
        bad['track'], bad['dump'] = 1, 1
        stim.push(cycle + 6, bad)
        cycle += 12
    # a jump far ahead retires whatever is still queued
    stim.arm(cycle, 1 << 40)
    stim.pps(cycle + 5)
    stim.end(cycle + 400)


# CALIBRATION SCENARIOS

def random_set(rng, n, spread=1.5, extreme=0.0):
    """Coefficients around unit gain at random phase, some at the limits."""
    coefs = []
    for _ in range(n):
        if rng.random() < extreme:
            coefs.append((rng.choice([COEF_MIN, COEF_MAX, 0]), rng.choice([COEF_MIN, COEF_MAX, 0])))
            continue
        limit = int(spread * (1 << COEF_FRAC))
        coefs.append((rng.randint(-limit, limit), rng.randint(-limit, limit)))
    return coefs


def write_set(stim, cycle, coefs):
    for channel, (real, imag) in enumerate(coefs):
        stim.cal(cycle, channel, real, imag)


def scaled_samples(rng, n, amplitude):
    return [(rng.randint(-amplitude, amplitude), rng.randint(-amplitude, amplitude))
            for _ in range(n)]


def sc_cal_random(stim, rng):
    n = stim.n
    write_set(stim, 1, random_set(rng, n))
    stim.commit(3)
    cycle = 40
    stamp = 0
    ident = 1100
    # Dwells back to back or apart, commits between and inside them.
    for _ in range(14):
        gap = rng.choice([0, 0, 3, 20])
        decim = rng.choice([1, 1, 2, 3])
        length = rng.randint(64, 80)
        start = stamp + gap + 2
        stim.push(cycle, descriptor(start, snapshots=length, decim=decim, ident=ident))
        ident += 1
        amplitude = rng.choice([3000, 12000, 32767])
        beats_total = start - stamp + (length - 1) * decim + 1
        commit_beat = rng.randint(0, beats_total - 1) if rng.random() < 0.8 else None
        for index in range(beats_total):
            stim.beat(cycle + 8, scaled_samples(rng, n, amplitude))
            if index == commit_beat:
                write_set(stim, cycle + 9, random_set(rng, n, extreme=0.1))
                stim.commit(cycle + 10 + rng.randint(0, 3))
            cycle += SPACING + (rng.randint(1, 3) if rng.random() < 0.1 else 0)
            stamp += 1
    stim.end(cycle + 60)


def sc_cal_saturation(stim, rng):
    n = stim.n
    unity = 1 << COEF_FRAC
    coefs = unity_set(n)
    coefs[0] = (unity + 1, 0)              # 32767 stays, one more LSB of gain rounds over
    coefs[1] = (unity + 2, 0)
    coefs[2] = (unity // 2, 0)             # exact halves test round half up
    coefs[3] = (0, unity)                  # j: re = -Q, which overflows at Q = -32768
    coefs[4] = (COEF_MIN, COEF_MIN)        # -2 - 2j
    coefs[5] = (unity + 2, unity + 2)      # im = I ci + Q cr saturates alone when I = -Q
    write_set(stim, 1, coefs)
    stim.commit(3)

    def safe(i):
        samples = scaled_samples(rng, n, 6000)
        if i % 4 == 0:
            samples[0] = (32767, -32768)
            samples[1] = (rng.randint(-32767, 32767) // 2, rng.randint(-32767, 32767) // 2)
            samples[3] = (rng.randint(-32768, 32767), -32767)
        samples[2] = (rng.choice([-3, -1, 1, 3, -32768, 32767]), rng.choice([-3, 3, -5, 5]))
        samples[5] = (10000, 10000)
        return samples

    def with_event(events):
        def shape(i):
            samples = safe(i)
            for channel, value in events.get(i, []):
                samples[channel] = value
            return samples, 0, 0
        return shape

    plan = [
        # (decimation, events by beat index, beats after the dwell)
        (1, {}, 6),                                        # boundary values, no saturation
        (3, {4: [(1, (32767, 0))]}, 6),                    # only an untaken beat saturates
        (1, {}, 0),                                        # a saturating beat outside any dwell
        (1, {0: [(3, (0, -32768))]}, 3),                   # the start beat saturates
        (2, {126: [(4, (20000, -20000))]}, 2),             # the last take saturates
        (1, {30: [(5, (-20000, 20000)), (0, (5, 5))]}, 2),  # imaginary part only
        (1, {10: [(1, (-32768, 0))]}, 2),                  # negative limit
    ]
    cycle = 30
    stamp = 0
    ident = 1200
    for index, (decim, events, after) in enumerate(plan):
        stim.push(5 + 3 * index, descriptor(stamp, decim=decim, ident=ident + index))
        length = 63 * decim + 1
        cycle = beats(stim, rng, cycle, length, shape=with_event(events))
        stamp += length
        if index == 2:
            samples = safe(0)
            samples[1] = (32767, 32767)
            stim.beat(cycle, samples)
            cycle += SPACING
            stamp += 1
        for _ in range(after):
            stim.beat(cycle, safe(1))
            cycle += SPACING
            stamp += 1
    stim.end(cycle + 60)


def sc_cal_switch(stim, rng):
    n = stim.n
    sets = [random_set(rng, n) for _ in range(5)]
    amplitude = 9000
    write_set(stim, 1, sets[0])
    stim.commit(4)
    first = 40
    stamp = 10
    starts = []
    plan = [(1, 64), (2, 64), (1, 70), (3, 64), (1, 64)]
    for index, (decim, length) in enumerate(plan):
        stim.push(6 + 3 * index, descriptor(stamp, snapshots=length, decim=decim,
                                            ident=1300 + index))
        starts.append(stamp)
        stamp += (length - 1) * decim + 1
    total = stamp + 10

    def port_clock(beat_stamp):
        return first + SPACING * beat_stamp

    def decision(beat_stamp):
        return port_clock(beat_stamp) + LATENCY

    # set 1 committed in the middle of dwell 0: it must wait for dwell 1
    write_set(stim, port_clock(starts[0] + 20), sets[1])
    stim.commit(port_clock(starts[0] + 30) + 1)
    # set 2 committed in the clock of dwell 2's start: it waits for dwell 3
    write_set(stim, port_clock(starts[1] + 5), sets[2])
    stim.commit(decision(starts[2]))
    # set 3 replaces set 2 one clock before dwell 3 starts, and set 2 never applies
    write_set(stim, port_clock(starts[2] + 40), sets[3])
    stim.commit(decision(starts[3]) - 1)
    # set 4 committed in the clock of the last take of dwell 3, applied at dwell 4
    write_set(stim, port_clock(starts[3] + 10), sets[4])
    stim.commit(decision(starts[4] - 1))
    for index in range(total):
        stim.beat(port_clock(index), scaled_samples(rng, n, amplitude))
    stim.end(port_clock(total) + 60)


def random_matrix(rng, n, diagonal=0.9, spread=0.12):
    """A coupling matrix near the identity, as a compact array measures."""
    unit = 1 << COEF_FRAC
    matrix = []
    for m in range(n):
        row = []
        for col in range(n):
            limit = int(spread * unit)
            cr = rng.randint(-limit, limit)
            ci = rng.randint(-limit, limit)
            if m == col:
                cr += int(diagonal * unit)
            row.append((cr, ci))
        matrix.append(row)
    return matrix


def write_matrix(stim, cycle, matrix, changed_only=None):
    """One coefficient part a clock, from cycle on; returns the next free clock."""
    n = len(matrix)
    for index in range(n * n):
        row, col = divmod(index, n)
        for imag in (0, 1):
            value = matrix[row][col][imag]
            if changed_only is not None and changed_only[row][col][imag] == value:
                continue
            stim.couple(cycle, index, imag, value)
            cycle += 1
    return cycle


def sc_couple_commit(stim, rng):
    n = stim.n
    unit = 1 << COEF_FRAC
    amplitude = 9000
    first = 40 + 2 * n * n
    stamp = 10
    starts = []
    # Back-to-back dwells: each starts on the beat after the previous one's
    # last, and each is long enough for a whole matrix to be written in it.
    plan = [160] * 6
    for index, length in enumerate(plan):
        stim.push(6 + 3 * index, descriptor(stamp, snapshots=length, ident=1700 + index))
        starts.append(stamp)
        stamp += length
    total = stamp + 10

    def port_clock(beat_stamp):
        return first + SPACING * beat_stamp

    def decision(beat_stamp):
        return port_clock(beat_stamp) + LATENCY

    identity = identity_matrix(n)
    matrices = [random_matrix(rng, n) for _ in range(3)]
    # a strong matrix that saturates at full scale
    strong = [[(unit + unit // 2, unit // 2) for _ in range(n)] for _ in range(n)]

    # dwell 0 runs with the reset set; matrix 0 and a calibration set are
    # committed before dwell 1 and reach it together
    write_matrix(stim, 1, matrices[0], identity)
    write_set(stim, port_clock(starts[0] + 5), random_set(rng, n, spread=1.1))
    stim.commit(port_clock(starts[0] + 40))
    # matrix 1 is written once dwell 1's set is loaded and committed in the
    # clock after dwell 2 starts, so it reaches dwell 3; dwell 2 keeps
    # matrix 0 with nothing committed
    after_load = decision(starts[1]) + Golden.COUPLE_LOAD + 1
    write_matrix(stim, after_load, matrices[1], matrices[0])
    stim.commit(decision(starts[2]) + 1)
    # the strong matrix saturates dwell 4 at full scale; dwell 5 returns to
    # matrix 2
    after_load = decision(starts[3]) + Golden.COUPLE_LOAD + 1
    cycle = write_matrix(stim, after_load, strong, matrices[1])
    stim.commit(max(cycle, decision(starts[3] + 30)))
    after_load = decision(starts[4]) + Golden.COUPLE_LOAD + 1
    cycle = write_matrix(stim, after_load, matrices[2], strong)
    stim.commit(max(cycle, decision(starts[4] + 40)))
    for index in range(total):
        level = amplitude
        if starts[4] <= index < starts[5]:
            level = 30000
        stim.beat(port_clock(index), scaled_samples(rng, n, level))
    stim.end(port_clock(total) + 60)


def sc_cal_reset(stim, rng):
    n = stim.n
    write_set(stim, 1, random_set(rng, n))
    stim.commit(3)
    stim.push(5, descriptor(10, ident=1400))
    stim.push(9, descriptor(90, ident=1401))
    end = beats(stim, rng, 30, 120)
    # a set pending at reset is dropped, and the dwell after it runs at unit gain
    write_set(stim, end, random_set(rng, n))
    stim.commit(end + 2)
    stim.reset(end + 4, 5)
    after = end + 9
    stim.push(after, descriptor(0, ident=1402))
    end = beats(stim, rng, after, 80)
    # reset in the middle of a calibrated dwell, with beats inside the calibration
    write_set(stim, end, random_set(rng, n))
    stim.commit(end + 1)
    stim.push(end + 2, descriptor(90, ident=1403))
    end = beats(stim, rng, end + 4, 60)
    stim.reset(end - SPACING + 7, 2)
    after = end + 6
    stim.push(after, descriptor(10, ident=1404))
    end = beats(stim, rng, after + 1, 90)
    stim.end(end + 60)


# PROFILE CHECK SCENARIOS

# Profile 0 of the setup with its fine window one step inside and one step
# outside the elevation range: (41 - 1) * 225 = (46 - 1) * 200.
WIDE_FITS = dict(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=46,
                 mid_step=0, mid_size=0, fine_step=225, fine_size=41, full_circle=1)
WIDE_OVER = dict(WIDE_FITS, fine_step=226)


def sc_profile_commit(stim, rng):
    n = stim.n
    sets = [random_set(rng, n) for _ in range(4)]
    amplitude = 9000
    write_set(stim, 1, sets[0])
    stim.commit(4)
    first = 40

    def port_clock(beat_stamp):
        return first + SPACING * beat_stamp

    def decision(beat_stamp):
        return port_clock(beat_stamp) + LATENCY

    stim.push(6, descriptor(10, ident=1500))
    # profile 0 is made too narrow for its fine window by a commit between the
    # push and the start: a profile record, and the set stays pending
    stim.push(9, descriptor(74, ident=1501))
    stim.working_grid(port_clock(20), 0, **WIDE_OVER)
    write_set(stim, port_clock(22), sets[1])
    stim.commit(port_clock(25) + 1)
    # a dwell on the very next beat applies that pending set
    stim.push(12, descriptor(75, ident=1502, profile=1))
    # with the narrow profile active a push is refused at once
    stim.push(port_clock(80), descriptor(300, ident=1503))
    # one step inside again, committed, and accepted
    stim.working_grid(port_clock(90), 0, **WIDE_FITS)
    write_set(stim, port_clock(92), sets[2])
    stim.commit(port_clock(95) + 1)
    stim.push(port_clock(100), descriptor(139, ident=1504))
    # accepted, then refused at its start; a commit that would make it valid
    # lands in the clock of that start and counts only for the next dwell,
    # which is pushed while its first beat is already inside ingest
    stim.push(port_clock(145), descriptor(203, ident=1505))
    stim.working_grid(port_clock(150), 0, **WIDE_OVER)
    write_set(stim, port_clock(152), sets[3])
    stim.commit(port_clock(155) + 1)
    stim.working_grid(port_clock(180), 0, **WIDE_FITS)
    stim.commit(decision(203))
    stim.push(decision(203) + 1, descriptor(204, ident=1506))
    total = 204 + 64 + 10
    for index in range(total):
        stim.beat(port_clock(index), scaled_samples(rng, n, amplitude))
    stim.end(port_clock(total) + 60)


def sc_profile_window(stim, rng):
    # At push: windows that fit exactly and one step or one size more.
    base = dict(az_start=0, az_step=100, az_count=4, el_start=0, el_step=100, el_count=5,
                mid_step=0, mid_size=0, fine_step=100, fine_size=5, full_circle=0)
    cases = [dict(),                                    # 4 * 100 = 4 * 100
             dict(fine_step=101),
             dict(fine_size=7),
             dict(mid_size=5, mid_step=100),
             dict(mid_size=5, mid_step=101),
             dict(mid_size=7, mid_step=100),
             dict(el_count=1, fine_size=3, fine_step=0),
             dict(el_count=1, fine_size=3, fine_step=1),
             dict(el_count=64, el_step=0, fine_size=63, fine_step=0),
             dict(el_count=64, el_step=65535, fine_size=63, fine_step=65535, mid_size=63,
                  mid_step=65535),
             dict(el_count=2, el_step=65535, fine_size=3, fine_step=32767),
             dict(el_count=2, el_step=65535, fine_size=3, fine_step=32768),
             dict(el_count=2, el_step=65535, fine_size=3, fine_step=1, mid_size=3,
                  mid_step=32768),
             dict(az_count=250, az_step=144),           # 36000
             dict(az_count=259, az_step=139),           # 36001
             dict(az_start=35999),
             dict(az_start=36000),
             dict(az_step=0),
             dict(el_start=8600),                       # top at 9000
             dict(el_start=8601),
             dict(fine_step=0, fine_size=3)]
    cycle = 5
    for i, change in enumerate(cases):
        g = dict(base)
        g.update(change)
        stim.grid(cycle, 3, **g)
        stim.push(cycle + 2, descriptor(10 ** 6 + i, ident=1600 + i, profile=3))
        cycle += 6
    end = beats(stim, rng, cycle + 20, 10)
    # a jump makes the accepted ones late
    jump = 10 ** 7
    stim.arm(end, jump)
    stim.pps(end + 4)
    first = end + 8

    def port_clock(offset):
        return first + SPACING * offset

    # At start: a fine window one step outside, committed after the push, is
    # refused, and one exactly inside starts. Then the same for the middle
    # window.
    fits = dict(base)
    stim.grid(port_clock(0), 3, **fits)
    stim.push(port_clock(2), descriptor(jump + 20, ident=1620, profile=3))
    stim.working_grid(port_clock(5), 3, **dict(fits, fine_step=101))
    stim.commit(port_clock(8))
    stim.working_grid(port_clock(24), 3, **fits)
    stim.commit(port_clock(26))
    stim.push(port_clock(28), descriptor(jump + 40, ident=1621, profile=3))
    mid_fits = dict(fits, mid_size=5, mid_step=100)
    stim.working_grid(port_clock(110), 3, **mid_fits)
    stim.commit(port_clock(112))
    stim.push(port_clock(114), descriptor(jump + 130, ident=1622, profile=3))
    stim.working_grid(port_clock(116), 3, **dict(mid_fits, mid_step=101))
    stim.commit(port_clock(118))
    stim.working_grid(port_clock(134), 3, **mid_fits)
    stim.commit(port_clock(136))
    stim.push(port_clock(138), descriptor(jump + 150, ident=1623, profile=3))
    beats(stim, rng, port_clock(0), 240)
    stim.end(port_clock(240) + 60)


SCENARIOS = {
    'exact_start': sc_exact_start,
    'decimation': sc_decimation,
    'late_single': sc_late_single,
    'late_four': sc_late_four,
    'late_pps': sc_late_pps,
    'back_to_back': sc_back_to_back,
    'rate_drop': sc_rate_drop,
    'pps_beat': sc_pps_beat,
    'rvt_min': sc_rvt_min,
    'push_refusals': sc_push_refusals,
    'flags': sc_flags,
    'reset': sc_reset,
    'random': sc_random,
    'cal_random': sc_cal_random,
    'cal_saturation': sc_cal_saturation,
    'cal_switch': sc_cal_switch,
    'cal_reset': sc_cal_reset,
    'couple_commit': sc_couple_commit,
    'profile_commit': sc_profile_commit,
    'profile_window': sc_profile_window,
}


def main():
    folder = sys.argv[1]
    if not os.path.isdir(folder):
        folder = os.getcwd()
    name = os.path.basename(os.path.normpath(folder))
    body = name[len('frontend_'):] if name.startswith('frontend_') else name
    scenario, _, build = body.rpartition('_')
    if build not in BUILDS or scenario not in SCENARIOS:
        raise SystemExit('unknown test %s' % name)
    n, m_max = BUILDS[build]
    for attempt in range(20):
        rng = random.Random(zlib.crc32(name.encode()) + attempt)
        stim = Stimulus(n)
        stim.build = build
        setup(stim, n)
        SCENARIOS[scenario](stim, rng)
        golden = Golden(n, m_max)
        try:
            golden.run(stim)
            break
        except Ambiguous as why:
            print('attempt %d: %s' % (attempt, why))
    else:
        raise SystemExit('no usable stimulus for %s' % name)
    stim.write(os.path.join(folder, 'stim.txt'))
    golden.write(folder)
    print('%s: %d takes, %d dwells, %d late, %d pushes, %d of %d beats saturated' % (
        name, len(golden.takes), len(golden.closed), len(golden.late), len(golden.resp),
        golden.saturated, golden.calibrated))


if __name__ == '__main__':
    main()
