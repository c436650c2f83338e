#!/usr/bin/env python3
"""Run make targets one by one and print a pass/fail summary.

A target listed in dv/known_failures.txt that fails is reported as a known
failure and does not fail the run; one that passes is reported so the entry
can be removed. The argument '::' makes the targets after it wait for every
target before it.
"""
import argparse
import concurrent.futures
import subprocess
import sys
import time


def load_known(path):
    known = {}
    try:
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith('#'):
                    continue
                name, _, reason = line.partition(' ')
                known[name] = reason.strip()
    except FileNotFoundError:
        pass
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--known', default='dv/known_failures.txt')
    parser.add_argument('--timeout', type=int, default=1800)
    parser.add_argument('--make-args', default='')
    parser.add_argument('--jobs', type=int, default=1)
    parser.add_argument('targets', nargs='+')
    args = parser.parse_args()

    known = load_known(args.known)
    passed, failed, known_failed, known_passed = [], [], [], []

    def run_one(target):
        start = time.time()
        command = ['make', '--no-print-directory', target] + args.make_args.split()
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    text=True, timeout=args.timeout)
            output, code = result.stdout, result.returncode
        except subprocess.TimeoutExpired as error:
            output = error.stdout.decode(errors='replace') if isinstance(error.stdout, bytes) \
                else (error.stdout or '')
            output += f'\ntime-out after {args.timeout} s\n'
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
        tail = '\n'.join(output.strip().splitlines()[-15:])
        if ok and target in known:
            known_passed.append(target)
            verdict = 'PASS (listed as a known failure)'
        elif ok:
            passed.append(target)
            verdict = 'PASS'
        elif target in known:
            known_failed.append(target)
            verdict = 'KNOWN FAILURE: ' + known[target]
        else:
            failed.append(target)
            verdict = 'FAIL'
        print(f'{verdict:>6}  {target}  ({seconds:.0f} s)', flush=True)
        if not ok:
            print('    ' + tail.replace('\n', '\n    '), flush=True)

    for target in known_failed:
        print(f'known failure, not counted: {target}')
    for target in known_passed:
        print(f'passed although listed as a known failure: {target}')
    print(f'{len(passed) + len(known_passed)} passed, {len(failed)} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
