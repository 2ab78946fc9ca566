#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation run and append them to the table.

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, across the units named on the command line. Each
drawn line gets the first operator of the fixed list that applies to it,
starting from an operator chosen by the draw. Rows are only ever added.
"""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')

CONTROL_WORDS = re.compile(
    r'\b\w*(state|valid|ready|count|cnt|ptr|seq|busy|start|last|first|done|full|'
    r'empty|level|alloc|commit|issue|head|tail|armed|late|phase|step|sweep|enable|'
    r'strobe|pending|window|pass|bank|slot)\w*\b', re.IGNORECASE)

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ('eq-to-ne', r'==', '!='),
    ('ne-to-eq', r'!=', '=='),
    ('lt-to-le', r'(?<![<=])<(?![<=])', '<='),
    ('ge-to-gt', r'>=', '>'),
    ('plus-to-minus', r'(?<![+])\+(?![+:]|1\s*[\]:])', '-'),
    ('minus-to-plus', r'(?<![-])-(?![-:>]|1\s*[\]:])', '+'),
    ('and-to-or', r'&&', '||'),
    ('or-to-and', r'\|\|', '&&'),
    ('bitand-to-bitor', r'(?<![&])&(?![&])', '|'),
    ('one-to-zero', r"1'b1", "1'b0"),
    ('zero-to-one', r"1'b0", "1'b1"),
    ('drop-not', r'~(?=[\w(])', ''),
    ('invert-condition', r'\bif \(', 'if (!'),
]

SKIP = re.compile(r'^\s*(//|`|import|module|endmodule|package|localparam|parameter|typedef|'
                  r'input|output|inout|\.|\)|\(|end|begin|else\s*$|case|default|function|'
                  r'return|assert|assume|cover|bind|generate|genvar|logic|wire|reg|int|'
                  r'bit|byte|typedef|\w+_t\s|\w+_e\s)')


def is_generated(path):
    with open(path) as handle:
        return 'generated' in handle.readline().lower()


def candidate_lines(paths):
    control, datapath = [], []
    for path in paths:
        rel = os.path.relpath(path, ROOT)
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                body = text.split('//', 1)[0]
                if not body.strip() or SKIP.match(body):
                    continue
                if not any(re.search(pattern, body) for _, pattern, _ in OPERATORS):
                    continue
                entry = '%s:%d' % (rel, number)
                (control if CONTROL_WORDS.search(body) else datapath).append(entry)
    return control, datapath


def shuffled(items, seed_file):
    proc = subprocess.run(['shuf', '--random-source=' + seed_file], input='\n'.join(items) + '\n',
                          stdout=subprocess.PIPE, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def mutate(text, start):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        body, sep, comment = text.partition('//')
        if re.search(pattern, body):
            return name, re.sub(pattern, replacement, body, count=1) + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--unit', action='append', required=True,
                        help='unit name and its catching test, as unit=test')
    parser.add_argument('--count', type=int, required=True)
    parser.add_argument('--seed-file', default=os.path.join(ROOT, 'dv', 'mutants', 'seed.bin'))
    args = parser.parse_args()
    tests = dict(item.split('=', 1) for item in args.unit)
    paths = []
    for unit in tests:
        folder = os.path.join(ROOT, 'rtl', unit)
        for name in sorted(os.listdir(folder)):
            path = os.path.join(folder, name)
            if name.endswith('.sv') and not name.endswith('_chk.sv') and not is_generated(path):
                paths.append(path)
    control, datapath = candidate_lines(paths)
    # A row is known by its file and text as well as its line, because lines move
    # when the file changes after a draw.
    existing = set()
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.strip():
                    fields = line.split('\t')
                    existing.add(fields[0])
                    existing.add((fields[0].rsplit(':', 1)[0], fields[3]))

    def drawn(entry):
        rel, number = entry.rsplit(':', 1)
        with open(os.path.join(ROOT, rel)) as handle:
            text = handle.readlines()[int(number) - 1].strip()
        return entry in existing or (rel, text) in existing

    control = [c for c in shuffled(control, args.seed_file) if not drawn(c)]
    datapath = [d for d in shuffled(datapath, args.seed_file) if not drawn(d)]
    half = args.count // 2
    picks = control[:args.count - half] + datapath[:half]
    rows = []
    for index, entry in enumerate(picks):
        rel, number = entry.rsplit(':', 1)
        with open(os.path.join(ROOT, rel)) as handle:
            text = handle.readlines()[int(number) - 1].rstrip('\n')
        name, new = mutate(text, index)
        unit = rel.split('/')[1]
        kind = 'control' if entry in control else 'datapath'
        rows.append('\t'.join([entry, kind, name, text.strip(), new.strip(), tests[unit]]))
    with open(TABLE, 'a') as handle:
        for row in rows:
            handle.write(row + '\n')
    print('added %d rows to %s' % (len(rows), os.path.relpath(TABLE, ROOT)))
    return 0


if __name__ == '__main__':
    sys.exit(main())
