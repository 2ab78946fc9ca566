import dataclasses
import math
import os
import sys
from dataclasses import dataclass

import numpy as np
import scipy.ndimage

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_model as fm  # noqa: E402

@dataclass
class Context:
    build: str
    grid: fm.Grid
    desc: fm.Descriptor
    thresh: fm.Thresh
    variants: list  # (ranked, sub, jsub, turn) for every open count, turn None where not held
    sweeps_ok: bool
    polar_held: bool = True  # False below the fewest sweeps of the Jacobi schedule


# SUBSPACE VARIANTS
def subspace_variants(build, desc, thresh, a, jac, no_source):
    """The subspaces of every count that the eigenvalue bound leaves open, each with the sine
    of the angle by which the block's subspace may be turned off the references, or None
    where the gap at r is within twice the bound. A count that changes the spectrum form is
    kept as a variant of its own, and so is an automatic count that may leave r = 0. A swap of
    the columns at r needs a gap within twice the bound, where nothing is held, so the swapped
    orders of fm.subspace_variants add nothing and are dropped."""
    if no_source:
        return [(a.ranked, a.sub, jac.sub, 0.0)]
    try:
        if a.ranked.dim > 0:
            return with_turns(fm.subspace_variants(build, desc, thresh, a, jac), jac)
    except fm.Uncallable:
        pass
    ranked = a.ranked
    tolerance = fm.eig_tolerance(ranked.eig_sorted)
    q_all = fm.count_above(ranked.eig_sorted, build.noise_count, thresh.auto_thresh,
                           thresh.noise_floor, tolerance)
    count_all = q_all
    if thresh.count_rule:
        count_all = fm.count_above(ranked.eig_sorted, build.n - build.m_max,
                                   thresh.auto_thresh, thresh.noise_floor, tolerance)
    sizes = {fm.subspace_size(build, desc, q, c) for q in range(q_all[1], q_all[2] + 1)
             for c in range(count_all[1], count_all[2] + 1)}
    variants = []
    for sources_max, dim in sorted(sizes):
        pair = []
        for stage in (a, jac):
            variant = dataclasses.replace(stage.ranked, sources_max=sources_max, dim=dim,
                                          noise_form=dim > build.k)
            pair.append((variant, fm.fold(build, stage.eig, variant,
                                          stage.sub.alpha_units.tolist())))
        variants.append((pair[0][0], pair[0][1], pair[1][1]))
    return with_turns(variants, jac)


def with_turns(variants, jac):
    """One variant per count, with the larger turn of the two references."""
    found = {}
    for ranked, sub, jsub in variants:
        key = (ranked.sources_max, ranked.dim)
        if key in found:
            continue
        found[key] = (ranked, sub, jsub, fm.reference_turn(ranked, jac))
    return list(found.values())


def result_context(build, dwell, cfg, a, jac):
    build = fm.BUILDS[build] if isinstance(build, str) else build
    desc = dwell.desc
    sweeps_ok = desc.sweeps >= fm.CONVERGED_SWEEPS

    # Below six sweeps the whole result follows the Jacobi solver at the dwell's sweep count.
    stage = a if sweeps_ok else jac
    no_source = bool(dwell.flags & (1 << fm.FLAG_DEAD)) or stage.norm.zero or \
        bool(stage.sub.flags & (1 << fm.FLAG_DETG_LOW))
    variants = subspace_variants(build, desc, cfg.thresh, stage, jac, no_source)
    return Context(build.name, cfg.grids[desc.profile], desc, cfg.thresh, variants, sweeps_ok,
                   desc.sweeps >= fm.SCHEDULE_SWEEPS[build.name])


# CODE RANGES
class Ranges:
    """Code range of every lattice point, evaluated once per point."""

    def __init__(self, build, subs, rho, turn=0.0):
        self.build = build
        self.subs = subs
        self.rho = rho
        self.turn = turn
        self.known = {}

    def __call__(self, az, el):
        az = np.asarray(az, dtype=np.int64)
        el = np.asarray(el, dtype=np.int64)
        keys = (az * 65536 + el).ravel().tolist()
        missing = [key for key in dict.fromkeys(keys) if key not in self.known]
        if missing:
            points = np.array(missing, dtype=np.int64)
            low, high = fm.code_ranges(self.build, self.subs, self.rho, points // 65536,
                                       points % 65536, turn=self.turn)
            self.known.update(zip(missing, zip(low.tolist(), high.tolist())))
        pairs = np.array([self.known[key] for key in keys], dtype=np.int64).reshape(
            az.shape + (2,))
        return pairs[..., 0], pairs[..., 1]


# WINDOWS
class Window:
    """A window's lattice, and the code ranges and possible valleys of its points once asked
    for."""

    def __init__(self, grid, columns, rows):
        self.columns = np.asarray(columns, dtype=np.int64)
        self.rows = np.asarray(rows, dtype=np.int64)
        self.low = self.high = self.possible = None
        we = np.broadcast_to(self.rows, (len(self.columns), len(self.rows)))
        self.low_edge = self.rows[0] == grid.el_min
        self.high_edge = self.rows[-1] == grid.el_max
        self.placeable = ~fm.inner_edges(grid, we)  # off the inner edges and the zenith rule
        self.interior = self.placeable.copy()  # also below a zenith row
        self.zenith = self.rows[-1] == fm.ZENITH
        if self.zenith:
            self.placeable[:, -1] = False
            self.placeable[len(self.columns) // 2, -1] = True
            self.interior[:, -1] = False

    def evaluate(self, ranges):
        if self.low is not None:
            return
        self.low, self.high = ranges(*lattice(self.columns, self.rows))
        self.possible, _ = fm.possible_valleys(self.low, self.high, False, True,
                                               self.low_edge, self.high_edge)
        if self.zenith:
            fm.zenith_row(self.possible, self.low, None, self.high)

    def locate(self, az, el, step):
        """(i, j) of a point on the window's lattice, or None."""
        i, rest = divmod((az - int(self.columns[0])) % fm.FULL_CIRCLE, step)
        j, rest_el = divmod(el - int(self.rows[0]), step)
        if rest or rest_el or i >= len(self.columns) or not 0 <= j < len(self.rows):
            return None
        return i, j

    def holds(self, points, step):
        """Whether every point lies inside the window, off its inner edges."""
        for az, el in points:
            at = self.locate(az, el, step)
            if at is None or not self.interior[at]:
                return False
        return True


def lattice(columns, rows):
    return np.meshgrid(np.asarray(columns, dtype=np.int64), np.asarray(rows, dtype=np.int64),
                       indexing='ij')


def fine_lattice(grid, centre, size, step):
    half = size // 2
    columns = (centre[0] + (np.arange(size) - half) * step) % fm.FULL_CIRCLE
    rows = fm.window_el_start(grid, centre[1], size, step) + np.arange(size) * step
    return columns, rows


def certain_regions(low, high, possible, interior, wrap=False):
    """Connected sets of points that hold a valley whatever the codes, each as a mask with
    the lowest and highest code of that valley. Around a possible valley of high end h, the
    points with a low end at or below h that it reaches form such a set when none of them
    is off the interior: the lowest of them is then below every point around the set."""
    structure = np.ones((3, 3), dtype=bool)
    covered = np.zeros(low.shape, dtype=bool)
    regions = []
    labels_of = {}
    for i, j in sorted(zip(*np.nonzero(possible)), key=lambda p: high[p]):
        if covered[i, j]:
            continue
        level = int(high[i, j])
        if level not in labels_of:
            labels, _ = scipy.ndimage.label(low <= level, structure)
            if wrap:
                join_seam(labels)
            labels_of[level] = labels
        labels = labels_of[level]
        region = labels == labels[i, j]
        if (region & ~interior).any() or (region & covered).any():
            continue
        covered |= region
        regions.append((region, int(low[region].min()), int(high[region].min())))
    return regions


def join_seam(labels):
    """Give the labels that touch across the azimuth seam one label."""
    rows = labels.shape[1]
    for j in range(rows):
        for d in (-1, 0, 1):
            if 0 <= j + d < rows:
                first, last = labels[0, j], labels[-1, j + d]
                if first and last and first != last:
                    labels[labels == last] = first


def coarse_entries(build, grid, ranges):
    """Coarse valleys that the ranges allow into the top M_MAX list, and the sets of them
    of which one is certainly a list entry."""
    columns = (grid.az_start + np.arange(grid.az_count) * grid.az_step) % fm.FULL_CIRCLE
    rows = grid.el_start + np.arange(grid.el_count) * grid.el_step
    low, high = ranges(*lattice(columns, rows))
    possible, sure = fm.possible_valleys(low, high, grid.full_circle, False, True, True)
    sure_highs = np.sort(high[sure])
    entries = [(int(columns[i]), int(rows[j])) for i, j in zip(*np.nonzero(possible))
               if np.searchsorted(sure_highs, low[i, j], 'left') < build.m_max]
    groups = []
    interior = np.ones(low.shape, dtype=bool)
    for region, _, region_high in certain_regions(low, high, possible, interior,
                                                  grid.full_circle):
        # The region's lowest valley is below every other point of the region.
        if valley_bound(possible & ~region & (low <= region_high)) < build.m_max:
            groups.append([(int(columns[i]), int(rows[j]))
                           for i, j in zip(*np.nonzero(region & possible))])
    return entries, groups


def valley_bound(mask):
    """Most valleys that the points of a mask can hold. Two valleys never touch, so a block
    of 2 x 2 points holds one at most."""
    i, j = np.nonzero(mask)
    return min(len(set(zip(((i + shift_i) // 2).tolist(), ((j + shift_j) // 2).tolist())))
               for shift_i in (0, 1) for shift_j in (0, 1))


def middle_centres(grid, entry, ranges):
    """Lowest points that the middle window of a coarse entry may have."""
    columns, rows = fine_lattice(grid, entry, grid.mid_size, grid.mid_step)
    wa, we = lattice(columns, rows)
    low, high = ranges(wa, we)
    chosen = low <= high.min()
    return [(int(a), int(e)) for a, e in zip(wa[chosen], we[chosen])]


@dataclass
class Plan:
    windows: list  # every fine and re-centre window that the plan can place
    groups: list  # lists of windows of which one certainly runs for a real entry


def plan_windows(build, grid, ranges, seeds):
    """Every window that the plan can place, and the groups of windows that certainly run.
    Only the fine windows are evaluated in full, because their ranges place the re-centre
    windows."""
    step = grid.fine_step
    windows = {}
    along, across = fm.recentre_sizes(build, grid)

    def place(columns, rows):
        key = (int(columns[0]), int(rows[0]), len(columns), len(rows))
        if key not in windows:
            windows[key] = Window(grid, columns, rows)
        return windows[key]

    # FINE WINDOWS
    if seeds is not None:
        groups = [[tuple(seed)] for seed in seeds[:build.m_max]]
        centres = [group[0] for group in groups]
    else:
        entries, certain = coarse_entries(build, grid, ranges)
        centres_of = {entry: middle_centres(grid, entry, ranges) if grid.mid_size > 0
                      else [entry] for entry in entries}
        groups = [[centre for entry in group for centre in centres_of.get(entry, [])]
                  for group in certain]
        centres = list(dict.fromkeys(c for entry in entries for c in centres_of[entry]))
    fine_of = {centre: place(*fine_lattice(grid, centre, grid.fine_size, step))
               for centre in centres}
    if fine_of:
        points = [lattice(w.columns, w.rows) for w in fine_of.values()]
        ranges(np.concatenate([a.ravel() for a, _ in points]),
               np.concatenate([e.ravel() for _, e in points]))

    # RE-CENTRE WINDOWS
    sure_recentre = {}
    for centre, window in fine_of.items():
        window.evaluate(ranges)
        if not along:
            continue
        choices, trigger_sure = fm.recentre_choices(grid, *lattice(window.columns, window.rows),
                                                    window.low, window.high)
        again = [place(*fm.recentre_lattice(grid, choice, along, across))
                 for choice in choices]
        if trigger_sure and len(again) == 1:
            sure_recentre[centre] = again[0]

    certain_groups = []
    for group in groups:
        if group:
            certain_groups.append([fine_of[centre] for centre in dict.fromkeys(group)])
        if len(group) == 1 and group[0] in sure_recentre:
            certain_groups.append([sure_recentre[group[0]]])
    return Plan(list(windows.values()), certain_groups)


# CONDITIONS
def neighbours(window, i, j):
    top = len(window.rows) - 1
    if j == top and window.rows[-1] == fm.ZENITH:
        return [(i + d, top - 1) for d in (-1, 0, 1)]
    found = []
    for d_i in (-1, 0, 1):
        for d_j in (-1, 0, 1):
            if (d_i or d_j) and 0 <= i + d_i < len(window.columns) and 0 <= j + d_j <= top:
                found.append((i + d_i, j + d_j))
    return found


def valley_in(window, i, j, code, sweeps_ok, ranges):
    """Whether a reported code at (i, j) can be a valley of the window, and the code range of
    the point. Ties go by key."""
    if not window.placeable[i, j]:
        return False, None
    near = neighbours(window, i, j)
    points = [(i, j)] + near
    low, high = ranges(window.columns[[p[0] for p in points]], window.rows[[p[1] for p in points]])
    point = int(low[0]), int(high[0])
    if sweeps_ok and not point[0] <= code <= point[1]:
        return False, point
    if not sweeps_ok:
        code = point[0]
    rows = len(window.rows)
    key = i * rows + j
    return all(code < high[n] or (code == high[n] and key < neighbour[0] * rows + neighbour[1])
               for n, neighbour in enumerate(near, 1)), point


def placed(windows, step, az, el, code, sweeps_ok, ranges):
    """Code range of the point of a reported source in a window where it can be a valley,
    or None, and the range of a point that could be one with another code."""
    other = None
    for window in windows:
        at = window.locate(az, el, step)
        if at is None:
            continue
        fits, point = valley_in(window, *at, code, sweeps_ok, ranges)
        if fits:
            return point, None
        if other is None and point is not None and not point[0] <= code <= point[1] and \
                valley_in(window, *at, point[0], True, ranges)[0]:
            other = point
    return None, other


def lower_count(regions, low):
    """Number of regions that certainly hold distinct valleys with codes below low."""
    taken = set()
    count = 0
    for points, _, high in regions:
        if high < low and not taken & set(points):
            taken |= set(points)
            count += 1
    return count


def group_regions(group, step, ranges):
    """Sets of points that certainly hold a valley of whichever window of the group runs,
    as (points, low, high)."""
    first = group[0]
    first.evaluate(ranges)
    found = []
    for region, low, high in certain_regions(first.low, first.high, first.possible,
                                             first.interior):
        index = np.nonzero(region)
        points = list(zip(first.columns[index[0]].tolist(), first.rows[index[1]].tolist()))
        if all(window.holds(points, step) for window in group[1:]):
            found.append((points, low, high))
    return found


def near_any(source, points, separation):
    """Whether a source lies within the separation of any of the points."""
    return any(fm.within_separation(source, fm.Valley(az, el, 0), separation)
               for az, el in points)


def source_problems(build, ctx, ranked, ranges, record, seeds):
    """Problems of the counts and sources of a record against one subspace variant. Without
    ranges the subspace is not held, and only the rules that need no reference apply."""
    grid = ctx.grid
    thresh = ctx.thresh
    step = grid.fine_step
    separation = thresh.merge_sep * step
    automatic = ctx.desc.sources == 0
    count = record['sources']
    sources = [fm.Valley(record['az'][m], record['el'][m], record['depth'][m])
               for m in range(count)]
    problems = []

    # COUNT
    if count > ranked.sources_max:
        problems.append('M %d above the limit %d' % (count, ranked.sources_max))
    if seeds is not None and not seeds and count:
        problems.append('M %d with an empty seed table' % count)
    if automatic:
        problems += ['source %d code 0x%08x not below DEPTH_THRESH' % (m, s.value)
                     for m, s in enumerate(sources) if s.value >= thresh.depth_thresh]

    # ORDER AND SEPARATION
    for m in range(1, count):
        first, second = sources[m - 1], sources[m]
        if not (first.value, first.az, first.el) < (second.value, second.az, second.el):
            problems.append('sources %d and %d out of (code, az, el) order' % (m - 1, m))
    for m in range(count):
        for n in range(m):
            if (sources[m].az, sources[m].el) == (sources[n].az, sources[n].el) or \
                    fm.within_separation(sources[m], sources[n], separation):
                problems.append('sources %d and %d within the separation' % (n, m))

    if ranges is None:
        return problems

    # PLACEMENT
    plan = plan_windows(build, grid, ranges, seeds)
    lows = []
    for m, source in enumerate(sources):
        at, other = placed(plan.windows, step, source.az, source.el, source.value,
                           ctx.sweeps_ok, ranges)
        if other is not None:
            problems.append('source %d (%d, %d) code 0x%08x, the point allows 0x%08x to 0x%08x'
                            % (m, source.az, source.el, source.value, *other))
        elif at is None:
            problems.append('source %d (%d, %d) code 0x%08x is no valley that a window of the '
                            'plan can give' % (m, source.az, source.el, source.value))
        lows.append(at[0] if at else source.value)

    # CERTAIN VALLEYS
    # Below six sweeps no code is bounded, so a reported source is taken at its point's low end.
    order = [s.value for s in sources] if ctx.sweeps_ok else lows
    reported = {(s.az, s.el) for s in sources}
    regions = [region for group in plan.groups
               for region in group_regions(group, step, ranges)]
    for points, low, high in regions:
        if reported & set(points):
            continue
        if any(code <= high and near_any(s, points, separation)
               for s, code in zip(sources, order)):
            continue
        if automatic and high >= thresh.depth_thresh:
            continue
        if count == ranked.sources_max and max(order, default=0) <= high:
            continue
        if lower_count(regions, low) >= fm.POOL_DEPTH * build.m_max:
            continue
        az, el = min(points, key=lambda p: ranges(p[0], p[1])[1])
        problems.append('certain valley near (%d, %d), codes 0x%08x to 0x%08x, not '
                        'reported' % (az, el, low, high))
    return problems


def polar_problems(build, ctx, ranked, sub, jsub, record, turn):
    """Polarization fields of the reported sources at their own points, zero beyond M. The
    block's columns come from its own Jacobi schedule, so at each point the reference of the
    converged subspace and that of the model's Jacobi solver are united. With turn None the
    subspace is not held, and only the rules that need no reference apply."""
    count = min(record['sources'], build.m_max)
    words = record.get('polar', [])
    problems = ['source %d polarization 0x%016x beyond M' % (m, word)
                for m, word in enumerate(words) if m >= count and word]
    problems += ['source %d (%d, %d, 0x%x) beyond M' % (m, az, el, code)
                 for m, (az, el, code) in enumerate(zip(record['az'], record['el'],
                                                        record['depth']))
                 if m >= count and (az or el or code)]
    if not count:
        return problems
    points = list(zip(record['az'][:count], record['el'][:count]))
    refs = fm.polar_refs(build, sub, ranked.dim, ctx.desc.rho, ctx.thresh, points, turn or 0.0)
    if jsub is not sub:
        jacobi = fm.polar_refs(build, jsub, ranked.dim, ctx.desc.rho, ctx.thresh, points,
                               turn or 0.0)
        refs = [fm.unite(first, second) for first, second in zip(refs, jacobi)]
    for m, ref in enumerate(refs):
        if not ctx.polar_held or turn is None:
            ref.open = fm.MARKS_ALL & ~(1 << fm.MARK_ELEVATION)
            ref.tilt_low, ref.tilt_high = 0, fm.TILT_UNITS - 1
            ref.mu1_low = ref.mu2_low = 0
            ref.mu1_high = ref.mu2_high = fm.MUCODE_MAX
        table = {(ranked.dim, ref.az, ref.el): ref}
        problems += ['source %d: %s' % (m, text) for text in fm.polar_problems(
            table, ranked.dim, ref.az, ref.el, words[m] if m < len(words) else 0)]
    return problems


def check_result(ctx, record, seeds):
    """Problems of a result record's counts, r, sources and polarization fields. The record
    passes when some subspace variant of its r leaves none."""
    build = fm.BUILDS[ctx.build]
    if bool(ctx.desc.track) != (seeds is not None):
        return ['seeds %s for a %s dwell' % ('missing' if seeds is None else 'given',
                                             'track' if ctx.desc.track else 'search')]
    if record['sources'] > build.m_max:
        return ['M %d above M_MAX' % record['sources']]
    seeds = None if seeds is None else [tuple(seed) for seed in seeds]
    best = None
    for ranked, sub, jsub, turn in ctx.variants:
        if ranked.dim != record['dim']:
            continue
        problems = polar_problems(build, ctx, ranked, sub, jsub, record, turn)
        if ranked.sources_max == 0 or (seeds is not None and not seeds):
            if record['sources']:
                problems.append('M %d, expected 0' % record['sources'])
        else:
            subs = [sub, jsub] if ctx.sweeps_ok else [jsub]
            ranges = None if turn is None else Ranges(build, subs, ctx.desc.rho, turn)
            problems = source_problems(build, ctx, ranked, ranges, record, seeds) + problems
        if not problems:
            return []
        if best is None or len(problems) < len(best):
            best = problems
    if best is None:
        return ['r %d, expected %s' % (record['dim'], ' or '.join(
            str(d) for d in sorted({v[0].dim for v in ctx.variants})))]
    return best
