#!/usr/bin/env python3
"""Per-unit summary of a merged Verilator coverage file.

A point counts as hit when any instance of its module hit it in any test, so
the figures are per source file. Lines and branches are held against the 90%
target of the requirements, and every cover point of the job space must be
hit. With --exclusions the run fails when a unit or cover point falls short
and is not named, with a reason, in the Exclusions table of that document. A
unit below the target is excused only while its missed line and branch points
number no more than the points listed for it.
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


def read_exclusions(path):
    """Listed points and reason of each unit or cover point named in the first
    cell of the table under the heading 'Exclusions'."""
    with open(path, encoding='utf-8') as handle:
        lines = handle.read().splitlines()
    start = None
    for index in range(len(lines) - 1):
        if lines[index].strip() == 'Exclusions' and re.fullmatch(r'[~^=-]{10,}', lines[index + 1].strip()):
            start = index + 2
            break
    if start is None:
        raise ValueError(f'no Exclusions section in {path}')
    rows = []
    for line in lines[start:]:
        if line and not line[0].isspace() and not line.startswith('..'):
            if rows:
                break
            continue
        row = re.match(r'\s*\* - (.*)$', line)
        cell = re.match(r'\s*- (.*)$', line)
        if row:
            rows.append([row.group(1)])
        elif cell and rows:
            rows[-1].append(cell.group(1))
        elif rows and line.strip():
            rows[-1][-1] += ' ' + line.strip()
    if not rows or [cell.strip() for cell in rows[0]] != ['unit', 'points', 'reason']:
        raise ValueError(f'the Exclusions table of {path} does not have the columns unit, points and reason')
    units = {}
    for row in rows[1:]:
        names = re.findall(r'``(gdr_\w+|[\w\[\].]*c_\w+)``', row[0])
        count = row[1].strip().replace(',', '') if len(row) == 3 else ''
        if len(names) != 1 or not count.isdigit() or not row[2].strip():
            raise ValueError(f'an Exclusions row of {path} does not give one unit, its points and a reason: {row}')
        units[names[0]] = (int(count), row[2].strip())
    if not units:
        raise ValueError(f'the Exclusions table of {path} names no unit with a reason')
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('data')
    parser.add_argument('--uncovered', help='write every missed line and branch point here')
    parser.add_argument('--exclusions', help='fail unless every unit below the target is listed here')
    args = parser.parse_args()

    try:
        excluded = read_exclusions(args.exclusions) if args.exclusions else {}
    except (OSError, ValueError) as error:
        print(error)
        return 1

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
    unlisted = []
    for path in sorted(counts):
        count = counts[path]
        total.update(count)
        cells = []
        for kind in ('v_line', 'v_branch', 'v_toggle'):
            hit, points_total = count[kind + '_hit'], count[kind + '_total']
            cells.append(f'{hit}/{points_total} {percent(hit, points_total):5.1f}%' if points_total else '-')
        met = all(percent(count[k + '_hit'], count[k + '_total']) >= TARGET for k in ('v_line', 'v_branch'))
        unit = path[len('rtl/'):].rsplit('.', 1)[0]
        short = sum(count[k + '_total'] - count[k + '_hit'] for k in ('v_line', 'v_branch'))
        listed = excluded.get(unit, (0, ''))[0]
        verdict = 'met' if met else 'missed, listed' if short <= listed else 'missed'
        if verdict == 'missed':
            unlisted.append(unit)
            if unit in excluded:
                verdict += f', {short} points against {listed} listed'
        print(f'{unit:28} {cells[0]:>15} {cells[1]:>15} {cells[2]:>17}  {verdict}')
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
    # every cover point of the job space must be hit or listed
    for path, line, comment, count in cover_points:
        if path.endswith('gdr_func_cov.sv') and not count and comment not in excluded:
            unlisted.append(comment)

    if args.uncovered:
        with open(args.uncovered, 'w') as handle:
            handle.write('\n'.join(missed) + '\n')
    if args.exclusions:
        print()
        for name in unlisted:
            if not name.startswith('gdr_'):
                print(f'{name} is a cover point never hit and not listed in {args.exclusions}')
            elif name in excluded:
                print(f'{name} is below the {TARGET:.0f}% target by more points than {args.exclusions} lists')
            else:
                print(f'{name} is below the {TARGET:.0f}% target and not listed in {args.exclusions}')
        print(f'{len(unlisted)} units or cover points short of the target beyond their listed points')
    return 1 if unlisted else 0


if __name__ == '__main__':
    sys.exit(main())
