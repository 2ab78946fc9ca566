#!/usr/bin/env python3
"""Run the testbench manifests and print one closing count."""
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_ERROR = re.compile(r'^\S+:\d+:(\d+:)? (error|%Error)', re.MULTILINE)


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


LOG_LIMIT = 20 * 1024 * 1024  # bytes of simulator output kept per test


def run_logged(cmd, work, log, timeout):
    """Run cmd, keep the first LOG_LIMIT bytes of its output, and scan all of it."""
    seen = dict(passed=False, failed=False, build_error=False, timed=False)
    kept = 0
    with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, cwd=work,
                          text=True, errors='replace') as proc:
        expired = threading.Event()

        def expire():
            expired.set()
            proc.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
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
        proc.wait()
        timer.cancel()
        if expired.is_set():
            return None, seen
    return proc.returncode, seen


def run_one(test, sim, build_root, timeout):
    timeout = test.get('timeout') or timeout  # a manifest's own limit wins
    work = os.path.abspath(os.path.join(build_root, test['name']))
    os.makedirs(work, exist_ok=True)
    log_path = os.path.join(work, 'sim.log')
    with open(log_path, 'w') as log:
        if test['gen']:
            # The generator runs in a process group of its own, so that a time-out also
            # stops the worker processes of the model.
            gen = subprocess.Popen([sys.executable, test['gen'], work], stdout=log,
                                   stderr=subprocess.STDOUT, cwd=work, start_new_session=True)
            try:
                gen.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                os.killpg(gen.pid, signal.SIGKILL)
                gen.wait()
                return False, 'stimulus generator failed', log_path
            if gen.returncode != 0:
                return False, 'stimulus generator failed', log_path
            log.flush()
        if test['top'] == 'py':
            cmd = [sys.executable, test['filelist'], work] + test['plusargs']
        else:
            if test.get('init') == 'random':
                sim = os.environ.get('SIM_RANDOM_INIT', '')
                if not sim:
                    return False, 'SIM_RANDOM_INIT is not set', log_path
            words = shlex.split(sim)
            cmd = [word.format(filelist=test['filelist'], top=test['top'], work=work)
                   for word in words] + ['+work=' + work] + test['plusargs']
        returncode, seen = run_logged(cmd, work, log, timeout)
    if returncode is None:
        return False, 'wall-clock time-out', log_path
    if returncode != 0:
        if seen['build_error'] and not seen['timed']:
            return False, 'build error', log_path
        return False, 'simulator exit %d' % returncode, log_path
    if test['top'] == 'py':
        return True, '', log_path
    if not seen['passed']:
        return False, 'no pass line', log_path
    if seen['failed']:
        return False, 'fail line', log_path
    return True, '', log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--manifests', default='dv/**/tests.txt')
    parser.add_argument('--known', default=os.path.join(ROOT, 'dv', 'known_failures.txt'))
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'test'))
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--only', default='')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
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
    passed = failed = expected = 0

    def timed(test):
        start = time.time()
        return run_one(test, sim, args.build, args.timeout) + (time.time() - start,)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = pool.map(timed, tests)
        for test, (ok, why, log_path, took) in zip(tests, outcomes):
            rel = os.path.relpath(log_path, ROOT)
            if ok:
                passed += 1
                note = ' (listed as known failure, now passes)' if test['name'] in known else ''
                print('PASS  %-40s %6.1fs%s' % (test['name'], took, note), flush=True)
            elif test['name'] in known:
                expected += 1
                print('KNOWN %-40s %6.1fs %s: %s (%s)' % (test['name'], took, why,
                                                         known[test['name']], rel), flush=True)
            else:
                failed += 1
                print('FAIL  %-40s %6.1fs %s (%s)' % (test['name'], took, why, rel), flush=True)
    if not tests:
        failed += 1
        print('no tests found')
    print('known failures: %d' % expected)
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
