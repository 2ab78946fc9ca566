"""Independent model of the search and track stage, written from its rules."""

CIRCLE = 36000
ZENITH = 9000
PCODE_MAX = (1 << 32) - 1
MASK32 = (1 << 32) - 1

# Record flags
FLAG_DEAD = 6
FLAG_ZERO = 7
FLAG_DETG_LOW = 9
FLAG_TRACK = 14
FLAG_SEEDS_EMPTY = 15
# A search that finds nothing keeps the seeds when one of these is set.
NO_NEWS = (1 << FLAG_DEAD) | (1 << FLAG_ZERO) | (1 << FLAG_DETG_LOW)

# Fixed parts of the stage duration, in clocks.
SETUP_CLOCKS = 9
DRAIN_EXTRA = 7
MERGE_EXTRA = 3
FINISH_CLOCKS = 3
POL_PLAN_CLOCKS = 2


def ripple(az, el, seed, mask):
    """Integer hash of a grid point, the same in the testbench."""
    h = (az * 2654435761 + el * 40503 + seed) & MASK32
    h ^= h >> 13
    h = (h * 2246822519) & MASK32
    h ^= h >> 16
    return h & mask


def spectrum(az, el, spec):
    """Test spectrum: bowls around the emitters, flattened towards the zenith."""
    best = spec['base']
    for eaz, eel, depth, kaz, kel in spec['emitters']:
        d = (az - eaz) % CIRCLE
        if d > CIRCLE // 2:
            d = CIRCLE - d
        daz = (d * (ZENITH - el)) >> 13
        de = abs(el - eel)
        best = min(best, depth + kaz * daz * daz + kel * de * de)
    if spec['mask']:
        best += ripple(az, el, spec['seed'], spec['mask'])
    return min(best, PCODE_MAX)


class Grid:
    def __init__(self, az_start, az_step, az_count, el_start, el_step, el_count,
                 fine_step, fine_size, mid_step=0, mid_size=0, recentre_along=0,
                 recentre_across=0):
        self.az_start = az_start
        self.az_step = az_step
        self.az_count = az_count
        self.el_start = el_start
        self.el_step = el_step
        self.el_count = el_count
        self.fine_step = fine_step
        self.fine_size = fine_size
        self.mid_step = mid_step
        self.mid_size = mid_size
        self.recentre_along = recentre_along
        self.recentre_across = recentre_across
        self.full_circle = int(az_step * az_count == CIRCLE)
        self.el_end = el_start + (el_count - 1) * el_step

    def fields(self):
        return [self.az_start, self.az_step, self.az_count, self.el_start, self.el_step,
                self.el_count, self.full_circle, self.fine_step, self.fine_size,
                self.mid_step, self.mid_size, self.recentre_along, self.recentre_across]

    def az(self, i):
        return (self.az_start + i * self.az_step) % CIRCLE

    def el(self, j):
        return self.el_start + j * self.el_step


def coarse_valleys(grid, code):
    """Every coarse valley as (code, key, az, el)."""
    cols, rows = grid.az_count, grid.el_count
    found = []
    for i in range(cols):
        for j in range(rows):
            centre = (code[i][j], i * rows + j)
            valley = True
            for di in (-1, 0, 1):
                for dj in (-1, 0, 1):
                    if di == 0 and dj == 0:
                        continue
                    ii, jj = i + di, j + dj
                    if jj < 0 or jj >= rows:
                        continue
                    if grid.full_circle:
                        ii %= cols
                    elif ii < 0 or ii >= cols:
                        continue
                    if not centre < (code[ii][jj], ii * rows + jj):
                        valley = False
            if valley:
                found.append((code[i][j], i * rows + j, grid.az(i), grid.el(j)))
    return sorted(found)


def place_window(grid, centre, size, step):
    """Lower corner of a window and whether its rows touch the range edges."""
    half = (size // 2) * step
    span = 2 * half
    az_low = (centre[0] - half) % CIRCLE
    top = grid.el_end - span
    el_low = max(min(centre[1] - half, top), grid.el_start)
    return az_low, el_low, el_low == grid.el_start, el_low == top


def window_points(az_low, el_low, size, step):
    return [[((az_low + i * step) % CIRCLE, el_low + j * step) for j in range(size)]
            for i in range(size)]


def window_valleys(points, code, bottom, top):
    """Valleys inside one window as (code, az, el), columns first."""
    columns, rows = len(points), len(points[0])
    found = []
    for i in range(1, columns - 1):
        for j in range(rows):
            if (j == 0 and not bottom) or (j == rows - 1 and not top):
                continue
            # the zenith row is one direction: centre column only, row below only
            zenith = points[i][j][1] == ZENITH
            if zenith and i != columns // 2:
                continue
            centre = (code[i][j], i, j)
            valley = True
            for di in (-1, 0, 1):
                for dj in ((-1,) if zenith else (-1, 0, 1)):
                    if di == 0 and dj == 0:
                        continue
                    ii, jj = i + di, j + dj
                    if jj < 0 or jj >= rows:
                        continue
                    if not centre < (code[ii][jj], ii, jj):
                        valley = False
            if valley:
                found.append((code[i][j],) + points[i][j])
    return found


def inner_edge(i, j, columns, rows, bottom, top):
    """Edge of a window point, elevation first: low, high, first, last or None."""
    if j == 0 and not bottom:
        return 'low'
    if j == rows - 1 and not top:
        return 'high'
    if i == 0:
        return 'first'
    if i == columns - 1:
        return 'last'
    return None


def recentre_trigger(points, code, bottom, top):
    """Edge point E of a fine window and its edge, or None when it does not trigger."""
    columns, rows = len(points), len(points[0])
    edge_best = None
    inside_best = None
    for i in range(columns):
        for j in range(rows):
            edge = inner_edge(i, j, columns, rows, bottom, top)
            if edge is None:
                if inside_best is None or code[i][j] < inside_best:
                    inside_best = code[i][j]
                continue
            key = (code[i][j],) + points[i][j]
            if edge_best is None or key < edge_best[0]:
                edge_best = (key, edge)
    key, edge = edge_best
    if inside_best is not None and not key[0] < inside_best:
        return None
    return key[1], key[2], edge


def shift_rows(grid, el_low, rows, step):
    """Lowest row shifted into the elevation range, and the range edges it touches."""
    top = grid.el_end - (rows - 1) * step
    el_low = max(min(el_low, top), grid.el_start)
    return el_low, el_low == grid.el_start, el_low == top


def place_recentre(grid, az_e, el_e, edge):
    """Re-centre window beyond the edge of E: first column, lowest row, size, edges."""
    along, across, step = grid.recentre_along, grid.recentre_across, grid.fine_step
    if edge in ('low', 'high'):
        columns, rows = across, along
        az_low = az_e - (across - 1) // 2 * step
        el_low = el_e - (along - 2) * step if edge == 'low' else el_e - step
    else:
        columns, rows = along, across
        az_low = az_e - (along - 2) * step if edge == 'first' else az_e - step
        el_low = el_e - (across - 1) // 2 * step
    el_low, bottom, top = shift_rows(grid, el_low, rows, step)
    points = [[((az_low + i * step) % CIRCLE, el_low + j * step) for j in range(rows)]
              for i in range(columns)]
    return points, bottom, top


def within(first, second, sep):
    """Two fine valleys (code, az, el) lie within the merge separation."""
    if first[2] == ZENITH and second[2] == ZENITH:
        # one direction, whatever the separation
        return True
    d = abs(first[1] - second[1])
    return min(d, CIRCLE - d) < sep and abs(first[2] - second[2]) < sep


def merge(found, m_max, sep):
    """Pool of the lowest distinct valleys, then acceptance in pool order."""
    pool = sorted(set(found))[:4 * m_max]
    kept = []
    dropped = 0
    for candidate in pool:
        if len(kept) == m_max:
            break
        if any(within(candidate, other, sep) for other in kept):
            dropped += 1
            continue
        kept.append(candidate)
    return kept, pool, dropped


def search(grid, spec, m_max, merge_sep=0):
    """Run the search. Returns the merged list, issue order and statistics."""
    issued = []
    cols = list(range(grid.az_count))
    if grid.full_circle:
        cols = [grid.az_count - 1] + cols + [0]
    for i in cols:
        for j in range(grid.el_count):
            issued.append((grid.az(i), grid.el(j)))

    code = [[spectrum(grid.az(i), grid.el(j), spec) for j in range(grid.el_count)]
            for i in range(grid.az_count)]
    coarse = coarse_valleys(grid, code)
    listed = coarse[:m_max]
    centres = [(v[2], v[3]) for v in listed]
    centres += [(grid.az_start, grid.el_start)] * (m_max - len(listed))

    if grid.mid_size:
        mid_centres = []
        for centre in centres:
            az_low, el_low, _, _ = place_window(grid, centre, grid.mid_size, grid.mid_step)
            points = window_points(az_low, el_low, grid.mid_size, grid.mid_step)
            best = None
            for column in points:
                for az, el in column:
                    issued.append((az, el))
                    point = (spectrum(az, el, spec), az, el)
                    if best is None or point < best:
                        best = point
            mid_centres.append((best[1], best[2]))
        centres = mid_centres

    kept, fine_stats = fine_pass(grid, spec, m_max, merge_sep, centres, len(listed), issued)
    stats = dict(coarse=len(coarse),
                 coarse_seam=any(v[1] // grid.el_count in (0, grid.az_count - 1)
                                 for v in coarse[:m_max]) and bool(grid.full_circle),
                 coarse_el_edge=any(v[1] % grid.el_count in (0, grid.el_count - 1)
                                    for v in coarse[:m_max]))
    stats.update(fine_stats)
    return kept, issued, stats


def fine_pass(grid, spec, m_max, merge_sep, centres, real, issued):
    """Fine windows on the centres, re-centre pass, merge and polarization pass.

    Only the first `real` windows give valleys. The points are appended to
    `issued`.
    """
    merged = []
    origin = {}
    windows_with_valleys = 0
    placed = []
    triggers = []
    zenith_edges = 0
    for w, centre in enumerate(centres):
        az_low, el_low, bottom, top = place_window(grid, centre, grid.fine_size, grid.fine_step)
        points = window_points(az_low, el_low, grid.fine_size, grid.fine_step)
        for column in points:
            issued.extend(column)
        placed.append((az_low, el_low))
        if w >= real:
            triggers.append(None)
            continue
        fcode = [[spectrum(az, el, spec) for az, el in column] for column in points]
        found = window_valleys(points, fcode, bottom, top)
        windows_with_valleys += bool(found)
        merged.extend(found)
        for valley in found:
            origin.setdefault(valley, w)
        trigger = recentre_trigger(points, fcode, bottom, top)
        # the zenith row is a plateau whose lowest key lies on an edge
        if trigger and trigger[1] == ZENITH:
            zenith_edges += 1
            trigger = None
        triggers.append(trigger)
    fine_count = len(merged)
    fine_points = set(merged)

    # re-centre pass, untriggered windows on the first point of their fine window
    recentred = []
    if grid.recentre_along:
        for w, trigger in enumerate(triggers):
            if trigger is None:
                points, _, _ = place_recentre(grid, placed[w][0], placed[w][1], 'low')
            else:
                points, bottom, top = place_recentre(grid, *trigger)
            for column in points:
                issued.extend(column)
            if trigger is None:
                recentred.append(None)
                continue
            rcode = [[spectrum(az, el, spec) for az, el in column] for column in points]
            found = window_valleys(points, rcode, bottom, top)
            recentred.append(dict(edge=trigger[2], e=trigger[:2], first=points[0][0],
                                  size=(len(points), len(points[0])), bottom=bottom,
                                  top=top, valleys=found))
            merged.extend(found)
            for valley in found:
                origin.setdefault(valley, m_max + w)
    else:
        recentred = [None] * len(centres)

    unique = sorted(set(merged))
    kept, pool, dropped = merge(merged, m_max, merge_sep * grid.fine_step)

    # polarization pass: the merged list again, empty entries at the first grid point
    for index in range(m_max):
        issued.append(kept[index][1:] if index < len(kept) else (grid.az_start, grid.el_start))

    windows = [origin[v] for v in kept]
    stats = dict(fine=fine_count, duplicates=len(merged) - len(unique),
                 listed_duplicates=sorted(merged)[:4 * m_max] != pool,
                 windows_with_valleys=windows_with_valleys, distinct=len(unique),
                 pool=len(pool), dropped=dropped,
                 shared_window=len(set(windows)) < len(windows),
                 triggers=triggers, recentred=recentred,
                 recentre_valleys=len(merged) - fine_count,
                 kept_windows=windows, zenith_edges=zenith_edges,
                 repeats=sum(1 for v in merged[fine_count:] if v in fine_points))
    return kept, stats


def track(grid, spec, m_max, merge_sep, seeds):
    """Run a track dwell on the seeds, a list of (az, el) in table order.

    Windows beyond the seeds run over the points of window 0 and give no
    valleys. An empty table puts every window on the first grid point, as an
    empty list entry of a search does.
    """
    issued = []
    if seeds:
        centres = list(seeds) + [seeds[0]] * (m_max - len(seeds))
    else:
        centres = [(grid.az_start, grid.el_start)] * m_max
    kept, stats = fine_pass(grid, spec, m_max, merge_sep, centres, len(seeds), issued)
    return kept, issued, stats


class SeedTable:
    """Seeds of the track dwells: sources of the last result that found any."""

    def __init__(self, seeds=(), seq=0):
        self.seeds = tuple(seeds)
        self.seq = seq

    def __eq__(self, other):
        return (self.seeds, self.seq) == (other.seeds, other.seq)

    def __repr__(self):
        return 'SeedTable(%r, %d)' % (self.seeds, self.seq)

    def after(self, seq, is_track, sources, flags):
        """Table after a completed result with its reported sources (az, el)."""
        if sources:
            return SeedTable(sources, seq)
        if not is_track and not flags & NO_NEWS:
            return SeedTable((), seq)
        return self


def report_count(merged, automatic, sources_max, depth_thresh):
    if automatic:
        deep = sum(1 for v in merged if v[0] < depth_thresh)
        return min(deep, sources_max)
    return min(sources_max, len(merged))


def pol_clocks(m_max, spec_ii, pol_latency):
    """Clocks from the end of the merge to the first finishing clock."""
    return POL_PLAN_CLOCKS + m_max * spec_ii + pol_latency + 2 - spec_ii


def duration(grid, m_max, spec_ii, pipe_latency, pol_latency, is_track=False):
    """Clocks from the start pulse to the result completion."""
    drain = pipe_latency + DRAIN_EXTRA
    plan = m_max + 3
    coarse_cols = grid.az_count + (2 if grid.full_circle else 0)
    total = 1 + SETUP_CLOCKS
    if not is_track:
        total += coarse_cols * grid.el_count * spec_ii + drain
        if not grid.full_circle:
            total += grid.el_count
        if grid.mid_size:
            total += plan + m_max * grid.mid_size ** 2 * spec_ii + drain
    total += plan + m_max * grid.fine_size ** 2 * spec_ii + drain
    total += recentre_clocks(grid, m_max, spec_ii, pipe_latency)
    total += 4 * m_max + MERGE_EXTRA + pol_clocks(m_max, spec_ii, pol_latency) + FINISH_CLOCKS
    return total


def recentre_clocks(grid, m_max, spec_ii, pipe_latency):
    """The specification's re-centre term T_R, zero with the pass off."""
    if not grid.recentre_along:
        return 0
    return (pipe_latency + m_max + 12
            + spec_ii * m_max * grid.recentre_along * grid.recentre_across)


def track_duration(grid, m_max, spec_ii, pipe_latency, pol_latency):
    """The specification's track T_B, written out as it states it."""
    t_p = spec_ii * (m_max - 1) + pol_latency + 4
    return (pipe_latency + 5 * m_max + 26 + spec_ii * m_max * grid.fine_size ** 2
            + recentre_clocks(grid, m_max, spec_ii, pipe_latency) + t_p)


def issue_checksum(issued):
    total = 0
    for index, (az, el) in enumerate(issued):
        total = (total + ((az << 16) | el) * (index + 1)) & MASK32
    return total


def dump_codes(grid, spec):
    """Coarse codes as the dump writes them: azimuth index major, elevation fast."""
    return [spectrum(grid.az(i), grid.el(j), spec)
            for i in range(grid.az_count) for j in range(grid.el_count)]


def code_checksum(codes):
    total = 0
    for index, code in enumerate(codes):
        total = (total + code * (index + 1)) & MASK32
    return total
