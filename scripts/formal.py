#!/usr/bin/env python3
"""Run every formal proof in dv/formal and print one line per property.

Each dv/formal/<unit>__<property>.sby runs in <build>/<name> from the project root, so the paths in
its [files] section are relative to the root. A proof passes only when SymbiYosys ends with PASS: in
mode prove that is a full proof, in mode bmc a bounded one at the depth of its [options]. The file
must say what it proves in a '# property:' line, and a bounded proof must give its depth and the
reason for it in a '# depth: N ...' line that agrees with [options]. Everything else is a failure:
a counterexample, an undecided or unfinished proof, a time-out, a missing tool or solver, a parse
error or a malformed file. A proof whose file has a '# known issue: REASON' line and that ends in a
counterexample is reported as a known issue with that reason and not counted as failed; any other
outcome of such a proof counts as usual, so a known issue that no longer fails is a failure until
its line goes.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time


def sections(path):
    """The file's sections as lists of lines, and its '# key:' comment lines."""
    parts = {}
    notes = {}
    current = None
    for raw in open(path):
        line = raw.rstrip('\n')
        note = re.match(r'\s*#\s*(property|depth|known issue)\s*:\s*(.*)$', line)
        if note:
            notes[note.group(1)] = note.group(2).strip()
            continue
        header = re.match(r'\s*\[([^\]]+)\]\s*$', line)
        if header:
            current = header.group(1).strip()
            parts.setdefault(current, [])
            continue
        if current is not None and line.strip() and not line.strip().startswith('#'):
            parts[current].append(line.strip())
    return parts, notes


def check_file(path):
    """Mode and depth of a proof file, or the reason it cannot run."""
    parts, notes = sections(path)
    if not notes.get('property'):
        return None, None, "no '# property:' line"
    options = {}
    for line in parts.get('options', []):
        words = line.split()
        if len(words) >= 2:
            options[words[0]] = words[1]
    mode = options.get('mode')
    if mode not in ('prove', 'bmc'):
        return None, None, 'mode is neither prove nor bmc'
    if not parts.get('engines'):
        return None, None, 'no engines'
    depth = None
    if mode == 'bmc':
        if 'depth' not in options:
            return None, None, 'bounded proof without a depth option'
        depth = int(options['depth'])
        stated = re.match(r'(\d+)\s+\S', notes.get('depth', ''))
        if not stated:
            return None, None, "bounded proof without a '# depth: N reason' line"
        if int(stated.group(1)) != depth:
            return None, None, f'depth line says {stated.group(1)}, options say {depth}'
    return mode, depth, None


def reason_from_log(workdir):
    """A short cause of failure from the proof's log."""
    log = os.path.join(workdir, 'logfile.txt')
    if not os.path.exists(log):
        return 'no log'
    text = open(log, errors='replace').read()
    design = os.path.join(workdir, 'model', 'design.log')
    if os.path.exists(design):
        text += open(design, errors='replace').read()
    induction = re.search(r'returned FAIL for induction', text) and not re.search(r'returned FAIL for basecase', text)
    for pattern, label in (
            (r'failed assertion (\S+ at \S+)', ('induction step failed: {}' if induction else 'counterexample: {}')),
            (r'Assert failed in \S+: (\S+)', 'counterexample: {}'),
            (r'(\S+\.sv:\d+:\d+: error: .*)', 'parse error: {}'),
            (r'summary: engine_\d+ \((\S+(?: \S+)?)\) returned FAIL', 'counterexample from {}, no trace'),
            (r'ERROR: (.*)', 'error: {}'),
            (r'summary: engine_\d+ \(\S+\) returned (\w+)', 'engine returned {}')):
        match = re.search(pattern, text)
        if match:
            return label.format(match.group(1).strip())
    return 'no status'


def watch(pid, seen):
    """Processor time of every process below pid, kept by process id, from /proc."""
    ticks = os.sysconf('SC_CLK_TCK')
    parents = {}
    times = {}
    for entry in os.listdir('/proc'):
        if not entry.isdigit():
            continue
        try:
            fields = open(f'/proc/{entry}/stat').read().rsplit(')', 1)[1].split()
        except OSError:
            continue
        parents[int(entry)] = int(fields[1])
        times[int(entry)] = (int(fields[11]) + int(fields[12])) / ticks
    family = {pid}
    grown = True
    while grown:
        grown = False
        for child, parent in parents.items():
            if parent in family and child not in family:
                family.add(child)
                grown = True
    for member in family:
        if member in times:
            seen[member] = max(seen.get(member, 0.0), times[member])


RUNNING = set()


def stop_all(signum, frame):
    """Stop every proof still running, since each runs in a session of its own."""
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except OSError:
            pass
    print(f'formal: stopped by signal {signum}')
    os._exit(1)


def run_one(path, build, limit):
    name = os.path.splitext(os.path.basename(path))[0]
    workdir = os.path.join(build, name)
    mode, depth, problem = check_file(path)
    if problem:
        return name, 'failed', problem, 0.0
    if os.path.exists(workdir):
        shutil.rmtree(workdir)
    os.makedirs(build, exist_ok=True)
    env = dict(os.environ, TMPDIR='/tmp')
    env.setdefault('TERM', 'xterm')
    start = time.time()
    seen = {}
    with open(os.path.join(build, name + '.log'), 'w') as log:
        proc = subprocess.Popen(['sby', '-f', '-d', workdir, path], stdout=log, stderr=subprocess.STDOUT,
                                env=env, start_new_session=True)
        RUNNING.add(proc.pid)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            watch(proc.pid, seen)
            if time.time() - start > limit:
                os.killpg(proc.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(0.2)
    # killed engines are never reaped by sby, so their time is read while they run
    RUNNING.discard(proc.pid)
    cpu = max(usage.ru_utime + usage.ru_stime, sum(seen.values()))
    if timed_out:
        return name, 'failed', f'time-out after {limit} s', cpu
    status_file = os.path.join(workdir, 'status')
    verdict = open(status_file).read().split()[0] if os.path.exists(status_file) else ''
    known = sections(path)[1].get('known issue')
    if known:
        reason = reason_from_log(workdir)
        if verdict == 'FAIL' and reason.startswith('counterexample'):
            return name, 'known issue', f'{known}; {reason}', cpu
        if verdict == 'PASS':
            return name, 'failed', 'listed as a known issue but passed', cpu
    if verdict != 'PASS':
        return name, 'failed', f'{verdict or "no verdict"}, {reason_from_log(workdir)}', cpu
    if mode == 'prove':
        return name, 'proved', None, cpu
    return name, f'bounded at depth {depth}', None, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--dir', default='dv/formal')
    parser.add_argument('--build', default='build/formal')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--timeout', type=int, default=300, help='wall-clock seconds per proof')
    parser.add_argument('--only', default='', help='names or globs of proofs to run')
    args = parser.parse_args()

    files = sorted(glob.glob(os.path.join(args.dir, '*.sby')))
    if args.only:
        patterns = args.only.split()
        files = [f for f in files if any(glob.fnmatch.fnmatch(os.path.basename(f)[:-4], p) for p in patterns)]
    if not files:
        print(f'formal: no proofs found in {args.dir}')
        print('formal: 0 proved, 0 bounded, 1 failed')
        return 1
    missing = [tool for tool in ('sby', 'yosys', 'yosys-smtbmc', 'yosys-abc') if not shutil.which(tool)]
    if missing:
        for path in files:
            print(f'formal: {os.path.basename(path)[:-4]}: failed (missing {", ".join(missing)})')
        print(f'formal: 0 proved, 0 bounded, {len(files)} failed')
        return 1

    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, path, args.build, args.timeout) for path in files]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, reason, cpu = future.result()
            results[name] = (verdict, reason, cpu)
            line = f'formal: {name}: {verdict}'
            if reason:
                line += f' ({reason})'
            print(f'{line}, {cpu:.0f} s cpu', flush=True)

    proved = sum(1 for v, _, _ in results.values() if v == 'proved')
    bounded = sum(1 for v, _, _ in results.values() if v.startswith('bounded'))
    known = sum(1 for v, _, _ in results.values() if v == 'known issue')
    failed = len(results) - proved - bounded - known
    total = sum(cpu for _, _, cpu in results.values())
    with open(os.path.join(args.build, 'summary.tsv'), 'w') as out:
        out.write('# name\tverdict\treason\tcpu_s\n')
        for name in sorted(results):
            verdict, reason, cpu = results[name]
            out.write(f'{name}\t{verdict}\t{reason or ""}\t{cpu:.1f}\n')
    print(f'formal: processor time {total:.0f} s in all')
    print(f'formal: {proved} proved, {bounded} bounded, {failed} failed' + (f', {known} known issues' if known else ''))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
