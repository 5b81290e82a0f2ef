#!/usr/bin/env python3
"""Summarize a synthesis timing log or a layout run and fail on any miss."""

import json
import pathlib
import re
import sys


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def section(text, name):
    match = re.search(rf"^SECTION {name}\n(.*?)(?=^SECTION |\Z)", text, re.M | re.S)
    if not match:
        fail(f"section '{name}' missing")
    return match.group(1)


def number(text, pattern, what):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"{what} missing")
    return float(match.group(1))


def log_problems(text):
    """Errors anywhere, and warnings other than those about liberty files."""
    problems = []
    for line in text.splitlines():
        if re.match(r"\s*Error\b", line):
            problems.append(line.strip())
        elif re.match(r"\s*Warning\b", line) and not re.search(r"\.lib(\.gz)?\b", line):
            problems.append(line.strip())
    return problems


def timing_path(text):
    """Start point, end pin, slack, logic depth and largest fanout of one path."""
    # A long start point name pushes its description onto the next line.
    start = re.search(r"^Startpoint: (\S+)\s+\(([^)\n]*)\)$", text, re.M)
    slack = re.search(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$", text, re.M)
    arrival = re.search(r"^-+\n(.*?)\n\n", text, re.M | re.S)
    if not (start and slack and arrival and re.search(r"\sdata arrival time$", arrival.group(1))):
        fail("a path in the worst-path report does not parse")

    # Each driving pin carries a fanout figure. A path from a flop or a macro
    # begins at its output pin, which is not a logic level.
    pins = re.findall(r"^\s+(\d*)\s+-?\d+\.\d+\s+-?\d+\.\d+ [\^v] (\S+) \((\S+)\)$",
                      arrival.group(1), re.M)
    drivers = [(int(fanout), cell) for fanout, _, cell in pins if fanout]
    if not drivers:
        fail(f"the path from {start.group(1)} shows no driving pin")
    levels = sum(1 for _, cell in drivers if cell != "in")
    depth = levels if "input port" in start.group(2) else levels - 1
    fanout = max(fanout for fanout, _ in drivers)
    return start.group(1), pins[-1][1], float(slack.group(1)), depth, fanout


def path_list(text, what):
    """The paths of one report_checks section, or none where it found none."""
    if text.strip() == "No paths found.":
        return []
    reports = re.split(r"^(?=Startpoint: )", text, flags=re.M)[1:]
    if not reports:
        fail(f"the {what} does not parse")
    if len(reports) != text.count("\nEndpoint: ") + text.startswith("Endpoint: "):
        fail(f"start and end points of the {what} do not pair up")
    return [timing_path(report) for report in reports]


def units(text, cell_count, macro_count, area):
    """Per-unit rows of the units section, which must add up to the totals."""
    rows = []
    for line in text.strip().splitlines():
        match = re.match(r"^unit (\S+) (\S+) (\d+) (\d+) (\d+\.\d+)$", line)
        if not match:
            fail(f"unit line does not parse: {line!r}")
        instance, module, cells, macros, unit_area = match.groups()
        rows.append((instance, module, int(cells), int(macros), float(unit_area)))
    if not rows:
        fail("the units section is empty")
    if sum(row[2] for row in rows) != cell_count or sum(row[3] for row in rows) != macro_count:
        fail("the unit rows do not add up to the cell and macro counts")
    if abs(sum(row[4] for row in rows) - area) > 0.01 * len(rows):
        fail("the unit rows do not add up to the area")
    return rows


def synth(log, macros_expected=True):
    path = pathlib.Path(log)
    if not path.is_file():
        fail(f"{log} not found")
    text = path.read_text()
    cells = section(text, "cells")
    unit_text = section(text, "units")
    checks = section(text, "checks")
    slack = section(text, "worst slack")
    paths = section(text, "worst paths")
    register_paths = section(text, "worst register paths")
    section(text, "end")

    problems = log_problems(text)
    if problems:
        fail("STA reported:\n  " + "\n  ".join(problems[:20]))
    if checks.strip():
        fail("check_setup findings:\n" + checks.rstrip())

    cell_count = int(number(cells, r"^cells (\d+)$", "cell count"))
    macro_count = int(number(cells, r"^macros (\d+)$", "macro count"))
    area = number(cells, r"^area (\d+\.\d+)$", "area")
    worst = number(slack, r"^worst slack max (-?\d+\.\d+)$", "worst slack")
    total = number(slack, r"^tns max (-?\d+\.\d+)$", "total negative slack")
    if cell_count == 0:
        fail("the netlist has no cells")
    if macros_expected and macro_count == 0:
        fail("no fakeregfile macro in the netlist, so the data buffers were not mapped")
    rows = units(unit_text, cell_count, macro_count, area)

    timed = path_list(paths, "worst-path report")
    if not timed:
        fail("no path in the worst-path report")
    if min(path_slack for _, _, path_slack, _, _ in timed) != worst:
        fail("the worst path does not carry the worst slack")
    register_timed = path_list(register_paths, "register-path report")

    print(f"cells {cell_count}, macros {macro_count}, area {area:.1f} um2")
    print(f"{'instance':<16} {'module':<16} {'cells':>9} {'macros':>6} {'area um2':>10}")
    for instance, module, unit_cells, unit_macros, unit_area in rows:
        # A kept module is named after its RTL module, then "$" and its place in the hierarchy.
        label = "(top level)" if instance == "-" else instance
        print(f"{label:<16} {module.split('$')[0]:<16} {unit_cells:9d} {unit_macros:6d} {unit_area:10.1f}")
    if len(rows) == 1:
        print("flat netlist, so there is no split by unit")
    print(f"worst setup slack {worst:.1f} ps at the slow corner, total negative slack {total:.1f} ps")
    for title, listed in (("worst paths", timed), ("worst paths between registers", register_timed)):
        print(title)
        if not listed:
            print("  none")
            continue
        print(f"{'slack ps':>9} {'levels':>6} {'fanout':>6}  path")
        for start, end, path_slack, depth, fanout in listed:
            print(f"{path_slack:9.1f} {depth:6d} {fanout:6d}  {start} -> {end}")
    if worst < 0:
        fail("negative setup slack")
    print("PASS synth")


REQUIRED = {
    "detailedroute__route__drc_errors": "router DRC violations",
    "detailedroute__antenna__violating__nets": "antenna violations",
    "finish__design__instance__count": "instances",
    "finish__design__instance__area": "instance area",
}
CORNERS = ("WC", "BC")


def metric(metrics, name):
    try:
        return float(metrics[name])
    except (TypeError, ValueError):
        fail(f"metric {name} is not a number: {metrics[name]!r}")


def group_slack(text, what):
    """Worst slack over the path groups of a slack_only report."""
    slacks = []
    for line in text.strip().splitlines():
        if re.match(r"^(Group\s+Slack|-+)$", line.strip()):
            continue
        match = re.match(r"^\S+\s+(-?\d+\.\d+)$", line.strip())
        if not match:
            fail(f"{what} line does not parse: {line!r}")
        slacks.append(float(match.group(1)))
    if not slacks:
        fail(f"{what} reports no path")
    return min(slacks)


def step_resources(logs):
    """Wall time summed over the flow's step logs and the largest peak memory of any step."""
    seconds = 0.0
    peak = 0
    for path in logs:
        text = path.read_text()
        match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. .*"
                          r"Peak memory: (\d+)KB\.$", text, re.M)
        if not match:
            fail(f"{path.name} has no elapsed time and peak memory line")
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
    return seconds, peak


def pnr(work, top):
    log = pathlib.Path(work) / "pnr_report.log"
    if not log.is_file():
        fail(f"{log} not found")
    text = log.read_text()
    routing = section(text, "routing")
    checks = section(text, "checks")
    slacks = {(check, corner): group_slack(section(text, f"{check} {corner}"), f"{check} slack at {corner}")
              for corner in CORNERS for check in ("setup", "hold")}
    section(text, "worst paths")
    section(text, "end")
    nets = int(number(routing, r"^nets (\d+)$", "net count"))
    unrouted = int(number(routing, r"^unrouted (\d+)$", "unrouted net count"))

    logs = sorted(pathlib.Path(work).glob(f"logs/asap7/{top}/*/*.json"))
    if not logs:
        fail(f"no metrics under {work}/logs")
    metrics = {}
    for path in logs:
        metrics.update(json.loads(path.read_text()))
    # Every step of the flow writes a numbered log, such as 2_1_floorplan.log.
    step_logs = sorted(pathlib.Path(work).glob(f"logs/asap7/{top}/*/[1-6]_*.log"))
    if not step_logs:
        fail(f"no step logs under {work}/logs")
    seconds, peak = step_resources(step_logs)
    missing = [name for name in REQUIRED if name not in metrics]
    if missing:
        fail("metrics missing: " + ", ".join(missing))

    for name, description in REQUIRED.items():
        print(f"{description}: {metric(metrics, name):.0f}")
    print(f"nets {nets}, unrouted {unrouted}")
    for (check, corner), slack in slacks.items():
        print(f"worst {check} slack at {corner}: {slack:.1f} ps")
    print(f"flow steps: {len(step_logs)}, wall time {seconds / 60:.1f} min, peak memory {peak / 1048576:.2f} GB")

    errors = []
    if checks.strip():
        print("check_setup findings:\n" + checks.rstrip())
        errors.append("unconstrained ports or endpoints")
    if unrouted:
        errors.append(f"{unrouted} unrouted nets")
    if any(slack < 0 for slack in slacks.values()):
        errors.append("negative setup or hold slack")
    if metric(metrics, "detailedroute__route__drc_errors") != 0:
        errors.append("router DRC violations")
    if metric(metrics, "detailedroute__antenna__violating__nets") != 0:
        errors.append("antenna violations")
    if errors:
        fail(", ".join(errors))
    print(f"PASS pnr {top}")


def main():
    arguments = sys.argv[1:]
    no_macros = "--no-macros" in arguments
    arguments = [argument for argument in arguments if argument != "--no-macros"]
    if arguments[:1] == ["synth"] and len(arguments) == 2:
        synth(arguments[1], macros_expected=not no_macros)
    elif arguments[:1] == ["pnr"] and len(arguments) == 3 and not no_macros:
        pnr(arguments[1], arguments[2])
    else:
        sys.exit("usage: report.py synth STA_LOG [--no-macros] | report.py pnr WORK_HOME TOP")


if __name__ == "__main__":
    main()
