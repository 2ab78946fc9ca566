#!/usr/bin/env python3
"""Check a row of the mutation table against the design from reset, in a miter of both."""
import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'mutants'))
import run_mutants  # noqa: E402

# Each miter: the row, its model-check settings, its harness, the instance of
# the faulty unit in the harness, the harness parameters, the sources both
# sides share, and the unit's sources, whose modules the faulty side renames.
MITERS = {
    'rtl/couple/fg_couple.sv:47': dict(
        config='couple_start_reset.sby', top='fg_couple_miter', harness='fg_couple_miter.sv',
        instance='u_gate', parameters=dict(N=6),
        common=['rtl/pkg/fg_pkg.sv', 'rtl/if/fg_beat_if.sv', 'rtl/if/fg_cal_if.sv',
                'rtl/if/fg_couple_if.sv'],
        unit=['rtl/couple/fg_couple_sets.sv', 'rtl/couple/fg_couple_channel.sv',
              'rtl/couple/fg_couple.sv']),
}
PREFIX = 'gate_'


def rename_modules(text, names):
    for name in names:
        text = re.sub(r'\b%s\b' % name, PREFIX + name, text)
    return text


def pair_registers(source, dest, top, cone):
    """Tie the registers of the faulty side to those of the design.

    A register outside the forward cone of the faulty register (cell names in
    cone) has the same next-state function on both sides, over inputs and
    registers that are also outside the cone, so it equals its twin in every
    clock once both start equal. The faulty side therefore reads the design's
    register in its place, which leaves one copy of the multipliers. Registers
    in the cone start in the state of their twins, which an assumption in the
    initial state expresses, because registers without a reset start in any
    state.
    """
    text = open(source).read()
    registers = {}
    cells = {}
    for match in re.finditer(r'\n  cell \$dff (\S+)\n(.*?)\n  end(?=\n)', text, re.S):
        body = match.group(2)
        output = re.search(r'connect \\Q (.+)', body).group(1).strip()
        width = int(re.search(r'parameter \\WIDTH (\d+)', body).group(1))
        registers[output] = width
        cells[output] = (match.start(), match.end(), match.group(1) in cone)
    gold = {name: width for name, width in registers.items() if 'u_gold.' in name}
    gate = {name: width for name, width in registers.items() if 'u_gate.' in name}
    pairs = [(name, name.replace('u_gold.', 'u_gate.'), width) for name, width in gold.items()]
    unpaired = [gate_name for _, gate_name, width in pairs if gate.get(gate_name) != width]
    unpaired += sorted(set(gate) - {gate_name for _, gate_name, _ in pairs})
    if unpaired:
        print('registers without a twin: %s' % ' '.join(unpaired[:10]))
        return None
    shared = [(gold_name, gate_name) for gold_name, gate_name, _ in pairs
              if not cells[gate_name][2]]
    paired = [pair for pair in pairs if cells[pair[1]][2]]
    removed = sorted(cells[gate_name][:2] for _, gate_name in shared)
    kept = []
    position = 0
    for first, last in removed:
        kept.append(text[position:first])
        position = last
    kept.append(text[position:])
    text = ''.join(kept)

    added = ['  connect %s %s' % (gate_name, gold_name) for gold_name, gate_name in shared]
    added += ['  wire \\pair_init', '  cell $initstate $pair_initstate',
              '    connect \\Y \\pair_init', '  end']
    for index, (gold_name, gate_name, width) in enumerate(paired):
        added += ['  wire \\pair_equal_%d' % index,
                  '  cell $eq $pair_equal_%d' % index,
                  '    parameter \\A_SIGNED 0',
                  '    parameter \\B_SIGNED 0',
                  '    parameter \\A_WIDTH %d' % width,
                  '    parameter \\B_WIDTH %d' % width,
                  '    parameter \\Y_WIDTH 1',
                  '    connect \\A %s' % gold_name,
                  '    connect \\B %s' % gate_name,
                  '    connect \\Y \\pair_equal_%d' % index,
                  '  end',
                  '  cell $assume $pair_assume_%d' % index,
                  '    connect \\A \\pair_equal_%d' % index,
                  '    connect \\EN \\pair_init',
                  '  end']
    start = text.index('module \\%s\n' % top)
    end = text.index('\nend\n', start)
    with open(dest, 'w') as handle:
        handle.write(text[:end] + '\n' + '\n'.join(added) + text[end:])
    return len(pairs), len(shared)


def check(location, build, timeout, control, settings):
    miter = MITERS[location]
    parameters = dict(miter['parameters'])
    parameters.update(settings)
    rows = [row for row in run_mutants.read_rows() if row['location'] == location]
    if len(rows) != 1:
        print('%s: not one row in the mutation table' % location)
        return False
    name = '_'.join([os.path.splitext(miter['config'])[0]]
                    + ['%s%s' % item for item in sorted(parameters.items())]
                    + (['control'] if control else []))
    work = os.path.join(build, name)
    shutil.rmtree(work, ignore_errors=True)
    copy = os.path.join(work, 'copy')
    os.makedirs(copy)
    if control:
        for folder in ('rtl', 'dv'):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder))
    elif not run_mutants.apply(copy, rows[0]):
        print('%s: row text no longer matches the design' % location)
        return False
    modules = [os.path.splitext(os.path.basename(path))[0] for path in miter['unit']]
    gate_sources = []
    for path in miter['unit']:
        with open(os.path.join(copy, path)) as handle:
            text = rename_modules(handle.read(), modules)
        gate_path = os.path.join(work, PREFIX + os.path.basename(path))
        with open(gate_path, 'w') as handle:
            handle.write(text)
        gate_sources.append(gate_path)
    sources = ([os.path.join(ROOT, path) for path in miter['common'] + miter['unit']]
               + gate_sources + [os.path.join(HERE, miter['harness'])])

    # Unknown constants become zero on both sides, so both sides take the
    # same value where the design leaves one open.
    raw = os.path.join(work, 'miter_raw.il')
    overrides = ' '.join('-G %s=%s' % item for item in sorted(parameters.items()))
    script = ('read_slang -DFORMAL %s --top %s %s; prep -top %s; flatten; memory_map; '
              'opt_clean; setundef -zero; write_rtlil %s' % (
                  overrides, miter['top'], ' '.join(sources), miter['top'], raw))
    log = os.path.join(work, 'elaborate.log')
    try:
        with open(log, 'w') as handle:
            result = subprocess.run(['yosys', '-q', '-p', script], stdout=handle,
                                    stderr=subprocess.STDOUT)
    except FileNotFoundError:
        print('%s: synthesis front end not found' % location)
        return False
    if result.returncode != 0:
        print('%s: elaboration failed (%s)' % (location, log))
        return False

    # The register that the faulty line writes and its forward cone. The row
    # must change the assignment of one register, so that no register outside
    # this cone differs between the two sides.
    target = re.match(r'\s*(\w+)\s*<=', rows[0]['old'])
    if not target:
        print('%s: the row writes no register' % location)
        return False
    wire = 'w:%s.%s' % (miter['instance'], target.group(1))
    script = 'read_rtlil %s; select -list %s %%co* %s %%ci1 %%u t:$dff %%i' % (raw, wire, wire)
    result = subprocess.run(['yosys', '-p', script], capture_output=True, text=True)
    prefix = miter['top'] + '/'
    cone = {line[len(prefix):] for line in result.stdout.splitlines()
            if line.startswith(prefix)}
    if result.returncode != 0 or not cone:
        print('%s: no cone for %s' % (location, target.group(1)))
        return False
    il = os.path.join(work, 'miter.il')
    counts = pair_registers(raw, il, miter['top'], cone)
    if counts is None:
        return False
    pairs, shared = counts

    with open(os.path.join(HERE, miter['config'])) as handle:
        config = handle.read()
    job = os.path.join(work, 'check.sby')
    with open(job, 'w') as handle:
        handle.write(config + '\n[files]\n%s\n' % il)
    log = os.path.join(work, 'check.log')
    try:
        with open(log, 'w') as handle:
            result = subprocess.run(['sby', '-f', '-d', os.path.join(work, 'check'), job],
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        print('%s: model checker not found' % location)
        return False
    except subprocess.TimeoutExpired:
        print('%s: time-out after %d s' % (location, timeout))
        return False
    with open(log) as handle:
        text = handle.read()
    passed = result.returncode == 0 and 'DONE (PASS' in text
    print('%s%s at %s: %s, %d register pairs, %d of them shared outside the cone of %s (%s)' % (
        location, ' against the design itself' if control else '',
        ', '.join('%s = %s' % item for item in sorted(parameters.items())),
        'PASS' if passed else 'FAIL', pairs, shared, target.group(1), log))
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('rows', nargs='*', help='table locations, all with a miter if none')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'equiv'))
    parser.add_argument('--timeout', type=int, default=7200)
    parser.add_argument('--control', action='store_true',
                        help='compare the design with an unchanged copy, to check the harness')
    parser.add_argument('--set', action='append', default=[], metavar='NAME=VALUE',
                        help='parameter of the harness in place of the miter\'s own')
    args = parser.parse_args()
    rows = args.rows or sorted(MITERS)
    unknown = [row for row in rows if row not in MITERS]
    if unknown:
        print('no miter for: %s' % ' '.join(unknown))
        return 1
    settings = dict(item.split('=', 1) for item in args.set)
    results = [check(row, os.path.abspath(args.build), args.timeout, args.control, settings)
               for row in rows]
    return 0 if all(results) else 1


if __name__ == '__main__':
    sys.exit(main())
