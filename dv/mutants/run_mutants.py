#!/usr/bin/env python3
"""Apply each fault of the mutation table to a copy of the tree and run its test."""
import argparse
import os
import shutil
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
import run_tests  # noqa: E402

TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')
WAIVED = os.path.join(ROOT, 'dv', 'mutants', 'waived.txt')
SURVIVORS = os.path.join(ROOT, 'dv', 'mutants', 'survivors.txt')
NO_KILL = ('build error', 'wall-clock time-out', 'stimulus generator failed')


def read_rows():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.strip() and not line.startswith('#'):
                location, kind, operator, old, new, test = line.rstrip('\n').split('\t')
                rows.append(dict(location=location, kind=kind, operator=operator, old=old,
                                 new=new, test=test))
    return rows


def apply(dest, row):
    for name in ('rtl', 'dv'):
        shutil.copytree(os.path.join(ROOT, name), os.path.join(dest, name),
                        ignore=shutil.ignore_patterns('__pycache__'))
    rel, number = row['location'].rsplit(':', 1)
    path = os.path.join(dest, rel)
    with open(path) as handle:
        lines = handle.readlines()
    # The recorded line number is a hint: the row follows its text when lines
    # above it move.
    matches = [i for i, line in enumerate(lines) if line.strip() == row['old']]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - (int(number) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row['new'] + '\n'
    with open(path, 'w') as handle:
        handle.writelines(lines)
    return True


def run_row(number, row, sim, build, timeout, test_name=None, stimulus=None):
    dest = os.path.join(build, 'm%02d' % number)
    shutil.rmtree(dest, ignore_errors=True)
    os.makedirs(dest)
    try:
        if not apply(dest, row):
            return 'STALE', 'line text no longer matches'
        tests = [test for test in run_tests.read_manifests('dv/**/tests.txt', dest)
                 if test['name'] == (test_name or row['test'])]
        if not tests:
            return 'NO TEST', row['test']
        ok, why, _, _ = run_tests.run_one(tests[0], sim, os.path.join(dest, 'build'), timeout,
                                          stimulus=stimulus)
        if not ok and why not in NO_KILL:
            return 'KILLED', why
        if not ok:
            return 'NO KILL', why
        return 'SURVIVED', ''
    finally:
        shutil.rmtree(dest, ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'mutants'))
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--stimulus', help='folder of generator output shared with other runs')
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    sim = os.environ.get('SIM')
    if not sim:
        print('SIM is not set: no simulator command template')
        return 1
    if not os.path.exists(TABLE):
        print('mutation table missing')
        return 1
    rows = read_rows()
    waived = run_tests.read_known(WAIVED)
    listed = run_tests.read_known(SURVIVORS)
    costs = run_tests.read_costs(run_tests.COSTS, 'test')
    outcomes = [None] * len(rows)

    def done(job, result):
        outcomes[job['number']] = (('ERROR', 'runner error: %s' % result)
                                   if isinstance(result, Exception) else result)

    run_tests.run_jobs([dict(name='m%02d' % number, number=number,
                             cost=costs.get(row['test'], run_tests.UNKNOWN_COST),
                             run=lambda number=number, row=row: run_row(
                                 number, row, sim, args.build, args.timeout,
                                 stimulus=args.stimulus))
                        for number, row in enumerate(rows)], args.jobs, done)
    killed = survived = known = 0
    for row, (verdict, why) in zip(rows, outcomes):
        if verdict != 'KILLED' and row['location'] in waived:
            verdict, why = 'WAIVED', waived[row['location']]
        if verdict == 'SURVIVED' and row['location'] in listed:
            verdict, why = 'LISTED', listed[row['location']]
        if verdict in ('KILLED', 'WAIVED'):
            killed += 1
        elif verdict == 'LISTED':
            known += 1
        else:
            survived += 1
        print('%-8s %-34s %-16s %-24s %s' % (verdict, row['location'], row['operator'],
                                             row['test'], why))
    print('mutants: %d killed or waived, %d listed survivors, %d not killed' % (killed, known,
                                                                               survived))
    return 1 if survived else 0


if __name__ == '__main__':
    sys.exit(main())
