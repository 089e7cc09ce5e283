#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SECTION = re.compile(r"^== (\w+)(?: (\w+))?$")
STARTPOINT = re.compile(r"^Startpoint: (\S+)")
ENDPOINT = re.compile(r"^Endpoint: (\S+)")
GROUP = re.compile(r"^Path Group: (.+)$")
CORNER = re.compile(r"^Corner: (\S+)$")
SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")
COUNT = re.compile(r"^(signal|unrouted) nets (\d+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+\s+|[A-Za-z_][\w$\[\]]*\s*)\((\.|$)")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


# TIMING AND ROUTING
# Each timing section holds the worst path of every path group, and each path
# must give its groups, corner and slack.
def read_checks(path):
    sections = {}
    name = None
    for line in read_text(path).splitlines():
        match = SECTION.match(line)
        if match:
            name = match.groups()
            sections[name] = []
            continue
        if name is None:
            if line.strip():
                raise ReportError(f"{path.name}: text before the first section '{line}'")
            continue
        sections[name].append(line)

    routing = {}
    for line in sections.get(("routing", None), []):
        match = COUNT.match(line)
        if match:
            routing[match.group(1)] = int(match.group(2))
    for kind in ("signal", "unrouted"):
        if kind not in routing:
            raise ReportError(f"{path.name}: no count of {kind} nets")
    if routing["signal"] == 0:
        raise ReportError(f"{path.name}: no signal nets")

    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            lines = sections.get((check, corner))
            if lines is None:
                raise ReportError(f"{path.name}: no section '{check} {corner}'")
            paths = read_paths(path.name, check, corner, lines)
            if not paths:
                raise ReportError(f"{path.name}: no path in '{check} {corner}'")
            timing[(check, corner)] = paths
    return routing, timing


def read_paths(name, check, corner, lines):
    paths = []
    path = None
    for line in lines:
        match = STARTPOINT.match(line)
        if match:
            if path is not None:
                raise ReportError(f"{name}: '{check} {corner}' has a path without slack")
            path = {"start": match.group(1)}
            continue
        if path is None:
            continue
        for key, pattern in (("end", ENDPOINT), ("group", GROUP), ("corner", CORNER)):
            match = pattern.match(line)
            if match:
                path[key] = match.group(1)
        match = SLACK.match(line)
        if match:
            for key in ("end", "group", "corner"):
                if key not in path:
                    raise ReportError(f"{name}: '{check} {corner}' has a path without its {key}")
            if path["corner"] != corner:
                raise ReportError(f"{name}: '{check} {corner}' holds a path of corner {path['corner']}")
            path["slack"] = float(match.group(1))
            paths.append(path)
            path = None
    if path is not None:
        raise ReportError(f"{name}: '{check} {corner}' has a path without slack")
    return paths


# DRC
# The router's last count must agree with its violation report.
def read_drc(log_path, report_path):
    counts = VIOLATIONS.findall(read_text(log_path))
    if not counts:
        raise ReportError(f"{log_path.name}: no count of violations")
    count = int(counts[-1])
    listed = sum(1 for line in read_text(report_path).splitlines() if line.startswith("violation type"))
    if listed != count:
        raise ReportError(f"{report_path.name}: {listed} violations listed, the router counted {count}")
    return count


# CLOCKS
# The layout counts only at the stated clocks: 491.52 MHz for the radio and
# 390.625 MHz for the MAC, so a period above those fails.
STATED_PERIOD = {"clk_radio": 1e6 / 491.52, "clk_mac": 1e6 / 390.625}
CLOCK = re.compile(r"^create_clock -name (\S+) -period (\S+)")


def read_periods(path):
    periods = {}
    for line in read_text(path).splitlines():
        match = CLOCK.match(line)
        if match:
            periods[match.group(1)] = float(match.group(2))
    return periods


# CELLS
def read_cells(path):
    cells = 0
    macros = 0
    clocks = set()
    for line in read_text(path).splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
            cells += 1
            if match.group(1).startswith("fake"):
                macros += 1
        port = re.match(r"^\s*input (clk\w*);", line)
        if port:
            clocks.add(port.group(1))
    if cells == 0:
        raise ReportError(f"{path.name}: no cells")
    if not clocks:
        raise ReportError(f"{path.name}: no clock input")
    return cells, macros, clocks


def check_unit(work, unit):
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    results = work / "results" / "asap7" / unit / "base"

    routing, timing = read_checks(reports / "6_checks.rpt")
    drc = read_drc(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    cells, macros, clock_ports = read_cells(results / "6_final.v")

    clocks = {"clk_radio"} | ({"clk_mac"} if "clk_mac" in clock_ports else set())
    for (check, corner), paths in timing.items():
        missing = clocks - {path["group"] for path in paths}
        if missing:
            raise ReportError(f"6_checks.rpt: '{check} {corner}' has no path of {' '.join(sorted(missing))}")

    periods = read_periods(results / "6_final.sdc")
    missing = clocks - set(periods)
    if missing:
        raise ReportError(f"6_final.sdc: no period of {' '.join(sorted(missing))}")

    worst = {key: min(paths, key=lambda path: path["slack"]) for key, paths in timing.items()}
    failures = []
    for clock in sorted(clocks):
        if periods[clock] > STATED_PERIOD[clock] + 1e-6:
            failures.append(f"{clock} period {periods[clock]:.4f} ps, above the stated {STATED_PERIOD[clock]:.4f} ps")
    if routing["unrouted"]:
        failures.append(f"{routing['unrouted']} unrouted nets")
    if drc:
        failures.append(f"{drc} DRC violations")
    for (check, corner), path in worst.items():
        if path["slack"] < 0:
            failures.append(f"{check} {corner} {path['slack']:.1f} ps, {path['start']} -> {path['end']}")

    figures = " ".join(f"{check} {corner} {worst[(check, corner)]['slack']:7.1f}" for corner in CORNERS for check in CHECKS)
    print(f"{unit:8s} {figures}  cells {cells}  macros {macros}  DRC {drc}  unrouted {routing['unrouted']} of {routing['signal']}")
    for (check, corner), path in sorted(worst.items()):
        print(f"         worst {check} {corner}: {path['group']} {path['slack']:.1f} ps, {path['start']} -> {path['end']}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=pathlib.Path, help="the flow's WORK_HOME of the unit")
    parser.add_argument("unit")
    args = parser.parse_args()
    try:
        failures = check_unit(args.work, args.unit)
    except ReportError as error:
        print(f"check_pnr: {args.unit}: {error}", file=sys.stderr)
        return 1
    for failure in failures:
        print(f"check_pnr: {args.unit} fails: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
