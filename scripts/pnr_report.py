#!/usr/bin/env python3
"""Print the layout table of the whole block from the flow's reports, and fail on any miss or gap."""

import argparse
import pathlib
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
VERDICTS = ("equivalent", "not-equivalent", "undecided")
ASYNC_INPUTS = ("i_pps", "i_event[0]", "i_event[1]")
ROUTES = {
    "flat": "routed against source, whole",
    "unit": "routed against source, by unit",
    "layout": "chain: routed against synthesized, whole",
    "synthesis": "chain: synthesized against source, by unit",
}


class ReportError(Exception):
    pass


def read_layout(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    figures = {"paths": [], "inputs": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        try:
            if words[0] in ("cells", "macros", "unrouted") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] in ("area", "utilization") and len(words) == 2:
                figures[words[0]] = float(words[1])
            elif words[0] == "die" and len(words) == 3:
                figures["die"] = (float(words[1]), float(words[2]))
            elif words[0] == "slack" and len(words) == 5 and words[1] in CORNERS and words[2] in CHECKS:
                figures[(words[1], words[2])] = (float(words[3]), float(words[4]))
            elif words[0] == "path" and len(words) == 6 and words[1] in CORNERS and words[2] in CHECKS:
                figures["paths"].append((words[1], words[2], float(words[3]), words[4], words[5]))
            elif words[0] == "input" and len(words) == 9 and words[1] in CORNERS and words[2] in ASYNC_INPUTS:
                figures["inputs"][(words[1], words[2])] = tuple(float(word) for word in words[3:8]) + (words[8],)
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None
    wanted = ["cells", "macros", "area", "die", "utilization", "unrouted"]
    wanted += [(corner, check) for corner in CORNERS for check in CHECKS]
    missing = [str(key) for key in wanted if key not in figures]
    missing += [f"input {corner} {port}" for corner in CORNERS for port in ASYNC_INPUTS
                if (corner, port) not in figures["inputs"]]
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


def read_equivalence(folder, units):
    """One verdict per check that pnr-equiv listed, and undecided for a unit that has no check.

    A check listed under the unit '-' is one that a later route decides in place of, so it is
    shown and not counted.
    """
    listing = folder / "checks.txt"
    if not listing.is_file():
        raise ReportError(f"no list of checks {listing}")
    checks = [line.split() for line in listing.read_text().splitlines() if line.strip()]
    if any(len(check) != 3 or check[2] not in ROUTES for check in checks):
        raise ReportError(f"{listing}: cannot read it")
    results = {}
    for unit, name, route in checks:
        path = folder / f"{name}.result"
        lines = path.read_text().splitlines() if path.is_file() else []
        verdict = lines[0].strip() if lines else "undecided"
        detail = lines[1].strip() if len(lines) > 1 else ("no result" if not lines else "")
        if verdict not in VERDICTS:
            raise ReportError(f"{path}: cannot read '{verdict}'")
        results.setdefault(unit, []).append((name, ROUTES[route], verdict, detail))
    for unit in units:
        if unit not in results:
            results[unit] = [("-", "-", "undecided", "no check listed")]
    return results


def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            units.append(line.split("\t")[0])
    return units


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", required=True, type=pathlib.Path)
    parser.add_argument("--equivalence", required=True, type=pathlib.Path)
    parser.add_argument("--units", required=True, type=pathlib.Path)
    args = parser.parse_args()

    failed = False
    try:
        figures = read_layout(args.reports / "6_layout.rpt")
        drc = read_drc(args.reports / "5_route_drc.rpt")
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        print("layout FAILED")
        figures = None
        failed = True

    if figures:
        width, height = figures["die"]
        print("| figure | value |")
        print("|---|---:|")
        print(f"| cells | {figures['cells']:,} |")
        print(f"| macros | {figures['macros']} |")
        print(f"| cell area (um2) | {figures['area']:,.1f} |")
        print(f"| die (um) | {width:,.1f} x {height:,.1f} |")
        print(f"| utilization (%) | {figures['utilization']:.1f} |")
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = figures[(corner, check)]
                print(f"| {check} {corner}, worst / total negative slack (ps) | {worst:+.1f} / {total:.1f} |")
                failed |= worst < 0
        print(f"| DRC violations | {drc} |")
        print(f"| unrouted nets | {figures['unrouted']} |")
        failed |= drc != 0 or figures["unrouted"] != 0
        print()
        print("| input | corner | delay to first flop (ps) | required (ps) | slack (ps) | clock at flop, earliest / latest (ps) | first flop |")
        print("|---|---|---:|---:|---:|---:|---|")
        for port in ASYNC_INPUTS:
            for corner in CORNERS:
                delay, required, slack, early, late, flop = figures["inputs"][(corner, port)]
                print(f"| `{port}` | {corner} | {delay:.1f} | {required:.1f} | {slack:+.1f} | {early:.1f} / {late:.1f} | `{flop}` |")
                failed |= slack < 0
        print()
        print("| corner | check | slack (ps) | start | end |")
        print("|---|---|---:|---|---|")
        for corner, check, slack, start, end in figures["paths"]:
            print(f"| {corner} | {check} | {slack:+.1f} | `{start}` | `{end}` |")
        print()

    try:
        results = read_equivalence(args.equivalence, ["fz_top"] + read_units(args.units))
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        print("equivalence FAILED")
        return 1
    print("| unit | check | route | equivalence | checker |")
    print("|---|---|---|---|---|")
    for unit, checks in results.items():
        for name, route, verdict, detail in checks:
            detail = detail.replace("|", "/")
            if unit == "-":
                print(f"| (decided by a later route) | `{name}` | {route} | {verdict} | {detail} |")
                continue
            print(f"| {unit} | `{name}` | {route} | {verdict} | {detail} |")
            failed |= verdict != "equivalent"
    print()
    print("pnr report FAILED" if failed else "pnr report passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
