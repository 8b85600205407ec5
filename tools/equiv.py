#!/usr/bin/env python3
"""Prove a routed netlist equal to its source with eqcheck, guided by gatesyn's inner stages."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

# findings of the reference after which an x of the source may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def quote_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="file list of the source")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--libs", nargs="+", required=True)
    args = parser.parse_args()

    # the checker refuses paths through links and inputs in its own folder
    work = pathlib.Path(os.path.realpath(args.work))
    result = work.parent / "equiv.result"
    result.unlink(missing_ok=True)
    shutil.rmtree(work, ignore_errors=True)
    inputs = work / "in"
    inputs.mkdir(parents=True)

    netlist = pathlib.Path(args.netlist)
    if not netlist.is_file():
        print(f"equiv: no netlist {netlist}")
        result.write_text("undecided\n")
        return 2
    shutil.copy(netlist, inputs / "net.v")
    shutil.copytree(args.stages, inputs / "stages")

    libraries = [os.path.realpath(library) for library in args.libs]
    command = [args.synthesis, "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "findings.txt"), "--threads", str(args.threads)]
    for library in libraries:
        command += ["--lib", library]
    command += ["-f", args.files]
    print("equiv:", " ".join(command), flush=True)
    if subprocess.run(command).returncode != 0 or not (inputs / "ref.v").is_file():
        print("equiv: no reference written")
        result.write_text("undecided\n")
        return 2

    kinds = set()
    for line in (inputs / "findings.txt").read_text().splitlines():
        if line.split():
            kinds.add(line.split()[0])
    golden_x = "dont_care" if kinds & DONT_CARE_KINDS else "free"
    print(f"equiv: findings {sorted(kinds) or 'none'}, golden_x {golden_x}")

    boxes = "in/ref.v.boxes"
    job = [
        "input_paths:",
        f"  - {quote_list(['in/ref.v', boxes])}",
        f"  - {quote_list(['in/net.v', boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quote_list(libraries)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "hints: ['in/stages']",
        "report_json: report.json",
        "log_file: check.log",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
    ]
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    command = [args.checker, "--config", "job.yaml"]
    print("equiv:", " ".join(command), "in", work, flush=True)
    code = subprocess.run(command, cwd=work).returncode
    # only exit 0 is a proof; 2 may hide a real difference
    verdict = {0: "equivalent", 1: "not-equivalent"}.get(code, "undecided")
    result.write_text(verdict + "\n")
    print(f"equiv: {args.top} {verdict} (exit {code})")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
