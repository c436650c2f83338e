#!/usr/bin/env python3
"""Deliberate one-line RTL faults used to measure the tests.

draw: picks lines with shuf across the units, half in control logic, and
      appends rows to the table (existing rows are never redrawn).
run:  applies each row to a copy of the repository under build/mutants and
      runs the row's test there. A failing test or assertion kills the
      mutant; a build error or a wall-clock time-out does not.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = 'dv/mutants/table.tsv'
RESOLVED = 'dv/mutants/resolved.tsv'
MAX_WAIVED = 2
FIELDS = ['id', 'file', 'line', 'class', 'operator', 'old', 'new', 'test']
SEED = 'gondar-ldpc-mutants'

# unit test that owns each RTL file, by file-name prefix (longest match wins)
OWNERS = {
    'gdr_circ_shifter': 'unit-circ_shifter',
    'gdr_ldpc_': 'unit-ldpc_core',
    'gdr_regs': 'unit-queue_mgr',
    'gdr_queue_': 'unit-queue_mgr',
    'gdr_irq_': 'unit-queue_mgr',
    'gdr_job_parser': 'unit-job_parser',
    'gdr_sched': 'unit-sched',
    'gdr_llr_pool': 'unit-llr_pool',
    'gdr_pool_': 'unit-llr_pool',
    'gdr_stream_ingress': 'unit-llr_pool',
    'gdr_rate_recovery': 'unit-rate_recovery',
    'gdr_rr_': 'unit-rate_recovery',
    'gdr_harq_sram': 'unit-harq_backend',
    'gdr_harq_axi': 'unit-harq_backend',
    'gdr_harq_': 'unit-harq_mgr',
    'gdr_crc': 'unit-crc',
    'gdr_out_': 'unit-out_packer',
    'gdr_stream_egress': 'unit-out_packer',
    'gdr_axi_': 'unit-axi_dma',
    'gdr_llr_fetch': 'unit-axi_dma',
}

# relative run time of a row's test, for the order in which rows start (default 1)
COST = {
    'top-la-registers': 10,
    'unit-sched': 4,
    'unit-harq_mgr': 4,
    'unit-rate_recovery': 2,
}

# the fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ('eq-to-ne', r' == ', ' != '),
    ('ne-to-eq', r' != ', ' == '),
    ('lt-to-le', r' < ', ' <= '),
    ('gt-to-ge', r' > ', ' >= '),
    ('ge-to-gt', r' >= ', ' > '),
    ('and-to-or', r' && ', ' || '),
    ('or-to-and', r' \|\| ', ' && '),
    ('drop-not', r'!(?=[\w(])', ''),
    ('add-to-sub', r' \+ ', ' - '),
    ('sub-to-add', r' - ', ' + '),
    ('one-to-zero', r"1'b1", "1'b0"),
    ('zero-to-one', r"1'b0", "1'b1"),
    ('bitand-to-or', r' & ', ' | '),
    ('bitor-to-and', r' \| ', ' & '),
]

CONTROL = re.compile(r'valid|ready|state|_q\b|\bif\b|case|count|ptr|credit|deficit|full|empty|'
                     r'busy|pending|grant|last|done|flush|start|stall|hold')
SKIP = re.compile(r'^\s*(//|`|input|output|logic|localparam|parameter|typedef|import|module|'
                  r'endmodule|function|endfunction|task|end\b|begin\b|\)|\.)')


def owner(path):
    name = os.path.basename(path)
    best = ''
    for prefix in OWNERS:
        if name.startswith(prefix) and len(prefix) > len(best):
            best = prefix
    return OWNERS.get(best)


def candidates(prefixes=()):
    rows = []
    for name in sorted(os.listdir('rtl')):
        path = os.path.join('rtl', name)
        if not name.endswith('.sv') or name.endswith('_pkg.sv') or owner(path) is None:
            continue
        if prefixes and not any(name.startswith(prefix) for prefix in prefixes):
            continue
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split('//')[0].rstrip('\n')
                if not code.strip() or SKIP.match(code) or 'GDR_' in code or 'for (' in code:
                    continue
                applicable = [op for op in OPERATORS if re.search(op[1], code)]
                if applicable:
                    kind = 'control' if CONTROL.search(code) else 'data'
                    rows.append((path, number, kind, code))
    return rows


def shuffled(lines, count):
    with tempfile.NamedTemporaryFile('w', delete=False) as source:
        source.write(SEED * 4096)
    try:
        result = subprocess.run(['shuf', '-n', str(count), f'--random-source={source.name}'],
                                input='\n'.join(lines) + '\n', text=True, capture_output=True,
                                check=True)
    finally:
        os.unlink(source.name)
    return [line for line in result.stdout.splitlines() if line]


def read_resolved():
    # rows shown equivalent by a proof, or waived with a reason
    resolved = {}
    if os.path.exists(RESOLVED):
        with open(RESOLVED) as handle:
            for line in handle:
                if line.startswith('#') or not line.strip():
                    continue
                row_id, kind, evidence = (line.rstrip('\n').split('\t') + ['', ''])[:3]
                resolved[row_id] = (kind, evidence)
    return resolved


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((l for l in handle if not l.startswith('#')),
                                              delimiter='\t')]


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, 'w', newline='') as handle:
        handle.write('# deliberate test bugs: each row is applied only to a copy of the RTL by '
                     'scripts/mutants.py, never to the product\n')
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter='\t', lineterminator='\n')
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(count, prefixes=()):
    table = read_table()
    taken = {(row['file'], row['line']) for row in table}
    pool = [c for c in candidates(prefixes) if (c[0], str(c[1])) not in taken]
    picked = []
    for kind in ('control', 'data'):
        keys = [f'{path}:{number}' for path, number, k, _ in pool if k == kind]
        picked += shuffled(keys, count // 2 if kind == 'control' else count - count // 2)
    by_key = {f'{c[0]}:{c[1]}': c for c in pool}
    next_id = max([int(row['id']) for row in table] + [0]) + 1
    for key in picked:
        path, number, kind, code = by_key[key]
        applicable = [op for op in OPERATORS if re.search(op[1], code)]
        name, pattern, replacement = applicable[next_id % len(applicable)]
        mutated = re.sub(pattern, replacement, code, count=1)
        table.append({'id': str(next_id), 'file': path, 'line': str(number), 'class': kind,
                      'operator': name, 'old': code.strip(), 'new': mutated.strip(),
                      'test': owner(path)})
        next_id += 1
    write_table(table)
    print(f'{len(picked)} rows added, {len(table)} in the table')


def compiler_cache(root):
    # every copy compiles through one ccache under build/, with paths taken relative
    # to the copy, so C++ that a row leaves unchanged is not compiled again
    env = dict(os.environ)
    if shutil.which('ccache') is None:
        print('ccache not found, every row compiles its test in full', flush=True)
        return env, False
    env.update(OBJCACHE='ccache', CCACHE_DIR=os.path.join(root, 'build', 'ccache'),
               CCACHE_BASEDIR=root)
    subprocess.run(['ccache', '--zero-stats'], env=env, stdout=subprocess.DEVNULL, check=True)
    return env, True


def cache_summary(env):
    result = subprocess.run(['ccache', '--print-stats'], env=env, capture_output=True, text=True,
                            check=True)
    stats = dict(line.split('\t') for line in result.stdout.splitlines() if '\t' in line)
    hits = int(stats['direct_cache_hit']) + int(stats['preprocessed_cache_hit'])
    return f"ccache: {hits} of {hits + int(stats['cache_miss'])} compiles taken from the cache"


def run(ids, units, timeout, jobs):
    table = read_table()
    selected = [row for row in table
                if (not ids or row['id'] in ids) and (not units or row['test'] in units)]
    if not selected:
        print('no mutant selected')
        print('0 killed, 0 survived, 0 not run')
        return 1
    killed, survived, not_run = [], [], []
    root = os.getcwd()
    env, cached = compiler_cache(root)

    def run_row(row):
        work = os.path.join(root, 'build', 'mutants', row['id'])
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(root, work, ignore=shutil.ignore_patterns('build', '.git', 'vec'))
        path = os.path.join(work, row['file'])
        with open(path) as handle:
            lines = handle.readlines()
        # the line is found by its text, nearest to the recorded number, so edits
        # elsewhere in the file do not lose it
        recorded = int(row['line'])
        matches = [n for n, text in enumerate(lines, 1)
                   if text.split('//')[0].strip() == row['old']]
        if not matches:
            return 'not run', 'line is gone'
        number = min(matches, key=lambda n: abs(n - recorded))
        lines[number - 1] = lines[number - 1].replace(row['old'], row['new'], 1)
        with open(path, 'w') as handle:
            handle.writelines(lines)
        try:
            result = subprocess.run(['make', '--no-print-directory', row['test']], cwd=work,
                                    env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return 'not run', 'wall-clock time-out'
        output, code = result.stdout, result.returncode
        shutil.rmtree(work, ignore_errors=True)
        # a top-level test names its verdict and the cycles it ran
        ran = re.search(r'\d+ checks|\d+ mismatches|\d+ cases|[Aa]ssertion .*failed|'
                        r'Assertion failed|watchdog|FAIL at cycle \d+|'
                        r'FAIL \S+ on gdr_top_\w+, seed \d+: \d+ cycles', output)
        if code == 0:
            return 'survived', ''
        if not ran:
            return 'not run', 'does not build'
        return 'killed', ''

    # rows whose test builds a whole top or runs long start first, so the last
    # rows to finish are short ones; each verdict is printed as its row ends
    order = sorted(selected, key=lambda row: -COST.get(row['test'], 1))
    jobs = max(1, jobs)
    started, finished = set(), set()
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while order or running:
            # a second row of a test waits until the first has filled the cache
            for row in list(order):
                if len(running) == jobs:
                    break
                if row['test'] in started and row['test'] not in finished:
                    continue
                order.remove(row)
                started.add(row['test'])
                running[pool.submit(run_row, row)] = row
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                row = running.pop(future)
                finished.add(row['test'])
                verdict, reason = future.result()
                print(f"{verdict:>8}  {row['id']:>3}  {row['test']}  {row['file']}:{row['line']}"
                      + (f'  ({reason})' if reason else ''), flush=True)
                if verdict == 'killed':
                    killed.append(row)
                elif verdict == 'survived':
                    survived.append(row)
                else:
                    not_run.append((row, reason))
    if cached:
        print(cache_summary(env))

    resolved = read_resolved()
    waived = [row for row in survived if resolved.get(row['id'], ('',))[0] == 'waived']
    equivalent = [row for row in survived if resolved.get(row['id'], ('',))[0] == 'equivalent']
    open_rows = [row for row in survived if row not in waived and row not in equivalent]
    for row in equivalent:
        print(f"EQUIVALENT {row['id']} ({resolved[row['id']][1]})")
    for row in waived:
        print(f"WAIVED   {row['id']} ({resolved[row['id']][1]})")
    for row in open_rows:
        print(f"SURVIVED {row['id']} {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}")
    for row, reason in not_run:
        print(f"NOT RUN  {row['id']} {row['file']}:{row['line']} ({reason})")
    print(f'{len(killed)} killed, {len(equivalent)} equivalent, {len(waived)} waived, '
          f'{len(open_rows)} survived, {len(not_run)} not run')
    if len(waived) > MAX_WAIVED:
        print(f'more than {MAX_WAIVED} rows waived')
        return 1
    return 0 if not open_rows and not not_run else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    draw_parser = sub.add_parser('draw')
    draw_parser.add_argument('--count', type=int, default=30)
    draw_parser.add_argument('--files', default='',
                             help='comma-separated file-name prefixes of changed logic')
    run_parser = sub.add_parser('run')
    run_parser.add_argument('--ids', default='')
    run_parser.add_argument('--units', default='')
    run_parser.add_argument('--timeout', type=int, default=1200)
    run_parser.add_argument('--jobs', type=int, default=2)
    args = parser.parse_args()
    if args.command == 'draw':
        draw(args.count, tuple(p for p in args.files.split(',') if p))
        return 0
    ids = set(filter(None, args.ids.split(',')))
    units = set(filter(None, args.units.split(',')))
    return run(ids, units, args.timeout, args.jobs)


if __name__ == '__main__':
    sys.exit(main())
