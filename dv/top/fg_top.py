import math
import os
import pickle
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', 'model'))

import fg_model as fm  # noqa: E402
import gen_cases as gc  # noqa: E402

# Counts, sources and polarization are checked after the simulation on the block's own
# record, so the model's lists of outcomes are not needed.
fm.OUTCOME_LISTS = False

# REGISTER MAP
REG = dict(
    BUILD=0x000, CTRL=0x004, STATUS=0x008, ERROR=0x00C, IRQ_STATUS=0x010, IRQ_ENABLE=0x014,
    LATENCY=0x018, DESC_START_LO=0x020, DESC_START_HI=0x024, DESC_SNAPSHOTS=0x028,
    DESC_DECIM=0x02C, DESC_RHO=0x030, DESC_MODE=0x034, DESC_ID=0x038, DESC_PUSH=0x03C,
    PUSH_SEQ=0x040, LEVELS=0x044, TIME_LO=0x050, TIME_HI=0x054, PPS_TIME_LO=0x058,
    PPS_TIME_HI=0x05C, PPS_ARM=0x060, AUTO_THRESH=0x070, NOISE_FLOOR=0x074,
    SIGNAL_FLOOR=0x078, DEAD_FLOOR=0x07C, DEPTH_THRESH=0x080, COUNT_RULE=0x084,
    CFG_COMMIT=0x088, MERGE_SEP=0x08C, RING_BASE_LO=0x090, RING_BASE_HI=0x094, RING_LOG2_SIZE=0x098,
    RING_HEAD=0x09C, RING_TAIL=0x0A0, RING_ISSUE=0x0A4, DUMP_BASE_LO=0x0A8,
    DUMP_BASE_HI=0x0AC, DUMP_STRIDE=0x0B0, EXPORT_BASE_LO=0x0B4, EXPORT_BASE_HI=0x0B8,
    EXPORT_STRIDE=0x0BC, BUS_ERR_ADDR_LO=0x0C0, BUS_ERR_ADDR_HI=0x0C4,
    BUS_ERR_INFO=0x0C8, CNT_PUSH_REFUSED=0x0D0, CNT_LATE=0x0D4, CNT_OVERRUN=0x0D8,
    CNT_RATE_DROP=0x0DC, CNT_RECORDS=0x0E0, CNT_BUS_ERR=0x0E4, CNT_PROFILE=0x0E8,
    CNT_EXPORT_SKIP=0x0EC, POL_RATIO=0x0F0, POL_EL_MIN=0x0F4, COUPLE_STATUS=0x0F8,
    COUPLE_SEQ=0x0FC)
GRID_BASE = 0x100
GRID_PITCH = 0x20
GRID_REGS = ['AZ_START', 'AZ_STEP', 'AZ_COUNT', 'EL_START', 'EL_STEP', 'EL_COUNT', 'FINE',
             'MID']
RECENTRE_BASE = 0x180
ALPHA_BASE = 0x200
CAL_BASE = 0x300
COUPLE_BASE = 0x800

# COUPLE_STATUS
COUPLE_ARMED = 1 << 0
COUPLE_WAITING = 1 << 1
COUPLE_FROZEN = 1 << 2
COUPLE_CLAIMED = 1 << 8
COMMIT_ARM = 1
COMMIT_CANCEL = 2

ERROR_BITS = dict(PUSH_FULL=0, PUSH_NO_SLOT=1, PUSH_RANGE=2, LATE=3, OVERRUN=4, BUS=5, RATE=6,
                  PROFILE=7)
IRQ_BITS = dict(RECORD=0, LATE=1, OVERRUN=2, BUS=3, PUSH=4, RATE=5, PROFILE=6)
PUSH_OK, PUSH_FULL, PUSH_NO_SLOT, PUSH_RANGE = 0, 1, 2, 3
PUSH_DONE = 1 << 8

RESP_OKAY, RESP_SLVERR, RESP_DECERR = 0, 2, 3

# CHECKS OF THE RECORD CHECKER
CHECK_HEADER = 1 << 0
CHECK_COUNTS = 1 << 1
CHECK_SOURCES = 1 << 2
CHECK_EIG = 1 << 3
CHECK_LATENCY = 1 << 4
CHECK_ZERO = 1 << 5
CHECK_POLAR = 1 << 6
CHECK_ALL = 0x7F
CHECK_CONDITIONS = 1 << 7  # counts, sources and polarization left to the check after the run

# KINDS OF THE EXPECTED LINES
KIND_TRUTH = 0x800  # true emitter positions of the record before

# FILES OF THE CHECK AFTER THE RUN
CONTEXT_FILE = 'contexts.pkl'
RECORDS_FILE = 'records.txt'

# SEED FIELDS OF AN EXPECTED LINE
SEEDS_UNCHECKED = 0xFF  # seed count of a record whose seeds the testbench does not look up

# DUMP CHECK OF THE RECORD CHECKER
DUMP_EXACT = 0
DUMP_CUT_ALLOWED = 1
DUMP_CUT_REQUIRED = 2

# EXPORT CHECK OF THE TESTBENCH
EXPORT_WRITTEN = 0
EXPORT_EITHER = 1  # written whole, or skipped
EXPORT_SKIPPED = 2

# EXPORT-ERROR FLAG OF A RECORD
EXPORT_ERROR_MAY = 1
EXPORT_ERROR_MUST = 2

# CORNER-CASE TAGS, FOR THE CHECKER'S COVER POINTS
TAG_ONE_CELL = 1 << 0
TAG_SEAM = 1 << 1
TAG_EL_EDGE = 1 << 2

# Thresholds written only when they change, so that a test that keeps their reset values
# never accesses them.
SPARSE_RESET = {name: getattr(fm.Thresh(), name) for name in ('merge_sep', 'pol_ratio',
                                                                 'pol_el_min')}

# Clocks a poll of COUPLE_STATUS may take before the freeze counts as stuck. A claimed set
# is loaded 12 clocks after the first beat of its dwell, so only an armed commit that no
# dwell claims holds the freeze this long.
FREEZE_CLOCKS = 20000

# Clock budget of one result, generous, for the watchdog.
RESULT_CLOCKS = {'small': 60000, 'large': 90000}

RING_BASE = 0x12_3456_0000
DUMP_BASE = 0x12_4000_0000
EXPORT_BASE = 0x20_0000_0000
EXPORT_STRIDE = 0x1000


def build_of(work):
    """Build of a test, from the name of its work folder."""
    return fm.BUILDS['large' if 'large' in os.path.basename(os.path.normpath(work)) else 'small']


def test_name(work):
    return os.path.basename(os.path.normpath(work))


def beat_line(build, beat):
    """Stimulus line: clocks since the previous beat (decimal), tuser and tdata (hex)."""
    word = 0
    for n in reversed(range(build.n)):
        word = (word << 32) | ((int(beat.im[n]) & 0xFFFF) << 16) | (int(beat.re[n]) & 0xFFFF)
    return '%d %x %0*x' % (beat.delay, beat.tuser, 8 * build.n, word)


def grid_words(grid):
    return [grid.az_start, grid.az_step, grid.az_count, grid.el_start, grid.el_step,
            grid.el_count, grid.fine_step | (grid.fine_size << 16),
            grid.mid_step | (grid.mid_size << 16)]


def recentre_word(build, grid):
    along, across = fm.recentre_sizes(build, grid)
    return along | (across << 16)


def recentre_reset_word(build):
    return recentre_word(build, fm.Grid())


def mode_word(desc):
    return desc.profile | (desc.sources << 4) | (desc.sweeps << 8) | (desc.dump << 16) | \
        (desc.export << 17) | (desc.track << 18)


class Script:
    """Command file of the testbench interpreter."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(' '.join(str(w) for w in words))

    def wr(self, addr, data):
        self.add('wr', '%03x' % addr, '%x' % (data & 0xFFFFFFFF))

    def wrx(self, addr, data, strobes, resp):
        self.add('wrx', '%03x' % addr, '%x' % (data & 0xFFFFFFFF), '%x' % strobes, '%x' % resp)

    def rd(self, addr, expected, mask=0xFFFFFFFF):
        self.add('rd', '%03x' % addr, '%x' % (expected & 0xFFFFFFFF), '%x' % mask)

    def rdx(self, addr, expected, mask, resp):
        self.add('rdx', '%03x' % addr, '%x' % (expected & 0xFFFFFFFF), '%x' % mask, '%x' % resp)

    def rdp(self, addr):
        self.add('rdp', '%03x' % addr)

    def note(self, text):
        self.add('note', text.replace(' ', '_'))

    def fail(self, text):
        self.add('fail', text.replace(' ', '_'))

    def save(self, work):
        with open(os.path.join(work, 'script.txt'), 'w') as handle:
            handle.write('\n'.join(self.lines + ['end']) + '\n')


class TopTest:
    """One top-level test: software's register sequence, stimulus and expected records."""

    def __init__(self, work, build=None):
        self.work = work
        self.build = build or build_of(work)
        self.script = Script()
        self.beats = []  # every line streamed, in order
        self.records = []
        self.line_of = {}  # seq -> stream line of the dwell's last snapshot
        self.segments = 0
        self.clock_budget = 100000
        self.pushed = 0
        self.groups = {}
        self.expect_at = 0  # script line where the expected records are loaded
        self.drops = 0  # beats dropped for spacing
        self.checks = CHECK_ALL  # checks of every record that follows
        self.dump_mode = DUMP_EXACT
        self.dump_modes = {}  # seq -> dump check, where it differs from dump_mode
        self.tags = {}  # seq -> corner-case tags
        self.working = dict(SPARSE_RESET)  # working values of the sparse thresholds
        self.recentre_working = [recentre_reset_word(self.build)] * 4
        self.profile_checks = False  # read the profile counter even when it is 0
        self.on_margins = 0  # results with a decision near its threshold
        self.contexts = {}  # seq -> context of a result checked after the run
        self.claims = {}  # seq -> polarization claim of the emitters, with its subspaces
        self.holds = {}  # seq -> reference points that the sources are held to
        self.miss_limit = None  # held sources allowed to miss their points, None for none
        self.export_mode = EXPORT_WRITTEN
        self.export_modes = {}  # seq -> export check, where it differs from export_mode
        self.export_errors = {}  # seq -> export-error flag that may or must be set
        self.exports_written = 0  # export lines of mode 0 in every file saved
        self.exports_saved = False
        self.positions = {}  # id of a result -> (azimuth and elevation tolerance, true points)
        self.couple_pending = None  # pending coupling set as software wrote it, None for reset

    def reset(self, clocks, scramble=False):
        """Reset in mid-traffic: what was expected before it is dropped."""
        self.script.add('reset', clocks, int(scramble))
        self.beats = []
        self.records = []
        self.line_of = {}
        self.tags = {}
        self.working = dict(SPARSE_RESET)
        self.recentre_working = [recentre_reset_word(self.build)] * 4
        self.pushed = 0
        self.drops = 0
        self.export_modes = {}
        self.export_errors = {}
        self.contexts = {}
        self.claims = {}
        self.holds = {}
        self.couple_pending = None
        self.expect_at = len(self.script.lines)

    # SOFTWARE MODEL
    def program(self, cfg, commit=True, keep_reset=(), couple_wait=True):
        """Write the configuration set. Registers named in keep_reset are left at their
        reset values, which cfg must then hold. The coupling coefficients that differ from
        the pending set are written last, after a wait for the end of any freeze unless
        couple_wait is cleared."""
        s = self.script
        for profile, grid in enumerate(cfg.grids):
            for index, value in enumerate(grid_words(grid)):
                s.wr(GRID_BASE + GRID_PITCH * profile + 4 * index, value)
            self.write_recentre(profile, grid)
        for k, value in enumerate(cfg.alpha):
            s.wr(ALPHA_BASE + 4 * k, value)
        for n, (real, imaginary) in enumerate(cfg.cal or []):
            s.wr(CAL_BASE + 8 * n, real & 0x3FFFF)
            s.wr(CAL_BASE + 8 * n + 4, imaginary & 0x3FFFF)
        t = cfg.thresh
        reset = fm.Thresh()
        for name in fm.THRESH_FIELDS:
            if name.upper() in keep_reset:
                if getattr(t, name) != getattr(reset, name):
                    raise ValueError('%s is left at reset but the model has another value'
                                     % name.upper())
                continue
            if name in self.working:
                if getattr(t, name) != self.working[name]:
                    s.wr(REG[name.upper()], getattr(t, name))
                    self.working[name] = getattr(t, name)
                continue
            s.wr(REG[name.upper()], getattr(t, name))
        self.write_couple(cfg.couple, wait=couple_wait)
        if commit:
            s.wr(REG['CFG_COMMIT'], COMMIT_ARM)

    # COUPLING SET
    def wait_unfrozen(self, clocks=FREEZE_CLOCKS):
        """Poll COUPLE_STATUS until coupling writes are accepted again."""
        self.script.add('poll', '%03x' % REG['COUPLE_STATUS'], 0, '%x' % COUPLE_FROZEN, clocks)

    def write_couple(self, coefs, wait=True, resp=RESP_OKAY):
        """Write the coefficients of a coupling set (None is the identity) that differ from
        the pending set. Writes expected to be refused (SLVERR) leave the pending set as it
        was, and no wait is made for them."""
        writes = fm.couple_writes(self.build, coefs, self.couple_pending)
        if not writes:
            return 0
        if wait and resp == RESP_OKAY:
            self.wait_unfrozen()
        for address, value in writes:
            if resp == RESP_OKAY:
                self.script.wr(address, value)
            else:
                self.script.wrx(address, value, 0xF, resp)
        if resp == RESP_OKAY:
            self.couple_pending = fm.couple_identity(self.build.n) if coefs is None else \
                [list(row) for row in coefs]
        return len(writes)

    def read_couple(self, coefs=None, entries=None):
        """Read back the pending coupling set, or the listed (m, n) entries of it."""
        coefs = self.couple_pending if coefs is None else coefs
        coefs = fm.couple_identity(self.build.n) if coefs is None else coefs
        n = self.build.n
        entries = entries or [(m, k) for m in range(n) for k in range(n)]
        for m, k in entries:
            for part in (0, 1):
                self.script.rd(fm.couple_address(self.build, m, k, part == 1),
                               coefs[m][k][part] & 0x3FFFF, 0x3FFFF)

    def write_recentre(self, profile, grid):
        """RECENTRE[p] is written only when it changes, so that a test on the reset sizes
        never accesses it."""
        word = recentre_word(self.build, grid)
        if word != self.recentre_working[profile]:
            self.script.wr(RECENTRE_BASE + 4 * profile, word)
            self.recentre_working[profile] = word

    def ring(self, log2, base=RING_BASE, tail=0, enable=True):
        self.script.add('ring', '%x' % base, log2, '%x' % tail)
        if enable:
            self.script.wr(REG['CTRL'], 1)

    def dump(self, stride, base=DUMP_BASE):
        self.script.add('dump', '%x' % base, '%x' % stride)

    def export(self, stride=EXPORT_STRIDE, base=EXPORT_BASE):
        self.script.add('export', '%x' % base, '%x' % stride)

    def reader(self, on=True, delay=0, poll=50):
        self.script.add('reader', int(on), delay, poll)

    def push(self, desc, resp=PUSH_OK, check=True):
        s = self.script
        s.wr(REG['DESC_START_LO'], desc.start_time & 0xFFFFFFFF)
        s.wr(REG['DESC_START_HI'], desc.start_time >> 32)
        s.wr(REG['DESC_SNAPSHOTS'], desc.snapshots)
        s.wr(REG['DESC_DECIM'], desc.decim)
        s.wr(REG['DESC_RHO'], desc.rho)
        s.wr(REG['DESC_MODE'], mode_word(desc))
        s.wr(REG['DESC_ID'], desc.dwell_id)
        s.wr(REG['DESC_PUSH'], 1)
        if check:
            s.rd(REG['DESC_PUSH'], PUSH_DONE | resp, 0x107)
            if resp == PUSH_OK:
                s.rd(REG['PUSH_SEQ'], self.pushed)
        if resp == PUSH_OK:
            self.pushed += 1

    def arm_pps(self, pending):
        self.script.wr(REG['PPS_TIME_LO'], pending & 0xFFFFFFFF)
        self.script.wr(REG['PPS_TIME_HI'], pending >> 32)
        self.script.wr(REG['PPS_ARM'], 1)
        self.script.rd(REG['PPS_ARM'], 1)

    # STIMULUS
    def stream(self, beats, wait=True):
        """Append lines to the stimulus and play them."""
        name = 'beats%d.hex' % self.segments
        self.segments += 1
        if beats and self.beats and beats[0].delay < fm.BEAT_SPACING:
            raise ValueError('a segment after a pause must start at least four clocks late')
        with open(os.path.join(self.work, name), 'w') as handle:
            for beat in beats:
                handle.write(beat_line(self.build, beat) + '\n')
        self.beats += beats
        self.clock_budget += sum(b.delay for b in beats)
        self.script.add('stream', name)
        if wait:
            self.script.add('wait_stream')

    def pps_at(self, clock):
        """PPS pulse at a clock of the model's stream, given as line and offset."""
        clocks = fm.line_clocks(self.beats_all)
        line = max(i for i, c in enumerate(clocks) if c <= clock)
        self.script.add('pps_beat', line, clock - clocks[line])

    # WHOLE CASE
    def run_case(self, beats, descriptors, cfg, events=(), timing=None, pushes=True):
        """Stream a case, pushing each descriptor before its push_at line."""
        self.beats_all = beats
        # The testbench arms the PPS before the stream, so an arm is moved to
        # clock 0 when no pulse comes ahead of it.
        events = list(events)
        for index, event in enumerate(events):
            if event.kind == fm.EVENT_ARM:
                if any(e.kind == fm.EVENT_PPS and e.clock <= event.clock for e in events):
                    raise ValueError('a PPS pulse ahead of the arm')
                events[index] = fm.Event(0, fm.EVENT_ARM, event.value)
                self.arm_pps(event.value)
        for event in events:
            if event.kind == fm.EVENT_PPS:
                self.pps_at(event.clock)
        splits = sorted({d.push_at for d in descriptors} | {0})
        for index, line in enumerate(splits):
            if pushes:
                for desc in descriptors:
                    if desc.push_at == line:
                        self.push(desc)
            end = splits[index + 1] if index + 1 < len(splits) else len(beats)
            if end > line:
                self.stream(beats[line:end], wait=index + 1 < len(splits))
        records, details, trace = fm.run_case(self.build, beats, descriptors, cfg, events,
                                              timing, refine=refine_result(self.build))
        self.expect(records, details, cfg=cfg)
        self.drops += len(trace.drops)
        return records, details, trace

    # EXPECTED RECORDS
    def group_of(self, desc, cfg=None):
        grid = ()
        if cfg is not None:
            profile = cfg.grids[desc.profile]
            grid = tuple(grid_words(profile)) + fm.recentre_sizes(self.build, profile)
        # a track dwell has its own stage B duration, so it never shares a group with a search
        key = (desc.sweeps, desc.profile, grid) + ((1,) if desc.track else ())
        return self.groups.setdefault(key, len(self.groups))

    def expect(self, records, details, checks=None, cfg=None):
        checks = self.checks if checks is None else checks
        for record in records:
            if record.kind == fm.CMPL_RESULT:
                dwell = details[record.seq][0]
                dwell_cfg = fm.config_of(cfg, dwell) if cfg is not None else None
                if dwell.desc.sweeps < fm.CONVERGED_SWEEPS and cfg is not None and \
                        not record.refined:
                    # Below six sweeps the specification's eigenvalue bound does
                    # not hold, so the whole result is taken from the model run
                    # with its Jacobi solver at the dwell's own sweep count.
                    follow_jacobi(self.build, record, dwell, dwell_cfg)
                self.line_of[record.seq] = dwell.end_line
                own = checks
                if record.margins:
                    self.on_margins += 1
                    print('seq %d: decision near its threshold (%s)'
                          % (record.seq, ', '.join(sorted(set(record.margins)))))
                if own & CHECK_SOURCES and cfg is not None:
                    self.tags[record.seq] = corner_tags(record,
                                                        dwell_cfg.grids[dwell.desc.profile])
                if own & (CHECK_COUNTS | CHECK_SOURCES | CHECK_POLAR) and cfg is not None:
                    self.contexts[record.seq] = result_context(
                        self.build, dwell, dwell_cfg, details[record.seq][1])
                    own = (own & ~(CHECK_COUNTS | CHECK_SOURCES | CHECK_POLAR)) | \
                        CHECK_CONDITIONS
                elif cfg is None:
                    own &= ~CHECK_POLAR
                self.records.append((record, self.group_of(dwell.desc, dwell_cfg), own))
                self.clock_budget += RESULT_CLOCKS[self.build.name]
            else:
                self.records.append((record, 0, checks & ~CHECK_LATENCY))

    def expected_line(self, record, group, checks):
        last = self.line_of.get(record.seq, 0xFFFFFFFF)
        # A dump cut is left to the checker, which holds it against the count.
        dump_mode = self.dump_modes.get(record.seq, self.dump_mode)
        flag_mask = 0xFFFF & ~(1 << fm.FLAG_DUMP_CUT if dump_mode == DUMP_CUT_ALLOWED else 0)
        flags = record.flags
        if record.export is not None:
            mode = self.export_mode_of(record)
            if mode == EXPORT_SKIPPED:
                flags |= 1 << fm.FLAG_EXPORT_SKIP
            elif mode == EXPORT_EITHER:
                flag_mask &= ~(1 << fm.FLAG_EXPORT_SKIP)
            error = self.export_errors.get(record.seq)
            if error == EXPORT_ERROR_MUST:
                flags |= 1 << fm.FLAG_EXPORT_ERROR
            elif error == EXPORT_ERROR_MAY:
                flag_mask &= ~(1 << fm.FLAG_EXPORT_ERROR)
        words = [record.kind, record.seq, record.dwell_id, flags, flag_mask,
                 record.sources, record.dim, record.exponent, record.snapshots,
                 record.start_time, record.end_time, last, group, checks, record.angle_tol,
                 record.eig_tol, record.dump_beats, dump_mode,
                 self.tags.get(record.seq, 0)]
        words = ['%x' % w for w in words]
        for m in range(self.build.m_max):
            if m < record.sources:
                words += ['%x' % record.az[m], '%x' % record.el[m],
                          '%x' % record.depth_low[m], '%x' % record.depth_high[m]]
            else:
                words += ['0', '0', '0', '0']
        eig = record.eig if record.eig else [0] * self.build.n
        words += [fm.to_hex(v, fm.EIG_W) for v in eig]
        return ' '.join(words + self.seed_words(record))

    def seed_words(self, record):
        """Seed field, seed count and seeds. A track result lists the seeds that the model
        assumed, which the testbench prints where the block's own record differs."""
        seeds = record.seeds if record.kind == fm.CMPL_RESULT else None
        count = SEEDS_UNCHECKED if seeds is None else len(seeds)
        pairs = list(seeds or []) + [(0, 0)] * (self.build.m_max - len(seeds or []))
        return ['%x' % record.seed_seq, '%x' % count] + \
            ['%x' % v for pair in pairs for v in pair]

    def truth_lines(self, record):
        """True emitter positions that the record's sources must come near (kind bit 11)."""
        if id(record) not in self.positions:
            return []
        tol_az, tol_el, points = self.positions[id(record)]
        words = [KIND_TRUTH, len(points), tol_az, tol_el]
        words += [v for point in points for v in point]
        return [' '.join('%x' % w for w in words)]

    def wait_all(self):
        count = len(self.records)
        self.script.add('wait_strobes', count)
        self.script.add('wait_records', count)

    def final_checks(self, counters=True):
        s = self.script
        lates = sum(1 for r, _, _ in self.records if r.kind == fm.CMPL_LATE)
        overruns = sum(1 for r, _, _ in self.records if r.kind == fm.CMPL_OVERRUN)
        profiles = sum(1 for r, _, _ in self.records if r.kind == fm.CMPL_PROFILE)
        results = len(self.records) - lates - overruns - profiles
        if results:
            s.add('latency')
        if counters:
            s.rd(REG['CNT_LATE'], lates)
            s.rd(REG['CNT_OVERRUN'], overruns)
            s.rd(REG['CNT_RECORDS'], len(self.records))
            s.rd(REG['CNT_RATE_DROP'], self.drops)
            events = dict(LATE=lates, OVERRUN=overruns, RATE=self.drops)
            # The profile counter and bits are read by the tests that refuse a
            # profile, and by the register tests.
            if profiles or self.profile_checks:
                s.rd(REG['CNT_PROFILE'], profiles)
                events['PROFILE'] = profiles
            error = sum(1 << ERROR_BITS[name] for name, count in events.items() if count)
            mask = sum(1 << ERROR_BITS[name] for name in events)
            s.rd(REG['ERROR'], error, mask)
            events['RECORD'] = len(self.records)
            irq = sum(1 << IRQ_BITS[name] for name, count in events.items() if count)
            mask = sum(1 << IRQ_BITS[name] for name in events)
            s.rd(REG['IRQ_STATUS'], irq, mask)
            s.rd(REG['RING_HEAD'], len(self.records))
            s.rd(REG['RING_ISSUE'], len(self.records))
            s.rd(REG['LEVELS'], 32 << 16)
            modes = [self.export_mode_of(r) for r in self.exported()]
            if modes and EXPORT_EITHER not in modes:
                s.rd(REG['CNT_EXPORT_SKIP'], modes.count(EXPORT_SKIPPED))
            elif modes:
                s.rdp(REG['CNT_EXPORT_SKIP'])

    def hold(self, record, points, always=False):
        """Hold the sources of a result to reference points (az, el, code low, code high),
        each to be matched by a reported source within the angle tolerance with its code in
        range. Unless always is set, the hold applies only where the block reports the
        model's own count and r, with a source within the angle tolerance of each of the
        model's own points. Another record that the acceptance conditions pass shows a
        decision that the bounds leave open, where the reference means nothing."""
        own = None
        if not always:
            own = (record.sources, record.dim,
                   list(zip(record.az[:record.sources], record.el[:record.sources])))
        self.holds[record.seq] = dict(points=list(points), tolerance=record.angle_tol, own=own)

    def claim(self, record, details, cfg, emitters, kind, tolerance):
        """Hold the polarization of a result's sources to its emitters (see claim_ref), at
        the points the block reports, with the subspace of every dimension the model allows."""
        dwell, a, _ = details[record.seq]
        dwell_cfg = fm.config_of(cfg, dwell)
        jac = fm.stage_a(self.build, dwell, dwell_cfg, solver='jacobi')
        try:
            variants = fm.subspace_variants(self.build, dwell.desc, dwell_cfg.thresh, a, jac)
        except fm.Uncallable:
            variants = [(a.ranked, a.sub, jac.sub)]
        subspaces = [(ranked.dim, sub, fm.reference_turn(ranked, jac)) for ranked, sub, _ in variants]
        self.claims[record.seq] = dict(kind=kind, tolerance=tolerance, emitters=list(emitters),
                                       subspaces=subspaces, rho=dwell.desc.rho,
                                       thresh=dwell_cfg.thresh)

    # EXPORTS
    def exported(self):
        """Records with an export line: every dwell that stage A took and whose descriptor
        asked for the export."""
        return [record for record, _, _ in self.records if record.export is not None]

    def export_mode_of(self, record):
        return self.export_modes.get(record.seq, self.export_mode)

    def export_line(self, record):
        return ' '.join(['%x' % record.seq, '%d' % self.export_mode_of(record)] +
                        ['%032x' % word for word in record.export])

    def save_exports(self, name):
        records = self.exported()
        with open(os.path.join(self.work, name), 'w') as handle:
            for record in records:
                handle.write(self.export_line(record) + '\n')
        self.exports_written += sum(1 for r in records
                                    if self.export_mode_of(r) == EXPORT_WRITTEN)
        self.exports_saved = True
        modes = [self.export_mode_of(r) for r in records]
        print('exports: %d written, %d either, %d skipped'
              % tuple(modes.count(m) for m in (EXPORT_WRITTEN, EXPORT_EITHER, EXPORT_SKIPPED)))

    def save_expected(self, name):
        with open(os.path.join(self.work, name), 'w') as handle:
            for record, group, checks in self.records:
                handle.write(self.expected_line(record, group, checks) + '\n')
                for line in self.truth_lines(record):
                    handle.write(line + '\n')
        self.script.lines.insert(self.expect_at, 'expect ' + name)
        if self.exported():
            exports = name.replace('expected', 'exports')
            self.save_exports(exports)
            self.script.lines.insert(self.expect_at + 1, 'exports ' + exports)
        self.save_contexts()

    def save_contexts(self):
        """Contexts of the results checked after the run, by sequence number, with the
        number of records the testbench must read after its last reset."""
        with open(os.path.join(self.work, CONTEXT_FILE), 'wb') as handle:
            pickle.dump(dict(build=self.build.name, records=len(self.records),
                             contexts=self.contexts, claims=self.claims, holds=self.holds,
                             miss_limit=self.miss_limit), handle)
        print('condition check: %d of %d results, %d of them with sources held to a '
              'reference, %d with a polarization claim'
              % (len(self.contexts), sum(1 for r, _, _ in self.records
                                         if r.kind == fm.CMPL_RESULT), len(self.holds),
                 len(self.claims)))

    def save(self):
        self.save_expected('expected.txt')
        if self.exports_saved:
            self.script.add('export_count', self.exports_written)
        self.script.lines.insert(0, 'limit %d' % self.clock_budget)
        self.script.save(self.work)
        print('%s: %d lines, %d records, clock budget %d'
              % (test_name(self.work), len(self.beats), len(self.records), self.clock_budget))


def result_context(build, dwell, cfg, a):
    """Context of the acceptance conditions of one result."""
    import fg_accept
    jac = fm.stage_a(build, dwell, cfg, solver='jacobi')
    return fg_accept.result_context(build, dwell, cfg, a, jac)


# POLARIZATION CLAIMS
def direction(az, el):
    az, el = math.radians(az), math.radians(el)
    return fm.np.array([math.cos(el) * math.cos(az), math.cos(el) * math.sin(az), math.sin(el)])


def separation(az, el, emitter):
    """Angle between a grid point and an emitter, in degrees."""
    first = direction(az / 100.0, el / 100.0)
    second = direction(emitter.az, emitter.el)
    return math.degrees(math.acos(max(-1.0, min(1.0, float(first @ second)))))


def nearest_emitter(emitters, ref):
    return min(emitters, key=lambda e: separation(ref.az, ref.el, e))


def claim_holds(kind, emitter):
    """A linear claim holds only linear emitters."""
    return kind != 'linear' or emitter.eta in (0.0, 180.0)


def claim_tilt(kind, emitter, ref):
    if kind == 'linear':
        return fm.true_tilt(emitter, ref.az, ref.el)
    if kind == 'major':
        return fm.major_axis_tilt(emitter)
    return fm.dominant_tilt(emitter)


def claim_ref(ref, emitters, kind, tolerance):
    """Mark what the emitters require of the polarization at a reference point, and say
    whether the point is held to them.

    linear: the tilt of the nearest emitter in the frame of the point; major: the major axis
    of its ellipse; dominant: the tilt of its dominant component; marked: at least one mark.
    A point where the model is surely determined and within the tolerance of the emitter is
    held to the emitter as well, and so is a point whose marks are open, where the block may
    mark the source instead. A point where the model surely marks must be marked."""
    if kind == 'marked':
        if ref.marks & ~ref.open:
            ref.want = fm.WANT_MARKED
            return True
        return False
    emitter = nearest_emitter(emitters, ref)
    if ref.marks & ~ref.open or not claim_holds(kind, emitter):
        return False
    centre = 100.0 * claim_tilt(kind, emitter, ref)
    if fm.tilt_distance(ref.tilt, centre) > 100.0 * tolerance:
        return False
    width = 100.0 * tolerance + (ref.tilt_high - ref.tilt_low) % fm.TILT_UNITS / 2.0
    ref.want = fm.WANT_NEAR if ref.marks or ref.open else fm.WANT_TRUTH
    ref.truth_low = int(math.ceil(centre - width)) % fm.TILT_UNITS
    ref.truth_high = int(math.floor(centre + width)) % fm.TILT_UNITS
    return True


def truth_problems(ref, word):
    """Problems of one polarization field against what the emitters require at its point."""
    tilt, marks = word & 0xFFFF, (word >> 16) & fm.MARKS_ALL
    problems = []
    if ref.want == fm.WANT_TRUTH and marks:
        problems.append('marks %d, the emitter must be determined' % marks)
    if ref.want in (fm.WANT_TRUTH, fm.WANT_NEAR) and not marks and \
            not fm.on_arc(tilt, ref.truth_low, ref.truth_high):
        problems.append('tilt %d, the emitter gives %d to %d'
                        % (tilt, ref.truth_low, ref.truth_high))
    if ref.want == fm.WANT_MARKED and not marks:
        problems.append('tilt %d determined, the emitter must be marked' % tilt)
    return problems


def near_points(record, points, tolerance):
    """Whether each point has a reported source of its own within the tolerance."""
    free = list(range(min(record['sources'], len(record['az']))))
    for az, el in points:
        near = [m for m in free if fm.angle_distance(record['az'][m], az) <= tolerance and
                abs(record['el'][m] - el) <= tolerance]
        if not near:
            return False
        free.remove(near[0])
    return True


def hold_problems(hold, record):
    """Problems and misses of a decoded record against a hold, and whether it applied."""
    count = record['sources']
    tolerance = hold['tolerance']
    if hold['own'] is not None:
        own_count, own_dim, own_points = hold['own']
        if (count, record['dim']) != (own_count, own_dim) or \
                not near_points(record, own_points, tolerance):
            return [], [], False
    problems, misses = [], []
    free = list(range(count))
    for index, (az, el, low, high) in enumerate(hold['points']):
        near = [m for m in free if fm.angle_distance(record['az'][m], az) <= tolerance and
                abs(record['el'][m] - el) <= tolerance]
        inside = [m for m in near if low <= record['depth'][m] <= high]
        if inside:
            free.remove(inside[0])
        elif near:
            free.remove(near[0])
            problems.append('source %d code 0x%08x at (%d, %d), expected 0x%08x to 0x%08x'
                            % (near[0], record['depth'][near[0]], record['az'][near[0]],
                               record['el'][near[0]], low, high))
        else:
            misses.append('no source within %d of (%d, %d)' % (tolerance, az, el))
    return problems, misses, True


def claim_problems(build, claim, record):
    """Problems of the reported sources of a decoded record against a polarization claim.
    A source passes when one subspace of the record's dimension gives no problem."""
    problems = []
    subspaces = [(sub, turn) for dim, sub, turn in claim['subspaces'] if dim == record['dim']]
    for m in range(min(record['sources'], build.m_max)):
        point = (record['az'][m], record['el'][m])
        if not subspaces:
            problems.append('source %d: the model allows no subspace of r %d'
                            % (m, record['dim']))
            continue
        found = []
        for sub, turn in subspaces:
            # The specification holds no tilt where the subspace is not held.
            if turn is None:
                found.append([])
                break
            ref = fm.polar_refs(build, sub, record['dim'], claim['rho'], claim['thresh'],
                                [point], turn)[0]
            claim_ref(ref, claim['emitters'], claim['kind'], claim['tolerance'])
            found.append(truth_problems(ref, record['polar'][m]))
            if not found[-1]:
                break
        if found[-1]:
            problems += ['source %d at (%d, %d): %s' % (m, point[0], point[1], text)
                         for text in found[-1]]
    return problems


def refine_result(build):
    """Hook of the model's run: a result below six sweeps follows the Jacobi solver before
    it updates the seed table."""
    def refine(record, dwell, cfg):
        if dwell.desc.sweeps < fm.CONVERGED_SWEEPS:
            follow_jacobi(build, record, dwell, cfg)
            record.refined = True
    return refine


def follow_jacobi(build, record, dwell, cfg):
    """Replace the eigen, count and source fields of an expected result with those of
    the model's Jacobi solver at the dwell's sweep count."""
    original = fm.stage_a

    def jacobi_stage_a(build, dwell, cfg, solver='eigh'):
        return original(build, dwell, cfg, solver='jacobi')
    fm.stage_a = jacobi_stage_a
    table = None
    if record.seeds is not None:
        table = fm.SeedTable(list(record.seeds), record.seed_seq)
    try:
        jacobi, _, _ = fm.process_result(build, dwell, cfg, table=table)
    finally:
        fm.stage_a = original
    for name in ('flags', 'sources', 'dim', 'az', 'el', 'depth', 'eig', 'eig_tol', 'margins',
                 'polar'):
        setattr(record, name, getattr(jacobi, name))
    # The specification bounds no spectrum code below six sweeps, so any code passes.
    record.depth_low = [0] * record.sources
    record.depth_high = [fm.PCODE_MAX] * record.sources


def corner_tags(record, grid):
    """Corner cases of the requirements that an expected result shows."""
    tags = 0
    sources = list(zip(record.az[:record.sources], record.el[:record.sources]))
    for index, (az, el) in enumerate(sources):
        for other_az, other_el in sources[index + 1:]:
            if fm.angle_distance(az, other_az) < grid.az_step and \
                    abs(el - other_el) < grid.el_step:
                tags |= TAG_ONE_CELL
        if grid.full_circle and fm.angle_distance(az, 0) <= grid.az_step:
            tags |= TAG_SEAM
        if el in (grid.el_min, grid.el_max):
            tags |= TAG_EL_EDGE
    return tags


def emitter_samples(build, cfg, emitters, count, snr_db, seed, amplitude=3000.0, rho=3072):
    return gc.emitter_samples(build, rho, cfg.alpha, emitters, count, snr_db, seed, amplitude)


def config(build, **thresh):
    return gc.config(build, **thresh)
