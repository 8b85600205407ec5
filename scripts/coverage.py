#!/usr/bin/env python3
"""Coverage gate over the files that the Verilator runs of make test left: line and branch points of
rtl/ against their targets, less the listed exclusions, and every covergroup bin and cover statement
of the testbench, which must be hit unless the known issues list it.
"""
import argparse
import collections
import glob
import os
import re
import sys

UNITS = ['fz_top', 'fz_phc', 'fz_rx', 'fz_tx', 'fz_edit', 'fz_hdr_walk', 'fz_ts', 'fz_msg_rx', 'fz_msg_gen',
         'fz_xchg', 'fz_p2p', 'fz_servo', 'fz_pps', 'fz_regs', 'fz_fifo', 'fz_ram', 'fz_sync', 'fz_util',
         'fz_cpu']

HEADER = '# SystemC::Coverage-3'
POINT = re.compile(r"^C '(.*)' (\d+)$")
KINDS = {'line': 'v_line', 'branch': 'v_branch'}
STALE_SECONDS = 60


class GateError(Exception):
    pass


def unit_of(path):
    name = os.path.basename(path)
    matches = [unit for unit in UNITS if name == unit + '.sv' or name.startswith(unit + '_')]
    return max(matches, key=len) if matches else os.path.splitext(name)[0]


def relative_source(source):
    source = os.path.normpath(source)
    if os.path.isabs(source):
        source = os.path.relpath(source)
    return source


def read_file(path, rtl, cover):
    """Adds the points of one coverage file to rtl (line and branch points of rtl/) and cover (user
    points); returns the number of points read."""
    with open(path, errors='replace') as handle:
        text = handle.read()
    if not text.endswith('\n'):
        raise GateError(f'{path}: ends inside a line, the run may have been cut off')
    lines = text.split('\n')[:-1]
    if not lines or lines[0] != HEADER:
        raise GateError(f'{path}: first line is not {HEADER!r}')
    count = 0
    for number, line in enumerate(lines[1:], 2):
        if not line or line.startswith('#'):
            continue
        match = POINT.match(line)
        if not match:
            raise GateError(f'{path}:{number}: cannot parse {line[:80]!r}')
        fields = {}
        for item in match.group(1).split('\x01'):
            if not item:
                continue
            key, separator, value = item.partition('\x02')
            if not separator:
                raise GateError(f'{path}:{number}: field without a value {item[:40]!r}')
            fields[key] = value
        for key in ('page', 'f', 'l'):
            if key not in fields:
                raise GateError(f'{path}:{number}: point without {key!r}')
        hits = int(match.group(2))
        page = fields['page']
        kind = page.split('/')[0]
        count += 1
        if kind in ('v_line', 'v_branch', 'v_toggle', 'v_expr'):
            source = relative_source(fields['f'])
            if not source.startswith('rtl' + os.sep):
                continue
            key = (source, int(fields['l']), fields.get('n', ''), kind, fields.get('o', ''))
            entry = rtl.setdefault(key, {'hits': 0, 'span': fields.get('S', '')})
            entry['hits'] += hits
        elif kind == 'v_covergroup':
            if 'h' not in fields or 'bin' not in fields:
                raise GateError(f'{path}:{number}: covergroup point without a name or bin')
            group, _, rest = fields['h'].partition('.')
            name = normal_group(group) + '.' + rest
            key = ('bin', name, relative_source(fields['f']), fields['l'])
            entry = cover.setdefault(key, {'hits': 0, 'name': name, 'type': fields.get('bin_type', ''),
                                           'group': normal_group(group)})
            entry['hits'] += hits
        elif kind == 'v_user':
            module = page.partition('/')[2]
            label = fields.get('o', 'cover')
            name = f'{module}.{label}' if label != 'cover' else f"{module}.line{fields['l']}"
            key = ('statement', relative_source(fields['f']), fields['l'], fields.get('n', ''))
            entry = cover.setdefault(key, {'hits': 0, 'name': name, 'type': '', 'group': None})
            entry['hits'] += hits
        else:
            raise GateError(f'{path}:{number}: unknown point kind {page!r}')
    return count


def normal_group(name):
    # a covergroup declared inside a class is an anonymous type to Verilator
    return name[len('__vlAnonCG_'):] if name.startswith('__vlAnonCG_') else name


def read_exclusions(path):
    """Rows of the exclusion file: file, line or range, kind (line, branch or both), a fragment of the
    first line's text and the reason."""
    rows = []
    if not os.path.exists(path):
        raise GateError(f'{path}: exclusion file not found')
    for number, raw in enumerate(open(path), 1):
        line = raw.rstrip('\n')
        if not line.strip() or line.startswith('#'):
            continue
        parts = line.split('\t')
        if len(parts) != 5 or not all(part.strip() for part in parts):
            raise GateError(f'{path}:{number}: want five tab-separated fields (file, line, kind, text, reason)')
        source, lines, kind, fragment, reason = (part.strip() for part in parts)
        match = re.fullmatch(r'(\d+)(?:-(\d+))?', lines)
        if not match:
            raise GateError(f'{path}:{number}: line {lines!r} is not N or N-M')
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if kind not in ('line', 'branch', 'both'):
            raise GateError(f'{path}:{number}: kind {kind!r} is not line, branch or both')
        if not os.path.exists(source):
            raise GateError(f'{path}:{number}: {source} not found')
        text = open(source, errors='replace').read().split('\n')
        if first < 1 or last < first or last > len(text) or fragment not in text[first - 1]:
            raise GateError(f'{path}:{number}: line {first} of {source} no longer holds {fragment!r}')
        kinds = {'v_line', 'v_branch'} if kind == 'both' else {KINDS[kind]}
        rows.append({'where': f'{path}:{number}', 'file': os.path.normpath(source), 'first': first, 'last': last,
                     'kinds': kinds, 'reason': reason, 'points': 0})
    return rows


def read_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line.startswith('cover:'):
                name, _, reason = line[len('cover:'):].partition(' ')
                if not reason.strip():
                    raise GateError(f'{path}: cover:{name} has no reason')
                known[name] = reason.strip()
    return known


def declared_groups(folder):
    groups = set()
    for path in glob.glob(os.path.join(folder, '**', '*.sv*'), recursive=True):
        text = re.sub(r'//.*', '', open(path, errors='replace').read())
        groups.update(re.findall(r'^\s*covergroup\s+(\w+)', text, re.M))
    return groups


def ignored_constructs(folders):
    found = []
    for folder in folders:
        for path in sorted(glob.glob(os.path.join(folder, '**', 'build.log'), recursive=True)):
            for line in open(path, errors='replace'):
                if line.startswith('%Warning-COVERIGN'):
                    found.append(line.strip())
    return sorted(set(found))


def percent(hit, total):
    return f'{100.0 * hit / total:.1f} %' if total else 'none'


def judge(args):
    out = []
    failures = []
    paths = sorted({p for folder in args.folders
                    for p in glob.glob(os.path.join(folder, '**', 'coverage_*.dat'), recursive=True)})
    if not paths:
        raise GateError('no coverage files under ' + ' '.join(args.folders))

    # a run that wrote no new file leaves the file of an earlier run, which is left out; a run writes
    # its coverage file just before the last lines of its log, so only a wide gap marks an old file
    stale = []
    current = []
    for path in paths:
        seed = re.search(r'coverage_(\w+)\.dat$', path).group(1)
        log = os.path.join(os.path.dirname(path), f'seed{seed}.log')
        if os.path.exists(log) and os.path.getmtime(path) < os.path.getmtime(log) - STALE_SECONDS:
            stale.append(path)
        else:
            current.append(path)
    if not current:
        raise GateError('every coverage file is older than the log of its run')
    # points of an older design no longer name the right lines
    oldest = min(current, key=os.path.getmtime)
    for source in sorted(glob.glob('rtl/*.sv')):
        if os.path.getmtime(source) > os.path.getmtime(oldest):
            failures.append(f'{source} changed after the run that wrote {oldest}, so make test must run again')
    rtl = {}
    cover = {}
    for path in current:
        read_file(path, rtl, cover)
    if not rtl:
        raise GateError('the coverage files hold no line or branch points of rtl/')

    # exclusions
    rows = read_exclusions(args.exclusions)
    excluded = set()
    for row in rows:
        for key, entry in rtl.items():
            source, line, _, kind, _ = key
            if source == row['file'] and row['first'] <= line <= row['last'] and kind in row['kinds']:
                row['points'] += 1
                excluded.add(key)
                if entry['hits']:
                    failures.append(f"{row['where']}: excludes {source}:{line} ({kind[2:]} {key[4]}), "
                                    f"which was hit {entry['hits']} times")
        if not row['points']:
            failures.append(f"{row['where']}: matches no point of the coverage files")

    # line and branch shares per unit
    totals = collections.defaultdict(lambda: {'v_line': [0, 0], 'v_branch': [0, 0]})
    for key, entry in rtl.items():
        if key in excluded or key[3] not in ('v_line', 'v_branch'):
            continue
        count = totals[unit_of(key[0])][key[3]]
        count[0] += 1
        count[1] += entry['hits'] > 0
    out.append(f'coverage of rtl/ merged over {len(current)} Verilator runs')
    if stale:
        out.append(f'left out, older than the logs of their runs: {len(stale)} files')
        out += [f'  {path}' for path in stale]
    out += ['', f"{'unit':14} {'line points':>22} {'branch points':>22}"]
    overall = {'v_line': [0, 0], 'v_branch': [0, 0]}
    for unit in sorted(totals):
        cells = []
        for kind in ('v_line', 'v_branch'):
            total, hit = totals[unit][kind]
            overall[kind][0] += total
            overall[kind][1] += hit
            cells.append(f'{hit:>6} of {total:<5} {percent(hit, total):>7}')
        out.append(f'{unit:14} ' + ' '.join(cells))
    cells = [f'{overall[k][1]:>6} of {overall[k][0]:<5} {percent(overall[k][1], overall[k][0]):>7}'
             for k in ('v_line', 'v_branch')]
    out.append(f"{'all':14} " + ' '.join(cells))
    for kind, target, label in (('v_line', args.line_target, 'line'), ('v_branch', args.branch_target, 'branch')):
        total, hit = overall[kind]
        if not total or 100.0 * hit < target * total:
            failures.append(f'{label} points {percent(hit, total)}, below the target of {target} %')

    out += ['', f'excluded: {len(excluded)} points']
    reasons = collections.OrderedDict()
    for row in rows:
        reasons[row['reason']] = reasons.get(row['reason'], 0) + row['points']
    for reason, points in reasons.items():
        out.append(f'  {points:5}  {reason}')

    holes = sorted(key for key, entry in rtl.items() if not entry['hits'] and key not in excluded)
    out += ['', f'unhit points: {len(holes)}']
    texts = {}
    for source, line, _, kind, arm in holes:
        if source not in texts:
            texts[source] = open(source, errors='replace').read().split('\n') if os.path.exists(source) else []
        text = texts[source][line - 1].strip() if line <= len(texts[source]) else ''
        where = f"{source}:{line} {kind[2:]}{' ' + arm if kind == 'v_branch' else ''}"
        out.append(f'  {where:40} {text[:70]}')

    # cover points of the testbench
    known = read_known(args.known)
    groups = declared_groups(args.testbench)
    seen_groups = {entry['group'] for entry in cover.values() if entry['group']}
    for group in sorted(groups - seen_groups):
        failures.append(f'covergroup {group} is declared in {args.testbench} but left no points '
                        '(built without --coverage-user, never constructed, or no test includes it)')
    for warning in ignored_constructs(args.folders):
        failures.append(f'Verilator ignored a cover construct: {warning}')
    merged = {}
    for entry in cover.values():
        item = merged.setdefault(entry['name'], {'hits': 0, 'type': entry['type']})
        item['hits'] += entry['hits']
    counted = {name: item for name, item in merged.items() if item['type'] == ''}
    hit = sum(1 for item in counted.values() if item['hits'])
    out += ['', f'cover points: {hit} of {len(counted)} hit ({percent(hit, len(counted))}), '
                f'{len(merged) - len(counted)} ignore, illegal and default bins not counted']
    by_group = collections.defaultdict(lambda: [0, 0])
    for name, item in counted.items():
        by_group[name.split('.')[0]][0] += 1
        by_group[name.split('.')[0]][1] += item['hits'] > 0
    for group in sorted(by_group):
        total, got = by_group[group]
        out.append(f'  {group:40} {got:>5} of {total:<5}')
    listed = []
    for name in sorted(counted):
        if counted[name]['hits']:
            if name in known:
                out.append(f'  hit, yet listed as a known issue: {name}')
            continue
        if name in known:
            listed.append(f'  known issue: {name} ({known[name]})')
        else:
            failures.append(f'cover point not hit: {name}')
    for name in sorted(merged):
        if merged[name]['type'] == 'illegal' and merged[name]['hits']:
            failures.append(f"illegal bin hit {merged[name]['hits']} times: {name}")
    for name in sorted(set(known) - set(merged)):
        failures.append(f'known issue cover:{name} names no cover point of the coverage files')
    if listed:
        out.append(f'unhit cover points listed as known issues: {len(listed)}')
        out += listed
    return out, failures


def bench_files(folders):
    """The coverage files under the folders, by the bench folder that holds each, older files left out."""
    found = {}
    for folder in folders:
        for path in glob.glob(os.path.join(folder, '**', 'coverage_*.dat'), recursive=True):
            seed = re.search(r'coverage_(\w+)\.dat$', path).group(1)
            log = os.path.join(os.path.dirname(path), f'seed{seed}.log')
            if os.path.exists(log) and os.path.getmtime(path) < os.path.getmtime(log) - STALE_SECONDS:
                continue
            found.setdefault(os.path.basename(os.path.dirname(path)), []).append(path)
    return found


def hit_points(paths, rows):
    """Line and branch points of rtl/ outside the exclusions and cover points, each with whether any
    of the files hit it."""
    rtl = {}
    cover = {}
    for path in paths:
        read_file(path, rtl, cover)
    points = {}
    for key, entry in rtl.items():
        source, line, _, kind, arm = key
        if any(source == row['file'] and row['first'] <= line <= row['last'] and kind in row['kinds'] for row in rows):
            continue
        name = f"{source}:{line} {kind[2:]}{' ' + arm if kind == 'v_branch' else ''}"
        points[name] = points.get(name, False) or entry['hits'] > 0
    for entry in cover.values():
        if entry['type'] == '':
            name = 'cover ' + entry['name']
            points[name] = points.get(name, False) or entry['hits'] > 0
    return points


def compare(args):
    """Points that the full runs of the shortened benches hit and their shortened runs miss, and the
    other way round, each over the whole set of runs."""
    rows = read_exclusions(args.exclusions)
    short = bench_files(args.folders)
    full = bench_files([args.full])
    if not short or not full:
        raise GateError('no coverage files to compare')
    missing = sorted(set(full) - set(short))
    if missing:
        raise GateError('full runs without a shortened run: ' + ' '.join(missing))
    replaced = sorted(full)
    with_short = hit_points([p for paths in short.values() for p in paths], rows)
    with_full = hit_points([p for bench, paths in short.items() if bench not in full for p in paths] +
                           [p for paths in full.values() for p in paths], rows)
    out = [f'benches run in full in place of their shortened runs: {len(replaced)}',
           '  ' + ' '.join(replaced), '']
    for label, points in (('with the shortened runs', with_short), ('with the full runs', with_full)):
        lines = [n for n in points if not n.startswith('cover ')]
        lines_hit = sum(points[n] for n in lines)
        covers = [n for n in points if n.startswith('cover ')]
        covers_hit = sum(points[n] for n in covers)
        out.append(f'{label}: {lines_hit} of {len(lines)} line and branch points of rtl/, '
                   f'{covers_hit} of {len(covers)} cover points hit')
    gained = sorted(n for n in with_full if with_full[n] and not with_short.get(n))
    lost = sorted(n for n in with_short if with_short[n] and not with_full.get(n))
    texts = {}
    for title, names in (('hit only with the full runs', gained), ('hit only with the shortened runs', lost)):
        out += ['', f'{title}: {len(names)}']
        for name in names:
            text = ''
            if not name.startswith('cover '):
                source, line = name.split(' ')[0].split(':')
                if source not in texts:
                    texts[source] = open(source, errors='replace').read().split('\n') if os.path.exists(source) else []
                text = texts[source][int(line) - 1].strip() if int(line) <= len(texts[source]) else ''
            out.append(f'  {name:40} {text[:70]}')
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('folders', nargs='+')
    parser.add_argument('--out', required=True)
    parser.add_argument('--exclusions', required=True)
    parser.add_argument('--known', required=True)
    parser.add_argument('--testbench', default='dv', help='folder whose covergroups must all leave points')
    parser.add_argument('--line-target', type=float, required=True)
    parser.add_argument('--branch-target', type=float, required=True)
    parser.add_argument('--full', help='folder of full runs of the shortened benches, compared instead of judged')
    args = parser.parse_args()
    if args.full:
        try:
            out = compare(args)
        except (GateError, OSError, ValueError) as error:
            print(f'coverage comparison FAILED: {error}')
            return 1
        text = '\n'.join(out) + '\n'
        os.makedirs(os.path.dirname(args.out) or '.', exist_ok=True)
        with open(args.out, 'w') as handle:
            handle.write(text)
        print(text, end='')
        return 0
    try:
        out, failures = judge(args)
    except (GateError, OSError, ValueError) as error:
        out, failures = [], [str(error)]
    out.append('')
    out += [f'FAIL {failure}' for failure in failures]
    out.append('coverage passed' if not failures else f'coverage FAILED ({len(failures)} failures)')
    text = '\n'.join(out) + '\n'
    os.makedirs(os.path.dirname(args.out) or '.', exist_ok=True)
    with open(args.out, 'w') as handle:
        handle.write(text)
    print(text, end='')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
