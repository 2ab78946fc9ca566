#!/usr/bin/env python3
import os
import pickle
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fg_top as ft  # noqa: E402
from fg_top import fm  # noqa: E402
import fg_accept as fa  # noqa: E402


class Unparsed(Exception):
    pass


def read_records(path, build):
    """Decoded records that the testbench read after its last reset, in reading order."""
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if words == ['reset']:
                records = []
                continue
            if len(words) != 1 + fm.record_beats(build):
                raise Unparsed('line %d of %s has %d words, expected %d'
                               % (number, path, len(words), 1 + fm.record_beats(build)))
            try:
                record = fm.decode_memory(build, words[1:])
                seq = int(words[0], 16)
            except ValueError as error:
                raise Unparsed('line %d of %s: %s' % (number, path, error))
            if record['seq'] != seq:
                raise Unparsed('line %d of %s: seq %d read from the ring slot of seq %d'
                               % (number, path, record['seq'], seq))
            records.append(record)
    return records


def seeds_of(record, earlier):
    """Seeds of a track record: the sources of the block's own record that its seed field
    names, none where no record of that number was read since reset."""
    seed = earlier.get(record['seed_seq'])
    if seed is None:
        return []
    count = min(seed['sources'], len(seed['az']))
    return list(zip(seed['az'][:count], seed['el'][:count]))


def result_problems(job):
    """Problems, misses and whether a hold applied, for one result."""
    build, context, record, seeds, claim, hold = job
    found = fa.check_result(context, record, seeds)
    if claim is not None:
        found += ft.claim_problems(build, claim, record)
    missed, applied = [], False
    if hold is not None:
        wrong, missed, applied = ft.hold_problems(hold, record)
        found += wrong
    return found, missed, applied


def subspace_held(context, record):
    """Whether some subspace of the record's r holds its codes and positions."""
    turns = [variant[3] for variant in context.variants if variant[0].dim == record['dim']]
    return not turns or any(turn is not None for turn in turns)


def check(work):
    with open(os.path.join(work, ft.CONTEXT_FILE), 'rb') as handle:
        saved = pickle.load(handle)
    build = fm.BUILDS[saved['build']]
    records = read_records(os.path.join(work, ft.RECORDS_FILE), build)
    problems = []
    if len(records) != saved['records']:
        problems.append('%d records read, %d expected' % (len(records), saved['records']))
    earlier = {}
    jobs = []
    for record in records:
        seq = record['seq']
        context = saved['contexts'].get(seq)
        if context is not None:
            seeds = seeds_of(record, earlier) if context.desc.track else None
            jobs.append((build, context, record, seeds, saved['claims'].get(seq),
                         saved['holds'].get(seq)))
        earlier[seq] = record
    held = 0
    misses = []
    for job, (found, missed, applied) in zip(jobs, fm.map_results(result_problems, jobs)):
        seq = job[2]['seq']
        problems += ['seq %d: %s' % (seq, text) for text in found]
        misses += ['seq %d: %s' % (seq, text) for text in missed]
        held += applied
        if job[5] is not None and not applied:
            print('seq %d: not the model\'s own sources, so not held to the reference' % seq)
    checked = len(jobs)
    loose = sum(1 for job in jobs if not subspace_held(job[1], job[2]))
    missing = sorted(set(saved['contexts']) - {r['seq'] for r in records})
    problems += ['seq %d: never read' % seq for seq in missing]
    limit = saved['miss_limit']
    for text in misses:
        print('CHECK_MISS %s' % text)
    if saved['holds']:
        print('%d of %d held results held to their reference, %d sources missed it, %s allowed'
              % (held, len(saved['holds']), len(misses), 'none' if limit is None else limit))
    if len(misses) > (limit or 0):
        problems.append('%d sources missed their reference' % len(misses))
    for text in problems:
        print('CHECK_ERROR %s' % text)
    print('condition check: %d records read, %d results checked (%d with the subspace not '
          'held), %d problems' % (len(records), checked, loose, len(problems)))
    return 1 if problems else 0


def main(argv):
    if len(argv) != 2:
        print('usage: check_records.py <work folder>')
        return 2
    try:
        return check(argv[1])
    except (OSError, Unparsed, pickle.UnpicklingError, EOFError) as error:
        print('CHECK_ERROR %s' % error)
        print('condition check: not run')
        return 1


if __name__ == '__main__':
    sys.exit(main(sys.argv))
