#!/usr/bin/env python3
"""Run the testbench manifests and print one closing count."""
import argparse
import fcntl
import glob
import heapq
import itertools
import os
import re
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_ERROR = re.compile(r'^\S+:\d+:(\d+:)? (error|%Error)', re.MULTILINE)
COSTS = os.path.join(ROOT, 'dv', 'test_costs.txt')
COLUMNS = ('test', 'coverage', 'formal')
UNKNOWN_COST = 3600.0  # seconds assumed for a job missing from the cost table
CHECK_SCRIPT = os.path.join(ROOT, 'dv', 'top', 'check_records.py')
CONTEXT_FILE = 'contexts.pkl'  # written by a generator whose results are checked after the run
RECORDS_FILE = 'records.txt'  # every record the testbench read


def read_manifests(pattern, root=ROOT):
    tests = []
    for path in sorted(glob.glob(os.path.join(root, pattern), recursive=True)):
        base = os.path.dirname(os.path.abspath(path))
        with open(path) as handle:
            for line in handle:
                line = line.split('#', 1)[0].strip()
                if not line:
                    continue
                fields = shlex.split(line)
                name, top, filelist = fields[:3]
                gen = None
                init = None
                limit = None
                plusargs = []
                for word in fields[3:]:
                    if word.startswith('gen='):
                        gen = os.path.join(base, word[4:])
                    elif word.startswith('init='):
                        init = word[5:]
                    elif word.startswith('timeout='):
                        limit = int(word[8:])
                    else:
                        plusargs.append(word)
                tests.append(dict(name=name, top=top, filelist=os.path.join(base, filelist),
                                  gen=gen, init=init, plusargs=plusargs, timeout=limit))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith('#'):
                    name, _, reason = line.partition(' ')
                    known[name] = reason.strip()
    return known


# COST TABLE

def read_costs(path, column):
    """CPU seconds of each job in one column of the table, '-' where it has none."""
    costs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 1 + len(COLUMNS) and words[1 + COLUMNS.index(column)] != '-':
                    costs[words[0]] = float(words[1 + COLUMNS.index(column)])
    return costs


def write_costs(path, column, measured):
    """Put measured seconds into one column of the table, under a lock against other runs."""
    with open(path, 'a+') as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        handle.seek(0)
        rows = {}
        for line in handle:
            words = line.split()
            if len(words) == 1 + len(COLUMNS):
                rows[words[0]] = words[1:]
        for name, seconds in measured.items():
            rows.setdefault(name, ['-'] * len(COLUMNS))[COLUMNS.index(column)] = '%.1f' % seconds
        width = max(len(name) for name in rows)
        handle.seek(0)
        handle.truncate()
        for name in sorted(rows):
            handle.write('%-*s %s\n' % (width, name, ' '.join('%8s' % v for v in rows[name])))


# JOB SLOTS

class Slots:
    """Job slots, taken from make's job server when the run is part of a parallel make."""

    def __init__(self):
        match = re.search(r'--jobserver-auth=fifo:(\S+)', os.environ.get('MAKEFLAGS', ''))
        self.fifo = None
        if match and os.path.exists(match.group(1)):
            # A descriptor of our own, so that only this process reads it without waiting.
            self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
        self.own = True  # make started this process on one slot of its own
        self.lock = threading.Lock()

    def take(self):
        """Wait for a slot and return its token, empty for the process's own slot."""
        while True:
            with self.lock:
                if self.fifo is None or self.own:
                    self.own = False
                    return b''
            # The wait is short, because the own slot can come back while it lasts.
            select.select([self.fifo], [], [], 0.2)
            try:
                return os.read(self.fifo, 1)
            except BlockingIOError:
                pass

    def give(self, token):
        if token:
            os.write(self.fifo, token)
        else:
            with self.lock:
                self.own = True


def run_jobs(jobs, workers, done):
    """Run every job once the job named in its 'after' has finished.

    A ready job with the longest remaining chain of cost starts first, and
    done(job, result) is called as each finishes. A job that raises still
    releases the jobs that wait on it, with the error as its result.
    """
    names = {job['name'] for job in jobs}
    waiting = {}
    for job in jobs:
        waiting.setdefault(job.get('after') if job.get('after') in names else None,
                           []).append(job)
    rank = {}

    def rank_of(job):
        if job['name'] not in rank:
            rank[job['name']] = job['cost'] + max(
                [rank_of(other) for other in waiting.get(job['name'], [])], default=0)
        return rank[job['name']]

    order = itertools.count()
    ready = [(-rank_of(job), next(order), job) for job in waiting.get(None, [])]
    heapq.heapify(ready)
    left = len(jobs)
    faults = []
    slots = Slots()
    changed = threading.Condition()

    def worker():
        nonlocal left
        while True:
            with changed:
                while not ready and left:
                    changed.wait()
                if not ready:
                    return
                job = heapq.heappop(ready)[2]
            token = slots.take()
            try:
                result = job['run']()
            except Exception as error:  # noqa: BLE001 (the job's result)
                result = error
            finally:
                slots.give(token)
            with changed:
                try:
                    done(job, result)
                except Exception as error:  # noqa: BLE001 (raised once all have ended)
                    faults.append(error)
                for other in waiting.get(job['name'], []):
                    heapq.heappush(ready, (-rank_of(other), next(order), other))
                left -= 1
                changed.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, min(workers, len(jobs))))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if faults:
        raise faults[0]


# ONE TEST

LOG_LIMIT = 20 * 1024 * 1024  # bytes of simulator output kept per test


class Deadline:
    """Kills a process, or its whole process group, that runs past its time."""

    def __init__(self, proc, timeout, group=False):
        self.proc = proc
        self.kill = os.killpg if group else os.kill
        self.lock = threading.Lock()
        self.expired = self.reaped = False
        self.timer = threading.Timer(timeout, self.expire)
        self.timer.start()

    def expire(self):
        with self.lock:
            if not self.reaped:
                self.expired = True
                try:
                    self.kill(self.proc.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

    def reap(self):
        """Exit code, None after a time-out, and the CPU seconds of the process."""
        _, status, usage = os.wait4(self.proc.pid, 0)
        with self.lock:
            self.reaped = True
        self.timer.cancel()
        self.proc.returncode = os.waitstatus_to_exitcode(status)
        return None if self.expired else self.proc.returncode, usage.ru_utime + usage.ru_stime


def run_logged(cmd, work, log, timeout, env=None):
    """Run cmd, keep the first LOG_LIMIT bytes of its output, and scan all of it."""
    seen = dict(passed=False, failed=False, build_error=False, timed=False)
    kept = 0
    with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=work,
                          env=env, text=True, errors='replace') as proc:
        deadline = Deadline(proc, timeout)
        for line in proc.stdout:
            if 'TEST PASSED' in line:
                seen['passed'] = True
            if 'TEST FAILED' in line:
                seen['failed'] = True
            if BUILD_ERROR.match(line):
                seen['build_error'] = True
            if 'Time:' in line:
                seen['timed'] = True
            if kept < LOG_LIMIT:
                log.write(line)
                kept += len(line)
        returncode, cpu = deadline.reap()
    return returncode, seen, cpu


# Numeric libraries of the model run one thread each, so that the model gives the
# same figures on every machine and a run never loads more cores than it has slots.
SCRIPT_ENV = dict(os.environ, OPENBLAS_NUM_THREADS='1', OMP_NUM_THREADS='1',
                  MKL_NUM_THREADS='1')


def generate(test, work, log, timeout):
    """Run the test's generator in work and return its exit code and CPU seconds."""
    # The generator runs in a process group of its own, so that a time-out also
    # stops the worker processes of the model.
    gen = subprocess.Popen([sys.executable, test['gen'], work], stdout=log,
                           stderr=subprocess.STDOUT, cwd=work, env=SCRIPT_ENV,
                           start_new_session=True)
    return Deadline(gen, timeout, group=True).reap()


def shared_stimulus(test, folder, work, log, timeout):
    """Copy a test's stimulus and generator output from folder into work.

    The first runner to ask generates them there, under a lock, and every
    later runner of the same folder copies the same files.
    """
    target = os.path.join(os.path.abspath(folder), test['name'])
    os.makedirs(os.path.dirname(target), exist_ok=True)
    cpu = 0.0
    with open(target + '.lock', 'w') as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not os.path.exists(target + '.status'):
            shutil.rmtree(target, ignore_errors=True)
            os.makedirs(target)
            with open(target + '.log', 'w') as output:
                returncode, cpu = generate(test, target, output, timeout)
            with open(target + '.status', 'w') as status:
                status.write('%s\n' % returncode)
        with open(target + '.status') as status:
            returncode = status.read().strip()
    with open(target + '.log', errors='replace') as output:
        shutil.copyfileobj(output, log)
    if returncode != '0':
        return None if returncode == 'None' else int(returncode), cpu
    shutil.copytree(target, work, dirs_exist_ok=True)
    return 0, cpu


def run_one(test, sim, build_root, timeout, shared=(), stimulus=None, check=True):
    """Generate the stimulus, simulate one test, and check its results' counts, sources
    and polarization on the records it read where the generator left their contexts.

    Returns whether it passed, why not, its log and the CPU seconds it took.
    shared holds the simulator words that keep its compile in a folder that
    other tests of the same top reuse. With a stimulus folder, the generator
    output is taken from there, where another runner may have left it. Without
    check the results are not checked after the run.
    """
    timeout = test.get('timeout') or timeout  # a manifest's own limit wins
    work = os.path.abspath(os.path.join(build_root, test['name']))
    os.makedirs(work, exist_ok=True)
    log_path = os.path.join(work, 'sim.log')
    cpu = 0.0
    # Files of an earlier run would let the check after this one read stale records.
    for name in (CONTEXT_FILE, RECORDS_FILE):
        if os.path.exists(os.path.join(work, name)):
            os.remove(os.path.join(work, name))
    with open(log_path, 'w') as log:
        if test['gen']:
            if stimulus:
                returncode, cpu = shared_stimulus(test, stimulus, work, log, timeout)
            else:
                returncode, cpu = generate(test, work, log, timeout)
            if returncode != 0:
                return False, 'stimulus generator failed', log_path, cpu
            log.flush()
        env = None
        if test['top'] == 'py':
            cmd = [sys.executable, test['filelist'], work] + test['plusargs']
            env = SCRIPT_ENV
        else:
            if test.get('init') == 'random':
                sim = os.environ.get('SIM_RANDOM_INIT', '')
                if not sim:
                    return False, 'SIM_RANDOM_INIT is not set', log_path, cpu
            words = shlex.split(sim) + list(shared)
            cmd = [word.format(filelist=test['filelist'], top=test['top'], work=work)
                   for word in words] + ['+work=' + work] + test['plusargs']
        returncode, seen, used = run_logged(cmd, work, log, timeout, env)
    cpu += used
    if returncode is None:
        return False, 'wall-clock time-out', log_path, cpu
    if returncode != 0:
        if seen['build_error'] and not seen['timed']:
            return False, 'build error', log_path, cpu
        return False, 'simulator exit %d' % returncode, log_path, cpu
    if test['top'] == 'py':
        return True, '', log_path, cpu
    if not seen['passed']:
        return False, 'no pass line', log_path, cpu
    if seen['failed']:
        return False, 'fail line', log_path, cpu
    if check and os.path.exists(os.path.join(work, CONTEXT_FILE)):
        with open(log_path, 'a') as log:
            returncode, _, used = run_logged([sys.executable, CHECK_SCRIPT, work], work, log,
                                             timeout, SCRIPT_ENV)
        cpu += used
        if returncode is None:
            return False, 'condition check time-out', log_path, cpu
        if returncode != 0:
            return False, 'condition check failed', log_path, cpu
    return True, '', log_path, cpu


# SHARED BUILDS

def build_name(test):
    """Folder name of the compile that a test can share, None for a script test."""
    if test['top'] == 'py':
        return None
    where = os.path.relpath(os.path.dirname(os.path.normpath(test['filelist'])), ROOT)
    return '%s.%s%s' % (where.replace('/', '_').replace('.', '_'), test['top'],
                        '.' + test['init'] if test.get('init') else '')


def plan(tests, costs, run, shared):
    """Jobs of a run, with the cheapest test of each build ahead of the rest.

    That test compiles the build, and the others of its top start once it has
    finished, so that they find the compile rather than each making their own.
    """
    jobs = []
    builders = {}
    for test in sorted(tests, key=lambda test: costs.get(test['name'], UNKNOWN_COST)):
        name = build_name(test) if shared else None
        jobs.append(dict(name=test['name'], test=test, after=builders.get(name),
                         cost=costs.get(test['name'], UNKNOWN_COST),
                         run=lambda test=test: run(test)))
        if name is not None:
            builders.setdefault(name, test['name'])
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--manifests', default='dv/**/tests.txt')
    parser.add_argument('--known', default=os.path.join(ROOT, 'dv', 'known_failures.txt'))
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'test'))
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--only', default='')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--costs', default=COSTS, help='table of CPU seconds that orders the run')
    parser.add_argument('--record', action='store_true',
                        help='write the CPU seconds of this run into the cost table')
    parser.add_argument('--stimulus', help='folder of generator output shared with other runs')
    args = parser.parse_args()
    sim = os.environ.get('SIM')
    if not sim:
        print('SIM is not set: no simulator command template')
        print('0 passed, 1 failed')
        return 1
    tests = read_manifests(args.manifests)
    if args.only:
        tests = [t for t in tests if args.only in t['name']]
    known = read_known(args.known)
    costs = read_costs(args.costs, 'test')
    shared = shlex.split(os.environ.get('SIM_SHARED', ''))
    shared_root = os.path.abspath(os.path.join(args.build, 'shared'))
    # A compile kept from an earlier run is never reused.
    shutil.rmtree(shared_root, ignore_errors=True)

    def run(test):
        words = []
        if shared and build_name(test):
            folder = os.path.join(shared_root, build_name(test))
            os.makedirs(folder, exist_ok=True)
            words = [word.format(build=folder) for word in shared]
        start = time.time()
        return run_one(test, sim, args.build, args.timeout, words,
                       args.stimulus) + (time.time() - start,)

    counts = dict(passed=0, failed=0, expected=0)
    measured = {}

    def done(job, result):
        name = job['name']
        if isinstance(result, Exception):
            # A fault of the runner fails the run, even for a test listed as known.
            counts['failed'] += 1
            print('FAIL  %-40s runner error: %s' % (name, result), flush=True)
            return
        ok, why, log_path, cpu, took = result
        measured[name] = cpu
        rel = os.path.relpath(log_path, ROOT)
        if ok:
            counts['passed'] += 1
            note = ' (listed as known failure, now passes)' if name in known else ''
            print('PASS  %-40s %6.1fs%s' % (name, took, note), flush=True)
        elif name in known:
            counts['expected'] += 1
            print('KNOWN %-40s %6.1fs %s: %s (%s)' % (name, took, why, known[name], rel),
                  flush=True)
        else:
            counts['failed'] += 1
            print('FAIL  %-40s %6.1fs %s (%s)' % (name, took, why, rel), flush=True)

    run_jobs(plan(tests, costs, run, bool(shared)), args.jobs, done)
    if args.record and measured:
        write_costs(args.costs, 'test', measured)
    if not tests:
        counts['failed'] += 1
        print('no tests found')
    print('known failures: %d' % counts['expected'])
    print('%d passed, %d failed' % (counts['passed'], counts['failed']))
    return 1 if counts['failed'] else 0


if __name__ == '__main__':
    sys.exit(main())
