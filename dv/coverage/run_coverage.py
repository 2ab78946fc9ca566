#!/usr/bin/env python3
import argparse
import concurrent.futures
import fnmatch
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
from run_tests import read_known, read_manifests, run_one  # noqa: E402

MANIFESTS = ['dv/unit/*/tests.txt', 'dv/top/tests.txt']
EXCLUSIONS = os.path.join(ROOT, 'dv', 'coverage', 'exclusions.txt')
LEFT_OUT = os.path.join(ROOT, 'dv', 'coverage', 'left_out.txt')
KNOWN = os.path.join(ROOT, 'dv', 'known_failures.txt')
CODE_TYPES = ('line', 'branch')
KINDS = ('line', 'branch', 'cover', 'all')
POINT = re.compile(r"^C '(.*)' (\d+)$")

VERILATOR_FLAGS = [
    '--binary', '--timing', '--coverage-line', '--coverage-user', '--assert',
    '-Wno-fatal', '-Wno-lint', '-Wno-style',
    # Compile time dominates the run, and the tests are short.
    '-MAKEFLAGS', 'OPT_FAST=-O1',
]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def rel(path):
    return os.path.relpath(path, ROOT)


# COVERAGE FILES

def parse_key(key):
    fields = {}
    for item in key.split('\x01'):
        if not item:
            continue
        name, sep, value = item.partition('\x02')
        if not sep:
            raise ValueError('field without value: %r' % item)
        fields[name] = value
    return fields


def make_key(fields):
    return ''.join('\x01%s\x02%s' % (name, value) for name, value in fields.items())


def read_points(path):
    points = []
    with open(path, encoding='utf-8', errors='surrogateescape') as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            match = POINT.match(line)
            if not match:
                raise ValueError('%s:%d: unparsed coverage line' % (path, number))
            fields = parse_key(match.group(1))
            for name in ('f', 'l', 't'):
                if name not in fields:
                    raise ValueError('%s:%d: point without %s' % (path, number, name))
            points.append((fields, int(match.group(2))))
    return points


def normalize(source, target, build_cwd):
    """Rewrite file names relative to the repository, so that every build
    names a source file the same way and the merge adds their counts."""
    points = read_points(source)
    with open(target, 'w', encoding='utf-8', errors='surrogateescape') as handle:
        handle.write('# SystemC::Coverage-3\n')
        for fields, count in points:
            name = fields['f']
            if not os.path.isabs(name):
                name = os.path.join(build_cwd, name)
            fields['f'] = rel(os.path.normpath(name))
            handle.write("C '%s' %d\n" % (make_key(fields), count))


# EXCLUSIONS

class Exclusion:
    def __init__(self, number, path, selector, kind, reason):
        self.number = number
        self.path = path
        self.selector = selector
        self.kind = kind
        self.reason = reason
        self.lines = None
        self.matched = 0
        self.hit = 0

    def resolve(self, files):
        """Turn the selector into a set of line numbers per matching file."""
        self.lines = {}
        for name in files:
            if not fnmatch.fnmatch(name, self.path):
                continue
            if self.selector == '*':
                self.lines[name] = None
            elif re.fullmatch(r'\d+(-\d+)?', self.selector):
                first, _, last = self.selector.partition('-')
                self.lines[name] = set(range(int(first), int(last or first) + 1))
            else:
                try:
                    with open(os.path.join(ROOT, name), errors='replace') as handle:
                        found = {number for number, text in enumerate(handle, 1)
                                 if self.selector in text}
                except OSError:
                    found = set()
                if found:
                    self.lines[name] = found

    def covers(self, name, line, kind, label):
        wanted_kind, _, wanted_label = self.kind.partition('/')
        if wanted_kind != 'all' and wanted_kind != kind:
            return False
        if wanted_label and wanted_label != label:
            return False
        if name not in self.lines:
            return False
        wanted = self.lines[name]
        return wanted is None or line in wanted


def read_exclusions(path):
    exclusions, errors = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith('#'):
                continue
            try:
                words = shlex.split(line)
            except ValueError as error:
                errors.append('exclusions line %d: %s' % (number, error))
                continue
            if len(words) < 4 or words[2].partition('/')[0] not in KINDS:
                errors.append('exclusions line %d: expected PATH SELECTOR KIND REASON' % number)
                continue
            exclusions.append(Exclusion(number, words[0], words[1], words[2], ' '.join(words[3:])))
    return exclusions, errors


# FIGURES

def unit_of(name):
    parts = name.split('/')
    if parts[0] == 'rtl' and len(parts) > 2:
        return parts[1]
    if parts[:2] == ['dv', 'unit'] and len(parts) > 3:
        return parts[2]
    return 'top'


def is_rtl(name):
    return name.startswith('rtl/') and not name.endswith('_chk.sv')


def kind_of(fields):
    return fields['t'] if fields['t'] in CODE_TYPES else 'cover'


def collect(merged, exclusions):
    """Fold the per-instance points into source points: a statement block or a
    branch arm counts once, and it is hit when any instance hit it."""
    code, covers = {}, {}
    for fields, count in read_points(merged):
        name = fields['f']
        kind = kind_of(fields)
        key = (name, int(fields['l']), fields.get('n', ''), fields['t'], fields.get('o', ''))
        if kind == 'cover':
            entry = covers.setdefault(key, [0, 0])
            entry[0] += count
            entry[1] += 1
        elif is_rtl(name):
            code[key] = code.get(key, 0) + count
    files = sorted({key[0] for key in code} | {key[0] for key in covers})
    for exclusion in exclusions:
        exclusion.resolve(files)
    kept_code, kept_covers, dropped = {}, {}, []
    for table, kept in ((code, kept_code), (covers, kept_covers)):
        for key, value in table.items():
            name, line, _, point_type, label = key
            kind = 'cover' if table is covers else point_type
            count = value[0] if table is covers else value
            match = next((e for e in exclusions if e.covers(name, line, kind, label)), None)
            if match:
                match.matched += 1
                if count:
                    match.hit += 1
                    dropped.append((key, count, match))
                continue
            kept[key] = value
    return kept_code, kept_covers, dropped


def tally(code):
    units, files = {}, {}
    for (name, _, _, point_type, _), count in code.items():
        for table, key in ((units, unit_of(name)), (files, name)):
            entry = table.setdefault(key, {'line': [0, 0], 'branch': [0, 0]})
            entry[point_type][1] += 1
            if count:
                entry[point_type][0] += 1
    return units, files


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def figure(pair):
    if not pair[1]:
        return '%15s' % '-'
    return '%6d/%-6d %5.1f%%' % (pair[0], pair[1], percent(pair))


# BUILD AND RUN

def level_of(test):
    return 'unit' if rel(test['filelist']).startswith('dv/unit/') else 'top'


class Runner:
    def __init__(self, args):
        self.args = args
        self.build_root = os.path.abspath(args.build)
        self.errors = []
        self.results = {}
        self.builds = {}
        self.lock = threading.Lock()
        self.known = read_known(args.known)

    def build(self, key):
        filelist, top = key
        name = '%s.%s' % (rel(os.path.dirname(filelist)).replace('/', '_'), top)
        obj = os.path.join(self.build_root, 'obj', name)
        if os.path.isdir(obj):
            shutil.rmtree(obj)
        os.makedirs(obj)
        binary = os.path.join(obj, 'sim')
        cmd = (['verilator'] + VERILATOR_FLAGS +
               ['--build-jobs', str(self.args.build_jobs), '--top-module', top,
                '-F', rel(filelist), '-Mdir', obj, '-o', 'sim'])
        start = time.time()
        with open(os.path.join(obj, 'build.log'), 'w') as log:
            log.write(' '.join(shlex.quote(word) for word in cmd) + '\n')
            log.flush()
            proc = subprocess.run(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
        took = time.time() - start
        ok = proc.returncode == 0 and os.path.exists(binary)
        say('%s %-48s %6.1fs' % ('BUILD' if ok else 'BUILD FAILED', name, took))
        return name, (binary if ok else None), obj, took

    def run_test(self, test, binary):
        run_root = os.path.join(self.build_root, 'run')
        work = os.path.join(run_root, test['name'])
        if os.path.isdir(work):
            shutil.rmtree(work)
        raw = os.path.join(work, 'coverage.dat')
        # The binary is the simulator here: the shared runner adds +work and
        # the plusargs, applies the pass rule and bounds time and log size.
        template = shlex.quote(binary) + ' +verilator+coverage+file+{work}/coverage.dat'
        start = time.time()
        try:
            # The coverage binary has no random register start, so a test
            # asking for one runs from the binary's own start state.
            ok, why, log_path = run_one(dict(test, init=None), template, run_root,
                                        self.args.timeout)
        except OSError as error:
            ok, why, log_path = False, str(error), None
        if ok:
            with open(log_path, errors='replace') as log:
                if re.search(r'^%Error', log.read(), re.MULTILINE):
                    ok, why = False, 'error line'
        if ok and not os.path.exists(raw):
            ok, why = False, 'no coverage file'
        if ok:
            why = ''
        took = time.time() - start
        normal = None
        if not why:
            normal = os.path.join(work, 'coverage.norm.dat')
            try:
                normalize(raw, normal, ROOT)
            except (OSError, ValueError) as error:
                why = str(error)
                normal = None
        known = self.known.get(test['name'])
        if not why:
            state = 'PASS'
        elif known is not None:
            state = 'KNOWN'
        else:
            state = 'FAIL'
        note = ' %s (%s)' % (why, rel(os.path.join(work, 'sim.log'))) if why else ''
        say('%-5s %-48s %6.1fs%s' % (state, test['name'], took, note))
        with self.lock:
            self.results[test['name']] = dict(state=state, why=why, took=took, data=normal,
                                              level=level_of(test))

    def reuse(self, tests):
        for test in tests:
            data = os.path.join(self.build_root, 'run', test['name'], 'coverage.norm.dat')
            found = os.path.exists(data)
            state = 'PASS' if found else 'KNOWN' if test['name'] in self.known else 'FAIL'
            self.results[test['name']] = dict(
                state=state, why='' if found else 'no data from an earlier run',
                took=0.0, data=data if found else None, level=level_of(test))

    def go(self, tests):
        groups = {}
        for test in tests:
            groups.setdefault((test['filelist'], test['top']), []).append(test)
        # Top-level builds are the longest, so they start first.
        order = sorted(groups, key=lambda key: (rel(key[0]).startswith('dv/unit/'), key))
        pool = concurrent.futures.ThreadPoolExecutor(max_workers=self.args.jobs)
        test_futures = []
        futures = {pool.submit(self.build, key): key for key in order}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            name, binary, obj, took = future.result()
            self.builds[name] = dict(ok=binary is not None, took=took, log=os.path.join(obj, 'build.log'))
            if binary is None:
                self.errors.append('build %s failed (%s)' % (name, rel(os.path.join(obj, 'build.log'))))
                for test in groups[key]:
                    self.results[test['name']] = dict(state='FAIL', why='build failed', took=0.0,
                                                      data=None, level=level_of(test))
                continue
            for test in groups[key]:
                test_futures.append(pool.submit(self.run_test, test, binary))
        for future in test_futures:
            future.result()
        pool.shutdown()


def select_tests(args, report):
    tests, missing = [], []
    for pattern in args.manifests:
        tests += read_manifests(pattern, ROOT)
    for test in tests:
        test['filelist'] = os.path.normpath(test['filelist'])
    left_out = {}
    if os.path.exists(LEFT_OUT):
        left_out = read_known(LEFT_OUT)
    chosen = []
    for test in tests:
        if test['top'] == 'py':
            continue
        if test['name'] in left_out and not args.all:
            report.append('%-40s %s' % (test['name'], left_out[test['name']]))
            continue
        if args.only and args.only not in test['name']:
            continue
        for path in [test['filelist']] + ([test['gen']] if test['gen'] else []):
            if not os.path.exists(path):
                missing.append('%s: missing %s' % (test['name'], rel(path)))
        chosen.append(test)
    return chosen, missing


def main():
    parser = argparse.ArgumentParser(description='Coverage of the RTL over every testbench.')
    parser.add_argument('--manifests', nargs='+', default=MANIFESTS)
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'coverage'))
    parser.add_argument('--exclusions', default=EXCLUSIONS)
    parser.add_argument('--known', default=KNOWN)
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 1)
    parser.add_argument('--build-jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=900)
    parser.add_argument('--target', type=float, default=90.0)
    parser.add_argument('--only', default='', help='run only tests whose name contains this')
    parser.add_argument('--all', action='store_true', help='also run the tests left out')
    parser.add_argument('--reuse', action='store_true',
                        help='skip builds and tests, and report on the data of the last run')
    args = parser.parse_args()
    start = time.time()

    os.makedirs(args.build, exist_ok=True)
    report = []
    passed = failed = known_count = 0

    exclusions, exclusion_errors = [], []
    if os.path.exists(args.exclusions):
        exclusions, exclusion_errors = read_exclusions(args.exclusions)
    else:
        exclusion_errors.append('missing %s' % rel(args.exclusions))

    tests, missing = select_tests(args, report)
    if not tests:
        missing.append('no tests found')
    for tool in ('verilator', 'verilator_coverage'):
        if shutil.which(tool) is None:
            missing.append('%s not found' % tool)
    if missing or exclusion_errors:
        for line in missing + exclusion_errors:
            say('ERROR ' + line)
        say('0 passed, %d failed' % len(missing + exclusion_errors))
        return 1

    runner = Runner(args)
    if args.reuse:
        runner.reuse(tests)
    else:
        runner.go(tests)

    # MERGE
    errors = list(runner.errors)
    for name, result in sorted(runner.results.items()):
        if result['state'] == 'FAIL':
            errors.append('test %s: %s' % (name, result['why']))
        elif result['state'] == 'KNOWN':
            known_count += 1
    merged = {}
    for level in ('all', 'unit', 'top'):
        data = [result['data'] for _, result in sorted(runner.results.items())
                if result['data'] and level in ('all', result['level'])]
        if not data:
            continue
        merged[level] = os.path.join(args.build, 'merged.dat' if level == 'all' else
                                     'merged_%s.dat' % level)
        proc = subprocess.run(['verilator_coverage', '--write', merged[level]] + data, cwd=ROOT,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if proc.returncode != 0:
            say(proc.stdout)
            errors.append('merge of the %s tests failed' % level)
            merged.pop(level)
    if 'all' not in merged:
        errors.append('no coverage data')
        for line in errors:
            say('ERROR ' + line)
        say('0 passed, %d failed' % len(errors))
        return 1

    try:
        code, covers, dropped = collect(merged['all'], exclusions)
        by_level = {}
        for level in ('unit', 'top'):
            if level in merged:
                by_level[level] = tally(collect(merged[level], read_exclusions(args.exclusions)[0])[0])[0]
    except ValueError as error:
        say('ERROR %s' % error)
        say('0 passed, 1 failed')
        return 1

    # RTL ONLY, ANNOTATED
    rtl_dat = os.path.join(args.build, 'rtl.dat')
    with open(rtl_dat, 'w', encoding='utf-8', errors='surrogateescape') as handle:
        handle.write('# SystemC::Coverage-3\n')
        for fields, count in read_points(merged['all']):
            key = (fields['f'], int(fields['l']), fields.get('n', ''), fields['t'], fields.get('o', ''))
            if key in code:
                handle.write("C '%s' %d\n" % (make_key(fields), count))
    annotated = os.path.join(args.build, 'annotated')
    if os.path.isdir(annotated):
        shutil.rmtree(annotated)
    subprocess.run(['verilator_coverage', '--annotate', annotated, '--annotate-min', '1', rtl_dat],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    subprocess.run(['verilator_coverage', '--write-info', os.path.join(args.build, 'rtl.info'), rtl_dat],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # CHECKS
    known = read_known(args.known)

    def judge(check, ok):
        nonlocal passed, failed, known_count
        if ok:
            passed += 1
            return 'pass'
        if check in known:
            known_count += 1
            return 'KNOWN (%s)' % known[check]
        failed += 1
        return 'MISS'

    units, files = tally(code)
    total = {'line': [0, 0], 'branch': [0, 0]}
    for entry in units.values():
        for kind in CODE_TYPES:
            total[kind][0] += entry[kind][0]
            total[kind][1] += entry[kind][1]
    table = ['%-10s %-20s %-20s %-8s %-8s %-8s %-8s %s' % (
        'unit', 'lines', 'branches', 'unit:ln', 'unit:br', 'top:ln', 'top:br', 'result')]
    for unit, entry in sorted(units.items()) + [('total', total)]:
        state = judge('coverage_%s' % unit,
                      all(percent(entry[kind]) >= args.target for kind in CODE_TYPES))
        alone = []
        for level in ('unit', 'top'):
            part = by_level.get(level, {})
            if unit == 'total':
                sums = {kind: [sum(e[kind][0] for e in part.values()),
                               sum(e[kind][1] for e in part.values())] for kind in CODE_TYPES}
            else:
                sums = part.get(unit)
            for kind in CODE_TYPES:
                alone.append('%5.1f%%' % percent(sums[kind]) if sums and sums[kind][1] else '-')
        table.append('%-10s %-20s %-20s %-8s %-8s %-8s %-8s %s' % (
            unit, figure(entry['line']), figure(entry['branch']), *alone, state))

    cover_units = {}
    for key, (count, _) in covers.items():
        entry = cover_units.setdefault(unit_of(key[0]), [0, 0])
        entry[1] += 1
        if count:
            entry[0] += 1
    cover_table = ['%-10s %-12s %s' % ('unit', 'cover points', 'result')]
    for unit, (hit, count) in sorted(cover_units.items()):
        state = judge('coverage_%s_covers' % unit, hit == count)
        cover_table.append('%-10s %5d/%-6d %s' % (unit, hit, count, state))
    if not covers and not args.only:
        errors.append('no cover points found')
    cover_lines = ['%-28s %-44s %6s %10s' % ('cover point', 'file:line', 'sites', 'hits')]
    for (name, line, _, _, label), (count, sites) in sorted(covers.items()):
        cover_lines.append('%-28s %-44s %6d %10d' % (label or '-', '%s:%d' % (name, line), sites, count))

    if not args.only:
        for exclusion in exclusions:
            if exclusion.matched == 0:
                errors.append('exclusion on line %d matches no point: %s %s' %
                              (exclusion.number, exclusion.path, exclusion.selector))

    # REPORT
    lines = ['COVERAGE BY UNIT (RTL only, target %.0f%% of lines and of branches;' % args.target,
             'unit:, top: the figures of the unit tests alone and of the top-level tests alone)', '']
    lines += table
    lines += ['', 'COVER POINTS BY UNIT', ''] + cover_table
    lines += ['', 'COVERAGE BY FILE', '']
    lines.append('%-44s %-20s %-20s' % ('file', 'lines', 'branches'))
    for name, entry in sorted(files.items()):
        lines.append('%-44s %-20s %-20s' % (name, figure(entry['line']), figure(entry['branch'])))
    lines += ['', 'COVER POINTS', ''] + cover_lines
    lines += ['', 'EXCLUSIONS', '']
    for exclusion in exclusions:
        lines.append('%s %s %s: %d points%s. %s' % (
            exclusion.path, shlex.quote(exclusion.selector), exclusion.kind, exclusion.matched,
            ', %d of them hit' % exclusion.hit if exclusion.hit else '', exclusion.reason))
    lines += ['', 'POINTS NOT HIT', '']
    for (name, line, column, point_type, label), count in sorted(code.items()):
        if not count:
            lines.append('%s:%d:%s %s %s' % (name, line, column, point_type, label))
    lines += ['', 'EXCLUDED POINTS THAT WERE HIT', '']
    for (name, line, column, point_type, label), count, exclusion in dropped:
        lines.append('%s:%d:%s %s %s hit %d, exclusion on line %d' % (
            name, line, column, point_type, label, count, exclusion.number))
    lines += ['', 'BUILDS', '']
    for name, build in sorted(runner.builds.items()):
        lines.append('%-48s %-6s %7.1fs' % (name, 'ok' if build['ok'] else 'FAILED', build['took']))
    lines += ['', 'TESTS', '']
    for name, result in sorted(runner.results.items()):
        lines.append('%-48s %-6s %7.1fs %s' % (name, result['state'], result['took'], result['why']))
    lines += ['', 'LEFT OUT', ''] + report
    lines += ['', 'ERRORS', ''] + errors
    failed += len(errors)
    closing = '%d passed, %d failed' % (passed, failed)
    lines += ['', 'known failures: %d' % known_count, closing]
    report_path = os.path.join(args.build, 'report.txt')
    with open(report_path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')

    say('')
    for line in table + [''] + cover_table + ['']:
        say(line)
    for line in errors:
        say('ERROR ' + line)
    say('report: %s (%.0f s)' % (rel(report_path), time.time() - start))
    say('known failures: %d' % known_count)
    say(closing)
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
