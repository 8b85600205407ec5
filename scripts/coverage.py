#!/usr/bin/env python3
"""Merge Verilator coverage files and write line and branch coverage of rtl/ per unit.

Every file named coverage_*.dat under the given folders is read. A coverage point is a file, line,
column and kind (line or branch), merged over every instance and run: it is hit when any of them
counted it. A unit is the RTL files that share its name as a prefix (fz_xchg holds fz_xchg_ctx.sv).
The summary goes to stdout and to --out. No input files, or a line that cannot be parsed, fail.
"""
import argparse
import collections
import glob
import os
import re
import sys

UNITS = ['fz_top', 'fz_phc', 'fz_rx', 'fz_tx', 'fz_edit', 'fz_hdr_walk', 'fz_ts', 'fz_msg_rx', 'fz_msg_gen',
         'fz_xchg', 'fz_p2p', 'fz_servo', 'fz_pps', 'fz_regs', 'fz_fifo', 'fz_ram', 'fz_sync']

POINT = re.compile(r"^C '(.*)' (\d+)$")


def unit_of(path):
    name = os.path.basename(path)
    matches = [unit for unit in UNITS if name == unit + '.sv' or name.startswith(unit + '_')]
    return max(matches, key=len) if matches else os.path.splitext(name)[0]


def read_points(paths):
    points = collections.defaultdict(int)
    for path in paths:
        for number, line in enumerate(open(path, errors='replace'), 1):
            line = line.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            match = POINT.match(line)
            if not match:
                raise ValueError(f'{path}:{number}: cannot parse {line[:80]!r}')
            fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if '\x02' in item)
            source = fields.get('f', '')
            page = fields.get('page', '')
            kind = page.split('/')[0]
            if kind not in ('v_line', 'v_branch'):
                continue
            source = os.path.relpath(os.path.normpath(source)) if os.path.isabs(source) else os.path.normpath(source)
            if not source.startswith('rtl' + os.sep) or source.endswith('_pkg.sv'):
                continue
            key = (source, fields.get('l', ''), fields.get('n', ''), kind, fields.get('o', ''))
            points[key] += int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('folders', nargs='+')
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    paths = sorted({p for folder in args.folders for p in glob.glob(os.path.join(folder, '**', 'coverage_*.dat'),
                                                                     recursive=True)})
    if not paths:
        print('coverage: no coverage files found')
        return 1
    try:
        points = read_points(paths)
    except ValueError as error:
        print(f'coverage: {error}')
        return 1
    if not points:
        print('coverage: the files hold no line or branch points of rtl/')
        return 1
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _, _, kind, _), count in points.items():
        entry = totals[unit_of(source)]
        index = 0 if kind == 'v_line' else 2
        entry[index] += 1
        entry[index + 1] += count > 0
    lines = [f'coverage of rtl/ merged over {len(paths)} runs', '',
             f"{'unit':14} {'lines':>15} {'':>7} {'branches':>15} {'':>7}"]
    all_totals = [0, 0, 0, 0]
    for unit in sorted(totals):
        line_total, line_hit, branch_total, branch_hit = totals[unit]
        all_totals = [a + b for a, b in zip(all_totals, totals[unit])]
        lines.append(f'{unit:14} {line_hit:>7} of {line_total:<5} {percent(line_hit, line_total):>7} '
                     f'{branch_hit:>7} of {branch_total:<5} {percent(branch_hit, branch_total):>7}')
    lines.append(f"{'all':14} {all_totals[1]:>7} of {all_totals[0]:<5} {percent(all_totals[1], all_totals[0]):>7} "
                 f'{all_totals[3]:>7} of {all_totals[2]:<5} {percent(all_totals[3], all_totals[2]):>7}')
    text = '\n'.join(lines) + '\n'
    os.makedirs(os.path.dirname(args.out) or '.', exist_ok=True)
    with open(args.out, 'w') as out:
        out.write(text)
    print(text, end='')
    return 0


def percent(hit, total):
    return f'{100.0 * hit / total:.1f} %' if total else 'none'


if __name__ == '__main__':
    sys.exit(main())
