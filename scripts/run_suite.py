#!/usr/bin/env python3
"""Run make targets one by one and print a pass/fail summary.

A target listed in dv/known_failures.txt names the checks it is known to
miss. It does not fail the run when its tool ended with exit status 1, printed
its summary line naming only listed checks as missed ("FAIL ...: missed
CHECK,..."), printed a MISS line for each of them and printed no failure of
any other kind. Any other failure of a listed target fails the run. A listed
target that passes is reported so the entry can be removed. The argument '::'
makes the targets after it wait for every target before it.
"""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time


CHECK = re.compile(r'[a-z0-9][a-z0-9_-]*')
MISS = re.compile(r'^MISS (\S+): \S', re.M)
SUMMARY = re.compile(r'^FAIL \S.*: missed (\S+)$', re.M)
# lines of failures that no known failure excuses
OTHER = re.compile(r'^FAIL at cycle |design assertion failure|%Error|harness error|^time-out after |no figure',
                   re.M)
MAKE_ERROR = re.compile(r'^make(?:\[\d+\])?: \*\*\* .*$', re.M)


def load_known(path):
    """Target, listed checks and reason of every entry."""
    known = {}
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except FileNotFoundError:
        return known
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith('#'):
            continue
        fields = line.split(None, 2)
        checks = fields[1].split(',') if len(fields) == 3 else []
        if not checks or not all(CHECK.fullmatch(check) for check in checks) or fields[0] in known:
            raise ValueError(f'{path}:{number}: expected a new target, its checks (a,b) and a reason')
        known[fields[0]] = (set(checks), fields[2])
    return known


def known_problems(code, output, checks):
    """Reasons why a failed run is not exactly a known miss of checks."""
    missed = set(MISS.findall(output))
    summaries = SUMMARY.findall(output)
    errors = MAKE_ERROR.findall(output)
    problems = []
    if code != 2 or len(errors) != 1 or not errors[0].endswith('] Error 1'):
        problems.append('the tool did not end with exit status 1')
    if len(summaries) != 1:
        problems.append('no summary line naming the missed checks')
    elif set(summaries[0].split(',')) != missed:
        problems.append('the summary line and the MISS lines name different checks')
    if not missed:
        problems.append('no check missed')
    if missed - checks:
        problems.append('missed checks not listed: ' + ', '.join(sorted(missed - checks)))
    other = OTHER.findall(output)
    if other:
        problems.append('failures of another kind: ' + ', '.join(sorted(set(item.strip() for item in other))))
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--known', default='dv/known_failures.txt')
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--make-args', default='')
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('targets', nargs='+')
    args = parser.parse_args()

    try:
        known = load_known(args.known)
    except ValueError as error:
        print(error)
        print('0 passed, 1 failed')
        return 1
    passed, failed, known_failed, known_passed = [], [], [], []

    def run_one(target):
        start = time.time()
        command = ['make', '--no-print-directory', target] + args.make_args.split()
        # a session of its own, so a time-out stops the test binaries under make as well
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=args.timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            output = (output or '') + f'\ntime-out after {args.timeout} s\n'
            code = -1
        return target, code, output, time.time() - start

    # '::' separates groups; a group starts when the one before it has finished
    groups, current = [], []
    for target in args.targets:
        if target == '::':
            groups.append(current)
            current = []
        else:
            current.append(target)
    groups.append(current)

    def results():
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            for group in groups:
                yield from pool.map(run_one, group)

    for target, code, output, seconds in results():
        ok = code == 0
        lines = output.strip().splitlines()
        detail = lines[-15:]
        if ok and target in known:
            known_passed.append(target)
            verdict = 'PASS (listed as a known failure)'
        elif ok:
            passed.append(target)
            verdict = 'PASS'
        elif target in known:
            checks, reason = known[target]
            problems = known_problems(code, output, checks)
            if problems:
                failed.append(target)
                verdict = 'FAIL (listed for ' + ', '.join(sorted(checks)) + ')'
                detail = problems + detail
            else:
                known_failed.append(target)
                verdict = 'KNOWN FAILURE: ' + reason
                detail = [line for line in lines if MISS.match(line)]
                met = checks - set(MISS.findall(output))
                if met:
                    detail.append('listed but met in this run: ' + ', '.join(sorted(met)))
        else:
            failed.append(target)
            verdict = 'FAIL'
        print(f'{verdict:>6}  {target}  ({seconds:.0f} s)', flush=True)
        if not ok:
            print('    ' + '\n    '.join(detail), flush=True)

    for target in known_failed:
        print(f'known failure, not counted: {target}')
    for target in known_passed:
        print(f'passed although listed as a known failure: {target}')
    print(f'{len(passed) + len(known_passed)} passed, {len(failed)} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
