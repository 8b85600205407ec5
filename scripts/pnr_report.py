#!/usr/bin/env python3
"""Print one row per laid-out unit from the flow's reports, and fail on any miss or gap."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("cells", "unrouted") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] in ("area", "utilization") and len(words) == 2:
                figures[words[0]] = float(words[1])
            elif words[0] == "slack" and len(words) == 4 and words[1] in CORNERS and words[2] in CHECKS:
                figures[(words[1], words[2])] = float(words[3])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    wanted = ["cells", "area", "utilization", "unrouted"] + [(c, k) for c in CORNERS for k in CHECKS]
    missing = [str(key) for key in wanted if key not in figures]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"no result {path}")
    result = path.read_text().strip()
    if result not in ("equivalent", "not-equivalent", "undecided"):
        raise ReportError(f"{path}: cannot read '{result}'")
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=pathlib.Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "area (um2)", "util (%)"]
    header += [f"{k} {c} (ps)" for c in CORNERS for k in CHECKS]
    header += ["DRC", "unrouted", "equivalence", "result"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))

    failed = False
    for unit in args.units:
        unit_dir = args.dir / unit
        reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
        try:
            figures = read_layout(reports / "6_layout.rpt")
            drc = read_drc(reports / "5_route_drc.rpt")
            equivalence = read_equivalence(unit_dir / "equiv.result")
        except ReportError as error:
            print(f"| {unit} | " + " | ".join(["-"] * (len(header) - 2)) + " | FAILED |")
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            failed = True
            continue
        slacks = [figures[(c, k)] for c in CORNERS for k in CHECKS]
        passed = (min(slacks) >= 0 and drc == 0 and figures["unrouted"] == 0
                  and equivalence == "equivalent")
        failed |= not passed
        row = [unit, f"{figures['cells']:,}", f"{figures['area']:,.1f}", f"{figures['utilization']:.1f}"]
        row += [f"{slack:+.1f}" for slack in slacks]
        row += [str(drc), str(figures["unrouted"]), equivalence, "pass" if passed else "FAILED"]
        print("| " + " | ".join(row) + " |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
