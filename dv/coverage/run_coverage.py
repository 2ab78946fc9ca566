#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import linecache
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
from run_tests import (COSTS, read_costs, read_known, read_manifests, run_jobs,  # noqa: E402
                       run_one, UNKNOWN_COST, write_costs)

MANIFESTS = ['dv/unit/*/tests.txt', 'dv/top/tests.txt']
EXCLUSIONS = os.path.join(ROOT, 'dv/coverage/exclusions.txt')
KNOWN = os.path.join(ROOT, 'dv/known_failures.txt')
TARGET = 90.0  # percent of lines and of branches
TEST_TIMEOUT = 900  # seconds, unless the manifest gives its own
BUILD_TIMEOUT = 3600
KINDS = ('line', 'branch', 'cover')
POINT = re.compile(r"C '(.*)' (\d+)")
RUNTIME = 'fg_runtime'  # empty top whose build leaves Verilator's runtime objects

VERILATOR_FLAGS = [
    '--binary', '--timing', '--coverage-line', '--coverage-user', '--assert',
    '-Wno-fatal', '-Wno-lint', '-Wno-style', '--build-jobs', '2',
    # Compile time dominates the run, and the tests are short.
    '-MAKEFLAGS', 'OPT_FAST=-O1',
]


def say(text):
    sys.stdout.write(text + '\n')
    sys.stdout.flush()


def rel(path):
    return os.path.relpath(path, ROOT)


def unit_of(name):
    match = re.match(r'(rtl|dv/unit)/([^/]+)/', name)
    return match.group(2) if match else 'top'


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def figure(pair):
    return '%6d/%-6d %5.1f%%' % (pair[0], pair[1], percent(pair)) if pair[1] else '%15s' % '-'


# COVERAGE FILES

def fold(path):
    # Count a point once over all instances, named by its path in the repository.
    counts = {}
    with open(path, encoding='utf-8', errors='surrogateescape') as handle:
        lines = list(enumerate(handle, 1))
    for number, line in lines:
        if line.startswith('#'):
            continue
        match = POINT.fullmatch(line.rstrip('\n'))
        items = [item.split('\x02', 1) for item in match.group(1).split('\x01') if item
                 ] if match else []
        fields = dict(item for item in items if len(item) == 2)
        if not match or len(fields) < len(items) or not all(name in fields for name in 'flt'):
            raise ValueError('%s: unparsed coverage line %d' % (rel(path), number))
        name = rel(os.path.normpath(os.path.join(ROOT, fields['f'])))
        kind = fields['t'] if fields['t'] in KINDS[:2] else 'cover'
        if kind == 'cover' or (name.startswith('rtl/') and not name.endswith('_chk.sv')):
            key = (name, int(fields['l']), fields.get('n', ''), kind, fields.get('o', ''))
            counts[key] = counts.get(key, 0) + int(match.group(2))
    return counts


# EXCLUSIONS

def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith('#'):
                continue
            try:
                words = shlex.split(line)
            except ValueError:
                words = []
            kind, _, label = words[2].partition('/') if len(words) > 3 else ('', '', '')
            if kind not in KINDS + ('all',):
                raise ValueError('exclusions line %d: expected PATH SELECTOR KIND REASON' % number)
            exclusions.append(dict(number=number, path=words[0], selector=words[1],
                                   kind=kind, label=label))
    return exclusions


def excludes(exclusion, key):
    name, line, _, kind, label = key
    selector = exclusion['selector']
    if not (exclusion['kind'] in ('all', kind) and exclusion['label'] in ('', label)
            and fnmatch.fnmatch(name, exclusion['path'])):
        return False
    if selector == '*':
        return True
    if re.fullmatch(r'\d+(-\d+)?', selector):
        first, _, last = selector.partition('-')
        return int(first) <= line <= int(last or first)
    return selector in linecache.getline(os.path.join(ROOT, name), line)


# BUILD AND RUN

def build_name(filelist, top):
    return '%s.%s' % (rel(os.path.dirname(filelist)).replace('/', '_'), top)


def verilate(name, top, sources, build_root, runtime=()):
    """Build one top with the coverage flags, and return its binary and CPU seconds."""
    obj = os.path.join(build_root, 'obj', name)
    shutil.rmtree(obj, ignore_errors=True)
    os.makedirs(obj)
    cmd = ['verilator'] + VERILATOR_FLAGS
    # Make is told to take the copied runtime objects as they are, although
    # they are older than the makefile that Verilator writes next to them.
    for path in runtime:
        shutil.copy(path, obj)
        cmd += ['-MAKEFLAGS', '--assume-old=' + os.path.basename(path)]
    cmd += ['--top-module', top] + sources + ['-Mdir', obj, '-o', 'sim']
    began = time.time()
    with open(os.path.join(obj, 'build.log'), 'w') as log:
        print(shlex.join(cmd), file=log, flush=True)
        # A time-out stops the compilers too, as timeout signals its whole process group.
        proc = subprocess.Popen(['timeout', '-k', '60', str(BUILD_TIMEOUT)] + cmd, cwd=ROOT,
                                stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(proc.pid, 0)
        proc.returncode = os.waitstatus_to_exitcode(status)
    ok = proc.returncode == 0 and os.path.exists(os.path.join(obj, 'sim'))
    say('%s %-48s %6.1fs' % ('BUILD' if ok else 'BUILD FAILED', name, time.time() - began))
    return os.path.join(obj, 'sim') if ok else None, usage.ru_utime + usage.ru_stime


def build_runtime(build_root):
    """Build an empty top, whose runtime objects every other build then copies."""
    source = os.path.join(build_root, RUNTIME + '.sv')
    with open(source, 'w') as handle:
        handle.write('module %s;\n  initial #1 $finish;\nendmodule\n' % RUNTIME)
    binary, cpu = verilate(RUNTIME, RUNTIME, [source], build_root)
    objects = glob.glob(os.path.join(os.path.dirname(binary), 'verilated*.o')) if binary else []
    return binary and objects, cpu


def run_test(test, binary, build_root, known, stimulus):
    run_root = os.path.join(build_root, 'run')
    log_path = os.path.join(run_root, test['name'], 'sim.log')
    data = os.path.join(run_root, test['name'], 'coverage.dat')
    shutil.rmtree(os.path.dirname(data), ignore_errors=True)
    # The shared runner adds +work and the plusargs, applies the pass rule and
    # bounds time and log size. The binary has no random register start, so a
    # test that asks for one runs from the binary's own start state. The check
    # of results after the run belongs to the test run and is left out here.
    template = shlex.quote(binary) + ' +verilator+coverage+file+{work}/coverage.dat'
    began = time.time()
    cpu = 0.0
    try:
        _, why, log_path, cpu = run_one(dict(test, init=None), template, run_root, TEST_TIMEOUT,
                                        stimulus=stimulus, check=False)
        with open(log_path, errors='replace') as log:
            if not why and re.search(r'^%Error', log.read(), re.MULTILINE):
                why = 'error line'
        if not why:
            fold(data)
    except (OSError, ValueError) as error:
        why = str(error)
    state = 'PASS' if not why else 'KNOWN' if test['name'] in known else 'FAIL'
    note = ' %s (%s)' % (why, rel(log_path)) if why else ''
    say('%-5s %-48s %6.1fs%s' % (state, test['name'], time.time() - began, note))
    return state, why, data, cpu


def main():
    parser = argparse.ArgumentParser(description='Coverage of the RTL over every testbench.')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'coverage'))
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 1)
    parser.add_argument('--costs', default=COSTS, help='table of CPU seconds that orders the run')
    parser.add_argument('--record', action='store_true',
                        help='write the CPU seconds of this run into the cost table')
    parser.add_argument('--stimulus', help='folder of generator output shared with other runs')
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    start = time.time()
    os.makedirs(build_root, exist_ok=True)
    known = read_known(KNOWN)

    # INPUTS
    tests = [test for pattern in MANIFESTS for test in read_manifests(pattern, ROOT)
             if test['top'] != 'py']
    errors = [] if tests else ['no tests found']
    errors += ['%s not found' % tool for tool in ('verilator', 'verilator_coverage', 'timeout')
               if shutil.which(tool) is None]
    try:
        exclusions = read_exclusions(EXCLUSIONS)
    except (OSError, ValueError) as error:
        errors.append(str(error))
    if errors:
        for line in errors:
            say('ERROR ' + line)
        say('0 passed, %d failed' % len(errors))
        return 1

    # BUILDS AND TESTS
    costs = read_costs(args.costs, 'coverage')
    groups = {}
    for test in tests:
        groups.setdefault((os.path.normpath(test['filelist']), test['top']), []).append(test)
    binaries, runtime, jobs = {}, [], []

    def test_job(test, name):
        # A test whose build failed is not run, as the failed build is reported once.
        return run_test(test, binaries[name], build_root, known,
                        args.stimulus) if binaries[name] else None

    # Verilator's runtime objects are the same in every build, so they are
    # compiled once, ahead of the builds.
    jobs.append(dict(name=RUNTIME, cost=costs.get(RUNTIME, UNKNOWN_COST),
                     run=lambda: build_runtime(build_root)))
    for key, members in groups.items():
        name = build_name(*key)
        jobs.append(dict(name=name, after=RUNTIME, cost=costs.get(name, UNKNOWN_COST), key=key,
                         run=lambda key=key, name=name: verilate(
                             name, key[1], ['-F', rel(key[0])], build_root, runtime)))
        jobs += [dict(name=test['name'], after=name, cost=costs.get(test['name'], UNKNOWN_COST),
                      run=lambda test=test, name=name: test_job(test, name))
                 for test in members]
    outcomes, measured = {}, {}

    def done(job, result):
        name = job['name']
        if isinstance(result, Exception):
            errors.append('%s: runner error: %s' % (name, result))
            binaries[name] = None
        elif name == RUNTIME:
            runtime[:], measured[name] = result[0] or [], result[1]
            if not runtime:
                errors.append('build %s failed (%s)' % (
                    name, rel(os.path.join(build_root, 'obj', name, 'build.log'))))
        elif 'key' in job:
            binaries[name], measured[name] = result
            if not binaries[name]:
                errors.append('build %s failed (%s)' % (
                    name, rel(os.path.join(build_root, 'obj', name, 'build.log'))))
        elif result is not None:
            outcomes[name], measured[name] = result[:3], result[3]

    run_jobs(jobs, args.jobs, done)
    if args.record and measured:
        write_costs(args.costs, 'coverage', measured)
    data, known_count = [], 0
    for name in sorted(outcomes):
        state, why, path = outcomes[name]
        data += [path] if state == 'PASS' else []
        known_count += state == 'KNOWN'
        errors += ['test %s: %s' % (name, why)] if state == 'FAIL' else []

    # MERGE
    merged = os.path.join(build_root, 'merged.dat')
    proc = subprocess.run(['verilator_coverage', '--write', merged] + data, cwd=ROOT,
                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    counts = {}
    try:
        if not data or proc.returncode != 0:
            raise ValueError('no merged coverage data ' + proc.stdout.strip())
        counts = fold(merged)
    except (OSError, ValueError) as error:
        errors.append(str(error).strip())

    # EXCLUSIONS
    excluded = set()
    for exclusion in exclusions:
        matched = {key for key in counts if excludes(exclusion, key)}
        excluded |= matched
        if counts and not matched:
            errors.append('exclusion on line %d matches no point: %s %s' % (
                exclusion['number'], exclusion['path'], exclusion['selector']))
    kept = sorted(set(counts) - excluded)

    # CHECKS
    units = {'total': {kind: [0, 0] for kind in KINDS}}
    for key in kept:
        for unit in (unit_of(key[0]), 'total'):
            entry = units.setdefault(unit, {kind: [0, 0] for kind in KINDS})
            entry[key[3]][0] += counts[key] > 0
            entry[key[3]][1] += 1
    errors += ['no %s points found' % kind for kind in KINDS if not units['total'][kind][1]]
    states = []
    table = ['%-10s %-20s %-20s %s' % ('unit', 'lines', 'branches', 'result')]
    cover_table = ['%-10s %-12s %s' % ('unit', 'cover points', 'result')]
    for unit in sorted(set(units) - {'total'}) + ['total']:
        line, branch, cover = (units[unit][kind] for kind in KINDS)
        if line[1] or branch[1]:
            states.append('pass' if min(percent(line), percent(branch)) >= TARGET else 'MISS')
            table.append('%-10s %-20s %-20s %s' % (unit, figure(line), figure(branch), states[-1]))
        if cover[1] and unit != 'total':
            states.append('pass' if cover[0] == cover[1] else 'MISS')
            cover_table.append('%-10s %5d/%-6d %s' % (unit, cover[0], cover[1], states[-1]))

    # REPORT
    misses = ['not hit: %s:%d:%s %s %s' % key for key in kept if not counts[key]]
    for line in misses + [''] + table + [''] + cover_table + ['']:
        say(line)
    for line in errors:
        say('ERROR ' + line)
    say('data: %s (%.0f s)' % (rel(merged), time.time() - start))
    say('known failures: %d' % known_count)
    say('%d passed, %d failed' % (states.count('pass'), states.count('MISS') + len(errors)))
    return 1 if 'MISS' in states or errors else 0


if __name__ == '__main__':
    sys.exit(main())
