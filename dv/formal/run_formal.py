#!/usr/bin/env python3
"""Run every formal job of dv/formal and print one line per task."""
import argparse
import concurrent.futures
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


def read_tasks(path):
    """Task names of a job file with the mode and depth of each."""
    tasks = []
    options = {}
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
                tasks.append(line.split()[0])
            elif section == 'options':
                scope, _, rest = line.rpartition(': ')
                key, _, value = (rest if scope else line).partition(' ')
                options.setdefault(scope or '*', {})[key] = value.strip()
    result = []
    for task in tasks or ['']:
        merged = dict(options.get('*', {}))
        merged.update(options.get(task, {}))
        result.append((task, merged.get('mode', 'bmc'), int(merged.get('depth', '20'))))
    return result


def export_rtl(rev, build):
    """Unpack rtl/ of a git revision into a fresh folder of the build."""
    target = tempfile.mkdtemp(prefix='rtl-' + re.sub(r'[^\w.-]', '_', rev) + '-', dir=build)
    archive = subprocess.run(['git', '-C', ROOT, 'archive', rev, 'rtl'],
                             stdout=subprocess.PIPE, check=True)
    subprocess.run(['tar', '-x', '-C', target], input=archive.stdout, check=True)
    return os.path.join(target, 'rtl')


def covered(workdir):
    """Reached and total cover statements of a cover task."""
    reached = 0
    total = 0
    log = os.path.join(workdir, 'logfile.txt')
    if os.path.exists(log):
        with open(log) as handle:
            text = handle.read()
        reached = len(set(re.findall(r'reached cover statement (\S+)', text)))
        total = reached + len(set(re.findall(r'unreached cover statement (\S+)', text)))
    return reached, total


def run_task(job, task, mode, depth, build, env, timeout):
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
    if mode == 'prove':
        what = 'proved' if passed else 'not proved (%s)' % status
    elif mode == 'cover':
        reached, total = covered(workdir)
        what = '%d of %d cover statements reached within depth %d' % (reached, total, depth)
        passed = passed and total > 0 and reached == total
    else:
        what = ('bounded at depth %d' % depth) if passed else ('failed (%s)' % status)
    return passed, '%s %-24s %s, %.0f s' % ('PASS' if passed else 'FAIL', name, what, seconds)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'formal'))
    parser.add_argument('--rev', help='take rtl/ from this git revision instead of the work tree')
    parser.add_argument('--only', action='append', default=[],
                        help='job or job_task name, may be repeated')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 1)
    parser.add_argument('--timeout', type=int, default=600, help='seconds per task')
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    env = dict(os.environ)
    exported = export_rtl(args.rev, build) if args.rev else None
    env['FG_RTL'] = exported or os.path.join(ROOT, 'rtl')
    env.setdefault('TMPDIR', '/tmp')

    work = []
    for job in sorted(glob.glob(os.path.join(HERE, '*.sby'))):
        base = os.path.splitext(os.path.basename(job))[0]
        for task, mode, depth in read_tasks(job):
            name = base + ('_' + task if task else '')
            if args.only and base not in args.only and name not in args.only:
                continue
            work.append((job, task, mode, depth))

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_task, job, task, mode, depth, build, env, args.timeout)
                   for job, task, mode, depth in work]
        for future in futures:
            ok, line = future.result()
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
