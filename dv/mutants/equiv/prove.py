#!/usr/bin/env python3
"""Proves a row of the mutant table equivalent with eqy.

The RTL is copied twice under build/equiv/<id>: gold as it is, gate with the
row applied the same way scripts/mutants.py applies it. eqy then runs
dv/mutants/equiv/<id>.eqy from the repository root.
"""
import argparse
import csv
import os
import shutil
import subprocess
import sys

TABLE = 'dv/mutants/table.tsv'


def row_of(ident):
    with open(TABLE) as handle:
        rows = csv.DictReader((line for line in handle if not line.startswith('#')), delimiter='\t')
        for row in rows:
            if row['id'] == ident:
                return row
    sys.exit(f'no row {ident} in {TABLE}')


def mutate(path, row):
    with open(path) as handle:
        lines = handle.readlines()
    matches = [number for number, text in enumerate(lines, 1)
               if text.split('//')[0].strip() == row['old']]
    if not matches:
        sys.exit(f"row {row['id']}: line is gone from {row['file']}")
    number = min(matches, key=lambda n: abs(n - int(row['line'])))
    lines[number - 1] = lines[number - 1].replace(row['old'], row['new'], 1)
    with open(path, 'w') as handle:
        handle.writelines(lines)
    return number


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('ids', nargs='+')
    parser.add_argument('--jobs', type=int, default=4)
    args = parser.parse_args()
    failed = 0
    for ident in args.ids:
        row = row_of(ident)
        work = os.path.join('build', 'equiv', ident)
        shutil.rmtree(work, ignore_errors=True)
        for side in ('gold', 'gate'):
            shutil.copytree('rtl', os.path.join(work, side))
        number = mutate(os.path.join(work, 'gate', os.path.basename(row['file'])), row)
        print(f"row {ident}: {row['file']}:{number} {row['old']!r} -> {row['new']!r}", flush=True)
        config = os.path.join('dv', 'mutants', 'equiv', f'{ident}.eqy')
        if not os.path.exists(config):
            print(f'row {ident}: no eqy configuration', flush=True)
            failed += 1
            continue
        result = subprocess.run(['eqy', '-f', '-j', str(args.jobs), '-d',
                                 os.path.join(work, ident), config],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log = os.path.join(work, f'{ident}.log')
        with open(log, 'w') as handle:
            handle.write(result.stdout)
        proved = result.returncode == 0 and 'Successfully proved designs equivalent' in result.stdout
        print(f"row {ident}: {'proved equivalent' if proved else 'NOT proved'} (log in {log})",
              flush=True)
        failed += 0 if proved else 1
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
