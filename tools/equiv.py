#!/usr/bin/env python3
"""Prove a routed netlist equal to its source with eqcheck, whole or one kept unit at a time.

The whole block is checked first, flat. Only if that check gives no verdict is the top module checked
with every unit as a box, then each unit module of the netlist against the source of its unit at the
parameters of its instance. The result of each check goes to WORK/MODULE.result (the verdict, then
the checker's exit and last line), and WORK/checks.txt lists the checks as unit and module. A verdict
on the whole stands for every unit. Where the unit checks run, the whole check stays in the list
under the unit '-', since they decide in its place.
"""

import argparse
import gzip
import os
import pathlib
import re
import shutil
import subprocess
import sys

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


def free_unread_macros(reference, candidate, top, libraries):
    """Replace each macro of the reference that the netlist lacks by a new input of both designs.

    Synthesis removes a macro whose outputs nothing needs. Its outputs then come from an input that
    the netlist ignores, so a proof holds for every value that the macro could read out.
    """
    macros = macro_outputs(libraries)
    reference_text = reference.read_text()
    candidate_text = candidate
    kept = macro_paths(split_modules(candidate_text), top, macros)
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
        reference_text = add_input(reference_text, top, port, width)
        candidate_text = add_input(candidate_text, top, port, width)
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


def check(args, work, name, reference_top, candidate_top, candidate_text, boxes_file):
    """Run one job in work/name, with the reference already in work/name/in/ref.v."""
    folder = work / name
    inputs = folder / "in"
    (inputs / "net.v").write_text(candidate_text)
    shutil.copytree(args.stages, inputs / "stages", copy_function=os.link)
    kinds = {line.split()[0] for line in (inputs / "findings.txt").read_text().splitlines() if line.split()}
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"
    print(f"equiv: {name} findings {sorted(kinds) or 'none'}, golden_x {golden_x}", flush=True)

    libraries = [os.path.realpath(library) for library in args.libs]
    job = [
        "input_paths:",
        f"  - {quote_list(['in/ref.v'] + (['in/boxes.v'] if boxes_file else []))}",
        f"  - {quote_list(['in/net.v'] + (['in/boxes.v'] if boxes_file else []))}",
        f"verilog_design1_top: '{reference_top}'",
        f"verilog_design2_top: '{candidate_top}'",
        f"liberty_files: {quote_list(libraries)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        f"reset: {{{args.reset}: 0}}",
        f"reset_cycles: {args.reset_cycles}",
        "hints: ['in/stages']",
        "report_json: report.json",
        "trace_vcd: difference.vcd",
        "log_file: check.log",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
    ]
    (folder / "job.yaml").write_text("\n".join(job) + "\n")
    command = [args.checker, "--config", "job.yaml"]
    print("equiv:", " ".join(command), "in", folder, flush=True)
    run = subprocess.run(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (folder / "checker.out").write_text(run.stdout)
    print(run.stdout, end="", flush=True)
    code = run.returncode
    # only exit 0 is a proof; 2 may hide a real difference
    verdict = {0: "equivalent", 1: "not-equivalent"}.get(code, "undecided")
    print(f"equiv: {name} {verdict} (exit {code})", flush=True)
    lines = [line.strip() for line in run.stdout.splitlines() if line.strip()]
    return verdict, f"exit {code}: {lines[-1] if lines else 'no output'}"


def write_result(work, module, verdict, detail):
    """The verdict on the first line, for the report, then the checker's exit and last line."""
    (work / f"{module}.result").write_text(f"{verdict}\n{detail}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="file list of the source")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--only", nargs="*", default=[], help="modules to check, all if none")
    parser.add_argument("--clock", default="i_clk")
    # Compare from the end of a reset held as long as the testbenches hold it. Without one the
    # netlist's power-up states include some that the source has none like.
    parser.add_argument("--reset", default="i_rst_n", help="active-low reset input")
    parser.add_argument("--reset-cycles", type=int, default=16)
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--by-unit", action="store_true", help="the unit checks even after a verdict on the whole")
    parser.add_argument("--libs", nargs="+", required=True)
    args = parser.parse_args()

    # the checker refuses paths through links and inputs in its own folder
    work = pathlib.Path(os.path.realpath(args.work))
    if not args.only:
        shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    files = pathlib.Path(os.path.realpath(args.files))
    listing = work / "checks.txt"

    netlist = pathlib.Path(args.netlist)
    whole = f"{args.top}.whole"
    if not netlist.is_file() or args.top not in split_modules(netlist.read_text()):
        print(f"equiv: no netlist of {args.top} in {netlist}")
        listing.write_text(f"{args.top} {whole}\n")
        write_result(work, whole, "undecided", f"no netlist of {args.top}")
        return 1
    modules = split_modules(netlist.read_text())
    instances = unit_instances(modules[args.top], set(args.units))

    # the whole block, flat
    whole_inputs = work / whole / "in"
    if not args.only or whole in args.only:
        shutil.rmtree(work / whole, ignore_errors=True)
        whole_inputs.mkdir(parents=True)
        (work / f"{whole}.result").unlink(missing_ok=True)
        try:
            if not write_reference(args, args.top, files, whole_inputs / "ref.v"):
                raise ValueError("no reference written")
            candidate = free_unread_macros(whole_inputs / "ref.v", netlist.read_text(), args.top, args.libs)
            verdict, detail = check(args, work, whole, args.top, args.top, candidate, False)
        except ValueError as error:
            print(f"equiv: {whole}: {error}")
            verdict, detail = "undecided", str(error)
        write_result(work, whole, verdict, detail)
        if verdict != "undecided" and not args.by_unit:
            listing.write_text("".join(f"{unit} {whole}\n" for unit in [args.top] + args.units))
            return 0 if verdict == "equivalent" else 1

    # The unit checks stand for the whole from here on. Its own result stays in the list under the
    # unit name '-', which the report shows and does not count.
    rows = [f"- {whole}\n"]

    # the top with every unit as a box, named by its parameters as the reference names it
    top_inputs = work / args.top / "in"
    shutil.rmtree(work / args.top, ignore_errors=True)
    top_inputs.mkdir(parents=True)
    problem = None
    if not write_reference(args, args.top, files, top_inputs / "ref.v", args.units):
        problem = "no reference written"
    else:
        shutil.copy(top_inputs / "ref.v.boxes", top_inputs / "boxes.v")
        boxes = read_boxes(top_inputs / "ref.v.boxes")
        reference_instances = unit_instances((top_inputs / "ref.v").read_text(), set(args.units))
        checks = [(args.top, args.top, None)]
        top_text = modules[args.top]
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
        print(f"equiv: {problem}")
        listing.write_text("".join(rows) + f"{args.top} {args.top}\n")
        write_result(work, args.top, "undecided", problem)
        return 1
    for module, box in renames.items():
        top_text = re.sub(rf"^(\s*){re.escape(module)}(\s)", rf"\g<1>{box}\g<2>", top_text, flags=re.M)
    listing.write_text("".join(rows + [f"{unit} {module}\n" for unit, module, _ in checks]))

    failed = False
    for unit, module, options in checks:
        if args.only and module not in args.only:
            continue
        (work / f"{module}.result").unlink(missing_ok=True)
        if unit == args.top:
            verdict, detail = check(args, work, module, args.top, args.top, top_text + "\n", True)
        else:
            inputs = work / module / "in"
            shutil.rmtree(work / module, ignore_errors=True)
            inputs.mkdir(parents=True)
            unit_files = inputs.parent / "files.f"
            unit_files.write_text(unit_file_list(files, options))
            if write_reference(args, unit, unit_files, inputs / "ref.v"):
                verdict, detail = check(args, work, module, unit, module, modules[module] + "\n", False)
            else:
                print(f"equiv: no reference of {module} written")
                verdict, detail = "undecided", "no reference written"
        write_result(work, module, verdict, detail)
        failed |= verdict != "equivalent"
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
