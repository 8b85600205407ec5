#!/usr/bin/env python3
"""Prove a routed netlist equal to its source with eqcheck: whole, by unit, or through the
synthesized netlist that the layout read. Only exit 0 of every deciding check is a pass."""

import argparse
import gzip
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

# findings of the reference after which an x of the source may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}

MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|\S+)\s*\(", re.M)
BOX_COMMENT = re.compile(r"^// (\S+): (\S+) #\((.*)\)$")
PARAMETER = re.compile(r"\.(\w+)\((\d+)'s?([bhd])([0-9a-fA-F_]+)\)")
LIBERTY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", re.M)
LIBERTY_OUTPUT = re.compile(r"\b(?:pin|bus)\s*\(\s*\"?(\w+)\"?\s*\)\s*\{[^{}]*?direction\s*:\s*output", re.S)
WIRE = re.compile(r"^\s*(?:wire|output)\s+\[(\d+):(\d+)\]\s+(\\\S+|\S+)\s*;", re.M)


def quote_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def split_modules(text):
    """Module name to its text, from 'module' to 'endmodule'."""
    modules = {}
    for match in MODULE.finditer(text):
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = text[match.start():end]
    return modules


def instance_name(name):
    return name.replace("\\", "").strip()


def unit_instances(module_text, units):
    """Instance name to module name, for instances of the units."""
    found = {}
    for module, instance in INSTANCE.findall(module_text):
        base = module.split("__")[0]
        if base in units:
            found[instance_name(instance)] = module
    return found


def read_boxes(path):
    """Box name to its unit and -G options, from the comments of the reference's box file."""
    boxes = {}
    for line in path.read_text().splitlines():
        match = BOX_COMMENT.match(line)
        if not match:
            continue
        box, unit, parameters = match.groups()
        options = []
        for name, _, radix, digits in PARAMETER.findall(parameters):
            value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[radix])
            options.append(f"-G{name}={value}")
        if len(options) != parameters.count("."):
            raise ValueError(f"{path}: cannot read the parameters of {box}")
        boxes[box] = (unit, options)
    return boxes


def macro_outputs(libraries):
    """Macro name to its output pins, for the cells of libraries that are not the kit's own."""
    outputs = {}
    for library in libraries:
        if os.path.basename(library).startswith("asap7sc7p5t"):
            continue
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            text = handle.read()
        cells = list(LIBERTY_CELL.finditer(text))
        for number, match in enumerate(cells):
            end = cells[number + 1].start() if number + 1 < len(cells) else len(text)
            outputs[match.group(1)] = LIBERTY_OUTPUT.findall(text[match.start():end])
    return outputs


def macro_paths(modules, top, macros):
    """Hierarchical names of the macro instances of a netlist, through the top's instances."""
    paths = set()
    for instance_type, instance in INSTANCE.findall(modules[top]):
        if instance_type in macros:
            paths.add(instance_name(instance))
        elif instance_type in modules:
            for inner_type, inner in INSTANCE.findall(modules[instance_type]):
                if inner_type in macros:
                    paths.add(f"{instance_name(instance)}.{instance_name(inner)}")
    return paths


def add_input(text, top, name, width):
    """Add an input port to the top module of a netlist or reference."""
    start = re.search(rf"^module\s+{re.escape(top)}\s*\(", text, re.M)
    header_end = text.index(");", start.end()) + 2
    declaration = f"\n  input [{width - 1}:0] {name};"
    return text[:start.end()] + f"{name}, " + text[start.end():header_end] + declaration + text[header_end:]


def free_unread_macros(reference, candidate, reference_top, candidate_top, libraries):
    """Replace each macro of the reference that the netlist lacks by a new input of both designs.

    Synthesis removes a macro whose outputs nothing needs. Its outputs then come from an input that
    the netlist ignores, so a proof holds for every value that the macro could read out.
    """
    macros = macro_outputs(libraries)
    reference_text = reference.read_text()
    candidate_text = candidate
    kept = macro_paths(split_modules(candidate_text), candidate_top, macros)
    widths = {instance_name(name): int(high) - int(low) + 1 for high, low, name in WIRE.findall(reference_text)}
    freed = []
    for match in list(INSTANCE.finditer(reference_text))[::-1]:
        macro, instance = match.group(1), instance_name(match.group(2))
        if macro not in macros or instance in kept:
            continue
        end = reference_text.index("\n  );", match.end()) + len("\n  );")
        block = reference_text[match.start():end]
        assigns = []
        for pin in macros[macro]:
            connection = re.search(rf"\.{pin}\((\\\S+ |[^()\s]+)\)", block)
            if not connection:
                raise ValueError(f"{reference}: cannot read pin {pin} of {instance}")
            net = connection.group(1).strip()
            if instance_name(net) not in widths:
                raise ValueError(f"{reference}: no width of {net}")
            port = f"unread_macro_{len(freed)}_{pin}"
            assigns.append(f"  assign {net} = {port};")
            freed.append((port, widths[instance_name(net)], instance))
        reference_text = reference_text[:match.start()] + "\n".join(assigns) + reference_text[end:]
    for port, width, instance in freed:
        print(f"equiv: {instance} is not in the netlist, its outputs are the free input {port}", flush=True)
        reference_text = add_input(reference_text, reference_top, port, width)
        candidate_text = add_input(candidate_text, candidate_top, port, width)
    reference.write_text(reference_text)
    return candidate_text


def unit_file_list(files, options):
    """The source's file list without the top's parameters, then those of the unit's instance."""
    lines = [line for line in files.read_text().splitlines() if not line.strip().startswith("-G")]
    return "".join(f"{line}\n" for line in lines + options)


def write_reference(args, top, files, output, blackboxes=()):
    command = [args.synthesis, "ref", "--top", top, "-o", str(output), "--findings",
               str(output.parent / "findings.txt"), "--threads", str(args.threads)]
    for library in args.libs:
        command += ["--lib", os.path.realpath(library)]
    for box in blackboxes:
        command += ["--blackbox", box]
    if blackboxes:
        command.append("--boxes-by-parameters")
    command += ["-f", str(files)]
    print("equiv:", " ".join(command), flush=True)
    return subprocess.run(command).returncode == 0 and output.is_file()


def read_report(folder):
    """Wall time and peak memory from the checker's report, where it wrote them."""
    try:
        resources = json.loads((folder / "report.json").read_text()).get("resources") or {}
        return float(resources["wall_s"]), float(resources["peak_rss_mb"]) / 1024
    except (OSError, ValueError, KeyError, TypeError):
        return None


def run_checker(args, folder, job, wall):
    """Write the job, run the checker in folder, and return its verdict and a one-line detail."""
    job += [
        "report_json: report.json",
        "trace_vcd: difference.vcd",
        "log_file: check.log",
        f"threads: {args.threads}",
        f"budget_wall_s: {wall}",
    ] + ([f"budget_rss_gb: {args.memory}"] if args.memory else [])
    (folder / "job.yaml").write_text("\n".join(job) + "\n")
    command = [args.checker, "--config", "job.yaml"]
    print("equiv:", " ".join(command), "in", folder, flush=True)
    started = time.monotonic()
    with open(folder / "checker.out", "w") as output:
        process = subprocess.Popen(command, cwd=folder, stdout=output, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    code = os.waitstatus_to_exitcode(status)
    text = (folder / "checker.out").read_text()
    print(text, end="", flush=True)

    # only exit 0 is a proof; 2 may hide a real difference
    verdict = {0: "equivalent", 1: "not-equivalent"}.get(code, "undecided")
    # the last line without the log's time and level
    lines = [re.sub(r"^(\[[^]]*\]\s*)+", "", line.strip()) for line in text.splitlines() if line.strip()]
    # the checker's own figures where it wrote them, else those of its process
    seconds, gigabytes = read_report(folder) or (time.monotonic() - started, usage.ru_maxrss / 2**20)
    detail = f"exit {code} in {seconds:.0f} s, peak {gigabytes:.1f} GB: {lines[-1] if lines else 'no output'}"
    print(f"equiv: {folder.name} {verdict} ({detail})", flush=True)
    return verdict, detail


def check(args, folder, reference_top, candidate_top, candidate_text, boxes_file, wall, stages=None):
    """Check a netlist against a reference of the source already in folder/in/ref.v."""
    inputs = folder / "in"
    (inputs / "net.v").write_text(candidate_text)
    shutil.copytree(stages or args.stages, inputs / "stages", copy_function=os.link)
    kinds = {line.split()[0] for line in (inputs / "findings.txt").read_text().splitlines() if line.split()}
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"
    print(f"equiv: {folder.name} findings {sorted(kinds) or 'none'}, golden_x {golden_x}", flush=True)

    job = [
        "input_paths:",
        f"  - {quote_list(['in/ref.v'] + (['in/boxes.v'] if boxes_file else []))}",
        f"  - {quote_list(['in/net.v'] + (['in/boxes.v'] if boxes_file else []))}",
        f"verilog_design1_top: '{reference_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        f"liberty_files: {quote_list(os.path.realpath(library) for library in args.libs)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        f"reset: {{{args.reset}: 0}}",
        f"reset_cycles: {args.reset_cycles}",
        "hints: ['in/stages']",
    ]
    return run_checker(args, folder, job, wall)


def check_netlists(args, folder, golden, candidate):
    """Check one netlist against another, whole, under the same clock and reset as the others."""
    inputs = folder / "in"
    shutil.copy(golden, inputs / "golden.v")
    shutil.copy(candidate, inputs / "net.v")
    job = [
        "input_paths:",
        "  - ['in/golden.v']",
        "  - ['in/net.v']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quote_list(os.path.realpath(library) for library in args.libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: false",
        f"clock: ['{args.clock}']",
        f"reset: {{{args.reset}: 0}}",
        f"reset_cycles: {args.reset_cycles}",
    ]
    return run_checker(args, folder, job, args.wall)


def write_result(work, name, verdict, detail):
    """The verdict on the first line, for the report, then the checker's exit and last line."""
    (work / f"{name}.result").write_text(f"{verdict}\n{detail}\n")


def read_result(work, name):
    path = work / f"{name}.result"
    lines = path.read_text().splitlines() if path.is_file() else []
    return lines[0].strip() if lines else "undecided"


def wanted(args, name):
    return not args.only or name in args.only


def fresh_folder(work, name):
    shutil.rmtree(work / name, ignore_errors=True)
    (work / name / "in").mkdir(parents=True)
    (work / f"{name}.result").unlink(missing_ok=True)
    return work / name


def by_unit(args, work, files, netlist_text, prefix, route):
    """The top of a netlist with every unit as a box, then each unit module against its source.

    Returns the rows of the list as (unit, check, route). The checks are named by the netlist's
    modules behind prefix.
    """
    modules = split_modules(netlist_text)
    instances = unit_instances(modules[args.top], set(args.units))
    top_name = prefix + args.top

    # the top with every unit as a box, named by its parameters as the reference names it
    problem = None
    boxed = work / f"{top_name}.boxes"
    # a rerun of a few checks reads the reference of the earlier run
    if not (args.only and (boxed / "ref.v.boxes").is_file()):
        shutil.rmtree(boxed, ignore_errors=True)
        boxed.mkdir(parents=True)
        if not write_reference(args, args.top, files, boxed / "ref.v", args.units):
            problem = "no reference written"
    if not problem:
        boxes = read_boxes(boxed / "ref.v.boxes")
        reference_instances = unit_instances((boxed / "ref.v").read_text(), set(args.units))
        checks = [(args.top, args.top, None)]
        renames = {}
        for instance, module in sorted(instances.items()):
            box = reference_instances.get(instance)
            if box is None:
                problem = f"the reference has no instance {instance}"
                break
            unit, options = boxes.get(box, (box, []))
            renames[module] = box
            if module not in [name for _, name, _ in checks]:
                checks.append((unit, module, options))
        missing = set(args.units) - {unit for unit, _, _ in checks}
        if not problem and missing:
            problem = f"no instance of {', '.join(sorted(missing))} in the netlist's {args.top}"
    if problem:
        print(f"equiv: {top_name}: {problem}")
        write_result(work, top_name, "undecided", problem)
        return [(args.top, top_name, route)]

    if wanted(args, top_name):
        top_text = modules[args.top]
        for module, box in renames.items():
            top_text = re.sub(rf"^(\s*){re.escape(module)}(\s)", rf"\g<1>{box}\g<2>", top_text, flags=re.M)
        folder = fresh_folder(work, top_name)
        shutil.copy(boxed / "ref.v", folder / "in" / "ref.v")
        shutil.copy(boxed / "ref.v.boxes", folder / "in" / "boxes.v")
        shutil.copy(boxed / "findings.txt", folder / "in" / "findings.txt")
        verdict, detail = check(args, folder, args.top, args.top, top_text + "\n", True, args.wall)
        write_result(work, top_name, verdict, detail)

    for unit, module, options in checks[1:]:
        name = prefix + module
        if not wanted(args, name):
            continue
        folder = fresh_folder(work, name)
        unit_files = folder / "files.f"
        unit_files.write_text(unit_file_list(files, options))
        try:
            if not write_reference(args, unit, unit_files, folder / "in" / "ref.v"):
                raise ValueError("no reference written")
            candidate = free_unread_macros(folder / "in" / "ref.v", modules[module] + "\n", unit, module, args.libs)
            # a unit that synthesis built alone is its own module in the synthesized netlist, with its own stages
            stages = args.unit_stages.get(unit) if route == "synthesis" and module == unit else None
            if stages is not None and not (stages / "ladder.txt").is_file():
                raise ValueError(f"no stages of {unit} synthesized alone")
            if stages is not None:
                print(f"equiv: {name} guided by the stages of {unit} synthesized alone", flush=True)
            verdict, detail = check(args, folder, unit, module, candidate, False, args.wall, stages)
        except ValueError as error:
            print(f"equiv: {name}: {error}")
            verdict, detail = "undecided", str(error)
        write_result(work, name, verdict, detail)
    return [(unit, prefix + module, route) for unit, module, _ in checks]


def write_listing(work, rows, superseded=()):
    lines = [f"- {name} {route}\n" for _, name, route in superseded]
    lines += [f"{unit} {name} {route}\n" for unit, name, route in rows]
    (work / "checks.txt").write_text("".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="file list of the source")
    parser.add_argument("--netlist", required=True, help="the routed netlist")
    parser.add_argument("--synthesized", help="the synthesized netlist that the layout read, for the chain")
    parser.add_argument("--stages", required=True)
    parser.add_argument("--unit-stages", nargs="*", default=[], metavar="UNIT=DIR",
                        help="stages of units that synthesis built alone, for their checks in the chain")
    parser.add_argument("--work", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--only", nargs="*", default=[], help="checks to run again, all if none")
    parser.add_argument("--clock", default="i_clk")
    # Compare from the end of a reset held as long as the testbenches hold it. Without one the
    # netlist's power-up states include some that the source has none like.
    parser.add_argument("--reset", default="i_rst_n", help="active-low reset input")
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--whole-wall", type=int, help="budget of the flat check, --wall if not given")
    parser.add_argument("--memory", type=int, help="memory budget of each check in GB, none if not given")
    parser.add_argument("--by-unit", action="store_true", help="the unit checks even after a verdict on the whole")
    parser.add_argument("--libs", nargs="+", required=True)
    args = parser.parse_args()
    args.unit_stages = {unit: pathlib.Path(os.path.realpath(folder))
                        for unit, folder in (entry.split("=", 1) for entry in args.unit_stages)}

    # the checker refuses paths through links and inputs in its own folder
    work = pathlib.Path(os.path.realpath(args.work))
    if not args.only:
        shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    files = pathlib.Path(os.path.realpath(args.files))
    whole = (args.top, f"{args.top}.whole", "flat")

    netlist = pathlib.Path(args.netlist)
    if not netlist.is_file() or args.top not in split_modules(netlist.read_text()):
        print(f"equiv: no netlist of {args.top} in {netlist}")
        write_listing(work, [whole])
        write_result(work, whole[1], "undecided", f"no netlist of {args.top}")
        return 1
    netlist_text = netlist.read_text()

    # route 1: the whole block, flat
    if wanted(args, whole[1]):
        folder = fresh_folder(work, whole[1])
        try:
            if not write_reference(args, args.top, files, folder / "in" / "ref.v"):
                raise ValueError("no reference written")
            candidate = free_unread_macros(folder / "in" / "ref.v", netlist_text, args.top, args.top, args.libs)
            verdict, detail = check(args, folder, args.top, args.top, candidate, False, args.whole_wall or args.wall)
        except ValueError as error:
            print(f"equiv: {whole[1]}: {error}")
            verdict, detail = "undecided", str(error)
        write_result(work, whole[1], verdict, detail)
    whole_verdict = read_result(work, whole[1])
    if whole_verdict != "undecided" and not args.by_unit:
        write_listing(work, [(unit, whole[1], "flat") for unit in [args.top] + args.units])
        return 0 if whole_verdict == "equivalent" else 1
    difference = whole_verdict == "not-equivalent"

    # route 2: the routed netlist by unit
    unit_rows = by_unit(args, work, files, netlist_text, "", "unit")
    verdicts = [read_result(work, name) for _, name, _ in unit_rows]
    if all(verdict == "equivalent" for verdict in verdicts) or "not-equivalent" in verdicts:
        write_listing(work, unit_rows, [whole])
        return 1 if difference or "not-equivalent" in verdicts else 0
    if not args.synthesized:
        print("equiv: the unit checks give no verdict and no synthesized netlist is given for the chain")
        write_listing(work, unit_rows, [whole])
        return 1

    # route 3: the routed netlist against the synthesized one, then that against the source by unit
    synthesized = pathlib.Path(os.path.realpath(args.synthesized))
    layout = (args.top, f"layout.{args.top}", "layout")
    if wanted(args, layout[1]):
        folder = fresh_folder(work, layout[1])
        if synthesized.is_file():
            verdict, detail = check_netlists(args, folder, synthesized, netlist)
        else:
            print(f"equiv: no synthesized netlist {synthesized}")
            verdict, detail = "undecided", "no synthesized netlist"
        write_result(work, layout[1], verdict, detail)
    if synthesized.is_file() and args.top in split_modules(synthesized.read_text()):
        chain_rows = [layout] + by_unit(args, work, files, synthesized.read_text(), "synthesis.", "synthesis")
    else:
        chain_rows = [layout, (args.top, f"synthesis.{args.top}", "synthesis")]
        write_result(work, chain_rows[1][1], "undecided", f"no synthesized netlist of {args.top}")
    write_listing(work, chain_rows, [whole] + unit_rows)
    passed = all(read_result(work, name) == "equivalent" for _, name, _ in chain_rows)
    return 0 if passed and not difference else 1


if __name__ == "__main__":
    sys.exit(main())
