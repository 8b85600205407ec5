#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, or apply each to a copy of rtl/ and run its test.

draw: candidate lines of the files of one unit, or of several units together, are shuffled by shuf
with a random source made from a fixed seed, and the first lines that one of the fixed operators
fits become new rows of the table.
run: each row is applied to build/mutants/<id>/rtl and its test is built and run there. A failing
test (error, assertion or the testbench watchdog) kills the mutant. A build error or a wall-clock
timeout is no kill.
"""
import argparse
import concurrent.futures
import glob
import os
import random
import re
import resource
import shutil
import signal
import subprocess
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

HEADER = [
    '# deliberate test bugs: each row is a one-line fault applied to a copy of rtl/ and never to the product',
    '# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\twaiver',
]
COLUMNS = ['id', 'unit', 'file', 'line', 'kind', 'operator', 'old', 'new', 'test', 'waiver']

# fixed operator list: name, pattern, replacement
OPERATORS = [
    ('eq-to-ne', r'==', '!='),
    ('ne-to-eq', r'!=', '=='),
    ('and-to-or', r'&&', '||'),
    ('or-to-and', r'\|\|', '&&'),
    ('lt-to-le', r'(?<=\s)<(?=\s)', '<='),
    ('gt-to-ge', r'(?<=\s)>(?=\s)', '>='),
    ('add-to-sub', r'(?<=\s)\+(?=\s)', '-'),
    ('sub-to-add', r'(?<=\s)-(?=\s)', '+'),
    ('bitand-to-bitor', r'(?<=\s)&(?=\s)', '|'),
    ('bitor-to-bitand', r'(?<=\s)\|(?=\s)', '&'),
    ('constant-plus-one', r"\b(\d+)'d(\d+)\b", None),
    ('negate-condition', r'\bif \((.*)\) begin', None),
]

CONTROL_WORDS = re.compile(r'\bif\b|\bcase\b|valid|ready|state|count|ptr|pending|full|empty|busy|==|!=|&&|\|\|')
SKIP_LINE = re.compile(r'^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|typedef\b|'
                       r'import\b|logic\b|end\b|begin\b|else\b|endcase|default|assert|assume|cover|\$)')


def apply(operator, text):
    name, pattern, replacement = operator
    code, _, comment = text.partition('//')
    if name == 'constant-plus-one':
        match = re.search(pattern, code)
        if not match:
            return None
        new = f"{match.group(1)}'d{int(match.group(2)) + 1}"
        return code[:match.start()] + new + code[match.end():] + (('//' + comment) if comment else '')
    if name == 'negate-condition':
        match = re.search(pattern, code)
        if not match or code[match.end():].lstrip().startswith(':'):
            return None
        return code[:match.start()] + f'if (!({match.group(1)})) begin' + code[match.end():]
    match = re.search(pattern, code)
    if not match:
        return None
    if name == 'lt-to-le' and re.match(r'^\s*\w[\w\.\[\]]*\s*<', code):
        return None
    return code[:match.start()] + replacement + code[match.end():] + (('//' + comment) if comment else '')


def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            if line.startswith('#') or not line.strip():
                continue
            fields = line.rstrip('\n').split('\t')
            fields += [''] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, 'w') as table:
        table.write('\n'.join(HEADER) + '\n')
        for row in rows:
            table.write('\t'.join(str(row[column]) for column in COLUMNS) + '\n')


def assertion_lines(lines):
    skip = set()
    inside = False
    for number, line in enumerate(lines, 1):
        if line.strip().startswith('`ifndef SYNTHESIS'):
            inside = True
        if inside:
            skip.add(number)
        if line.strip().startswith('`endif'):
            inside = False
    return skip


def unit_files(unit, prefix=None):
    """A unit's files: rtl/<unit>.sv and rtl/<unit>_*.sv, or every rtl/<prefix>*.sv, packages aside."""
    if prefix:
        pattern = re.escape(prefix) + r'\w*\.sv$'
    else:
        pattern = re.escape(unit) + r'(_\w+)?\.sv$'
    return sorted(f'rtl/{name}' for name in os.listdir('rtl') if re.match(pattern, name) and not name.endswith('_pkg.sv'))


def pick(mapping, path, default):
    """The value of the longest key of mapping that starts the file's base name."""
    name = os.path.basename(path)
    keys = sorted((key for key in mapping if name.startswith(key)), key=len, reverse=True)
    return mapping[keys[0]] if keys else default


def draw(args):
    rows = read_table(args.table)
    taken = {(row['file'], row['line']) for row in rows}
    # several units at once: --unit a,b with --prefix unit=prefix for units whose files share a prefix
    units = args.unit.split(',')
    prefixes = dict(item.split('=', 1) for item in (args.prefix or []))
    tests = dict(item.split('=', 1) for item in (args.file_test or []))
    owner = {}
    for unit in units:
        for path in unit_files(unit, prefixes.get(unit)):
            owner[path] = unit
    files = args.files or sorted(owner)
    candidates = []
    for path in files:
        lines = open(path).read().split('\n')
        skip = assertion_lines(lines)
        for number, text in enumerate(lines, 1):
            generate = re.search(r'begin\s*:|\bgenvar\b', text)
            if number in skip or SKIP_LINE.match(text) or generate or not text.strip() or (path, str(number)) in taken:
                continue
            kind = 'control' if CONTROL_WORDS.search(text.partition('//')[0]) else 'data'
            if args.kind and kind != args.kind:
                continue
            if any(apply(operator, text) for operator in OPERATORS):
                candidates.append(f'{path}:{number}')
    source = os.path.join(args.build, f'random-{args.seed}.bin')
    os.makedirs(args.build, exist_ok=True)
    with open(source, 'wb') as stream:
        stream.write(random.Random(args.seed).randbytes(1 << 20))
    shuffled = subprocess.run(['shuf', f'--random-source={source}'], input='\n'.join(candidates) + '\n',
                              capture_output=True, text=True, check=True).stdout.split()
    next_id = max([int(row['id']) for row in rows] + [0]) + 1
    added = 0
    for entry in shuffled:
        if added == args.count:
            break
        path, number = entry.rsplit(':', 1)
        text = open(path).read().split('\n')[int(number) - 1]
        fitting = [operator for operator in OPERATORS if apply(operator, text)]
        operator = fitting[next_id % len(fitting)]
        kind = 'control' if CONTROL_WORDS.search(text.partition('//')[0]) else 'data'
        rows.append({'id': next_id, 'unit': owner.get(path, args.unit), 'file': path, 'line': number, 'kind': kind,
                     'operator': operator[0], 'old': text.strip(), 'new': apply(operator, text).strip(),
                     'test': pick(tests, path, args.test), 'waiver': ''})
        next_id += 1
        added += 1
    write_table(args.table, rows)
    print(f'{added} rows added to {args.table}')
    return 0 if added == args.count else 1


def run_command(command, cwd, log, timeout):
    # own process group, so a time-out also ends the compiler under the shell
    process = subprocess.Popen(command, shell=True, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None
    return process.returncode


def processor_seconds():
    """Processor seconds of every finished child process so far."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def bench_list(test):
    for pattern in (f'dv/unit/*/{test}.f', f'dv/top/{test}.f'):
        found = glob.glob(pattern)
        if found:
            return found[0]
    return None


def run_one(row, args, root):
    build_template, run_template, random_template = args.sim.split('@@')[1:]
    folder = os.path.abspath(os.path.join(args.build, f"m{row['id']}" if row else 'baseline-' + root))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    shutil.copytree('rtl', os.path.join(folder, 'rtl'))
    os.symlink(os.path.abspath('dv'), os.path.join(folder, 'dv'))
    # top-level tests run the pcap check from scripts/
    os.symlink(os.path.abspath('scripts'), os.path.join(folder, 'scripts'))
    test = row['test'] if row else root
    if row:
        path = os.path.join(folder, row['file'])
        lines = open(path).read().split('\n')
        index = int(row['line']) - 1
        if index >= len(lines) or lines[index].strip() != row['old']:
            matches = [n for n, text in enumerate(lines) if text.strip() == row['old']]
            if len(matches) != 1:
                return row, 'gone', 'line no longer in the file'
            index = matches[0]
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row['new']
        open(path, 'w').write('\n'.join(lines))
    flist = bench_list(test)
    if flist is None:
        return row, 'error', f'no bench {test}'
    top = os.path.splitext(os.path.basename(flist))[0]
    for line in open(flist):
        match = re.match(r'\s*//\s*top\s*:\s*(\S+)', line)
        if match:
            top = match.group(1)
    # the design starts from random state, as in make test
    bench = next((b for b in run_tests.discover() if b['flist'] == flist), None)
    dut = bench['dut'] if bench else ''
    fields = dict(flist=flist, top=top, dut=dut or '', dir=folder, out=folder, seed=1, random='')
    if dut and random_template:
        fields['random'] = random_template.format(**fields)
    # a baseline that make test ran with the same command on the same sources and that passed there
    # is judged from that run's log
    if row is None and args.reuse and not build_template:
        previous = os.path.join(args.reuse, args.sim.split('@@')[0], test, 'seed1')
        command = run_template.format(**fields)
        if os.path.exists(previous + '.digest') and open(previous + '.digest').read() == run_tests.source_digest(command):
            shutil.copyfile(previous + '.log', os.path.join(folder, 'run.log'))
            text = open(os.path.join(folder, 'run.log'), errors='replace').read()
            passed = re.search(r'^' + re.escape(top) + r': [1-9]\d* checks passed', text, re.M)
            if passed and not re.search(r'%(Error|Fatal)|^(ERROR|FATAL):', text, re.M):
                return row, 'survived', 'test passed in make test'
    command = run_template.format(**fields)
    # a mutant's run may end at its first error, which kills it, while a baseline runs every check
    if row and args.stop:
        command += ' ' + args.stop
    with open(os.path.join(folder, 'run.log'), 'w') as log:
        if build_template:
            rc = run_command(build_template.format(**fields), folder, log, args.timeout)
            if rc != 0:
                return row, 'no kill', 'build error' if rc is not None else 'build timed out'
        rc = run_command(command, folder, log, args.timeout)
    text = open(os.path.join(folder, 'run.log'), errors='replace').read()
    if rc is None:
        return row, 'no kill', 'wall-clock timeout'
    passed = re.search(r'^' + re.escape(top) + r': [1-9]\d* checks passed', text, re.M)
    if rc == 0 and passed and not re.search(r'%(Error|Fatal)|^(ERROR|FATAL):', text, re.M):
        return row, 'survived', 'test passed'
    reason = 'watchdog' if 'watchdog' in text else 'test failed'
    return row, 'killed', reason


def run(args):
    if not os.path.exists(args.table):
        print(f'no table {args.table}')
        print('0 killed, 1 failed')
        return 1
    rows = read_table(args.table)
    if args.unit:
        rows = [row for row in rows if row['unit'] in args.unit.split(',')]
    os.makedirs(args.build, exist_ok=True)
    status = 0
    start = processor_seconds()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {test: pool.submit(run_one, None, args, test) for test in sorted({r['test'] for r in rows})}
        for test, job in baselines.items():
            _, outcome, reason = job.result()
            if outcome != 'survived':
                print(f'baseline {test}: {outcome} ({reason}), its mutants cannot be judged')
                status = 1
            elif reason != 'test passed':
                print(f'baseline {test}: {reason}')
        results = list(pool.map(lambda row: run_one(row, args, None), rows))
    killed = survived = other = 0
    for row, outcome, reason in results:
        waived = outcome == 'survived' and row['waiver']
        print(f"{row['id']:>3} {row['unit']:12} {row['test']:20} {outcome:9} {reason}"
              + (f" (waived: {row['waiver']})" if waived else ''))
        if outcome == 'killed':
            killed += 1
        elif outcome == 'survived':
            survived += 1
            if not waived:
                status = 1
        else:
            other += 1
            status = 1
    print(f'{killed} killed, {survived} survived, {other} not judged, of {len(rows)} mutants')
    print(f'mutants: {processor_seconds() - start:.0f} s of cpu')
    return status


def equiv(args):
    """Tries to prove a row's mutant equal to the original module with Yosys (equiv_simple and
    equiv_induct), which settles a survivor that no test can kill."""
    rows = {row['id']: row for row in read_table(args.table)}
    row = rows.get(str(args.id))
    if row is None:
        print(f'no row {args.id}')
        return 1
    folder = os.path.abspath(os.path.join(args.build, f"equiv{row['id']}"))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    module = os.path.splitext(os.path.basename(row['file']))[0]
    text = open(row['file']).read().split('\n')
    index = int(row['line']) - 1
    if text[index].strip() != row['old']:
        print(f"row {row['id']}: line {row['line']} of {row['file']} no longer holds the fault's line")
        return 1
    gold = os.path.join(folder, 'gold.sv')
    gate = os.path.join(folder, 'gate.sv')
    open(gold, 'w').write('\n'.join(text))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row['new']
    open(gate, 'w').write(re.sub(r'\bmodule\s+' + module + r'\b', f'module {module}_gate', '\n'.join(text), count=1))
    listed = [line.strip() for line in open('rtl/fz.f') if line.strip().startswith('rtl/') and line.strip().endswith('.sv')]
    others = [path for path in listed if path != row['file']]
    others += sorted(path for path in glob.glob('rtl/*.sv') if path not in listed and path != row['file'])
    # the RAM wrapper maps to the PDK's macros, given as stubs (make build/macros/fz_macros.sv)
    others += [path for path in [args.stubs] if path and os.path.exists(path)]
    files = ' '.join(os.path.abspath(path) for path in others)
    script = os.path.join(folder, 'equiv.ys')
    with open(script, 'w') as out:
        out.write(f'read_slang {files} {gold} --top {module}\n')
        out.write(f'proc; flatten; memory; opt_clean; rename {module} gold\ndesign -stash gold\n')
        out.write(f'read_slang {files} {gate} --top {module}_gate\n')
        out.write(f'proc; flatten; memory; opt_clean; rename {module}_gate gate\ndesign -stash gate\n')
        out.write('design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n')
        out.write('equiv_make gold gate equiv\nhierarchy -top equiv\nasync2sync\n')
        out.write(f'equiv_simple -seq {args.depth}\nequiv_induct -seq {args.depth}\nequiv_status -assert\n')
    with open(os.path.join(folder, 'equiv.log'), 'w') as log:
        rc = run_command(f'yosys -q -l equiv.log.full {script}', folder, log, args.timeout)
    if rc == 0:
        print(f"row {row['id']}: proved equal to {module} (equiv_simple and equiv_induct, depth {args.depth})")
        return 0
    print(f"row {row['id']}: not proved equal ({'timed out' if rc is None else 'see ' + folder + '/equiv.log.full'})")
    return 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    draw_parser = sub.add_parser('draw')
    draw_parser.add_argument('--unit', required=True)
    draw_parser.add_argument('--files', nargs='*')
    draw_parser.add_argument('--test', required=True, help='test of a row whose file no --file-test names')
    draw_parser.add_argument('--prefix', nargs='*', help='UNIT=PREFIX: the unit is every rtl/PREFIX*.sv')
    draw_parser.add_argument('--file-test', nargs='*', help='FILE_PREFIX=TEST: the test of rows in those files')
    draw_parser.add_argument('--count', type=int, required=True)
    draw_parser.add_argument('--kind', choices=['control', 'data'])
    draw_parser.add_argument('--seed', type=int, default=1588)
    draw_parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    draw_parser.add_argument('--build', default='build/mutants')
    run_parser = sub.add_parser('run')
    run_parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    run_parser.add_argument('--build', default='build/mutants')
    run_parser.add_argument('--sim', required=True)
    run_parser.add_argument('--unit', default='')
    run_parser.add_argument('--timeout', type=int, default=300)
    run_parser.add_argument('--jobs', type=int, default=2)
    run_parser.add_argument('--reuse', default='', help='build folder of make test, whose passing runs serve as baselines')
    run_parser.add_argument('--stop', default='', help='simulator options that end a mutant run at its first error')
    equiv_parser = sub.add_parser('equiv')
    equiv_parser.add_argument('--id', required=True)
    equiv_parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    equiv_parser.add_argument('--build', default='build/mutants')
    equiv_parser.add_argument('--depth', type=int, default=5)
    equiv_parser.add_argument('--stubs', default='build/macros/fz_macros.sv')
    equiv_parser.add_argument('--timeout', type=int, default=1200)
    args = parser.parse_args()
    if args.command == 'equiv':
        return equiv(args)
    return draw(args) if args.command == 'draw' else run(args)


if __name__ == '__main__':
    sys.exit(main())
