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
    start = re.search(r"^Startpoint: (\S+) \((.*)\)$", text, re.M)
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


def synth(log, macros_expected=True):
    path = pathlib.Path(log)
    if not path.is_file():
        fail(f"{log} not found")
    text = path.read_text()
    cells = section(text, "cells")
    checks = section(text, "checks")
    slack = section(text, "worst slack")
    paths = section(text, "worst paths")
    section(text, "end")

    problems = log_problems(text)
    if problems:
        fail("STA reported:\n  " + "\n  ".join(problems[:20]))
    if checks.strip():
        fail("check_setup findings:\n" + checks.rstrip())

    cell_count = int(number(cells, r"^cells (\d+)$", "cell count"))
    macro_count = int(number(cells, r"^macros (\d+)$", "macro count"))
    worst = number(slack, r"^worst slack max (-?\d+\.\d+)$", "worst slack")
    total = number(slack, r"^tns max (-?\d+\.\d+)$", "total negative slack")
    if cell_count == 0:
        fail("the netlist has no cells")
    if macros_expected and macro_count == 0:
        fail("no fakeregfile macro in the netlist, so the data buffers were not mapped")

    reports = re.split(r"^(?=Startpoint: )", paths, flags=re.M)[1:]
    if not reports:
        fail("no path in the worst-path report")
    if len(reports) != paths.count("\nEndpoint: ") + paths.startswith("Endpoint: "):
        fail("start and end points of the worst-path report do not pair up")
    timed = [timing_path(report) for report in reports]
    if min(path_slack for _, _, path_slack, _, _ in timed) != worst:
        fail("the worst path does not carry the worst slack")

    print(f"cells {cell_count}, macros {macro_count}")
    print(f"worst setup slack {worst:.1f} ps at the slow corner, total negative slack {total:.1f} ps")
    print(f"{'slack ps':>9} {'depth':>5} {'fanout':>6}  path")
    for start, end, path_slack, depth, fanout in timed:
        print(f"{path_slack:9.1f} {depth:5d} {fanout:6d}  {start} -> {end}")
    if worst < 0:
        fail("negative setup slack")
    print("PASS synth")


REQUIRED = {
    "finish__timing__setup__ws": "worst setup slack",
    "finish__timing__hold__ws": "worst hold slack",
    "detailedroute__route__drc_errors": "router DRC violations",
    "detailedroute__antenna__violating__nets": "antenna violations",
    "finish__design__instance__count": "cell count",
}


def metric(metrics, name):
    try:
        return float(metrics[name])
    except (TypeError, ValueError):
        fail(f"metric {name} is not a number: {metrics[name]!r}")


def pnr(work):
    logs = sorted(pathlib.Path(work).glob("logs/asap7/rsd_hbmc/pnr/*.json"))
    if not logs:
        fail(f"no metrics under {work}/logs")
    metrics = {}
    for path in logs:
        metrics.update(json.loads(path.read_text()))
    missing = [name for name in REQUIRED if name not in metrics]
    if missing:
        fail("metrics missing: " + ", ".join(missing))

    # Per-corner figures appear when the flow reports them. Every one counts.
    slacks = {name: metric(metrics, name) for name in metrics
              if re.match(r"finish__timing__(setup|hold)__ws", name)}
    for name, description in REQUIRED.items():
        print(f"{description}: {metrics[name]}")
    for name, value in sorted(slacks.items()):
        print(f"  {name} {value}")

    errors = []
    if any(value < 0 for value in slacks.values()):
        errors.append("negative setup or hold slack")
    if metric(metrics, "detailedroute__route__drc_errors") != 0:
        errors.append("router DRC violations")
    if metric(metrics, "detailedroute__antenna__violating__nets") != 0:
        errors.append("antenna violations")
    unrouted = {name: metrics[name] for name in metrics
                if re.search(r"unrouted|open", name) and metric(metrics, name) != 0}
    if unrouted:
        errors.append(f"unrouted nets {unrouted}")
    if errors:
        fail(", ".join(errors))
    print("PASS pnr")


def main():
    arguments = sys.argv[1:]
    no_macros = "--no-macros" in arguments
    arguments = [argument for argument in arguments if argument != "--no-macros"]
    if len(arguments) != 2 or arguments[0] not in ("synth", "pnr") or (no_macros and arguments[0] != "synth"):
        sys.exit("usage: report.py synth STA_LOG [--no-macros] | report.py pnr WORK_HOME")
    if arguments[0] == "synth":
        synth(arguments[1], macros_expected=not no_macros)
    else:
        pnr(arguments[1])


if __name__ == "__main__":
    main()
