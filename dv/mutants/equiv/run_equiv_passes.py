#!/usr/bin/env python3
"""Prove rows of the mutation table equivalent to the design.

Each row of equiv_passes.tsv names a fault of the mutation table, the Yosys script
that compares the design (gold) with a copy that carries the fault (gate),
the builds to prove it for and the source files. A row counts as equivalent
only when the script exits 0 and reports every pair proved, for every build.
"""
import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'mutants'))
import run_mutants  # noqa: E402

ROWS = os.path.join(HERE, 'equiv_passes.tsv')
PROVED = 'Equivalence successfully proven!'


def read_rows():
    rows = []
    with open(ROWS) as handle:
        for line in handle:
            if line.strip() and not line.startswith('#'):
                location, config, builds, files = line.rstrip('\n').split('\t')
                rows.append(dict(location=location, config=config, builds=builds.split(),
                                 files=files.split()))
    return rows


def copy_tree(dest):
    for name in ('rtl', 'syn'):
        shutil.copytree(os.path.join(ROOT, name), os.path.join(dest, name),
                        ignore=shutil.ignore_patterns('__pycache__'))


def prove(row, fault, build, timeout):
    """Return (proved, reason) for one row."""
    name = os.path.basename(row['location']).replace('.', '_').replace(':', '_')
    work = os.path.join(build, name)
    shutil.rmtree(work, ignore_errors=True)
    gold = os.path.join(work, 'gold')
    gate = os.path.join(work, 'gate')
    copy_tree(gold)
    os.makedirs(gate)
    # run_mutants.apply copies rtl and dv and edits the row's line.
    if not run_mutants.apply(gate, fault):
        return False, 'line text no longer matches'
    shutil.copytree(os.path.join(ROOT, 'syn'), os.path.join(gate, 'syn'))
    with open(os.path.join(HERE, row['config'])) as handle:
        template = handle.read()
    for n in row['builds']:
        config = template.format(
            n=n,
            gold_files=' '.join(os.path.join(gold, f) for f in row['files']),
            gate_files=' '.join(os.path.join(gate, f) for f in row['files']))
        path = os.path.join(work, 'n%s.ys' % n)
        with open(path, 'w') as handle:
            handle.write(config)
        log = os.path.join(work, 'n%s.log' % n)
        try:
            with open(os.path.join(work, 'n%s.out' % n), 'w') as out:
                code = subprocess.run(['yosys', '-q', '-l', log, path], stdout=out,
                                      stderr=subprocess.STDOUT, cwd=work,
                                      timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, 'N = %s: time-out after %d s' % (n, timeout)
        with open(log) as handle:
            text = handle.read()
        if code != 0 or PROVED not in text:
            return False, 'N = %s: not proved (exit %d, %s)' % (n, code, os.path.relpath(log, ROOT))
    return True, 'N = %s' % ', '.join(row['builds'])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'equiv'))
    parser.add_argument('--timeout', type=int, default=3600)
    parser.add_argument('locations', nargs='*', help='rows to prove, all rows if none')
    args = parser.parse_args()
    faults = {row['location']: row for row in run_mutants.read_rows()}
    rows = [row for row in read_rows() if not args.locations or row['location'] in args.locations]
    if not rows:
        print('no rows to prove')
        return 1
    failed = 0
    for row in rows:
        if row['location'] not in faults:
            proved, why = False, 'not in the mutation table'
        else:
            proved, why = prove(row, faults[row['location']], os.path.abspath(args.build),
                                args.timeout)
        failed += not proved
        print('%-12s %-34s %s' % ('EQUIVALENT' if proved else 'NOT PROVED', row['location'], why),
              flush=True)
    print('%d proved, %d failed' % (len(rows) - failed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
