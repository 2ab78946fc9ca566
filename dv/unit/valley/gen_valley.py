#!/usr/bin/env python3
"""Write the search and track stage cases and their expected records into a work folder."""
import os
import random
import sys

import valley_model as vm

BUILDS = {
    'small': dict(n=10, m_max=3, spec_ii=2, pipe_latency=65, pol_latency=135),
    'large': dict(n=16, m_max=6, spec_ii=1, pipe_latency=61, pol_latency=133),
}

FLAG_DEAD = vm.FLAG_DEAD
FLAG_ZERO = vm.FLAG_ZERO
FLAG_DETG_LOW = vm.FLAG_DETG_LOW
TARGET_CLOCKS = 18800
MERGE_SEP = 4  # default separation of the generated windows


def paper_grid(**extra):
    return vm.Grid(0, 200, 180, 0, 200, 16, 20, 21, **extra)


def target_grid(**extra):
    return vm.Grid(0, 200, 180, 0, 200, 46, 10, 41, **extra)


def bowl(az, el, depth=0x100, kaz=4, kel=4):
    return (az, el, depth, kaz, kel)


def spec(emitters=(), base=vm.PCODE_MAX, mask=0, seed=0):
    return dict(emitters=list(emitters), base=base, mask=mask, seed=seed)


class Dwell:
    def __init__(self, build, grid, spectrum, rng, automatic=True, sources_max=None,
                 depth_thresh=0x01000000, flags=0, reset_at=0, gap=3, dump=None,
                 merge_sep=MERGE_SEP, table=None):
        self.build = build
        self.track = table is not None
        self.table_used = table
        self.grid = grid
        self.spec = spectrum
        self.automatic = automatic
        m_max = build['m_max']
        self.sources_max = m_max if sources_max is None else sources_max
        self.desc_sources = 0 if automatic else max(1, self.sources_max)
        self.depth_thresh = depth_thresh
        self.merge_sep = merge_sep
        self.dim = rng.randrange(0, build['n'] // 2 + 4)
        self.noise_form = int(self.dim > build['n'] // 2)
        self.exponent = rng.randrange(0, 40)
        self.flags = flags
        self.seq = rng.randrange(0, 1 << 32)
        self.dwell_id = rng.randrange(0, 1 << 16)
        self.snapshots = rng.randrange(64, 65537)
        self.start_time = rng.randrange(0, 1 << 62)
        self.end_time = self.start_time + self.snapshots - 1
        self.end_cycle = rng.randrange(0, 1 << 32)
        self.eig = sorted((rng.randrange(-(1 << 31), 1 << 31) for _ in range(build['n'])),
                          reverse=True)
        self.reset_at = reset_at
        self.gap = gap

        if self.track:
            merged, issued, self.stats = vm.track(grid, self.spec, m_max, merge_sep,
                                                  list(table.seeds))
        else:
            merged, issued, self.stats = vm.search(grid, self.spec, m_max, merge_sep)
        self.duration = vm.duration(grid, m_max, build['spec_ii'], build['pipe_latency'],
                                    build['pol_latency'], self.track)
        if self.track:
            assert self.duration == vm.track_duration(
                grid, m_max, build['spec_ii'], build['pipe_latency'],
                build['pol_latency']), self.duration
        self.points = len(issued)
        self.checksum = vm.issue_checksum(issued)
        self.count = vm.report_count(merged, automatic, self.sources_max, depth_thresh)
        self.sources = [merged[i] if i < self.count else (0, 0, 0) for i in range(m_max)]
        self.record_flags = flags | (self.noise_form << 10)
        self.seed_seq = 0
        if self.track:
            self.record_flags |= 1 << vm.FLAG_TRACK
            if not table.seeds:
                self.record_flags |= 1 << vm.FLAG_SEEDS_EMPTY
            self.seed_seq = table.seq
            dump = 0
        self.dump = rng.randrange(2) if dump is None else dump
        codes = vm.dump_codes(grid, self.spec) if self.dump else []
        self.dump_count = len(codes)
        self.dump_checksum = vm.code_checksum(codes)

    def next_table(self, table):
        """Seed table after this dwell, from the table before it."""
        if self.reset_at:
            return vm.SeedTable()
        if self.track:
            assert table == self.table_used, (table, self.table_used)
        found = [(az, el) for _, az, el in self.sources[:self.count]]
        return table.after(self.seq, self.track, found, self.flags)

    def lines(self, table):
        out = ['%d %d' % (self.reset_at, self.gap),
               ' '.join(str(v) for v in self.grid.fields()),
               '%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d' % (
                   self.desc_sources, self.sources_max, self.depth_thresh, self.dim,
                   self.noise_form, self.exponent, self.flags, self.seq, self.dwell_id,
                   self.snapshots, self.start_time, self.end_time, self.end_cycle,
                   self.merge_sep, int(self.track)),
               ' '.join(str(v) for v in self.eig),
               '%d %d %d %d' % (self.spec['base'], self.spec['mask'], self.spec['seed'],
                                len(self.spec['emitters']))]
        out += [' '.join(str(v) for v in e) for e in self.spec['emitters']]
        out.append('%d %d %d %d %d %d %d %d %d %d %d' % (
            self.duration, self.points, self.checksum, self.count, self.record_flags,
            self.dump, self.dump_count, self.dump_checksum, self.seed_seq,
            len(table.seeds), table.seq))
        out += ['%d %d %d' % (az, el, code) for code, az, el in self.sources]
        return out


def random_spectrum(rng, grid, emitters, mask):
    found = []
    for _ in range(emitters):
        if grid.full_circle:
            az = rng.randrange(0, vm.CIRCLE)
        else:
            az = grid.az(rng.randrange(0, (grid.az_count - 1) * grid.az_step) // grid.az_step)
        el = rng.randrange(grid.el_start, grid.el_end + 1)
        found.append(bowl(az, el, rng.randrange(0, 0x10000), rng.randrange(1, 9),
                          rng.randrange(1, 9)))
    return spec(found, mask=mask, seed=rng.randrange(0, 1 << 32))


def corner_cases(name, build, rng):
    m_max = build['m_max']
    large = m_max == 6
    grid = target_grid if large else paper_grid
    dwells = []

    # valley across the 0/360 seam, found in the fine window that wraps
    d = Dwell(build, grid(), spec([bowl(35960, 1520), bowl(35200, 2400, 0x400)]), rng,
              automatic=False, sources_max=2)
    assert d.count == 2 and d.sources[0][1] == 35960, d.sources
    dwells.append(d)

    # automatic count with a valley exactly at the depth threshold, not counted
    d = Dwell(build, grid(), spec([bowl(35960, 1520), bowl(35200, 2400, 0x400)]), rng,
              depth_thresh=0x400)
    assert d.count == 1, d.sources
    dwells.append(d)

    # windows smaller than a coarse cell, with the emitters above and below
    # them: the lowest points lie on inner window edges and are no valleys
    d = Dwell(build, vm.Grid(0, 200, 180, 0, 200, 16, 10, 9),
              spec([bowl(10000, 1480), bowl(20000, 1320, 0x180)]), rng, automatic=False,
              sources_max=2)
    assert d.stats['coarse'] == 2 and d.count == 0, (d.stats, d.sources)
    dwells.append(d)

    # valleys on the lowest and the highest row of the range
    top_grid = vm.Grid(0, 200, 180, 0, 200, 31, 10, 41) if large else paper_grid()
    d = Dwell(build, top_grid, spec([bowl(9010, 0), bowl(20030, top_grid.el_end, 0x300)]), rng)
    assert d.count == 2 and {d.sources[0][2], d.sources[1][2]} == {0, top_grid.el_end}, d.sources
    dwells.append(d)

    # a valley on the highest row, deeper than the row above it would allow
    # if the lowest row of the next columns counted as that row
    d = Dwell(build, top_grid, spec([bowl(20000, top_grid.el_end, 0x10000),
                                     bowl(20400, 0, 0x100)]), rng)
    assert d.stats['coarse'] == 2 and d.count == 2, (d.stats, d.sources)
    dwells.append(d)

    # two emitters inside one coarse cell
    d = Dwell(build, grid(), spec([bowl(10040, 1540, 0x100, 8, 8),
                                   bowl(10140, 1460, 0x180, 8, 8)]), rng,
              automatic=False, sources_max=2)
    assert d.stats['coarse'] == 1 and d.count == 2, (d.stats, d.sources)
    dwells.append(d)

    # fewer coarse valleys than M_MAX, fixed count above the valleys found
    d = Dwell(build, grid(), spec([bowl(27040, 810)]), rng, automatic=False,
              sources_max=m_max)
    assert d.stats['coarse'] == 1 and d.count == 1, d.stats
    dwells.append(d)

    # all-zero spectrum of a zero dwell: one plateau valley, nothing reported
    d = Dwell(build, grid(), spec(base=0), rng, sources_max=0, flags=1 << FLAG_ZERO)
    assert d.stats['coarse'] == 1 and d.count == 0, d.stats
    dwells.append(d)

    # all-zero spectrum with a fixed count: the plateau gives no fine valley
    d = Dwell(build, grid(), spec(base=0), rng, automatic=False, sources_max=1)
    dwells.append(d)

    # middle pass pulls a skewed valley into its fine window
    d = Dwell(build, grid(mid_step=100, mid_size=5),
              spec([bowl(20090, 700, 0x80, 1, 8), bowl(5000, 2500, 0x200)]), rng)
    assert d.count == 2, d.sources
    dwells.append(d)

    # open grid with valleys on its first column and in its last corner, the
    # last point that the coarse pass tests
    open_grid = vm.Grid(9000, 200, 61, 0, 200, 16 if not large else 31, 20, 21)
    d = Dwell(build, open_grid, spec([bowl(9000, 1000), bowl(21000, open_grid.el_end, 0x80)]),
              rng)
    assert d.count == 2, d.sources
    dwells.append(d)

    # zenith emitter: the top row is flat, and the centre column of the fine
    # window gives the one fine valley
    zenith_grid = target_grid if large else (
        lambda **extra: vm.Grid(0, 200, 180, 6000, 200, 16, 20, 21, **extra))
    d = Dwell(build, zenith_grid(), spec([bowl(4000, 9000)]), rng)
    assert d.stats['coarse'] == 1 and d.stats['fine'] == 1, d.stats
    assert d.count == 1 and d.sources[0][2] == 9000, d.sources
    dwells.append(d)

    # zenith emitter with a middle pass and a second emitter, fixed count
    d = Dwell(build, zenith_grid(mid_step=100, mid_size=5),
              spec([bowl(17000, 9000, 0x40), bowl(30010, 7030, 0x200)]), rng,
              automatic=False, sources_max=2)
    assert d.count == 2 and d.sources[0][2] == 9000 and d.stats['fine'] == 2, (d.stats, d.sources)
    dwells.append(d)

    if large:

        # the target configuration with random emitters and the duration limit
        d = Dwell(build, target_grid(), random_spectrum(rng, target_grid(), 4, 0x3FF), rng,
                  flags=1 << FLAG_DETG_LOW)
        assert d.duration <= TARGET_CLOCKS, d.duration
        dwells.append(d)
    return dwells


def merge_cases(name, build, rng):
    m_max = build['m_max']
    large = m_max == 6
    grid = target_grid if large else paper_grid
    step = grid().fine_step
    sep = MERGE_SEP * step
    dwells = []

    def pair(first, second, **extra):
        return spec([bowl(first[0], first[1], 0x100, 8, 8),
                     bowl(second[0], second[1], 0x120, 8, 8)], **extra)

    # one emitter with two fine valleys 2 to 5 fine steps apart, with a
    # separation of six steps
    for apart in (2, 3, 5):
        d = Dwell(build, grid(), pair((10000, 2400), (10000 + apart * step, 2400)), rng,
                  merge_sep=6)
        assert d.stats['fine'] == 2 and d.stats['dropped'] == 1 and d.count == 1, (
            d.stats, d.sources)
        dwells.append(d)

    # two emitters just beyond the separation and just inside it, in azimuth
    # and in elevation
    for offset, count in ((sep, 2), (sep - step, 1)):
        d = Dwell(build, grid(), pair((20000, 2000), (20000 + offset, 2000)), rng)
        assert d.stats['fine'] == 2 and d.count == count, (d.stats, d.sources)
        dwells.append(d)
        d = Dwell(build, grid(), pair((6000, 2000), (6000, 2000 + offset)), rng)
        assert d.stats['fine'] == 2 and d.count == count, (d.stats, d.sources)
        dwells.append(d)

    # pairs straddling the 0/360 seam, one inside and one beyond the separation
    for first, second, count in ((35980, step, 1), (vm.CIRCLE - sep + step, step, 2)):
        d = Dwell(build, grid(), pair((first, 2400), (second, 2400)), rng)
        assert d.stats['fine'] == 2 and d.count == count, (d.stats, d.sources)
        dwells.append(d)

    # MERGE_SEP = 0 keeps both valleys of one emitter
    d = Dwell(build, grid(), pair((10000, 3000), (10000 + 2 * step, 3000)), rng, merge_sep=0)
    assert d.stats['fine'] == 2 and d.stats['dropped'] == 0 and d.count == 2, d.stats
    dwells.append(d)

    # the largest separation drops every valley near an accepted one
    d = Dwell(build, grid(), pair((10000, 3000), (10000 + 2 * step, 3000)), rng,
              merge_sep=63, automatic=False)
    assert d.count == 1, d.stats
    dwells.append(d)

    # a separation beyond every difference keeps one valley of two far apart
    wide = vm.Grid(0, 1000, 36, 0, 1000, 10, 1100, 3)
    d = Dwell(build, wide, spec([bowl(9000, 3000), bowl(27000, 6000, 0x200)]), rng,
              automatic=False, merge_sep=63)
    assert d.stats['fine'] == 2 and d.count == 1, (d.stats, d.sources)
    dwells.append(d)

    # a zenith emitter and a second emitter whose fine window also reaches
    # the zenith: both windows report a zenith valley at their own centre
    # azimuth, and the second is dropped whatever the separation
    zenith_grid = vm.Grid(0, 200, 180, 6000, 200, 16, 40, 41)
    for merge_sep in (MERGE_SEP, 0):
        d = Dwell(build, zenith_grid, spec([bowl(4000, 9000, 0x40), bowl(22000, 8200, 0x20)]),
                  rng, merge_sep=merge_sep)
        zenith = [v for v in d.sources[:d.count] if v[2] == vm.ZENITH]
        assert d.stats['fine'] == 3 and d.stats['dropped'] == 1, d.stats
        assert d.count == 2 and len(zenith) == 1, d.sources
        dwells.append(d)

    # a rippled spectrum overflows the pool, and the merge drops many candidates
    emitters = [bowl(3000 + 6000 * i, 1000 + 400 * i, 0x1000, 1, 1) for i in range(m_max)]
    for merge_sep in (MERGE_SEP, 1, 12):
        d = Dwell(build, grid(), spec(emitters, mask=0xFFFF, seed=7 + merge_sep), rng,
                  automatic=False, merge_sep=merge_sep)
        assert d.stats['distinct'] > 4 * m_max and d.stats['pool'] == 4 * m_max, d.stats
        dwells.append(d)
    return dwells


def random_cases(name, build, rng):
    m_max = build['m_max']
    dwells = []
    duplicates = 0
    for trial in range(6):
        if trial % 2:
            grid = vm.Grid(rng.randrange(0, 36000), 100, 360, 200, 100, 12, 20, 21)
        else:
            count = rng.randrange(20, 60)
            mid_step, mid_size = rng.choice([(0, 0), (50, 3)])
            grid = vm.Grid(rng.randrange(0, 20000), 200, count, 1000, 150, 20, 10,
                           rng.choice([7, 9, 15]), mid_step=mid_step, mid_size=mid_size)
        automatic = bool(rng.randrange(2))
        d = Dwell(build, grid, random_spectrum(rng, grid, rng.randrange(0, m_max + 2),
                                               rng.choice([0, 0xFF, 0xFFFF])), rng,
                  automatic=automatic, sources_max=rng.randrange(0, m_max + 1),
                  depth_thresh=rng.choice([0x8000, 0x20000, 0x01000000]),
                  gap=rng.choice([0, 1, 5]))
        duplicates += d.stats['duplicates']
        dwells.append(d)
    # full circles of one and two columns, and the smallest fine window
    for grid in (vm.Grid(500, 36000, 1, 0, 300, 8, 20, 5),
                 vm.Grid(500, 18000, 2, 1000, 300, 5, 20, 3),
                 vm.Grid(100, 1000, 36, 0, 100, 4, 50, 3)):
        dwells.append(Dwell(build, grid, random_spectrum(rng, grid, 2, 0xFF), rng,
                            automatic=False, sources_max=m_max, gap=0, dump=1))
    # overlapping windows on a fine coarse grid, so that a duplicate reaches
    # the top of the merge; the search starts at a seed known to give one
    grid = vm.Grid(0, 100, 360, 1000, 100, 10, 10, 41)
    seed = 89 if m_max == 6 else 451
    while True:
        d = Dwell(build, grid, spec(base=0x10000000, mask=0xFFFF, seed=seed), rng, automatic=False,
                  sources_max=m_max, gap=0)
        if d.stats['listed_duplicates']:
            break
        seed += 1
    dwells.append(d)
    return dwells


def reset_cases(name, build, rng):
    grid = vm.Grid(0, 400, 90, 0, 400, 12, 20, 15)
    first = Dwell(build, grid, spec([bowl(3080, 1240)]), rng)
    aborted = Dwell(build, grid, spec([bowl(3080, 1240)]), rng, reset_at=first.duration // 2)
    early = Dwell(build, grid, spec([bowl(9000, 2000)]), rng, reset_at=3)
    late = Dwell(build, grid, spec([bowl(9000, 2000)]), rng, reset_at=first.duration - 1)
    after = Dwell(build, grid, spec([bowl(17000, 800), bowl(30000, 3200)]), rng, gap=0)
    dwells = [first, aborted, after, early, late, after]
    # resets around the clock in which the last fine point starts the flush,
    # each followed by a normal dwell
    tail = vm.pol_clocks(build['m_max'], build['spec_ii'], build['pol_latency'])
    for back in range(20, 31):
        dwells.append(Dwell(build, grid, spec([bowl(9000, 2000)]), rng,
                            reset_at=first.duration - tail - back))
        dwells.append(after)
    # resets in the polarization pass: its first clocks, its points and the
    # wait for the last state
    pol_start = first.duration - vm.FINISH_CLOCKS - \
        vm.pol_clocks(build['m_max'], build['spec_ii'], build['pol_latency'])
    for offset in (0, 1, 2, 3, 2 + build['m_max'] * build['spec_ii'], 60):
        dwells.append(Dwell(build, grid, spec([bowl(9000, 2000)]), rng,
                            reset_at=pol_start + offset))
        dwells.append(after)
    return dwells


class Chain:
    """Dwells in run order, with the seed table that each track dwell finds."""

    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.dwells = []
        self.table = vm.SeedTable()

    def search(self, grid, spectrum, **extra):
        return self.add(Dwell(self.build, grid, spectrum, self.rng, **extra))

    def track(self, grid, spectrum, **extra):
        return self.add(Dwell(self.build, grid, spectrum, self.rng, table=self.table, **extra))

    def add(self, dwell):
        self.dwells.append(dwell)
        self.table = dwell.next_table(self.table)
        return dwell


def moved(point, grid, daz, del_):
    """A point moved by whole fine steps, kept inside the elevation range."""
    az = (point[0] + daz * grid.fine_step) % vm.CIRCLE
    el = min(max(point[1] + del_ * grid.fine_step, grid.el_start), grid.el_end)
    return az, el


def track_cases(name, build, rng):
    m_max = build['m_max']
    large = m_max == 6
    grid = target_grid if large else paper_grid
    chain = Chain(build, rng)
    empty = spec(base=0x02000000)
    seeds_empty = 1 << vm.FLAG_SEEDS_EMPTY

    # track dwell on the empty table after reset, with an emitter inside the
    # windows at the first grid point, whose valleys are all discarded
    d = chain.track(grid(), spec([bowl(100, 200)]))
    assert d.count == 0 and d.record_flags & seeds_empty and d.seed_seq == 0, d.sources
    assert d.stats['fine'] == 0, d.stats

    # a search finds two emitters, one beside the 0/360 seam
    found = chain.search(grid(), spec([bowl(35950, 1500), bowl(12000, 800, 0x200)]))
    assert found.count == 2 and len(chain.table.seeds) == 2, found.sources

    # fewer seeds than M_MAX, one window across the seam, emitters moved
    first, second = chain.table.seeds
    drift = spec([bowl(*moved(first, grid(), 7, 3)), bowl(*moved(second, grid(), -5, -4), 0x200)])
    followed = chain.track(grid(), drift)
    assert followed.count == 2 and followed.seed_seq == found.seq, followed.sources
    assert {(v[1], v[2]) for v in followed.sources[:2]} == {
        moved(first, grid(), 7, 3), moved(second, grid(), -5, -4)}, followed.sources
    kept = chain.table

    # the emitters vanish: the track coasts on its seeds
    d = chain.track(grid(), empty)
    assert d.count == 0 and not d.record_flags & seeds_empty and chain.table == kept

    # searches that find nothing in dwells with no news keep the seeds
    d = chain.search(grid(), spec(base=0), sources_max=0, flags=1 << FLAG_ZERO)
    assert d.count == 0 and chain.table == kept
    d = chain.search(grid(), empty, flags=1 << FLAG_DEAD)
    assert d.count == 0 and chain.table == kept
    d = chain.search(grid(), empty, flags=1 << FLAG_DETG_LOW)
    assert d.count == 0 and chain.table == kept

    # the emitters return and the track dwell finds them on the kept seeds
    d = chain.track(grid(), drift)
    assert d.count == 2 and d.seed_seq == followed.seq, d.sources

    # a search that finds nothing ends the track, and the next track dwell
    # reports the empty table with that search's sequence number
    ended = chain.search(grid(), empty)
    assert chain.table == vm.SeedTable((), ended.seq)
    d = chain.track(grid(), spec([bowl(100, 200), bowl(*moved(first, grid(), 7, 3))]))
    assert d.count == 0 and d.record_flags & seeds_empty and d.seed_seq == ended.seq

    # seeds on the lower edge of the range and at the zenith
    if large:
        edge_grid = target_grid
        emitters = [bowl(4000, 9000, 0x40), bowl(20000, 0), bowl(30000, 4400, 0x180)]
        other = vm.Grid(0, 200, 180, 1000, 200, 41, 20, 21)
    else:
        edge_grid = lambda: vm.Grid(0, 200, 180, 6000, 200, 16, 20, 21)
        emitters = [bowl(4000, 9000, 0x40), bowl(20000, 6000), bowl(30000, 7400, 0x180)]
        other = vm.Grid(0, 200, 180, 6400, 200, 14, 10, 15)
    d = chain.search(edge_grid(), spec(emitters))
    elevations = {el for _, el in chain.table.seeds}
    assert d.count == 3 and {9000, edge_grid().el_start} <= elevations, d.sources
    edge_seeds = chain.table

    # windows shifted down from the zenith and up from the lower edge
    d = chain.track(edge_grid(), spec(emitters))
    assert d.count == 3 and chain.table.seeds == edge_seeds.seeds, (d.sources, edge_seeds)

    # another profile whose range starts above the lower seed and whose fine
    # lattice differs from the seed dwell's
    d = chain.track(other, spec(emitters))
    assert d.count == 3 and other.el_start in {el for _, el in chain.table.seeds}, d.sources

    # back to the first profile, on seeds that lie off its coarse grid: the
    # emitter at the lower edge is now below the window on its shifted seed
    d = chain.track(edge_grid(), spec(emitters))
    assert d.count == 2 and edge_grid().el_start not in {v[2] for v in d.sources[:2]}, d.sources

    # M_MAX seeds, followed with a fixed count after a drift
    spread = [(3000 + 6000 * i, 800 + 350 * i) for i in range(m_max)]
    d = chain.search(grid(), spec([bowl(az, el, 0x100 + 0x20 * i)
                                   for i, (az, el) in enumerate(spread)]),
                     automatic=False, sources_max=m_max)
    assert d.count == m_max, d.sources
    seeds = chain.table.seeds
    d = chain.track(grid(), spec([bowl(*moved(p, grid(), 2 - i, i - 2), 0x100 + 0x20 * i)
                                  for i, p in enumerate(seeds)]),
                    automatic=False, sources_max=m_max)
    assert d.count == m_max, d.sources

    # a track result with sources replaces the seeds even with the dead flag,
    # and a fixed count of one leaves a single seed
    d = chain.track(grid(), spec([bowl(*moved(p, grid(), 1, 1), 0x100 + 0x20 * i)
                                  for i, p in enumerate(chain.table.seeds)]),
                    automatic=False, sources_max=1, flags=1 << FLAG_DEAD)
    assert d.count == 1 and len(chain.table.seeds) == 1 and chain.table.seq == d.seq

    # one seed, so every later window repeats the points of window 0
    d = chain.track(grid(), spec([bowl(*moved(chain.table.seeds[0], grid(), -2, 1))]))
    assert d.count == 1, d.sources

    # the smallest window
    small_window = vm.Grid(0, 200, 180, 0, 200, 16, 20, 3)
    d = chain.track(small_window, spec([bowl(*chain.table.seeds[0])]))

    # a search with sources writes the seeds whatever its flags
    d = chain.search(grid(), spec([bowl(17000, 1200)]), flags=1 << FLAG_DETG_LOW)
    assert d.count == 1 and chain.table.seq == d.seq

    # reset in a track dwell empties the table with sequence number 0
    probe = Dwell(build, grid(), spec([bowl(17000, 1200)]), rng, table=chain.table)
    chain.track(grid(), spec([bowl(17000, 1200)]), reset_at=probe.duration // 2)
    d = chain.track(grid(), spec([bowl(17000, 1200)]), gap=0)
    assert d.count == 0 and d.record_flags & seeds_empty and d.seed_seq == 0

    # random emitters drifting between searches and track dwells
    g = grid()
    for _ in range(2):
        positions = [(rng.randrange(0, vm.CIRCLE) // g.fine_step * g.fine_step,
                      rng.randrange(g.el_start, g.el_end + 1) // g.fine_step * g.fine_step)
                     for _ in range(rng.randrange(1, m_max + 1))]
        depths = [rng.randrange(0, 0x10000) for _ in positions]
        chain.search(g, spec([bowl(az, el, depth) for (az, el), depth in zip(positions, depths)],
                             mask=rng.choice([0, 0xFF]), seed=rng.randrange(0, 1 << 32)))
        for _ in range(3):
            positions = [moved(p, g, rng.randrange(-4, 5), rng.randrange(-4, 5))
                         for p in positions]
            chain.track(g, spec([bowl(az, el, depth)
                                 for (az, el), depth in zip(positions, depths)],
                                mask=rng.choice([0, 0xFF]), seed=rng.randrange(0, 1 << 32)),
                        automatic=bool(rng.randrange(2)),
                        sources_max=rng.randrange(1, m_max + 1), gap=rng.choice([0, 1, 5]))
    return chain.dwells


RESET_RECENTRE = {3: (21, 11), 6: (45, 21)}


def recentred(d):
    """Triggered re-centre windows of a dwell, in window order."""
    return [r for r in d.stats['recentred'] if r]


def recentre_cases(name, build, rng):
    m_max = build['m_max']
    large = m_max == 6
    along, across = RESET_RECENTRE[m_max]
    rows = 46 if large else 16

    # fine windows of 9 x 9 at 0.1 degree inside coarse cells of 2 degrees
    def grid(el_start=0, el_count=rows, along=along, across=across, **extra):
        return vm.Grid(0, 200, 180, el_start, 200, el_count, 10, 9, recentre_along=along,
                       recentre_across=across, **extra)

    chain = Chain(build, rng)

    # one emitter beyond each edge of its fine window, and one beyond a
    # corner, where the elevation edge decides
    placed = [((10000, 1320), 'low'), ((20000, 1480), 'high'), ((25920, 1400), 'first'),
              ((30080, 2000), 'last'), ((5080, 2080), 'high')]
    for (az, el), edge in placed:
        d = chain.search(grid(), spec([bowl(az, el)]))
        assert [r['edge'] for r in recentred(d)] == [edge], d.stats['recentred']
        assert d.stats['fine'] == 0 and d.count == 1 and d.sources[0][1:] == (az, el), d.sources

    # all five at once, with the pass off and with it on
    emitters = [bowl(az, el, 0x100 + 0x40 * i) for i, ((az, el), _) in enumerate(placed)]
    for length in (0, along):
        d = chain.search(grid(along=length), spec(emitters[:m_max]), automatic=False)
        expect = min(len(emitters), m_max) if length else 0
        assert d.count == expect, (length, d.sources)

    # the pass off, whatever RECENTRE_ACROSS holds, gives the search without it
    for width in (across, 63):
        d = chain.search(grid(along=0, across=width), spec([bowl(10000, 1480),
                                                            bowl(20000, 1320, 0x180)]),
                         automatic=False, sources_max=2)
        assert d.stats['coarse'] == 2 and d.count == 0, (d.stats, d.sources)
        assert d.duration == Dwell(build, grid(along=0, across=0), d.spec, rng).duration

    # windows across the 0/360 seam, centred on it and running over it
    d = chain.search(grid(), spec([bowl(0, 1480), bowl(35880, 2400, 0x180)]))
    firsts = sorted((r['edge'], r['first'][0]) for r in recentred(d))
    assert firsts == [('high', vm.CIRCLE - (across - 1) // 2 * 10), ('last', 35830)], firsts
    assert d.count == 2 and {v[1] for v in d.sources[:2]} == {0, 35880}, d.sources

    # windows shifted at the range edges: below the lowest row, beside a
    # window on the lowest row, and above the highest row
    top = grid(el_count=16 if large else 11, el_start=1000 if large else 0)
    emitters = [bowl(10000, 120), bowl(20080, 0, 0x180)]
    d = chain.search(grid(), spec(emitters))
    shifted = recentred(d)
    assert all(r['bottom'] and r['first'][1] == 0 for r in shifted), shifted
    assert sorted(r['edge'] for r in shifted) == ['last', 'low'] and d.count == 2, d.sources
    d = chain.search(top, spec([bowl(12000, top.el_end - 120)]))
    shifted = recentred(d)
    assert len(shifted) == 1 and shifted[0]['top'] and shifted[0]['edge'] == 'high', shifted
    assert d.count == 1 and d.sources[0][2] == top.el_end - 120, d.sources

    # edge minimum equal in code to the interior minimum: no trigger; one
    # code lower, it triggers and the re-centre window finds it
    for lower, triggered in ((0, False), (1, True)):
        d = chain.search(grid(), spec([bowl(16000, 2000, 0x200, 8, 8),
                                       bowl(16000, 2040, 0x200 - lower, 8, 8)]))
        assert bool(recentred(d)) == triggered, d.stats['triggers']
        assert d.count == 1 + lower and d.sources[0][1:] == (16000, 2040 if lower else 2000)

    # zenith plateau: every point of the zenith row has one code
    zenith = vm.Grid(0, 200, 180, 6000, 200, 16, 10, 9, recentre_along=along,
                     recentre_across=across)
    d = chain.search(zenith, spec([bowl(4000, 9000)]))
    assert not recentred(d) and d.count == 1 and d.sources[0][2] == 9000, d.sources

    # an emitter just below the zenith, whose re-centre window is shifted
    # down to end on the zenith row, where the bowl is nearly flat in azimuth
    d = chain.search(zenith, spec([bowl(4000, 8880)]))
    shifted = [r for r in recentred(d) if r['top'] and r['edge'] == 'high']
    assert len(shifted) == 1 and shifted[0]['valleys'][0][2] == 8880, d.stats['recentred']
    assert shifted[0]['valleys'][0] in d.sources, d.sources

    # zenith row with ripple, where the lowest point of the window lies on
    # its first or last column at the zenith: still no trigger
    seed = 1
    while True:
        probe = Dwell(build, zenith, spec([bowl(4000, 9000)], mask=0xFFFF, seed=seed), rng)
        if probe.stats['zenith_edges']:
            break
        seed += 1
    d = chain.search(zenith, probe.spec)
    assert d.stats['zenith_edges'] and not recentred(d), d.stats

    # all-zero spectrum: the plateau valley is a real entry that never triggers
    d = chain.search(grid(), spec(base=0), automatic=False, sources_max=1)
    assert d.stats['coarse'] == 1 and not recentred(d) and d.count == 0, d.stats

    # track dwells: two seeds, and an emitter beyond the second window's
    # lowest row. The first window finds it, the re-centre window of the
    # second finds it again at the same point, and it is reported once.
    emitter = (14000, 2500)
    d = chain.search(vm.Grid(0, 200, 180, 0, 200, rows, 10, 41),
                     spec([bowl(*emitter, 0x100, 8, 8), bowl(14000, 2560, 0x100 + 10000, 8, 8)]),
                     merge_sep=4)
    assert chain.table.seeds == (emitter, (14000, 2560)), chain.table
    d = chain.track(grid(), spec([bowl(*emitter, 0x100, 8, 8)]))
    assert [r['edge'] for r in recentred(d)] == ['low'] and d.stats['duplicates'] == 1
    assert d.count == 1 and d.sources[0][1:] == emitter, d.sources

    # a track dwell whose seed lies off the emitter by more than its window
    d = chain.track(grid(), spec([bowl(14000, 2420, 0x100, 8, 8)]))
    assert [r['edge'] for r in recentred(d)] == ['low'] and d.count == 1, d.stats
    assert d.sources[0][1:] == (14000, 2420), d.sources

    # track dwells of one fine size take the time of their own re-centre size
    d = chain.track(grid(along=5, across=3), spec([bowl(14000, 2420, 0x100, 8, 8)]))
    assert d.duration < chain.dwells[-2].duration, d.duration
    d = chain.track(grid(along=0), spec([bowl(14000, 2420, 0x100, 8, 8)]))
    assert d.count == 1 and not recentred(d), d.sources

    if large:

        # a rippled bowl in a search, where a re-centre window finds a valley
        # that a fine window of another entry found too
        seed = 7
        while True:
            probe = Dwell(build, grid(), spec([bowl(10040, 1500, 0x1000, 1, 1)], mask=0x3FFFF,
                                              seed=seed), rng, automatic=False)
            if probe.stats['repeats']:
                break
            seed += 1
        d = chain.search(grid(), probe.spec, automatic=False)
        assert d.stats['repeats'] and d.stats['duplicates'], d.stats

        # the target configuration at the reset sizes, with the latency of the
        # specification less the two clocks of each of the three drains
        d = chain.search(target_grid(recentre_along=45, recentre_across=21),
                         random_spectrum(rng, target_grid(), 4, 0x3FF))
        assert d.duration == 24540 - 6, d.duration
    return chain.dwells


def recentre_random_cases(name, build, rng):
    m_max = build['m_max']
    chain = Chain(build, rng)

    def sizes(grid):
        """Random odd re-centre sizes that fit the elevation range."""
        limit = min(63, (grid.el_end - grid.el_start) // grid.fine_step + 1)
        limit -= 1 - limit % 2
        return [rng.randrange(3, limit + 1, 2) for _ in range(2)]

    triggered = 0
    for trial in range(10):
        if trial % 2:
            grid = vm.Grid(rng.randrange(0, 36000), 100, 360, 200, 100, 12, 20,
                           rng.choice([3, 5, 7]))
        else:
            grid = vm.Grid(rng.randrange(0, 20000), 200, rng.randrange(20, 60), 1000, 150, 20,
                           10, rng.choice([5, 7, 9, 15]),
                           *rng.choice([(0, 0), (50, 3)]))
        grid.recentre_along, grid.recentre_across = sizes(grid)
        track = trial % 3 == 2 and chain.table.seeds
        make = chain.track if track else chain.search
        d = make(grid, random_spectrum(rng, grid, rng.randrange(0, m_max + 2),
                                       rng.choice([0, 0, 0xFF, 0xFFFF])),
                 automatic=bool(rng.randrange(2)), sources_max=rng.randrange(0, m_max + 1),
                 depth_thresh=rng.choice([0x8000, 0x20000, 0x01000000]),
                 gap=rng.choice([0, 1, 5]))
        triggered += len(recentred(d))
    assert triggered >= 5, triggered
    return chain.dwells


CASES = {'corners': corner_cases, 'random': random_cases, 'reset': reset_cases,
         'merge': merge_cases, 'track': track_cases, 'recentre': recentre_cases,
         'recentre_random': recentre_random_cases}


def main():
    work = sys.argv[1] if len(sys.argv) > 1 else '.'
    os.makedirs(work, exist_ok=True)
    for build_name, build in BUILDS.items():
        for case_name, make in CASES.items():
            rng = random.Random('%s-%s' % (build_name, case_name))
            dwells = make(case_name, build, rng)
            lines = ['%d %d %d %d %d %d' % (build['pipe_latency'], build['spec_ii'],
                                            build['m_max'], build['n'], build['pol_latency'],
                                            len(dwells))]
            table = vm.SeedTable()
            for d in dwells:
                table = d.next_table(table)
                lines += d.lines(table)
            path = os.path.join(work, '%s_%s.txt' % (build_name, case_name))
            with open(path, 'w') as handle:
                handle.write('\n'.join(lines) + '\n')
            print('%s: %d dwells, durations %s, counts %s' % (
                path, len(dwells), [d.duration for d in dwells], [d.count for d in dwells]))


if __name__ == '__main__':
    main()
