#!/usr/bin/env python3
"""Build and run every registered testbench in each simulator and print one summary line.

A bench is dv/unit/<unit>/tb_<name>.f or dv/top/<name>.f. Its top module is the file's base name
unless the list holds a line '// top: MODULE'. The module whose state starts random is named by a
line '// dut: MODULE', else fz_<name> or fz_<unit> where such a file exists, else fz_top for top
benches. A line '// sims: NAME[,NAME]' limits the default run to those simulators, and a line
'// long:' keeps a bench out of the default run unless it is named or --long is given. A line
'// timeout: SECONDS' raises the run time limit for that bench. Simulator commands are templates with the fields {flist} {top} {dut} {dir} {seed} {random}.
"""
import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import time


def directive(flist, key):
    for line in open(flist):
        match = re.match(r'\s*//\s*' + key + r'\s*:\s*(\S*)', line)
        if match:
            return match.group(1)
    return None


def discover():
    benches = []
    for flist in sorted(glob.glob('dv/unit/*/tb_*.f')) + sorted(glob.glob('dv/top/*.f')):
        name = os.path.splitext(os.path.basename(flist))[0]
        top = directive(flist, 'top') or name
        dut = directive(flist, 'dut')
        if dut is None:
            if flist.startswith('dv/top/'):
                dut = 'fz_top'
            else:
                unit = flist.split('/')[2]
                for guess in ('fz_' + name[len('tb_'):], 'fz_' + unit):
                    if os.path.exists(f'rtl/{guess}.sv'):
                        dut = guess
                        break
        sims = directive(flist, 'sims')
        long_run = directive(flist, 'long') is not None
        timeout = directive(flist, 'timeout')
        benches.append({'name': name, 'flist': flist, 'top': top, 'dut': dut,
                        'sims': sims.split(',') if sims else None, 'long': long_run,
                        'timeout': int(timeout) if timeout else None})
    return benches


def known_issues(path):
    issues = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith('#'):
                key, _, reason = line.partition(' ')
                issues[key] = reason.strip()
    return issues


def run(command, log, timeout):
    # each command gets its own process group, so a time-out ends the compiler under the shell too
    start = time.time()
    process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        return process.wait(timeout=timeout), time.time() - start
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None, time.time() - start


ERROR_LINE = re.compile(r'^(\[\d+\] )?%(Error|Fatal)|^(ERROR|FATAL):', re.M)


def one(bench, sim, seed, args):
    build_template, run_template, random_template = sim['templates']
    tag = f"{bench['name']}:{sim['name']}:{seed}"
    folder = os.path.join(args.build, sim['name'], bench['name'])
    os.makedirs(folder, exist_ok=True)
    fields = dict(flist=bench['flist'], top=bench['top'], dut=bench['dut'] or '', dir=folder, seed=seed)
    fields['random'] = random_template.format(**fields) if (bench['dut'] and random_template) else ''
    log_path = os.path.join(folder, f'seed{seed}.log')
    with open(log_path, 'w') as log:
        if build_template:
            stamp = os.path.join(folder, 'built')
            if not os.path.exists(stamp):
                rc, _ = run(build_template.format(**fields), log, args.build_timeout)
                if rc != 0:
                    return tag, False, 'build failed' if rc is not None else 'build timed out', log_path
                open(stamp, 'w').close()
        limit = max(args.timeout, bench['timeout'] or 0)
        rc, seconds = run(run_template.format(**fields), log, limit)
    text = open(log_path, errors='replace').read()
    if rc is None:
        return tag, False, f'timed out after {limit} s', log_path
    passed = re.search(r'^' + re.escape(bench['top']) + r': (\d+) checks passed', text, re.M)
    if rc != 0:
        return tag, False, f'exit code {rc}', log_path
    if ERROR_LINE.search(text):
        return tag, False, 'error reported', log_path
    if not passed:
        return tag, False, 'no pass line', log_path
    if int(passed.group(1)) == 0:
        return tag, False, 'zero checks', log_path
    return tag, True, f'{passed.group(1)} checks, {seconds:.1f} s', log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--sim', action='append', default=[],
                        help='NAME@@BUILD@@RUN@@RANDOM, BUILD and RANDOM may be empty')
    parser.add_argument('--seeds', default='1')
    parser.add_argument('--tests', default='')
    parser.add_argument('--sims', default='')
    parser.add_argument('--known', default='dv/known_issues.txt')
    parser.add_argument('--build', default='build/test')
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=300)
    parser.add_argument('--build-timeout', type=int, default=600)
    parser.add_argument('--all-sims', action='store_true',
                        help='run every bench in every simulator, ignoring its sims directive')
    parser.add_argument('--long', action='store_true', help='include benches marked long')
    args = parser.parse_args()

    sims = []
    for spec in args.sim:
        name, build, run_cmd, random = spec.split('@@')
        if args.sims and name not in args.sims.split(','):
            continue
        sims.append({'name': name, 'templates': (build, run_cmd, random)})

    benches = discover()
    if args.tests:
        patterns = args.tests.replace(',', ' ').split()
        benches = [b for b in benches if any(fnmatch.fnmatch(b['name'], p) for p in patterns)]
    if not args.long and not args.tests:
        benches = [b for b in benches if not b['long']]
    if not benches or not sims:
        print('no benches or simulators selected')
        print('0 passed, 1 failed')
        return 1

    issues = known_issues(args.known)
    seeds = args.seeds.replace(',', ' ').split()
    jobs = []
    # each bench builds once per simulator, so its seeds run in order on one worker
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for bench in benches:
            for sim in sims:
                if bench['sims'] and not args.all_sims and sim['name'] not in bench['sims']:
                    continue
                stamp = os.path.join(args.build, sim['name'], bench['name'], 'built')
                if os.path.exists(stamp):
                    os.remove(stamp)
                jobs.append(pool.submit(lambda b=bench, s=sim: [one(b, s, seed, args) for seed in seeds]))
        results = [r for job in jobs for r in job.result()]

    passed = failed = known = 0
    for tag, ok, detail, log_path in sorted(results):
        name, sim_name, _ = tag.split(':')
        reason = issues.get(f'{name}:{sim_name}', issues.get(name))
        if ok:
            passed += 1
            state = 'PASS'
        elif reason is not None:
            known += 1
            state = 'KNOWN'
            detail += f' (known issue: {reason})'
        else:
            failed += 1
            state = 'FAIL'
        print(f'{state:5} {tag:40} {detail}' + ('' if ok else f'  [{log_path}]'))
    if known:
        print(f'{known} known issues failed as listed')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
