#!/usr/bin/env python3
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
import gen_random as gr  # noqa: E402
from fg_top import fm  # noqa: E402

FINE_PASS = 2
POLAR_PASS = 3


def model_run(work):
    """Build, sets, records and details of the run as the generator made them, kept in the
    work folder because the large build takes minutes."""
    cache = os.path.join(work, 'probe_model_%s.pkl' % os.environ.get('FG_RANDOM_SEED', ''))
    script = os.path.join(work, 'script.txt')
    if os.path.exists(cache) and os.path.getmtime(cache) > os.path.getmtime(script):
        with open(cache, 'rb') as handle:
            return pickle.load(handle)
    plan = gr.plan_traffic(ft.test_name(work), ft.build_of(work))
    descriptors, pushes = gr.descriptors_in_order(plan)
    sets = gr.set_list(plan, descriptors, pushes)
    for _ in range(gr.SEED_RETRIES):
        records, details = gr.model_run(plan, descriptors, sets)[:2]
        unsure = gr.open_seed_fields(records)
        if not unsure:
            break
        for seq in unsure:
            descriptors[seq].track = 0
    result = (plan.build, sets, records, details)
    with open(cache, 'wb') as handle:
        pickle.dump(result, handle)
    return result


class Probe:
    """Dwells of the probe file: points[seq] holds (pass, window, recentre, az, el, code),
    results[seq] (flags, [(az, el, code)] of the reported sources), in completion order."""

    def __init__(self, work):
        self.track, self.points, self.results = {}, {}, {}
        with open(os.path.join(work, 'probe_points.txt')) as handle:
            for line in handle:
                words = line.split()
                if words[0] == 'S':
                    self.track[int(words[1])] = int(words[2])
                    self.points[int(words[1])] = []
                elif words[0] == 'P':
                    seq, kind, window, recentre = (int(w) for w in words[1:5])
                    self.points[seq].append((kind, window, recentre, int(words[9]),
                                             int(words[10]), int(words[11], 16)))
                elif words[0] == 'R':
                    seq, flags, count = (int(w) for w in words[1:4])
                    slots = words[4:]
                    self.results[seq] = (flags, [
                        (int(slots[3 * i]), int(slots[3 * i + 1]), int(slots[3 * i + 2], 16))
                        for i in range(count)])
                else:
                    raise SystemExit('unparsed probe line: %s' % line.strip())

    def seeds(self):
        """Seed table at the start of every track dwell, by the table rules applied to the
        block's own results."""
        table, seeds = [], {}
        for seq, (flags, sources) in self.results.items():
            if self.track[seq]:
                seeds[seq] = list(table)
            if sources:
                table = [(az, el) for az, el, _ in sources]
            elif not self.track[seq] and not flags & fm.SEED_KEEP_FLAGS:
                table = []
        return seeds


def block_codes(points):
    """One code per point of the coarse, middle, fine and re-centre passes, and the points
    issued twice with different codes."""
    codes, clashes = {}, []
    for kind, _, _, az, el, code in points:
        if kind != POLAR_PASS and codes.setdefault((az, el), code) != code:
            clashes.append((az, el, codes[(az, el)], code))
    return codes, clashes


def lookup(codes, missing):
    def value_fn(az, el):
        values = np.empty(len(az))
        for index, point in enumerate(zip(az.astype(int), el.astype(int))):
            if point not in codes:
                missing.add(point)
            values[index] = codes.get(point, np.nan)
        return values
    return value_fn


def possible_groups(build, cfg, dwell, a, jac, seeds):
    """Groups of touching points that the code ranges allow to be fine valleys, as the
    acceptance rules form them for the model's own coarse list."""
    grid = cfg.grids[dwell.desc.profile]

    def value_fn(az, el):
        return fm.pcode(fm.spectrum(build, a.sub, dwell.desc.rho, az, el, 'ref'))

    def range_fn(az, el):
        return fm.code_ranges(build, [a.sub, jac.sub], dwell.desc.rho, az, el)
    base = fm.run_search(build, grid, value_fn, cfg.thresh.merge_sep, range_fn=range_fn,
                         seeds=seeds)
    return [{(v.az, v.el) for v in members}
            for members in fm.cluster_groups(base.fine_possible, grid.fine_step)]


def show_window(codes, low, high, mark):
    """Codes of a window near the marked points: * marks a reported source, ! a code
    outside its range."""
    order = list(dict.fromkeys(az for az, _ in codes))
    near = [i for i, az in enumerate(order) if any(az == m[0] for m in mark)]
    columns = order[max(0, min(near) - 4):max(near) + 5] if near else order
    rows = sorted({el for _, el in codes})
    for el in reversed(rows):
        cells = []
        for az in columns:
            code = codes[(az, el)]
            flag = '*' if (az, el) in mark else (
                '!' if not low[(az, el)] <= code <= high[(az, el)] else ' ')
            cells.append('%08x%s' % (code, flag))
        print('   %5d %s' % (el, ' '.join(cells)))
    print('         %s' % ' '.join('%8d ' % az for az in columns))


def check(build, sets, record, detail, probe, seeds, verbose):
    """Whether the block's record is the rules' outcome on its own codes, and how many codes
    leave their ranges."""
    seq = record.seq
    dwell, a, _ = detail
    cfg = fm.config_of(sets, dwell)
    grid = cfg.grids[dwell.desc.profile]
    jac = fm.stage_a(build, dwell, cfg, solver='jacobi')
    flags, sources = probe.results[seq]
    codes, clashes = block_codes(probe.points[seq])

    # codes against the model's ranges
    keys = sorted(codes)
    low, high = fm.code_ranges(build, [a.sub, jac.sub], dwell.desc.rho,
                               np.array([k[0] for k in keys], dtype=np.float64),
                               np.array([k[1] for k in keys], dtype=np.float64))
    low = dict(zip(keys, (int(v) for v in low)))
    high = dict(zip(keys, (int(v) for v in high)))
    outside = [k for k in keys if not low[k] <= codes[k] <= high[k]]

    # the model's rules on the block's codes
    missing = set()
    rules = fm.run_search(build, grid, lookup(codes, missing), cfg.thresh.merge_sep,
                          seeds=seeds.get(seq) if probe.track[seq] else None)
    # below six sweeps the record follows the model's Jacobi solver
    ranked = jac.ranked if dwell.desc.sweeps < fm.CONVERGED_SWEEPS else a.ranked
    count = fm.report_count(dwell.desc, ranked, rules.fine, cfg.thresh.depth_thresh)
    expected = [(v.az, v.el, int(v.value)) for v in rules.fine[:count]]
    agree = expected == sources and not missing and not clashes
    print('seq %3d: %s, %d sources, %d points, %d outside their ranges%s' % (
        seq, 'track' if probe.track[seq] else 'search', len(sources), len(keys), len(outside),
        '' if agree else ', differs from the rules on its codes'))
    if not verbose and agree and not outside:
        return agree, len(outside)

    along, across = fm.recentre_sizes(build, grid)
    print('  %s' % grid)
    print('  sweeps %d, sources field %d, q %d, sources_max %d, MERGE_SEP %d, DEPTH_THRESH '
          '%08x, re-centre %d x %d' % (dwell.desc.sweeps, dwell.desc.sources, ranked.dim,
                                       ranked.sources_max, cfg.thresh.merge_sep,
                                       cfg.thresh.depth_thresh, along, across))
    print('  model record: %s' % [(az, el, '%08x' % d) for az, el, d in zip(
        record.az, record.el, record.depth)])
    print('  model outcomes: %s' % (None if record.outcomes is None else
                                    [list(zip(o.az, o.el)) for o in record.outcomes]))
    print('  block record: %s' % [(az, el, '%08x' % code) for az, el, code in sources])
    print('  rules on block codes: %s' % [(az, el, '%08x' % c) for az, el, c in expected])
    print('  rules: window centres %s' % [(v.az, v.el) for v in rules.centres])
    print('  rules: every valley %s' % [(v.az, v.el, '%08x' % int(v.value))
                                        for v in rules.candidates])
    for az, el, c1, c2 in clashes[:4]:
        print('  point (%d, %d) issued with codes %08x and %08x' % (az, el, c1, c2))
    if missing:
        print('  the rules need %d points the block did not issue, first %s' % (
            len(missing), sorted(missing)[:4]))
    for k in outside[:8]:
        print('  (%d, %d) code %08x outside [%08x, %08x]' % (k + (codes[k], low[k], high[k])))
    groups = possible_groups(build, cfg, dwell, a, jac, seeds.get(seq) if probe.track[seq]
                             else None)
    for az, el, _ in sources:
        for index, members in enumerate(groups):
            if (az, el) in members:
                print('  source (%d, %d) lies in possible-valley group %d, %d points, azimuth '
                      '%d..%d, elevation %d..%d' % (
                          az, el, index, len(members), min(m[0] for m in members),
                          max(m[0] for m in members), min(m[1] for m in members),
                          max(m[1] for m in members)))

    # windows as issued
    reported = {(az, el) for az, el, _ in sources}
    windows = {}
    for kind, window, recentre, az, el, code in probe.points[seq]:
        if kind == FINE_PASS:
            windows.setdefault((recentre, window), {})[(az, el)] = code
    for (recentre, window), wcodes in windows.items():
        inside = reported & set(wcodes)
        print('  %s window %d: first point %s, %d points%s' % (
            're-centre' if recentre else 'fine', window, next(iter(wcodes)), len(wcodes),
            ', holds %s' % sorted(inside) if inside else ''))
        if inside:
            show_window(wcodes, low, high, reported)
    return agree, len(outside)


# Every result is checked in one line, and one that differs from the rules on its own codes
# or has a code outside its range is shown in full, as is every seq named.
def main(work, seqs):
    build, sets, records, details = model_run(work)
    probe = Probe(work)
    seeds = probe.seeds()
    results = {r.seq: r for r in records if r.seq in probe.results}
    chosen = seqs or sorted(results)
    differ = outside = 0
    for seq in chosen:
        agree, count = check(build, sets, results[seq], details[seq], probe, seeds,
                             bool(seqs))
        differ += not agree
        outside += count
    print('%d results, %d differ from the rules on their own codes, %d codes outside their '
          'ranges' % (len(chosen), differ, outside))
    return 1 if differ or outside else 0


if __name__ == '__main__':
    if len(sys.argv) < 2:
        raise SystemExit('usage: FG_RANDOM_SEED=n probe_check.py WORK [SEQ ...]')
    sys.exit(main(sys.argv[1], [int(s) for s in sys.argv[2:]]))
