#!/usr/bin/env python3
"""Write the table of cells and registers per unit from the synthesis logs of make synth-units.

Every unit of the list must have a log with a complete results section, or the table marks the
row and the script exits 1.
"""
import argparse
import os
import sys

FIGURES = ['cells', 'registers', 'area', 'worst slack']


def read_units(path):
    units = []
    for line in open(path):
        if line.startswith('#') or not line.strip():
            continue
        module, name, copies = line.rstrip('\n').split('\t')
        units.append((module, name, int(copies)))
    return units


def read_results(path):
    figures = {}
    part = None
    for line in open(path, errors='replace'):
        line = line.strip()
        if line.startswith('==== '):
            part = line[5:]
            continue
        if part != 'results':
            continue
        for figure in FIGURES:
            if line.startswith(figure + ' '):
                figures[figure] = float(line[len(figure) + 1:].split()[0])
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--units', required=True, help='module, name and copies, tab separated')
    parser.add_argument('--logs', required=True, help='folder with <module>/synth.log')
    parser.add_argument('--out', required=True, help='markdown table to write')
    args = parser.parse_args()

    rows = []
    failed = []
    totals = {'cells': 0, 'registers': 0, 'area': 0.0}
    for module, name, copies in read_units(args.units):
        log = os.path.join(args.logs, module, 'synth.log')
        figures = read_results(log) if os.path.exists(log) else {}
        missing = [figure for figure in FIGURES if figure not in figures]
        if missing:
            failed.append(f'{module}: no {", ".join(missing)} in {log}')
            rows.append(f'| {name} | `{module}` | {copies} | failed | | | |')
            continue
        for figure in totals:
            totals[figure] += figures[figure] * copies
        rows.append(f'| {name} | `{module}` | {copies} | {int(figures["cells"]):,} | '
                    f'{int(figures["registers"]):,} | {figures["area"]:,.1f} | '
                    f'{figures["worst slack"]:.1f} |')

    with open(args.out, 'w') as out:
        out.write('| unit | module | copies | cells | registers | area (um²) | worst slack (ps) |\n')
        out.write('|---|---|---:|---:|---:|---:|---:|\n')
        for row in rows:
            out.write(row + '\n')
        if failed:
            out.write('| every copy of every unit | | | incomplete | | | |\n')
        else:
            out.write(f'| every copy of every unit | | | {int(totals["cells"]):,} | '
                      f'{int(totals["registers"]):,} | {totals["area"]:,.1f} | |\n')
    print(open(args.out).read(), end='')
    for message in failed:
        print(f'synth-units: {message}', file=sys.stderr)
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
