#!/usr/bin/env python3
"""Units synthesized alone, placed verbatim into a block netlist that left them as boxes."""

import argparse
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
PARAMETER = re.compile(r"\.(\w+)\(\s*(\d+)'(s?)([bhd])([0-9a-fA-F_]+)\s*\)")
OPTION = re.compile(r"^-G(\w+)=(-?\d+)$")


def split_modules(text):
    modules = {}
    for match in MODULE.finditer(text):
        end = text.index("endmodule", match.start()) + len("endmodule")
        modules[match.group(1)] = (match.start(), end)
    return modules


def read_value(width, signed, radix, digits):
    value = int(digits.replace("_", ""), {"b": 2, "h": 16, "d": 10}[radix])
    if signed and value >= 1 << (int(width) - 1):
        value -= 1 << int(width)
    return value


def read_parameters(text):
    """Parameter name to value, from the text between '#(' and ')' of an instance."""
    if not text:
        return {}
    found = PARAMETER.findall(text)
    if len(found) != text.count("."):
        raise ValueError(f"cannot read the parameters {text.strip()}")
    return {name: read_value(width, signed, radix, digits) for name, width, signed, radix, digits in found}


def box_instances(text, module):
    """Each instance of module in the netlist as (match, parameters), wherever it stands."""
    pattern = re.compile(rf"^[ \t]*({re.escape(module)})(\s*#\(((?:[^()]|\([^()]*\))*)\))?\s+(\\\S+\s|\S+)\s*\(", re.M)
    return [(match, read_parameters(match.group(3))) for match in pattern.finditer(text)]


def one_parameter_set(text, module):
    instances = box_instances(text, module)
    if not instances:
        raise ValueError(f"no instance of {module} in the netlist")
    sets = {tuple(sorted(parameters.items())) for _, parameters in instances}
    if len(sets) != 1:
        raise ValueError(f"{module} has {len(sets)} sets of parameters in the netlist, one netlist serves one")
    return dict(sets.pop())


def read_options(path):
    given = {}
    for line in path.read_text().splitlines():
        match = OPTION.match(line.strip())
        if match:
            given[match.group(1)] = int(match.group(2))
    return given


def parameters(args):
    text = pathlib.Path(args.netlist).read_text()
    values = one_parameter_set(text, args.module)
    sys.stdout.write("".join(f"-G{name}={value}\n" for name, value in sorted(values.items())))
    return 0


def splice(args):
    text = pathlib.Path(args.netlist).read_text()
    modules = split_modules(text)
    added = []
    for entry in args.unit or []:
        module, netlist, options = entry.split(":")
        given = read_options(pathlib.Path(options))
        values = one_parameter_set(text, module)
        if values != given:
            raise ValueError(f"{module}: the block gives {values}, its own synthesis was given {given}")
        if module in modules:
            raise ValueError(f"{module} is a module of the block netlist, not a box")
        unit_text = pathlib.Path(netlist).read_text()
        unit_modules = split_modules(unit_text)
        if module not in unit_modules:
            raise ValueError(f"no module {module} in {netlist}")
        clashes = set(unit_modules) & (set(modules) | {name for other in added for name in other[1]})
        if clashes:
            raise ValueError(f"{netlist} repeats the modules {', '.join(sorted(clashes))}")

        # the instances lose their parameters, since the unit's own netlist has none
        for match, _ in reversed(box_instances(text, module)):
            if match.group(2):
                text = text[:match.start(2)] + text[match.end(2):]
        added.append((module, unit_modules, unit_text))
        print(f"fixed_modules: {module} from {netlist} at {given or 'its defaults'}")

    # each unit's modules exactly as its own synthesis wrote them
    for _, unit_modules, unit_text in added:
        for start, end in unit_modules.values():
            text = text.rstrip("\n") + "\n" + unit_text[start:end] + "\n"
    pathlib.Path(args.output).write_text(text)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)
    read = commands.add_parser("parameters", help="the -G options of a boxed unit")
    read.add_argument("netlist")
    read.add_argument("module")
    join = commands.add_parser("splice", help="the units' own netlists in place of their boxes")
    join.add_argument("netlist")
    join.add_argument("--unit", action="append", metavar="MODULE:NETLIST:OPTIONS")
    join.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    try:
        return parameters(args) if args.command == "parameters" else splice(args)
    except (OSError, ValueError) as error:
        print(f"fixed_modules: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
