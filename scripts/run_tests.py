#!/usr/bin/env python3
"""Build and run every registered testbench in each simulator and print one summary line.

A bench is dv/unit/<unit>/tb_<name>.f or dv/top/<name>.f. Its top module is the file's base name
unless the list holds a line '// top: MODULE'. The module whose state starts random is named by a
line '// dut: MODULE', else fz_<name> or fz_<unit> where such a file exists, else fz_top for top
benches. A line '// sims: NAME[,NAME]' limits the default run to those simulators, and a line
'// long:' keeps a bench out of the default run unless it is named or --long is given.

With --ci-sims, the default run is CI's: a bench runs in the simulators of its line
'// ci sims: NAME[,NAME]', which must name every simulator of --ci-sims, and in those of --ci-sims
where it has no such line. --sims or --all-sims names the simulators instead.

Three lines shorten a bench in one simulator NAME, and --full leaves them out:
  '// args NAME: WORDS'       plusargs added to the bench's runs
  '// block NAME: FILELIST'   the block's rtl/ file list replaced by FILELIST
  '// params NAME: -GP=V ...' parameters of a unit bench's top module set there

Benches whose file lists come to the same files, defines and parameters around the same top module
share one build in a simulator that builds.

Wall-clock limits: '// timeout: SECONDS' for every simulator, '// timeout NAME: SECONDS' for one,
and '// timeout NAME full: SECONDS' for a --full run there. A limit below --timeout is raised to it.

Simulator commands are templates with the fields {flist} {top} {dut} {dir} {out} {seed} {random},
where {out} is the bench's own folder and {dir} the build's, and a build's template also takes {jobs},
the cores it is given.
"""
import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time


def directive(flist, key):
    for line in open(flist):
        match = re.match(r'\s*//\s*' + key + r'\s*:\s*(\S*)', line)
        if match:
            return match.group(1)
    return None


def sim_lines(flist, key):
    """Values of the lines '// KEY NAME: WORDS' of a file list, per simulator NAME."""
    found = {}
    for line in open(flist):
        match = re.match(r'\s*//\s*' + key + r'\s+(\S+)\s*:\s*(.*\S)', line)
        if match:
            found[match.group(1)] = (found.get(match.group(1), '') + ' ' + match.group(2)).strip()
    return found


def time_limits(flist):
    """Wall-clock limits of a bench: '' for every simulator, NAME for one, NAME + ' full' for a full run."""
    limits = {}
    for line in open(flist):
        match = re.match(r'\s*//\s*timeout(?:\s+(\w+))?(\s+full)?\s*:\s*(\d+)\s*$', line)
        if match:
            limits[(match.group(1) or '') + (' full' if match.group(2) else '')] = int(match.group(3))
    return limits


def bench_limit(bench, sim_name, args):
    limits = bench['limits']
    for key in ([sim_name + ' full'] if args.full else []) + [sim_name, '']:
        if key in limits:
            return max(args.timeout, limits[key])
    return args.timeout


def flatten(flist, seen=None):
    """Lines of a file list with its -f lists read in place, comments dropped."""
    lines = []
    for raw in open(flist):
        line = raw.split('//')[0].strip()
        if not line:
            continue
        if line.startswith('-f '):
            lines += flatten(line[3:].strip())
        else:
            lines.append(line)
    return lines


HARNESS = 'dv/top/fz_tb_harness.svh'
HARNESS_PARAMETERS = None


def harness_parameters():
    """Build parameters of the harness, each as name, type and default, in the form that the shared
    build's wrapper declares them. A default `FZ_NAME is the macro that a test may define before the
    include and that the harness otherwise defines itself."""
    global HARNESS_PARAMETERS
    if HARNESS_PARAMETERS is None:
        text = open(HARNESS).read()
        macros = dict(re.findall(r'^\s*`define\s+FZ_(\w+)\s+(.*?)\s*$', text, re.M))
        HARNESS_PARAMETERS = []
        for kind, name, value in re.findall(r'^\s*parameter\s+(.*?)\s*\b(\w+)\s*=\s*(.*?)\s*;', text, re.M):
            if any(name == known for known, _, _ in HARNESS_PARAMETERS):
                continue
            if value.startswith('`FZ_'):
                if value[len('`FZ_'):] not in macros:
                    raise SystemExit(f'{HARNESS}: parameter {name} takes {value}, which the harness never defines')
                value = macros[value[len('`FZ_'):]]
            HARNESS_PARAMETERS.append((name, kind, value))
    return HARNESS_PARAMETERS


def harness_macros():
    """The build parameters that a test can set by a macro FZ_NAME before the include."""
    text = open(HARNESS).read()
    return [name for name in re.findall(r'^\s*parameter\s+.*?\b(\w+)\s*=\s*`FZ_(\w+)\s*;', text, re.M)]


def block_replaced(line, block):
    return block is not None and line.startswith('-f ') and line[3:].strip().startswith('rtl/')


def bench_lines(flist, block=None):
    """The lines of a bench's own file list, comments dropped, with its rtl/ file list replaced by
    block when one is given."""
    lines = []
    for raw in open(flist):
        line = raw.split('//')[0].strip()
        if line:
            lines.append(f'-f {block}' if block_replaced(line, block) else line)
    return lines


def shared_parts(flist, block=None):
    """The block part (rtl file lists and -G lines), the bench part and the bench's defines of a
    top-level bench that includes the harness, or None."""
    ours = []
    common = []
    sources = []
    defines = []
    for line in bench_lines(flist, block):
        if line.startswith('-f ') and line[3:].strip().startswith('rtl/'):
            ours.append(line)
        elif line.startswith('-G'):
            ours.append(line)
        elif line.startswith('+define+'):
            defines.append(line[len('+define+'):])
        elif line.endswith('.sv') and os.path.basename(line).startswith('tb_'):
            sources.append(line)
        else:
            common.append(line)
    if not ours or not sources:
        return None
    if not any('fz_tb_harness.svh' in open(source).read() for source in sources if os.path.exists(source)):
        return None
    parameters = []
    for line in ours:
        parameters += [item for item in (flatten(line[3:].strip()) if line.startswith('-f ') else [line])
                       if item.startswith('-G')]
    # build options that a test source defines before it includes the harness
    names = '|'.join(name for name, macro in harness_macros() if name == macro)
    for source in sources:
        for name, value in re.findall(r'^\s*`define\s+FZ_(' + names + r')\s+(.*?)\s*$', open(source).read(), re.M):
            if not any(line.startswith(f'-G{name}=') for line in parameters):
                parameters.append(f'-G{name}={value}')
    key = tuple(line for line in ours if not line.startswith('-G')) + tuple(sorted(parameters))
    return {'key': key, 'common': common, 'sources': sources, 'defines': defines, 'parameters': parameters}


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
        ci_sims = directive(flist, 'ci sims')
        long_run = directive(flist, 'long') is not None
        shared = shared_parts(flist) if flist.startswith('dv/top/') else None
        benches.append({'name': name, 'flist': flist, 'top': top, 'dut': dut,
                        'sims': None if shared else (sims.split(',') if sims else None), 'long': long_run,
                        'ci_sims': ci_sims.split(',') if ci_sims else None,
                        'limits': time_limits(flist), 'shared': shared, 'args': sim_lines(flist, 'args'),
                        'block': sim_lines(flist, 'block'), 'params': sim_lines(flist, 'params')})
    return benches


def shortened(bench, sim_name, args):
    """Whether the bench runs shortened in this simulator, by plusargs, on another block or with other
    parameters."""
    return not args.full and any(sim_name in bench[key] for key in ('args', 'block', 'params'))


def block_of(bench, sim_name, args):
    return None if args.full else bench['block'].get(sim_name)


def params_of(bench, sim_name, args):
    """The -G lines that a params line sets for this simulator."""
    return [] if args.full else bench['params'].get(sim_name, '').split()


def shared_of(bench, sim_name, args):
    """The shared parts of a bench in one simulator, whose block file list may be replaced there."""
    block = block_of(bench, sim_name, args)
    if block is None or not bench['shared']:
        return bench['shared']
    return shared_parts(bench['flist'], block)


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
    """Runs a command in a process group of its own; returns its exit code (None on a time-out), its
    wall seconds and the cpu seconds of the command and every process that it waited for."""
    start = time.time()
    process = subprocess.Popen(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if timeout and time.time() - start > timeout:
            # the whole group goes, so a time-out also ends the compiler under the shell
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            timed_out = True
            break
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if timed_out else process.returncode), time.time() - start, cpu


ERROR_LINE = re.compile(r'^(\[\d+\] )?%(Error|Fatal)|^(ERROR|FATAL):', re.M)


def group_name(key):
    parts = []
    for line in key:
        if line.startswith('-f '):
            parts.append(os.path.splitext(os.path.basename(line[3:].strip()))[0])
        elif line.startswith('-G'):
            name, _, value = line[2:].partition('=')
            if not any(line in flatten(f[3:].strip()) for f in key if f.startswith('-f ')):
                parts.append(f'{name.lower()}{value}')
    return '_'.join(parts) or 'top'


def merge_ordered(lists):
    """Union of the lists that keeps each list's order, for package files."""
    merged = []
    for items in lists:
        previous = -1
        for item in items:
            if item in merged:
                previous = merged.index(item)
            else:
                merged.insert(previous + 1, item)
                previous += 1
    return merged


def write_group(folder, key, benches, sim_name):
    """File list and wrapper of one shared build; returns the file list and a digest of its inputs."""
    os.makedirs(folder, exist_ok=True)
    block = []
    for line in key:
        if line.startswith('-f '):
            block += [item for item in flatten(line[3:].strip()) if not item.startswith('-G')]
    common = merge_ordered([b['shared_in'][sim_name]['common'] for b in benches])
    parameters = {name: value for name, _, value in (line[2:].partition('=') for line in key if line.startswith('-G'))}
    override = ', '.join(f'.{name}({value})' for name, value in parameters.items())
    sources = []
    instances = []
    for bench in benches:
        shared = bench['shared_in'][sim_name]
        if shared['defines']:
            wrapper = os.path.join(folder, f"{bench['name']}_defines.sv")
            with open(wrapper, 'w') as out:
                out.write(f"// generated by scripts/run_tests.py: {bench['flist']} with its defines\n")
                names = []
                for define in shared['defines']:
                    name, _, value = define.partition('=')
                    names.append(name)
                    out.write(f'`define {name} {value}\n')
                for source in shared['sources']:
                    out.write(f'`include "{os.path.abspath(source)}"\n')
                for name in names:
                    out.write(f'`undef {name}\n')
            sources.append(wrapper)
        else:
            sources += [s for s in shared['sources'] if s not in sources]
        instances.append(f"  {bench['top']} {'#(' + override + ') ' if override else ''}{bench['top']} ();\n")
    top = os.path.join(folder, 'tb_shared.sv')
    with open(top, 'w') as out:
        out.write('// generated by scripts/run_tests.py: every top-level test of one build around one block,\n'
                  '// the test picked by +test=NAME\n')
        out.write('module tb_shared;\n  import fz_pkg::*;\n  import fz_env_pkg::*;\n  import fz_top_env_pkg::*;\n')
        for name, kind, default in harness_parameters():
            out.write(f'  localparam {kind} {name} = {parameters.get(name, default)};\n')
        out.write('  logic clk;\n  `include "fz_tb_signals.svh"\n  `include "fz_tb_block.svh"\n\n')
        out.writelines(instances)
        out.write('\n  int selected = -1;\n  initial begin\n    string name;\n'
                  '    if (!$value$plusargs("test=%s", name)) $fatal(1, "tb_shared: no +test=NAME");\n')
        for index, bench in enumerate(benches):
            out.write(f'    if (name == "{bench["top"]}") selected = {index};\n')
        out.write('    if (selected < 0) $fatal(1, "tb_shared: no test module %s in this build", name);\n  end\n\n')
        out.write('  always_comb begin\n    case (selected)\n')
        for index, bench in enumerate(benches):
            out.write(f'      {index}: begin\n        `FZ_DRIVE_FROM({bench["top"]})\n      end\n')
        out.write('      default: begin\n        clk = 0;\n        rst_n = 0;\n        pcs_rx = \'0;\n'
                  '        mac_tx = \'0;\n        cpu_in_tvalid = 0;\n        cpu_in_tdata = \'0;\n'
                  '        cpu_in_tkeep = \'0;\n        cpu_in_tlast = 0;\n        cpu_in_tuser = \'0;\n'
                  '        cpu_out_tready = 0;\n        axil_req = \'0;\n        pps_in = 0;\n        event_in = \'0;\n'
                  '      end\n    endcase\n  end\nendmodule\n')
    flist = os.path.join(folder, 'files.f')
    with open(flist, 'w') as out:
        out.write('\n'.join(['+define+FZ_SHARED_DUT'] + block + common + sources + [top]) + '\n')
    digest = hashlib.sha256()
    for path in sorted(glob.glob('rtl/*') + glob.glob('dv/**/*', recursive=True)) + [flist, top]:
        if os.path.isfile(path):
            digest.update(path.encode())
            digest.update(open(path, 'rb').read())
    return flist, digest.hexdigest()


def drop_objects(folder, binary, args):
    """Deletes what a build left in its obj folder but the linked binary, unless --keep-objects."""
    objects = os.path.join(folder, 'obj')
    if args.keep_objects or not os.path.isfile(os.path.join(objects, binary)):
        return
    for entry in os.listdir(objects):
        if entry == binary:
            continue
        path = os.path.join(objects, entry)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path)
        else:
            os.remove(path)


def build_group(sim, key, members, jobs, args):
    """Builds one shared group unless its stamp holds the digest of its inputs; notes the folder or
    the failure of each member."""
    folder = os.path.join(args.build, sim['name'], '_shared_' + group_name(key))
    flist, digest = write_group(folder, key, members, sim['name'])
    stamp = os.path.join(folder, 'built')
    log_path = os.path.join(folder, 'build.log')
    if not (os.path.exists(stamp) and open(stamp).read() == digest):
        if os.path.exists(stamp):
            os.remove(stamp)
        with open(log_path, 'w') as log:
            rc, seconds, cpu = run(sim['shared'][0].format(flist=flist, top='tb_shared', dir=folder, jobs=jobs), log,
                                   args.build_timeout)
        note_time(args, 'build', group_name(key), sim['name'], '', seconds, cpu, 'ok' if rc == 0 else 'failed')
        if rc is not None and seconds * 3 > args.build_timeout:
            TIGHT.append(f"build {group_name(key)} took {seconds:.0f} s of its {args.build_timeout} s limit")
        if rc != 0:
            for bench in members:
                sim['failures'][bench['name']] = ('build failed' if rc is not None else 'build timed out', log_path)
            return
        print(f"built {group_name(key)} for {sim['name']} ({len(members)} tests) in {seconds:.0f} s, "
              f"{cpu:.0f} s of cpu on {jobs} jobs", flush=True)
        with open(stamp, 'w') as out:
            out.write(digest)
        drop_objects(folder, 'Vtb_shared', args)
    for bench in members:
        sim['folders'][bench['name']] = folder


def bench_flist(bench, sim_name, folder, args):
    """The bench's file list, or a copy in its folder with the block replaced or the parameters set
    for this simulator."""
    block = block_of(bench, sim_name, args)
    params = params_of(bench, sim_name, args)
    if block is None and not params:
        return bench['flist']
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, 'files.f')
    changes = ([f'on {block}'] if block else []) + ([f"with {' '.join(params)}"] if params else [])
    with open(path, 'w') as out:
        out.write(f"// generated by scripts/run_tests.py: {bench['flist']} {' '.join(changes)}\n")
        out.write('\n'.join(bench_lines(bench['flist'], block) + params) + '\n')
    return path


def build_key(bench, sim_name, args):
    """What a bench's own build compiles: its top module, its parameters (the last -G of a name
    holds) and its other file list lines in order, every -f list read in place."""
    lines = []
    for line in bench_lines(bench['flist'], block_of(bench, sim_name, args)) + params_of(bench, sim_name, args):
        if line.startswith('-f '):
            lines += flatten(line[3:].strip())
        else:
            lines.append(line)
    parameters = {}
    for line in lines:
        if line.startswith('-G'):
            name, _, value = line[2:].partition('=')
            parameters[name] = value
    return (bench['top'], tuple(sorted(parameters.items())), tuple(line for line in lines if not line.startswith('-G')))


def build_bench(sim, bench, jobs, seed, args):
    """Builds a bench on its own in its folder, which the benches of the same build key run from."""
    folder = os.path.join(args.build, sim['name'], bench['name'])
    os.makedirs(folder, exist_ok=True)
    stamp = os.path.join(folder, 'built')
    if os.path.exists(stamp):
        os.remove(stamp)
    fields = dict(flist=bench_flist(bench, sim['name'], folder, args), top=bench['top'], dut=bench['dut'] or '',
                  dir=folder, out=folder, seed=seed, random='', jobs=jobs)
    with open(os.path.join(folder, 'build.log'), 'w') as log:
        rc, seconds, cpu = run(sim['templates'][0].format(**fields), log, args.build_timeout)
    note_time(args, 'build', bench['name'], sim['name'], '', seconds, cpu, 'ok' if rc == 0 else 'failed')
    if rc is not None and seconds * 3 > args.build_timeout:
        TIGHT.append(f"build {bench['name']} took {seconds:.0f} s of its {args.build_timeout} s limit")
    if rc == 0:
        open(stamp, 'w').close()
        drop_objects(folder, 'V' + bench['top'], args)
        print(f"built {bench['name']} for {sim['name']} in {seconds:.0f} s, {cpu:.0f} s of cpu on {jobs} jobs", flush=True)


TIMES_LOCK = threading.Lock()
# runs and builds that used more than a third of their wall-clock limit
TIGHT = []


def note_time(args, kind, name, sim_name, seed, wall, cpu, outcome):
    """One line of the runner's time table: wall and cpu seconds of every build and run."""
    with TIMES_LOCK:
        with open(os.path.join(args.build, 'times.tsv'), 'a') as out:
            out.write(f'{kind}\t{name}\t{sim_name}\t{seed}\t{wall:.1f}\t{cpu:.1f}\t{outcome}\n')


def one(bench, sim, seed, args):
    build_template, run_template, random_template = sim['templates']
    tag = f"{bench['name']}:{sim['name']}:{seed}"
    folder = os.path.join(args.build, sim['name'], bench['name'])
    os.makedirs(folder, exist_ok=True)
    fields = dict(flist=bench_flist(bench, sim['name'], folder, args), top=bench['top'], dut=bench['dut'] or '',
                  dir=folder, out=folder, seed=seed)
    fields['random'] = random_template.format(**fields) if (bench['dut'] and random_template) else ''
    built = folder
    if build_template:
        built = sim['build_dirs'].get(bench['name'], folder)
        fields['dir'] = built
    log_path = os.path.join(folder, f'seed{seed}.log')
    if bench['shared_in'].get(sim['name']) and sim.get('shared'):
        failure = sim['failures'].get(bench['name'])
        if failure:
            return tag, False, failure[0], failure[1]
        fields['out'] = folder
        fields['dir'] = sim['folders'].get(bench['name'], '')
        build_template, run_template = '', sim['shared'][1]
    with open(log_path, 'w') as log:
        if build_template:
            stamp = os.path.join(built, 'built')
            if not os.path.exists(stamp):
                return tag, False, 'build failed', os.path.join(built, 'build.log')
        limit = bench_limit(bench, sim['name'], args)
        command = run_template.format(**fields)
        if bench['args'].get(sim['name']) and not args.full:
            command += ' ' + bench['args'][sim['name']]
        digest = source_digest(command)
        rc, seconds, cpu = run(command, log, limit)
    tag, ok, detail, log_path = judge(bench, tag, log_path, rc, seconds, limit)
    if rc is not None and seconds * 3 > limit:
        TIGHT.append(f'{tag} took {seconds:.0f} s of its {limit} s limit')
    # the mutant runs take a passing run of the same command on the same sources as their baseline
    digest_path = os.path.join(folder, f'seed{seed}.digest')
    if ok and not build_template:
        with open(digest_path, 'w') as out:
            out.write(digest)
    elif os.path.exists(digest_path):
        os.remove(digest_path)
    note_time(args, 'run', bench['name'], sim['name'], seed, seconds, cpu, 'pass' if ok else 'fail')
    return tag, ok, detail, log_path


def source_digest(command):
    """Digest of a run command and every file that a run without a build of its own reads."""
    digest = hashlib.sha256(command.encode())
    for path in sorted(glob.glob('rtl/**', recursive=True) + glob.glob('dv/**', recursive=True) +
                       glob.glob('scripts/**', recursive=True)):
        if os.path.isfile(path) and '__pycache__' not in path:
            digest.update(path.encode())
            digest.update(open(path, 'rb').read())
    return digest.hexdigest()


def judge(bench, tag, log_path, rc, seconds, limit):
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
    parser.add_argument('--shared', action='append', default=[],
                        help='NAME@@BUILD@@RUN: shared build of the top-level benches for simulator NAME')
    parser.add_argument('--seeds', default='1')
    parser.add_argument('--tests', default='')
    parser.add_argument('--sims', default='')
    parser.add_argument('--known', default='dv/known_issues.txt')
    parser.add_argument('--build', default='build/test')
    parser.add_argument('--jobs', type=int, default=2, help='cores that the builds and runs share')
    parser.add_argument('--build-jobs', type=int, default=len(os.sched_getaffinity(0)),
                        help='most cores given to one build')
    parser.add_argument('--builds', type=int, default=0, help='most builds at once, 0 for no limit')
    parser.add_argument('--timeout', type=int, default=300)
    parser.add_argument('--build-timeout', type=int, default=600)
    parser.add_argument('--keep-objects', action='store_true',
                        help='keep the object files of a Verilator build after its binary is linked')
    parser.add_argument('--all-sims', action='store_true',
                        help='run every bench in every simulator, ignoring its sims and ci sims lines')
    parser.add_argument('--ci-sims', default='',
                        help='simulators of a bench without a ci sims line, which every such line must name too')
    parser.add_argument('--long', action='store_true', help='include benches marked long')
    parser.add_argument('--full', action='store_true', help='leave out the args and block lines')
    parser.add_argument('--plan', action='store_true',
                        help='print each run that would be made, with its build and shortening, and run nothing')
    parser.add_argument('--shortened', action='store_true',
                        help='only the benches that an args or block line shortens in a selected simulator')
    args = parser.parse_args()

    sims = []
    known_sims = [spec.split('@@')[0] for spec in args.sim]
    for spec in args.sim:
        name, build, run_cmd, random = spec.split('@@')
        if args.sims and name not in args.sims.split(','):
            continue
        sims.append({'name': name, 'templates': (build, run_cmd, random)})
    for name in (args.sims.split(',') if args.sims else []) + (args.ci_sims.split(',') if args.ci_sims else []):
        if name not in known_sims:
            print(f'no simulator {name}')
            print('0 passed, 1 failed')
            return 1
    for spec in args.shared:
        name, build, run_cmd = spec.split('@@')
        for sim in sims:
            if sim['name'] == name:
                sim['shared'] = (build, run_cmd)

    benches = discover()
    faults = []
    ci_default = args.ci_sims.split(',') if args.ci_sims else []
    for bench in benches:
        if bench['ci_sims']:
            faults += [f"{bench['flist']}: ci sims names {name}, which is no simulator"
                       for name in bench['ci_sims'] if name not in known_sims]
            faults += [f"{bench['flist']}: ci sims leaves out {name}, where every bench runs in CI"
                       for name in ci_default if name not in bench['ci_sims']]
        if bench['params'] and bench['shared']:
            faults.append(f"{bench['flist']}: a params line is for unit benches, a top-level test takes a block line")
    if faults:
        print('\n'.join(faults))
        print('0 passed, 1 failed')
        return 1
    if args.shortened:
        quick = argparse.Namespace(**{**vars(args), 'full': False})
        benches = [b for b in benches if any(shortened(b, sim['name'], quick) for sim in sims)]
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
    os.makedirs(args.build, exist_ok=True)
    if not args.plan:
        open(os.path.join(args.build, 'times.tsv'), 'w').write('kind\tname\tsimulator\tseed\twall\tcpu\toutcome\n')
    tasks = []
    # shared builds take the whole group, also when only some of its tests were named
    every = discover()
    chosen = {b['name'] for b in benches}
    benches = [b for b in every if b['name'] in chosen]
    for bench in every:
        bench['shared_in'] = {sim['name']: shared_of(bench, sim['name'], args) for sim in sims}
    # the simulators of each bench: those named by --sims or --all-sims, else CI's
    def runs_in(bench, sim):
        if bench['sims'] and not args.all_sims and sim['name'] not in bench['sims']:
            return False
        if args.all_sims or args.sims or not ci_default:
            return True
        return sim['name'] in (bench['ci_sims'] or ci_default)

    pairs = [(bench, sim) for bench in benches for sim in sims if runs_in(bench, sim)]
    if not pairs:
        print('no bench runs in the selected simulators')
        print('0 passed, 1 failed')
        return 1
    group_task = {}
    for sim in sims:
        sim['folders'], sim['failures'], sim['build_dirs'] = {}, {}, {}
        if sim.get('shared'):
            wanted = {b['shared_in'][sim['name']]['key'] for b, s in pairs if s is sim and b['shared_in'][sim['name']]}
            groups = {}
            for bench in every:
                parts = bench['shared_in'][sim['name']]
                if parts and parts['key'] in wanted:
                    groups.setdefault(parts['key'], []).append(bench)
            for key, members in groups.items():
                task = {'kind': 'build', 'weight': 0, 'after': None,
                        'work': lambda jobs, s=sim, k=key, m=members: build_group(s, k, m, jobs, args)}
                tasks.append(task)
                for bench in members:
                    group_task[(bench['name'], sim['name'])] = task
    # benches of one build key share the build of the first of them
    own_builds = {}
    for bench, sim in pairs:
        after = group_task.get((bench['name'], sim['name'])) if sim.get('shared') else None
        if sim['templates'][0] and after is None:
            key = (sim['name'],) + build_key(bench, sim['name'], args)
            if key in own_builds:
                after, owner = own_builds[key]
            else:
                after = {'kind': 'build', 'weight': 0, 'after': None,
                         'work': lambda jobs, s=sim, b=bench: build_bench(s, b, jobs, seeds[0], args)}
                owner = bench['name']
                own_builds[key] = (after, owner)
                tasks.append(after)
            sim['build_dirs'][bench['name']] = os.path.join(args.build, sim['name'], owner)
        for seed in seeds:
            weight = bench_limit(bench, sim['name'], args)
            tasks.append({'kind': 'run', 'weight': weight, 'after': after,
                          'work': lambda jobs, b=bench, s=sim, n=seed: one(b, s, n, args)})
            if after is not None:
                after['weight'] = max(after['weight'], weight)

    if args.plan:
        for bench, sim in pairs:
            if bench['shared_in'].get(sim['name']) and sim.get('shared'):
                build = 'shared build ' + group_name(bench['shared_in'][sim['name']]['key'])
            elif sim['templates'][0]:
                build = 'build ' + os.path.basename(sim['build_dirs'][bench['name']])
            else:
                build = 'no build'
            how = []
            if block_of(bench, sim['name'], args):
                how.append('on ' + block_of(bench, sim['name'], args))
            if params_of(bench, sim['name'], args):
                how.append('with ' + ' '.join(params_of(bench, sim['name'], args)))
            if bench['args'].get(sim['name']) and not args.full:
                how.append(bench['args'][sim['name']])
            print(f"{bench['name']:28} {sim['name']:10} {build:28} {', '.join(how) or 'full'}")
        return 0

    # Every build and run holds cores from a budget of --jobs: a run one, a build --build-jobs (at most
    # --jobs). The task that leads to the longest run goes first, so the build of the group with the
    # longest run gets every core and its long run starts as soon as that build is done. A build
    # starts on its whole share once one core is free, and nothing else starts until the budget is
    # back above zero, so a build never compiles on fewer cores than it was given.
    order = {id(task): index for index, task in enumerate(tasks)}
    waiting = sorted(tasks, key=lambda task: (-task['weight'], task['kind'] != 'build', order[id(task)]))
    done = set()
    running = {}
    free = args.jobs
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tasks) or 1) as pool:
        while waiting or running:
            for task in list(waiting):
                if free <= 0:
                    break
                if task['after'] is not None and id(task['after']) not in done:
                    continue
                building = sum(1 for running_task, _ in running.values() if running_task['kind'] == 'build')
                if task['kind'] == 'build' and args.builds and building >= args.builds:
                    continue
                cores = 1 if task['kind'] == 'run' else max(1, min(args.jobs, args.build_jobs))
                waiting.remove(task)
                free -= cores
                running[pool.submit(task['work'], cores)] = (task, cores)
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                task, cores = running.pop(future)
                free += cores
                done.add(id(task))
                if task['kind'] == 'run':
                    results.append(future.result())
                else:
                    future.result()

    cpu = {}
    for line in open(os.path.join(args.build, 'times.tsv')).readlines()[1:]:
        kind, _, sim_name, _, _, seconds, _ = line.rstrip('\n').split('\t')
        cpu[(kind, sim_name)] = cpu.get((kind, sim_name), 0.0) + float(seconds)
    for (kind, sim_name), seconds in sorted(cpu.items()):
        print(f'{kind}s in {sim_name}: {seconds:.0f} s of cpu')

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
    for line in TIGHT:
        print(f'margin under three: {line}')
    if known:
        print(f'{known} known issues failed as listed')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
