#!/usr/bin/env python3
"""Run every formal job of dv/formal and print one line per task."""
import argparse
import glob
import os
import re
import shutil
import signal
import tempfile
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
import run_tests  # noqa: E402


def read_tasks(path):
    """Task names of a job file with the mode, depth and engine of each."""
    tasks = []
    tags = {}
    options = {}
    engines = {}
    small = set()
    section = None
    with open(path) as handle:
        for raw in handle:
            line = raw.split('#', 1)[0].strip()
            if not line:
                continue
            header = re.match(r'^\[(\w+)\]$', line)
            if header:
                section = header.group(1)
                continue
            if section == 'tasks':
                names, _, labels = line.partition(':')
                for name in names.split():
                    tasks.append(name)
                    tags[name] = set(labels.split()) | {name}
            elif section == 'options':
                scope, _, rest = line.rpartition(': ')
                key, _, value = (rest if scope else line).partition(' ')
                for name in scope.split() or ['*']:
                    options.setdefault(name, {})[key] = value.strip()
            elif section == 'engines':
                scope, _, rest = line.rpartition(': ')
                for name in scope.split() or ['*']:
                    engines.setdefault(name, []).append(rest if scope else line)
            elif section == 'files' and 'FG_SMALL_PKG' in line:
                scope, _, rest = line.rpartition(': ')
                small.update(scope.split() if scope else ['*'])
    result = []
    for task in tasks or ['']:
        labels = tags.get(task, set())
        merged = dict(options.get('*', {}))
        for label in labels:
            merged.update(options.get(label, {}))
        found = [line for label in sorted(labels) for line in engines.get(label, [])]
        engine = ', '.join(found or engines.get('*', ['?']))
        if small & (labels | {'*'}):
            engine += ', small size'
        result.append((task, merged.get('mode', 'bmc'), int(merged.get('depth', '20')), engine))
    return result


def export_rtl(rev, build):
    """Unpack rtl/ of a git revision into a fresh folder of the build."""
    target = tempfile.mkdtemp(prefix='rtl-' + re.sub(r'[^\w.-]', '_', rev) + '-', dir=build)
    archive = subprocess.run(['git', '-C', ROOT, 'archive', rev, 'rtl'],
                             stdout=subprocess.PIPE, check=True)
    subprocess.run(['tar', '-x', '-C', target], input=archive.stdout, check=True)
    return os.path.join(target, 'rtl')


# Package values of the small size, at which the queue is proved by
# induction. Jobs read the copy through FG_SMALL_PKG.
SMALL_PACKAGE = (('QUEUE_DEPTH', 4), ('SLOTS', 8), ('SLOT_W', 3), ('SEQ_W', 8), ('TIME_W', 16))


def small_package(rtl, build):
    """Copy the shared package with the small size and return its folder."""
    with open(os.path.join(rtl, 'pkg', 'fg_pkg.sv')) as handle:
        text = handle.read()
    for name, value in SMALL_PACKAGE:
        pattern = r'(localparam int unsigned %s = )\d+;' % name
        text, count = re.subn(pattern, r'\g<1>%d;' % value, text)
        if count != 1:
            raise SystemExit('package value %s found %d times, expected once' % (name, count))
    folder = os.path.join(build, 'pkg-small')
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, 'fg_pkg.sv'), 'w') as handle:
        handle.write(text)
    return folder


def covered(workdir):
    """Reached and total cover statements of a cover task."""
    reached = set()
    log = os.path.join(workdir, 'logfile.txt')
    if os.path.exists(log):
        with open(log) as handle:
            text = handle.read()
        # The summary lists only the first few traces, so the engine's own
        # lines are read as well.
        reached.update(name.rsplit('.', 1)[-1] for name in
                       re.findall(r'\breached cover statement (\S+)', text))
        reached.update(name.rsplit('.', 1)[-1] for name in
                       re.findall(r'Reached cover statement in step \d+ at \S+: (\S+)', text))
    total = 0
    model = os.path.join(workdir, 'model', 'design_prep.il')
    if os.path.exists(model):
        with open(model) as handle:
            total = len(re.findall(r'^\s*cell \$cover ', handle.read(), re.MULTILINE))
    return len(reached), total


def assertions(workdir):
    """Assert statements in the model that the solvers checked."""
    path = os.path.join(workdir, 'model', 'design_prep.il')
    if not os.path.exists(path):
        return 0
    with open(path) as handle:
        return len(re.findall(r'^\s*cell \$(?:assert|check) ', handle.read(), re.MULTILINE))


def run_task(job, task, mode, depth, engine, build, env, timeout):
    name = os.path.splitext(os.path.basename(job))[0] + ('_' + task if task else '')
    workdir = os.path.join(build, name)
    command = ['sby', '-f', '-d', workdir, job] + ([task] if task else [])
    start = time.time()
    # The job runs in a session of its own, so that a timeout also stops
    # the solvers it started.
    with open(os.devnull, 'w') as sink:
        proc = subprocess.Popen(command, cwd=HERE, env=env, stdout=sink,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            code = None
    seconds = time.time() - start
    status = 'TIMEOUT'
    status_path = os.path.join(workdir, 'status')
    if code is not None and os.path.exists(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
        status = words[0] if words else 'ERROR'
    passed = code == 0 and status == 'PASS'
    count = assertions(workdir)
    size = ' at the small size' if engine.endswith('small size') else ''
    if mode == 'prove':
        method = 'by PDR' if engine.startswith('abc pdr') else 'by k-induction of depth %d' % depth
        what = ('%d assertions proved %s%s' % (count, method, size)) if passed else (
            'not proved (%s), undecided counts as a failure' % status)
        passed = passed and count > 0
    elif mode == 'cover':
        reached, total = covered(workdir)
        what = '%d of %d cover statements reached within depth %d' % (reached, total, depth)
        passed = passed and total > 0 and reached == total
    else:
        what = ('%d assertions hold for %d clocks from reset%s (bounded, not a proof)'
                % (count, depth, size)
                if passed else 'failed (%s)' % status)
        passed = passed and count > 0
    return passed, '%s %-24s %s, %.0f s' % ('PASS' if passed else 'FAIL', name, what,
                                             seconds), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'formal'))
    parser.add_argument('--rev', help='take rtl/ from this git revision instead of the work tree')
    parser.add_argument('--only', action='append', default=[],
                        help='job or job_task name, may be repeated')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 1)
    parser.add_argument('--timeout', type=int, default=600, help='seconds per task')
    parser.add_argument('--record', action='store_true',
                        help='write the seconds of each task into the cost table')
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    env = dict(os.environ)
    exported = export_rtl(args.rev, build) if args.rev else None
    env['FG_RTL'] = exported or os.path.join(ROOT, 'rtl')
    env['FG_SMALL_PKG'] = small_package(env['FG_RTL'], build)
    env.setdefault('TMPDIR', '/tmp')

    work = []
    for job in sorted(glob.glob(os.path.join(HERE, '*.sby'))):
        base = os.path.splitext(os.path.basename(job))[0]
        for task, mode, depth, engine in read_tasks(job):
            name = base + ('_' + task if task else '')
            if args.only and base not in args.only and name not in args.only:
                continue
            work.append((job, task, mode, depth, engine))

    # The longest tasks start first, in the job slots that the other CI steps share.
    costs = run_tests.read_costs(run_tests.COSTS, 'formal')
    results = {}
    jobs = []
    for job, task, mode, depth, engine in work:
        name = os.path.splitext(os.path.basename(job))[0] + ('_' + task if task else '')
        jobs.append(dict(name=name, cost=costs.get(name, run_tests.UNKNOWN_COST),
                         run=lambda item=(job, task, mode, depth, engine): run_task(
                             *item, build, env, args.timeout)))

    def done(job, result):
        results[job['name']] = result

    run_tests.run_jobs(jobs, args.jobs, done)
    if args.record:
        run_tests.write_costs(run_tests.COSTS, 'formal', {
            name: result[2] for name, result in results.items() if isinstance(result, tuple)})
    passed = 0
    failed = 0
    for job in jobs:
        result = results[job['name']]
        ok, line = result[:2] if isinstance(result, tuple) else (
            False, 'FAIL %-24s runner error: %s' % (job['name'], result))
        print(line, flush=True)
        if ok:
            passed += 1
        else:
            failed += 1
    if exported:
        shutil.rmtree(os.path.dirname(exported))
    if not work:
        failed += 1
        print('FAIL no formal task selected')
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
