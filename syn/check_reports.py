#!/usr/bin/env python3
import argparse
import collections
import pathlib
import re
import sys

CLOCKS = ("clk_radio", "clk_mac")
UNITS = ("u_time", "u_rx", "u_win", "u_cpl", "u_upl", "u_dl_buf", "u_rel", "u_ulc", "u_cap", "u_ul_buf", "u_bld", "u_tx", "u_csr")
WORST_PATHS = 20

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
FAILING = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?), from (\S+)$")
COUNT = re.compile(r"^(\w+) (\d+)$")
MACRO = re.compile(r"^(fake\w+) (\S+)$")


class ReportError(Exception):
    pass


def report_lines(path):
    if not path.is_file():
        raise ReportError(f"{path.name}: missing")
    return [line.rstrip() for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]


def unit_of(name):
    head = re.split(r"[/.]", name, maxsplit=1)[0]
    return head if head in UNITS else "top"


# PATH REPORTS
# A path report holds an endpoint line, a startpoint line, the cells of the
# path, and the slack. Only the first two lines of each path are read.
def read_paths(path):
    lines = report_lines(path)
    paths = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("Endpoint"):
            end = ENDPOINT.match(line)
            if not end or index + 1 >= len(lines):
                raise ReportError(f"{path.name}: cannot parse '{line}'")
            start = STARTPOINT.match(lines[index + 1])
            if not start:
                raise ReportError(f"{path.name}: cannot parse '{lines[index + 1]}'")
            paths.append(
                {
                    "end": end.group(1),
                    "slack": float(end.group(2)),
                    "start": start.group(1),
                    "clock": start.group(3),
                }
            )
            index += 2
        elif line.startswith("Startpoint"):
            raise ReportError(f"{path.name}: startpoint without endpoint '{line}'")
        else:
            index += 1
    return paths


def read_failing(path):
    failing = []
    for line in report_lines(path):
        match = FAILING.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        failing.append({"end": match.group(1), "slack": float(match.group(2)), "start": match.group(3)})
    return failing


def read_units(path):
    counts = {}
    for line in report_lines(path):
        match = COUNT.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        counts[match.group(1)] = int(match.group(2))
    for name in UNITS + ("other", "total"):
        if name not in counts:
            raise ReportError(f"{path.name}: no count for {name}")
    if sum(counts[name] for name in UNITS + ("other",)) != counts["total"]:
        raise ReportError(f"{path.name}: unit counts do not add up to the total")
    return counts


def read_macros(path):
    macros = []
    for line in report_lines(path):
        match = MACRO.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        macros.append((match.group(1), match.group(2)))
    if not macros:
        raise ReportError(f"{path.name}: no macros")
    return macros


def macro_owner(name):
    return re.split(r"\.g_macros|/g_macros", name)[0].replace("/", ".")


# SUMMARY
def summarize(folder):
    worst = {}
    for clock in CLOCKS:
        paths = read_paths(folder / f"slack_{clock}.rpt")
        if len(paths) != 1:
            raise ReportError(f"slack_{clock}.rpt: expected one path, found {len(paths)}")
        worst[clock] = paths[0]

    paths = read_paths(folder / "paths.rpt")
    if len(paths) != WORST_PATHS:
        raise ReportError(f"paths.rpt: expected {WORST_PATHS} paths, found {len(paths)}")

    failing = read_failing(folder / "failing.rpt")
    if any(worst[clock]["slack"] < 0 for clock in CLOCKS) and not failing:
        raise ReportError("failing.rpt: empty although a clock has negative slack")

    units = read_units(folder / "units.rpt")
    macros = read_macros(folder / "macros.rpt")

    print("Worst setup slack (ps)")
    for clock in CLOCKS:
        path = worst[clock]
        print(f"  {clock:10s} {path['slack']:9.1f}  {path['start']} -> {path['end']}")

    print(f"\n{WORST_PATHS} worst paths (ps)")
    for path in paths:
        print(f"  {path['slack']:9.1f}  {unit_of(path['end']):8s} {path['start']} -> {path['end']}")

    print(f"\nFailing endpoints by unit ({len(failing)} in all)")
    by_unit = collections.defaultdict(list)
    for path in failing:
        by_unit[unit_of(path["end"])].append(path)
    for unit in UNITS + ("top",):
        if by_unit[unit]:
            first = min(by_unit[unit], key=lambda path: path["slack"])
            print(f"  {unit:8s} {len(by_unit[unit]):6d}  worst {first['slack']:8.1f}  {first['start']} -> {first['end']}")

    print("\nCells by unit")
    for name in UNITS + ("other", "total"):
        print(f"  {name:8s} {units[name]:8d}")

    print(f"\nMacros ({len(macros)} in all)")
    groups = collections.Counter((kind, macro_owner(name)) for kind, name in macros)
    for (kind, owner), count in sorted(groups.items()):
        print(f"  {count:4d}  {kind:20s} {owner}")

    return min(worst[clock]["slack"] for clock in CLOCKS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("--strict", action="store_true", help="fail on negative setup slack")
    args = parser.parse_args()
    try:
        slack = summarize(args.folder)
    except ReportError as error:
        print(f"check_reports: {error}", file=sys.stderr)
        return 1
    if args.strict and slack < 0:
        print(f"check_reports: setup slack {slack:.1f} ps is negative", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
