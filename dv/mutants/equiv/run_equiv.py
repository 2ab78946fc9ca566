#!/usr/bin/env python3
"""Prove a row of the mutation table equivalent to the design with the equivalence checker."""
import argparse
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'mutants'))
sys.path.insert(0, os.path.join(ROOT, 'dv'))
import run_mutants  # noqa: E402

# Each proof: the row it covers, its configuration and the sources of its top, in order.
PROOFS = {
    'rtl/steer/fg_steer.sv:221': ('steer_phase_loop.eqy', [
        'rtl/pkg/fg_pkg.sv', 'rtl/steer/fg_steer_table_pkg.sv', 'rtl/if/fg_sub_if.sv',
        'rtl/if/fg_point_if.sv', 'rtl/if/fg_steer_if.sv', 'rtl/spec/fg_spec_delay.sv',
        'rtl/spec/fg_spec_mul.sv', 'rtl/spec/fg_spec_mul_wide.sv', 'rtl/steer/fg_steer_phase.sv',
        'rtl/steer/fg_steer_angle.sv', 'rtl/steer/fg_steer.sv', 'syn/wrap/fg_steer_wrap.sv']),
    'rtl/cov/fg_cov.sv:49': ('cov_entry_loop.eqy', [
        'rtl/pkg/fg_pkg.sv', 'rtl/if/fg_vec_if.sv', 'rtl/if/fg_ctx_if.sv', 'rtl/if/fg_mat_if.sv',
        'rtl/if/fg_cmpl_if.sv', 'rtl/if/fg_export_if.sv', 'rtl/common/fakeregfile_32x46.sv',
        'rtl/common/fakeregfile_64x64.sv', 'rtl/common/fakeregfile_128x64.sv',
        'rtl/common/fakeregfile_model.sv', 'rtl/common/fg_ram_1r1w_tile.sv',
        'rtl/common/fg_ram_1r1w.sv', 'rtl/common/fg_overrun_queue.sv', 'rtl/cov/fg_cov.sv',
        'syn/wrap/fg_cov_wrap.sv']),
    'rtl/valley/fg_valley_list.sv:46': ('valley_list_lead.eqy', ['rtl/valley/fg_valley_list.sv']),
}


def prove(location, build, timeout):
    config, sources = PROOFS[location]
    rows = [row for row in run_mutants.read_rows() if row['location'] == location]
    if len(rows) != 1:
        print('%s: not one row in the mutation table' % location)
        return False
    work = os.path.join(build, os.path.splitext(config)[0])
    shutil.rmtree(work, ignore_errors=True)
    gate_root = os.path.join(work, 'gate')
    os.makedirs(gate_root)
    if not run_mutants.apply(gate_root, rows[0]):
        print('%s: row text no longer matches the design' % location)
        return False
    shutil.copytree(os.path.join(ROOT, 'syn'), os.path.join(gate_root, 'syn'))
    with open(os.path.join(HERE, config)) as handle:
        text = handle.read()
    text = text.replace('{gold}', ' '.join(os.path.join(ROOT, path) for path in sources))
    text = text.replace('{gate}', ' '.join(os.path.join(gate_root, path) for path in sources))
    job = os.path.join(work, 'proof.eqy')
    with open(job, 'w') as handle:
        handle.write(text)
    log = os.path.join(work, 'proof.log')
    try:
        with open(log, 'w') as handle:
            result = subprocess.run(['eqy', '-f', '-j', '2', '-d', os.path.join(work, 'proof'), job],
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        print('%s: equivalence checker not found' % location)
        return False
    except subprocess.TimeoutExpired:
        print('%s: time-out after %d s' % (location, timeout))
        return False
    with open(log) as handle:
        lines = handle.read().splitlines()
    proved = result.returncode == 0 and any('Successfully proved designs equivalent' in line
                                            for line in lines)
    print('%s: %s (%s)' % (location, 'proved equivalent' if proved else 'NOT PROVED', log))
    return proved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('rows', nargs='*', help='table locations, all with a proof if none')
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'equiv'))
    parser.add_argument('--timeout', type=int, default=1800)
    args = parser.parse_args()
    rows = args.rows or sorted(PROOFS)
    unknown = [row for row in rows if row not in PROOFS]
    if unknown:
        print('no proof for: %s' % ' '.join(unknown))
        return 1
    results = [prove(row, os.path.abspath(args.build), args.timeout) for row in rows]
    return 0 if all(results) else 1


if __name__ == '__main__':
    sys.exit(main())
