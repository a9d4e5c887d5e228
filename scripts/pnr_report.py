#!/usr/bin/python3
# ============================================================================
# pnr_report.py : layout results per unit and pass or fail
# ============================================================================

import argparse
import pathlib
import re
import sys

FLOW_PATH = pathlib.Path("asap7") / "paita_lsr"
SECTIONS = ["Cells and area", "Nets", "Worst slack", "Crossing slack", "Worst path detail", "End of report"]
FREE_SECTIONS = {"Worst path detail", "End of report"}
CORNERS = ["WC", "BC"]

SECTION_LINE = re.compile(r"^==== (.+) ====$")
COUNT_LINE = re.compile(r"^(Cells|Flops|Macros|Area|Core|Signal|Routed|Unrouted) +(-?[0-9.]+)$")
SLACK_HEADER = re.compile(r"^Corner +Clock +Period +Setup +Hold$")
SLACK_LINE = re.compile(r"^(\w+) +(\w+) +([0-9.]+) +(-?[0-9.]+|none) +(-?[0-9.]+|none)$")
CROSSING_HEADER = re.compile(r"^Corner +From +To +Limit +Setup$")
CROSSING_LINE = re.compile(r"^(\w+) +(\w+) +(\w+) +([0-9.]+) +(-?[0-9.]+|none)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")
DRC_LOG_LINE = re.compile(r"Number of violations = (\d+)\.?$")


class ReportError(Exception):
    pass


# ============================================================================
# Timing and net report
# ============================================================================
def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path.name} is missing")
    sections = {}
    current = None
    for line in path.read_text(errors="replace").splitlines():
        match = SECTION_LINE.match(line)
        if match:
            current = match.group(1)
            if current not in SECTIONS:
                raise ReportError(f"unknown section '{current}' in {path.name}")
            sections[current] = []
        elif current is not None and line.strip():
            sections[current].append(line.rstrip())
    for title in SECTIONS:
        if title not in sections:
            raise ReportError(f"section '{title}' is missing from {path.name}")
    return sections


def parse_counts(lines, title):
    counts = {}
    for line in lines:
        match = COUNT_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in '{title}': {line}")
        counts[match.group(1)] = float(match.group(2))
    return counts


def parse_slack(lines):
    if not lines or not SLACK_HEADER.match(lines[0]):
        raise ReportError("the 'Worst slack' table has no header")
    slack = {}
    for line in lines[1:]:
        match = SLACK_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in 'Worst slack': {line}")
        corner, clock, _, setup, hold = match.groups()
        slack[(corner, clock)] = (setup, hold)
    return slack


def parse_crossing(lines):
    if not lines or not CROSSING_HEADER.match(lines[0]):
        raise ReportError("the 'Crossing slack' table has no header")
    crossing = {}
    for line in lines[1:]:
        match = CROSSING_LINE.match(line)
        if not match:
            raise ReportError(f"unparsed line in 'Crossing slack': {line}")
        corner, source, target, _, setup = match.groups()
        crossing[(corner, source, target)] = setup
    for corner in CORNERS:
        for pair in (("clk_core", "clk_disp"), ("clk_disp", "clk_core")):
            if (corner, *pair) not in crossing:
                raise ReportError(f"'Crossing slack' has no {pair[0]} to {pair[1]} line at {corner}")
    return crossing


# ============================================================================
# Flow logs
# ============================================================================
def read_drc(work, unit):
    log = work / "logs" / FLOW_PATH / unit / "5_2_route.log"
    if not log.is_file():
        raise ReportError("5_2_route.log is missing")
    counts = [int(m.group(1)) for m in map(DRC_LOG_LINE.search, log.read_text(errors="replace").splitlines()) if m]
    if not counts:
        raise ReportError("5_2_route.log gives no violation count")
    violations = counts[-1]

    # The router's marker file must agree with its log.
    markers = work / "reports" / FLOW_PATH / unit / "5_route_drc.rpt"
    if markers.is_file():
        listed = sum(1 for line in markers.read_text(errors="replace").splitlines()
                     if line.startswith("violation type:"))
        if listed != violations:
            raise ReportError(f"5_route_drc.rpt lists {listed} violations, the log {violations}")
    elif violations:
        raise ReportError("5_route_drc.rpt is missing")
    return violations


def read_usage(work, unit):
    logs = sorted((work / "logs" / FLOW_PATH / unit).glob("[1-6]_*.log"))
    if not any(log.name == "6_report.log" for log in logs):
        raise ReportError("6_report.log is missing")
    seconds = 0.0
    peak = 0
    for log in logs:
        found = False
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, secs, kbytes = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(kbytes))
                found = True
        if not found:
            raise ReportError(f"{log.name} has no elapsed time line")
    return seconds, peak


# ============================================================================
# One unit
# ============================================================================
def with_unit(value):
    return "no path" if value == "none" else f"{value} ps"


def check_unit(work, unit):
    sections = read_sections(work / "logs" / FLOW_PATH / unit / "pnr_report.log")
    cells = parse_counts(sections["Cells and area"], "Cells and area")
    nets = parse_counts(sections["Nets"], "Nets")
    slack = parse_slack(sections["Worst slack"])
    crossing = parse_crossing(sections["Crossing slack"])
    for key in ("Cells", "Flops", "Macros", "Area", "Core"):
        if key not in cells:
            raise ReportError(f"'{key}' is missing from 'Cells and area'")
    for key in ("Signal", "Routed", "Unrouted"):
        if key not in nets:
            raise ReportError(f"'{key}' is missing from 'Nets'")
    clocks = sorted({clock for _, clock in slack})
    for corner in CORNERS:
        timed = [clock for clock in clocks if (corner, clock) in slack and slack[(corner, clock)][0] != "none"]
        if not timed:
            raise ReportError(f"no clock is timed at {corner}")
    violations = read_drc(work, unit)
    seconds, peak = read_usage(work, unit)

    faults = []
    if nets["Unrouted"] != 0 or nets["Routed"] != nets["Signal"]:
        faults.append(f"{int(nets['Unrouted'])} unrouted nets")
    if violations:
        faults.append(f"{violations} DRC violations")
    for (corner, clock), values in sorted(slack.items()):
        for kind, value in zip(("setup", "hold"), values):
            if value != "none" and float(value) < 0:
                faults.append(f"{kind} slack {value} ps on {clock} at {corner}")

    for (corner, source, target), value in sorted(crossing.items()):
        if value != "none" and float(value) < 0:
            faults.append(f"crossing slack {value} ps from {source} to {target} at {corner}")

    print(f"pnr: {unit}")
    print(f"  {'Cells':<20} {int(cells['Cells']):>12,}")
    print(f"  {'Flops':<20} {int(cells['Flops']):>12,}")
    print(f"  {'Macros':<20} {int(cells['Macros']):>12,}")
    print(f"  {'Area (um2)':<20} {cells['Area']:>12,.1f}")
    print(f"  {'Routed nets':<20} {int(nets['Routed']):>12,}")
    print(f"  {'Unrouted nets':<20} {int(nets['Unrouted']):>12,}")
    print(f"  {'DRC violations':<20} {violations:>12,}")
    for corner in CORNERS:
        for clock in clocks:
            setup, hold = (with_unit(value) for value in slack.get((corner, clock), ("none", "none")))
            print(f"  {corner + ' ' + clock:<20} setup {setup:>12}  hold {hold:>12}")
    for (corner, source, target), value in sorted(crossing.items()):
        if value != "none":
            print(f"  {corner + ' ' + source[4:] + ' to ' + target[4:]:<20} crossing {with_unit(value):>9}")
    print(f"  {'Run time (min)':<20} {seconds / 60:>12.1f}")
    print(f"  {'Peak memory (MB)':<20} {peak // 1024:>12,}")
    return faults


def main():
    parser = argparse.ArgumentParser(description="Checks the layout reports of each unit.")
    parser.add_argument("--work", required=True, type=pathlib.Path, help="flow WORK_HOME")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = False
    for unit in args.units:
        try:
            faults = check_unit(args.work, unit)
        except ReportError as error:
            print(f"pnr: {unit}: {error}")
            failed = True
            continue
        for fault in faults:
            print(f"pnr: {unit}: {fault}")
        failed |= bool(faults)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
