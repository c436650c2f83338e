#!/usr/bin/env python3
"""Decoded code blocks per 1,000 cycles of both builds for each job mix, and
the look-aside shortfall against the target of 5%.

The look-aside build runs with 400 cycles of latency on both AXI masters, and
the inline stream offers one beat per cycle. A run that fails or prints no
figure fails the comparison.
"""
import argparse
import concurrent.futures
import re
import subprocess
import sys

MIXES = ['retx89', 'rate13', 'mixed']
TARGET = 0.05


def measure(build, mix, args):
    command = [f'build/{build}/gdr_harness', '--throughput', mix, '--seed', str(args.seed),
               '+verilator+rand+reset+2']
    if build == 'la':
        command += ['--latency', '400']
    if args.blocks:
        command += ['--blocks', str(args.blocks)]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    match = re.search(r'^throughput \S+ ([0-9.]+) code blocks per 1000 cycles', result.stdout, re.M)
    busy = re.search(r'^engines busy (\S+) and (\S+) of', result.stdout, re.M)
    if result.returncode != 0 or not match or not busy:
        tail = '\n    '.join(result.stdout.strip().splitlines()[-10:])
        print(f'{build} {mix}: no figure (exit {result.returncode})\n    {tail}', flush=True)
        return None
    return float(match.group(1)), f'{busy.group(1)}/{busy.group(2)}'



def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--blocks', type=int, default=0)
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('mixes', nargs='*', default=MIXES)
    args = parser.parse_args()

    runs = [(build, mix) for mix in args.mixes for build in ('in', 'la')]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        figures = dict(zip(runs, pool.map(lambda run: measure(*run, args), runs)))

    print('code blocks per 1,000 cycles, LA target within 5% of IN')
    print('mix      IN      LA      shortfall          engines busy IN, LA')
    failed = False
    for mix in args.mixes:
        inline, look_aside = figures[('in', mix)], figures[('la', mix)]
        if inline is None or look_aside is None:
            print(f'{mix:8} not measured')
            failed = True
            continue
        shortfall = 1.0 - look_aside[0] / inline[0]
        verdict = 'met' if shortfall <= TARGET else 'missed'
        failed = failed or shortfall > TARGET
        print(f'{mix:8} {inline[0]:6.3f}  {look_aside[0]:6.3f}  {100.0 * shortfall:6.1f}% {verdict:6}   '
              f'{inline[1]}, {look_aside[1]}')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
