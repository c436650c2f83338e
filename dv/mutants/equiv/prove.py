#!/usr/bin/env python3
"""Proves a row of the mutant table equivalent with eqy, sby or ABC.

The RTL is copied twice under build/equiv/<id>: gold as it is, gate with the
row applied the same way scripts/mutants.py applies it. eqy then runs
dv/mutants/equiv/<id>.eqy from the repository root.

A row with dv/mutants/equiv/<id>.sby instead is proved by sby in
build/equiv/<id>. The mutated module is renamed with the suffix _gold in the
gold copy and _gate in the gate copy, so that a wrapper can instantiate both,
and a file of the [files] section of the .sby file that is not in the copies
is taken from dv/mutants/equiv.

A row with dv/mutants/equiv/<id>.ys is proved by ABC. The module is renamed
in both copies in the same way, the Yosys script writes one sequential miter
per configuration as an AIGER file in build/equiv/<id>, and ABC's dprove must
report every miter equivalent.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = 'dv/mutants/table.tsv'
EQUIV = os.path.join('dv', 'mutants', 'equiv')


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


def rename_module(path, suffix):
    module = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        text = handle.read()
    renamed, count = re.subn(rf'^module\s+{module}\b', f'module {module}_{suffix}', text,
                             flags=re.MULTILINE)
    if count != 1:
        sys.exit(f'{path}: module {module} not found once')
    with open(path, 'w') as handle:
        handle.write(renamed)


def run_eqy(ident, work, jobs):
    config = os.path.join(EQUIV, f'{ident}.eqy')
    result = subprocess.run(['eqy', '-f', '-j', str(jobs), '-d', os.path.join(work, ident), config],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    proved = result.returncode == 0 and 'Successfully proved designs equivalent' in result.stdout
    return proved, result.stdout


def run_sby(ident, work, row):
    for side in ('gold', 'gate'):
        rename_module(os.path.join(work, side, os.path.basename(row['file'])), side)
    config = os.path.join(EQUIV, f'{ident}.sby')
    with open(config) as handle:
        text = handle.read()
    section = re.search(r'^\[files\]\s*\n(.*?)(?=^\[|\Z)', text, flags=re.MULTILINE | re.DOTALL)
    if not section:
        sys.exit(f'{config}: no [files] section')
    # a line names a file, or a name in the proof directory and then the file
    for line in section.group(1).splitlines():
        if line.strip() and not line.startswith('#'):
            name = line.split()[-1]
            if not os.path.exists(os.path.join(work, name)):
                shutil.copy(os.path.join(EQUIV, name), work)
    shutil.copy(config, work)
    result = subprocess.run(['sby', '-f', f'{ident}.sby'], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    # every task of the file must pass
    verdicts = re.findall(r'DONE \((\w+)', result.stdout)
    proved = result.returncode == 0 and bool(verdicts) and all(v == 'PASS' for v in verdicts)
    return proved, result.stdout


def run_dprove(ident, work, row):
    for side in ('gold', 'gate'):
        rename_module(os.path.join(work, side, os.path.basename(row['file'])), side)
    script = os.path.abspath(os.path.join(EQUIV, f'{ident}.ys'))
    result = subprocess.run(['yosys', '-q', '-l', f'{ident}_yosys.log', script], cwd=work,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    output = result.stdout
    miters = sorted(name for name in os.listdir(work) if name.endswith('.aig'))
    if result.returncode != 0 or not miters:
        return False, output + 'no miter written\n'
    proved = True
    for miter in miters:
        check = subprocess.run(['yosys-abc', '-c', f'read_aiger {miter}; print_stats; dprove -v'],
                               cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True)
        output += f'== {miter}\n' + check.stdout
        proved = proved and check.returncode == 0 and 'Networks are equivalent' in check.stdout
    return proved, output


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
        if os.path.exists(os.path.join(EQUIV, f'{ident}.sby')):
            proved, output = run_sby(ident, work, row)
        elif os.path.exists(os.path.join(EQUIV, f'{ident}.ys')):
            proved, output = run_dprove(ident, work, row)
        elif os.path.exists(os.path.join(EQUIV, f'{ident}.eqy')):
            proved, output = run_eqy(ident, work, args.jobs)
        else:
            print(f'row {ident}: no eqy, sby or Yosys configuration', flush=True)
            failed += 1
            continue
        log = os.path.join(work, f'{ident}.log')
        with open(log, 'w') as handle:
            handle.write(output)
        print(f"row {ident}: {'proved equivalent' if proved else 'NOT proved'} (log in {log})",
              flush=True)
        failed += 0 if proved else 1
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
