#!/usr/bin/env python3
import argparse
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests as rt  # noqa: E402

TESTS = ('top_random_traffic', 'top_random_traffic_large')


def seed_list(text):
    """Seeds from words such as '11-48' or '11,17 24'."""
    seeds = []
    for word in text.replace(',', ' ').split():
        low, _, high = word.partition('-')
        seeds += range(int(low), int(high or low) + 1)
    return seeds


def generate(test, seed, work, timeout):
    """Generator of one seed in its work folder, with the model on one worker process."""
    env = dict(rt.SCRIPT_ENV, FG_RANDOM_SEED=str(seed), FG_MODEL_JOBS='1')
    log_path = os.path.join(work, 'generator.log')
    with open(log_path, 'w') as log:
        gen = subprocess.Popen([sys.executable, test['gen'], work], stdout=log,
                               stderr=subprocess.STDOUT, cwd=work, env=env,
                               start_new_session=True)
        returncode, cpu = rt.Deadline(gen, timeout, group=True).reap()
    return returncode, cpu, log_path


def last_line(path):
    with open(path, errors='replace') as handle:
        lines = [line.strip() for line in handle if line.strip()]
    return lines[-1] if lines else 'no output'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seeds', default='11-48')
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--build', default=os.path.join(rt.ROOT, 'build', 'regress'))
    parser.add_argument('--timeout', type=int, default=2400)
    parser.add_argument('--generate-only', action='store_true',
                        help='run the stimulus generators alone, without the simulator')
    args = parser.parse_args()
    sim = os.environ.get('SIM')
    if not sim and not args.generate_only:
        print('SIM is not set: no simulator command template')
        print('0 passed, 1 failed')
        return 1
    shared = shlex.split(os.environ.get('SIM_SHARED', ''))
    manifest = {t['name']: t for t in rt.read_manifests('dv/top/tests.txt')}
    missing = [name for name in TESTS if name not in manifest]
    if missing:
        print('not in the manifest: %s' % ' '.join(missing))
        print('0 passed, 1 failed')
        return 1
    seeds = seed_list(args.seeds)
    build_root = os.path.abspath(args.build)
    shared_root = os.path.join(build_root, 'shared')
    shutil.rmtree(shared_root, ignore_errors=True)

    # The first run of a build to reach its simulation compiles the build, and the others
    # of that build wait for it, so that the shared compile is never written twice.
    locks = {name: threading.Lock() for name in TESTS}
    compiled = set()
    jobs = []
    for seed in seeds:
        for name in TESTS:
            test = dict(manifest[name], name=os.path.join(str(seed), name))
            jobs.append(dict(name=test['name'], seed=seed, base=name, test=test, cost=0))

    def simulate(test):
        words = []
        if shared and rt.build_name(test):
            folder = os.path.join(shared_root, rt.build_name(test))
            os.makedirs(folder, exist_ok=True)
            words = [word.format(build=folder) for word in shared]
        return rt.run_one(dict(test, gen=None), sim, build_root, args.timeout, words)

    def run(job):
        test, seed = job['test'], job['seed']
        work = os.path.join(build_root, test['name'])
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        start = time.time()
        returncode, _, log_path = generate(test, seed, work, args.timeout)
        if returncode != 0:
            why = 'generator time-out' if returncode is None else \
                'generator failed: %s' % last_line(log_path)
            return False, why, log_path, time.time() - start
        if args.generate_only:
            return True, '', log_path, time.time() - start
        if job['base'] not in compiled:
            with locks[job['base']]:
                if job['base'] not in compiled:
                    ok, why, log_path, _ = simulate(test)
                    if why != 'build error':
                        compiled.add(job['base'])
                    return ok, why, log_path, time.time() - start
        ok, why, log_path, _ = simulate(test)
        return ok, why, log_path, time.time() - start

    counts = dict(passed=0, failed=0)

    def done(job, result):
        if isinstance(result, Exception):
            counts['failed'] += 1
            print('FAIL  seed %-3d %-26s runner error: %s' % (job['seed'], job['base'], result),
                  flush=True)
            return
        ok, why, log_path, took = result
        counts['passed' if ok else 'failed'] += 1
        text = '' if ok else ' %s (%s)' % (why, os.path.relpath(log_path, rt.ROOT))
        print('%-5s seed %-3d %-26s %7.1fs%s' % ('PASS' if ok else 'FAIL', job['seed'],
                                                 job['base'], took, text), flush=True)

    for job in jobs:
        job['run'] = lambda job=job: run(job)
    rt.run_jobs(jobs, args.jobs, done)
    if not jobs:
        counts['failed'] += 1
        print('no seeds given')
    print('%d passed, %d failed' % (counts['passed'], counts['failed']))
    return 1 if counts['failed'] else 0


if __name__ == '__main__':
    sys.exit(main())
