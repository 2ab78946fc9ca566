#!/usr/bin/env python3
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm, gc, REG  # noqa: E402

# Idle clocks ahead of a dwell, longer than stage B with the full elevation range.
SPACING = {'small': 30000, 'large': 40000}

TILTS = [0.0, 30.0, 45.0, 90.0, 135.0, 170.0]
ELEVATIONS = [30.0, 60.0, 85.0]
LOW_ELEVATION = 5.0

# Tilt tolerances against the emitter, in degrees. They are the tests' own choice, a few
# times the spread of the model's estimates over seeds, and the generator fails where the
# model's own point is further off.
LINEAR_TOLERANCE = 1.0
LOW_TOLERANCE = 3.0  # elevation 5 degrees, where the vertical field is seen through sin el
ELLIPSE_TOLERANCE = 6.0


def linear(az, el, tilt, power_db=0.0):
    """A linear emitter of a given tilt: (gamma, 0) up to 90 degrees, (180 - tilt, 180)
    above."""
    if tilt <= 90.0:
        return fm.Emitter(az=az, el=el, gamma=tilt, eta=0.0, power_db=power_db)
    return fm.Emitter(az=az, el=el, gamma=180.0 - tilt, eta=180.0, power_db=power_db)


def full_grid(build):
    """Azimuth 0 to 358 and elevation 0 to 90 degrees at 2 degrees, with a middle pass of
    15x15 points at 1 degree. Near the zenith the coarse valleys of a linear emitter can lie
    6 degrees to either side of it in azimuth, beyond a fine window."""
    if build.name == 'large':
        grid = fm.dataclasses.replace(gc.large_grids()[0])
    else:
        grid = fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200,
                       el_count=46, fine_step=20, fine_size=21)
    grid.mid_step, grid.mid_size = 100, 15
    return grid


def low_grid(build):
    """Elevation 0 to 20 degrees at 2 degrees, with fine windows of 41x41 points at 0.2
    degree. At 5 degrees the coarse valley of an emitter can lie 3 degrees above it."""
    return fm.Grid(az_start=0, az_step=200, az_count=180, el_start=0, el_step=200, el_count=11,
                   fine_step=20, fine_size=41)


def polar_config(build, grid=None, **thresh):
    cfg = ft.config(build, **thresh)
    cfg.grids = [grid or full_grid(build) for _ in range(4)]
    return cfg


class PolarTest:
    """Dwells of one configuration, each with its emitters and what they require."""

    def __init__(self, work, cfg):
        self.test = ft.TopTest(work)
        self.build = self.test.build
        self.cfg = cfg
        self.stream = gc.Stream(self.build)
        self.claims = []  # per dwell: (emitters, claim, tolerance)

    def dwell(self, emitters, snr_db, snapshots, claim='linear', tolerance=LINEAR_TOLERANCE,
              sources=None, seed=None, amplitude=1500.0):
        seed = len(self.claims) + 1 if seed is None else seed
        re, im, over = ft.emitter_samples(self.build, self.cfg, emitters, snapshots, snr_db,
                                          seed, amplitude)
        delay = None if not self.stream.beats else SPACING[self.build.name]
        count = len(emitters) if sources is None else sources
        self.stream.dwell(re, im, over, dict(sources=count, sweeps=6), delay=delay)
        self.claims.append((emitters, claim, tolerance))

    def run(self):
        test = self.test
        test.script.add('jitter', 20)
        test.script.add('bp', 20, 20, 20)
        test.program(self.cfg)
        test.ring(4)
        test.reader(True)
        records, details, _ = test.run_case(self.stream.beats, self.stream.descriptors, self.cfg)
        claims = []
        for record, (emitters, claim, tolerance) in zip(records, self.claims):
            if record.kind != fm.CMPL_RESULT:
                raise SystemExit('seq %d is not a result' % record.seq)
            if record.sources != len(emitters):
                raise SystemExit('seq %d reports %d sources for %d emitters'
                                 % (record.seq, record.sources, len(emitters)))
            test.claim(record, details, self.cfg, emitters, claim, tolerance)
            claims.append(Claim(self.build, record, details, self.cfg, emitters, claim,
                                tolerance))
        test.wait_all()
        test.final_checks()
        # Every dwell has the profile and sweep count of the first, so one latency holds.
        desc = self.stream.descriptors[0]
        test.script.rd(REG['LATENCY'], fm.latency(self.build, self.cfg.grids[desc.profile],
                                                  desc.sweeps))
        test.save()
        for claim in claims:
            claim.report()


class Claim:
    """What the emitters of a dwell require of the polarization (ft.claim_ref), at the
    model's own point of every source. Each must be held to the emitters, or the dwell does
    not test the claim. A mark that the bounds leave open is only held to the block's own
    codes, so a marked claim needs the model's own marks alone."""

    def __init__(self, build, record, details, cfg, emitters, kind, tolerance):
        self.record = record
        self.emitters = emitters
        self.kind = kind
        self.tolerance = tolerance
        self.tied = 0  # reference points held to an emitter
        self.points = 0
        dwell, a, _ = details[record.seq]
        dwell_cfg = fm.config_of(cfg, dwell)
        points = list(zip(record.az[:record.sources], record.el[:record.sources]))
        refs = fm.polar_refs(build, a.sub, record.dim, dwell.desc.rho,
                             dwell_cfg.thresh, points)
        self.table = {(ref.dim, ref.az, ref.el): ref for ref in refs}
        for ref in refs:
            self(ref)

    def nearest(self, ref):
        return ft.nearest_emitter(self.emitters, ref)

    def holds(self, emitter):
        return ft.claim_holds(self.kind, emitter)

    def truth(self, ref):
        return ft.claim_tilt(self.kind, self.nearest(ref), ref)

    def __call__(self, ref):
        self.points += 1
        self.tied += ft.claim_ref(ref, self.emitters, self.kind, self.tolerance)

    def report(self):
        record = self.record
        table = self.table
        for index in range(record.sources):
            ref = table[(record.dim, record.az[index], record.el[index])]
            emitter = self.nearest(ref)
            text = 'seq %d source %d (%d, %d), emitter (%.1f, %.1f, %.0f, %.0f): %s' % (
                record.seq, index, ref.az, ref.el, emitter.az, emitter.el, emitter.gamma,
                emitter.eta, self.kind)
            if self.kind == 'marked':
                print('%s, model marks %d open %d, codes 0x%04x 0x%04x'
                      % (text, ref.marks, ref.open, record.polar[index][2],
                         record.polar[index][3]))
                if not ref.marks:
                    raise SystemExit('the model does not mark seq %d source %d'
                                     % (record.seq, index))
            elif not self.holds(emitter):
                print('%s, elliptical, model %.2f marks %d open %d, major axis %.2f'
                      % (text, ref.tilt / 100.0, ref.marks, ref.open,
                         fm.major_axis_tilt(emitter)))
            else:
                print('%s %.2f, model %.2f (%d to %d), marks %d open %d'
                      % (text, self.truth(ref), ref.tilt / 100.0, ref.tilt_low, ref.tilt_high,
                         ref.marks, ref.open))
                if ref.want not in (fm.WANT_TRUTH, fm.WANT_NEAR):
                    raise SystemExit('the model misses the claim at seq %d source %d'
                                     % (record.seq, index))
        print('seq %d: %d of %d reference points held to the emitters'
              % (record.seq, self.tied, self.points))


# TESTS
def spread_out(build, el, group):
    """Linear emitters of the given tilts, spread evenly in azimuth at one elevation."""
    step = 360.0 / len(group)
    start = 40.0 + 60.0 * TILTS.index(group[0]) if len(group) == 1 else 17.0 + 1.3 * el
    return [linear(start + step * index, el, tilt) for index, tilt in enumerate(group)]


def tilts(work):
    """Linear emitters at every tilt of the list, at elevations 30, 60 and 85 degrees: one
    dwell per three emitters at 30 and 60 degrees, and one per emitter at 85 degrees, where
    emitters spread in azimuth would lie within a few degrees of each other."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build))
    for el in ELEVATIONS:
        size = 1 if el > 80.0 else 3
        for first in range(0, len(TILTS), size):
            polar.dwell(spread_out(build, el, TILTS[first:first + size]), 30.0, 1024)
    polar.run()


def low(work):
    """Linear emitters at every tilt of the list at elevation 5 degrees, at 40 dB and 4,096
    snapshots. An emitter this low can leave two fine valleys 1.6 degrees apart in
    elevation, so MERGE_SEP is 10 fine steps, and POL_EL_MIN is lowered to 3 degrees."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build, low_grid(build), merge_sep=10, pol_el_min=300))
    for first in range(0, len(TILTS), build.m_max):
        polar.dwell(spread_out(build, LOW_ELEVATION, TILTS[first:first + build.m_max]), 40.0,
                    4096, tolerance=LOW_TOLERANCE)
    polar.run()


def zenith(work):
    """One linear emitter at the zenith per dwell, at every tilt of the list. The frame of
    the zenith is that of the reported azimuth, so the emitter's tilt is taken there."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build))
    for index, tilt in enumerate(TILTS):
        polar.dwell([linear(40.0 * index, 90.0, tilt)], 30.0, 1024, sources=1)
    polar.run()


def mixed(work):
    """M_MAX linear emitters with different tilts and elevations in one dwell, in the signal
    form."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build))
    count = build.m_max
    polar.dwell([linear(25.0 + 360.0 / count * index, 20.0 + 10.0 * index, TILTS[index])
                 for index in range(count)], 30.0, 2048)
    polar.run()


# Elliptical and linear emitters, eta and seed of the noise form
NOISE_FORM = {'small': (3, 0, 30.0, 1), 'large': (3, 3, 45.0, 2)}


def noise(work):
    """Emitters with different tilts in one dwell, in the noise form. Elliptical emitters
    span two dimensions each and take r past K, with a clear gap to the noise below: a
    boundary inside the noise would leave the kept columns to the rounding of the
    eigensolver. The linear emitters of the large build are held to their tilts, the
    elliptical ones to the model."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build))
    ellipses, linears, eta, seed = NOISE_FORM[build.name]
    count = ellipses + linears
    emitters = []
    for index in range(count):
        az, el = 25.0 + 360.0 / count * index, 20.0 + 10.0 * index
        if index < ellipses:
            emitters.append(fm.Emitter(az=az, el=el, gamma=[20.0, 60.0, 40.0][index], eta=eta))
        else:
            emitters.append(linear(az, el, TILTS[::-1][index]))
    polar.dwell(emitters, 25.0, 2048, seed=seed)
    polar.run()
    record = polar.test.records[0][0]
    if not record.flags & (1 << fm.FLAG_NOISE_FORM) or 'subspace boundary' in record.margins:
        raise SystemExit('the dwell does not use the noise form with a clear subspace boundary')


def ellipses(work):
    """The reference paper's polarization (45, 15) reads its major axis, and a near-linear
    emitter (eta 6 degrees) at 30 dB and 8,192 snapshots keeps its tilt."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build))
    polar.dwell([fm.Emitter(az=123.4, el=17.2, gamma=45.0, eta=15.0)], 20.0, 100,
                claim='major', tolerance=ELLIPSE_TOLERANCE, amplitude=3000.0)
    polar.dwell([fm.Emitter(az=300.2, el=30.0, gamma=30.0, eta=6.0)], 30.0, 8192, sources=0,
                claim='major', tolerance=ELLIPSE_TOLERANCE)
    polar.run()


def bias(work):
    """(45, 45) at elevation 10 degrees with only its stronger dimension in the subspace
    reads the tilt of its dominant component, not its major axis. NOISE_FLOOR is set to a
    sixth of the largest eigenvalue field, which keeps q at 1."""
    build = ft.build_of(work)
    emitter = fm.Emitter(az=211.6, el=10.0, gamma=45.0, eta=45.0)
    probe = PolarTest(work, polar_config(build))
    probe.dwell([emitter], 30.0, 1024)
    records, _, _ = fm.run_case(build, probe.stream.beats, probe.stream.descriptors, probe.cfg)
    polar = PolarTest(work, polar_config(build, noise_floor=records[0].eig[0] // 6))
    polar.dwell([emitter], 30.0, 1024, claim='dominant', tolerance=ELLIPSE_TOLERANCE)
    polar.run()
    if polar.test.records[0][0].dim != 1:
        raise SystemExit('the subspace holds both dimensions of the emitter')


def sector_grid():
    """Azimuth 30 to 110 and elevation 0 to 60 degrees at 2 degrees. With one emitter at
    40 dB a full circle leaves the large build's coarse list to the order of noise valleys,
    which the model cannot call."""
    return fm.Grid(az_start=3000, az_step=200, az_count=41, el_start=0, el_step=200,
                   el_count=31, fine_step=20, fine_size=21)


def marks(work):
    """A circular and a strongly elliptical emitter at 40 dB and 8,192 snapshots, and a
    linear emitter below POL_EL_MIN, each marked as not determined."""
    build = ft.build_of(work)
    polar = PolarTest(work, polar_config(build, sector_grid()))
    polar.dwell([fm.Emitter(az=70.0, el=35.0, gamma=45.0, eta=90.0)], 40.0, 8192,
                claim='marked')
    polar.dwell([fm.Emitter(az=85.0, el=25.0, gamma=40.0, eta=50.0)], 40.0, 8192,
                claim='marked')
    polar.dwell([linear(55.0, 2.0, 60.0)], 30.0, 1024, claim='marked')
    polar.run()


TESTS = {
    'top_polar_tilts': tilts,
    'top_polar_tilts_large': tilts,
    'top_polar_low': low,
    'top_polar_low_large': low,
    'top_polar_zenith': zenith,
    'top_polar_zenith_large': zenith,
    'top_polar_mixed': mixed,
    'top_polar_mixed_large': mixed,
    'top_polar_noise': noise,
    'top_polar_noise_large': noise,
    'top_polar_ellipses': ellipses,
    'top_polar_ellipses_large': ellipses,
    'top_polar_bias': bias,
    'top_polar_bias_large': bias,
    'top_polar_marks': marks,
    'top_polar_marks_large': marks,
}


def main(work):
    TESTS[ft.test_name(work)](work)
    return 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1]))
