#!/usr/bin/env python3
"""Decoded code blocks per 1,000 cycles of both builds for each job mix, and
the look-aside shortfall against the target of 5%. The inline build's
rate-8/9 mix also gives the LLRs per cycle that two engines consume, against
the 32 of the inline stream.

The look-aside build runs with 400 cycles of latency on both AXI masters, and
the inline stream offers one beat per cycle. A run that fails or prints no
figure fails the comparison. Each missed target prints a MISS line with its
check name (shortfall-MIX, llr_rate), and the last line is PASS or FAIL with
the missed checks or the runs that gave no figure. The customer's vector command is timed on both
builds as well and reported beside the mixes.
"""
import argparse
import concurrent.futures
import re
import subprocess
import sys

# name, harness mix, weights
MIXES = {
    'retx89': ('retx89', None),
    'rate13': ('rate13', None),
    'mixed': ('mixed', None),
    'retx13-w4': ('retx13', '4,1,1,1,1,1,1,1'),
    'retx13-w255': ('retx13', '255,1'),
    'retx89-w4': ('retx89', '4,1,1,1,1,1,1,1'),
    'retx89-w255': ('retx89', '255,1'),
}
TARGET = 0.05
STREAM_LLRS = 32
LATENCY = 400
VECTORS = ['--vectors', 'vec/bg1_z384_qm8_rv0rv2.bin', '--queues', '8', '--weights', '4,1,1,1,1,1,1,1',
           '--seed', '7']
VECTORS_GAP = ('each rv2 is posted only after its rv0 has completed, so the run follows the latency '
               'of single jobs through host and card memory, not a backlogged rate')


def run(command):
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode, result.stdout


def no_figure(build, name, code, output):
    tail = '\n    '.join(output.strip().splitlines()[-10:])
    print(f'{build} {name}: no figure (exit {code})\n    {tail}', flush=True)


def measure(build, name, args):
    mix, weights = MIXES[name]
    command = [f'build/{build}/gdr_harness', '--throughput', mix, '--seed', str(args.seed),
               '+verilator+rand+reset+2']
    if weights:
        command += ['--weights', weights]
    if build == 'la':
        command += ['--latency', str(LATENCY)]
    if args.blocks:
        command += ['--blocks', str(args.blocks)]
    code, output = run(command)
    rate = re.search(r'^throughput \S+ ([0-9.]+) code blocks per 1000 cycles', output, re.M)
    span = re.search(r'^mix \S+: .*, ([0-9]+) cycles$', output, re.M)
    busy = re.search(r'^engines busy (\S+) and (\S+) of', output, re.M)
    combined = re.search(r"^combined ([0-9]+) of ([0-9]+) retransmissions, .*, ([0-9]+) served from", output, re.M)
    llr = re.search(r'^llr rate 8/9: ([0-9.]+) LLRs per job, ([0-9.]+) decode cycles and ([0-9.]+) load cycles '
                    r'per job over ([0-9]+) decodes, two engines consume ([0-9.]+) LLRs per cycle, ([0-9.]+) with '
                    r'each load added to its decode, the run delivered ([0-9.]+)', output, re.M)
    if code != 0 or not rate or not span or not busy or (weights and not combined) or (name == 'retx89' and not llr):
        no_figure(build, name, code, output)
        return None
    return {'rate': float(rate.group(1)), 'cycles': int(span.group(1)),
            'busy': f'{busy.group(1)}/{busy.group(2)}',
            'combined': f'{combined.group(1)}/{combined.group(2)}' if combined else '-',
            'hits': combined.group(3) if combined else '-',
            'llr': [float(value) for value in llr.groups()] if llr else None}


def measure_vectors(build):
    command = [f'build/{build}/gdr_harness'] + VECTORS
    if build == 'la':
        command += ['--latency', str(LATENCY)]
    code, output = run(command)
    cycles = re.search(r'^PASS vectors on \S+, seed \d+: ([0-9]+) cycles', output, re.M)
    if code != 0 or not cycles:
        no_figure(build, 'vectors', code, output)
        return None
    return int(cycles.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--blocks', type=int, default=0)
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--no-vectors', action='store_true')
    # checked here, because argparse tests an empty or default list against the choices as one value
    parser.add_argument('mixes', nargs='*', metavar='MIX', help=', '.join(MIXES))
    args = parser.parse_args()
    unknown = [name for name in args.mixes if name not in MIXES]
    if unknown:
        parser.error('unknown mix ' + ', '.join(unknown))
    args.mixes = args.mixes or list(MIXES)

    runs = [(build, name) for name in args.mixes for build in ('in', 'la')]
    tasks = [lambda run=run: measure(*run, args) for run in runs]
    if not args.no_vectors:
        tasks += [lambda build=build: measure_vectors(build) for build in ('in', 'la')]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda task: task(), tasks))
    figures = dict(zip(runs, results))

    print('code blocks per 1,000 cycles, LA target within 5% of IN')
    print('mix          IN      LA      shortfall        cycles IN, LA  combined IN, LA  LA buffer hits'
          '  engines busy IN, LA')
    unmeasured = []
    missed = []
    for name in args.mixes:
        inline, look_aside = figures[('in', name)], figures[('la', name)]
        if inline is None or look_aside is None:
            print(f'{name:12} not measured')
            unmeasured.append(name)
            continue
        shortfall = 1.0 - look_aside['rate'] / inline['rate']
        verdict = 'met' if shortfall <= TARGET else 'missed'
        if shortfall > TARGET:
            missed.append((f'shortfall-{name}', f'LA {100.0 * shortfall:.1f}% short of IN in {name} '
                           f'({look_aside["rate"]:.3f} against {inline["rate"]:.3f} code blocks per 1,000 cycles), '
                           f'target {100.0 * TARGET:.0f}%'))
        print(f'{name:12} {inline["rate"]:6.3f}  {look_aside["rate"]:6.3f}  {100.0 * shortfall:6.1f}% {verdict:6}  '
              f'{inline["cycles"]:7d}, {look_aside["cycles"]:7d}  {inline["combined"]:>7}, {look_aside["combined"]:>7}'
              f'  {look_aside["hits"]:>14}  {inline["busy"]}, {look_aside["busy"]}')

    # the inline build's rate-8/9 mix, where the stream is the only LLR source
    if 'retx89' in args.mixes:
        inline = figures[('in', 'retx89')]
        if inline is None:
            print('LLR rate at rate 8/9: not measured')
            unmeasured.append('llr_rate')
        else:
            llrs, decode, load, decodes, consume, serial, delivered = inline['llr']
            verdict = 'below' if consume < STREAM_LLRS else 'not below'
            if consume >= STREAM_LLRS:
                missed.append(('llr_rate', f'two engines consume {consume:.1f} LLRs per cycle in IN retx89, '
                               f'not below the inline stream\'s {STREAM_LLRS}'))
            print(f'LLR rate at rate 8/9 (IN retx89, {llrs:.0f} LLRs per job, {decode:.1f} decode and {load:.1f} load '
                  f'cycles per job over {decodes:.0f} decodes): two engines consume {consume:.1f} LLRs per cycle '
                  f'({serial:.1f} with each load added to its decode), {verdict} the inline stream\'s '
                  f'{STREAM_LLRS}; the run delivered {delivered:.1f}')

    if not args.no_vectors:
        inline, look_aside = results[len(runs):]
        print(f'customer vectors: gdr_harness {" ".join(VECTORS)}, LA with --latency {LATENCY}')
        if inline is None or look_aside is None:
            print('  not measured')
            unmeasured.append('vectors')
        else:
            longer = look_aside / inline - 1.0
            print(f'  IN {inline} cycles, LA {look_aside} cycles, LA {100.0 * longer:.1f}% longer')
            print(f'  gap: {VECTORS_GAP}')

    for check, figure in missed:
        print(f'MISS {check}: {figure}')
    if unmeasured:
        print('FAIL throughput: no figure for ' + ', '.join(unmeasured))
    elif missed:
        print('FAIL throughput: missed ' + ','.join(check for check, _ in missed))
    else:
        print('PASS throughput')
    return 1 if unmeasured or missed else 0


if __name__ == '__main__':
    sys.exit(main())
