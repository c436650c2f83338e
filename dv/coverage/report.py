#!/usr/bin/env python3
"""Per-unit summary of a merged Verilator coverage file.

A point counts as hit when any instance of its module hit it in any test, so
the figures are per source file. Lines and branches are held against the 90%
target of the requirements; toggles and cover points are reported as found.
"""
import argparse
import collections
import re
import sys

TARGET = 90.0


def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding='latin-1') as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if not match:
                continue
            fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if '\x02' in item)
            kind = fields.get('page', '').split('/')[0]
            comment = fields.get('o', '')
            if kind == 'v_user':
                # cover points of a generate loop differ in their scope only
                scope = re.sub(r'^TOP\.(gdr_top_\w+\.u_core\.u_func_cov|\w+)\.?', '', fields.get('h', ''))
                for mangled, plain in (('__BRA__', '['), ('__KET__', ']'), ('__DOT__', '.')):
                    scope = scope.replace(mangled, plain)
                scope = scope[:-len(comment)].rstrip('.') if scope.endswith(comment) else scope
                comment = f'{scope}.{comment}' if scope else comment
            key = (fields.get('f', ''), int(fields.get('l', 0)), fields.get('n', ''), kind, comment)
            points[key] = max(points[key], int(match.group(2)))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('data')
    parser.add_argument('--uncovered', help='write every missed line and branch point here')
    args = parser.parse_args()

    points = read_points(args.data)
    if not points:
        print(f'no coverage points in {args.data}')
        return 1

    counts = collections.defaultdict(lambda: collections.Counter())
    missed = []
    cover_points = []
    for (path, line, column, kind, comment), count in sorted(points.items()):
        if kind == 'v_user':
            cover_points.append((path, line, comment, count))
            continue
        if not path.startswith('rtl/'):
            continue
        counts[path][kind + '_total'] += 1
        if count:
            counts[path][kind + '_hit'] += 1
        elif kind in ('v_line', 'v_branch'):
            missed.append(f'{path}:{line} {kind[2:]} {comment}')

    print(f'{"unit":28} {"lines":>15} {"branches":>15} {"toggles":>17}  target {TARGET:.0f}%')
    total = collections.Counter()
    for path in sorted(counts):
        count = counts[path]
        total.update(count)
        cells = []
        for kind in ('v_line', 'v_branch', 'v_toggle'):
            hit, points_total = count[kind + '_hit'], count[kind + '_total']
            cells.append(f'{hit}/{points_total} {percent(hit, points_total):5.1f}%' if points_total else '-')
        met = all(percent(count[k + '_hit'], count[k + '_total']) >= TARGET for k in ('v_line', 'v_branch'))
        unit = path[len('rtl/'):].rsplit('.', 1)[0]
        print(f'{unit:28} {cells[0]:>15} {cells[1]:>15} {cells[2]:>17}  {"met" if met else "missed"}')
    cells = []
    for kind in ('v_line', 'v_branch', 'v_toggle'):
        hit, points_total = total[kind + '_hit'], total[kind + '_total']
        cells.append(f'{hit}/{points_total} {percent(hit, points_total):5.1f}%' if points_total else '-')
    print(f'{"all":28} {cells[0]:>15} {cells[1]:>15} {cells[2]:>17}')

    print()
    print('cover points')
    for path, line, comment, count in cover_points:
        print(f'{count:10}  {path}:{line} {comment}')
    never = sum(1 for item in cover_points if item[3] == 0)
    print(f'{len(cover_points) - never} of {len(cover_points)} cover points hit')

    if args.uncovered:
        with open(args.uncovered, 'w') as handle:
            handle.write('\n'.join(missed) + '\n')
    return 0


if __name__ == '__main__':
    sys.exit(main())
