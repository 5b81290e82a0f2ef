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


def synth(log):
    text = pathlib.Path(log).read_text()
    cells = section(text, "cells")
    slack = section(text, "worst slack")
    paths = section(text, "worst paths")
    section(text, "end")

    cell_count = int(number(cells, r"^cells (\d+)", "cell count"))
    macro_count = int(number(cells, r"^macros (\d+)", "macro count"))
    worst = number(slack, r"^worst slack max (-?[\d.]+)", "worst slack")
    total = number(slack, r"^tns max (-?[\d.]+)", "total negative slack")
    ends = re.findall(r"^Endpoint: (\S+).*?^\s+(-?[\d.]+)\s+slack", paths, re.M | re.S)
    if not ends:
        fail("no path in the worst-path report")

    print(f"cells {cell_count}, macros {macro_count}")
    print(f"worst setup slack {worst:.1f} ps at the slow corner, total negative slack {total:.1f} ps")
    for endpoint, path_slack in ends:
        print(f"  {float(path_slack):8.1f} ps  {endpoint}")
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
    slacks = {name: value for name, value in metrics.items()
              if re.match(r"finish__timing__(setup|hold)__ws", name)}
    for name, description in REQUIRED.items():
        print(f"{description}: {metrics[name]}")
    for name, value in sorted(slacks.items()):
        print(f"  {name} {value}")

    errors = []
    if any(float(value) < 0 for value in slacks.values()):
        errors.append("negative setup or hold slack")
    if int(metrics["detailedroute__route__drc_errors"]) != 0:
        errors.append("router DRC violations")
    if int(metrics["detailedroute__antenna__violating__nets"]) != 0:
        errors.append("antenna violations")
    unrouted = {name: value for name, value in metrics.items()
                if re.search(r"unrouted|open", name) and float(value) != 0}
    if unrouted:
        errors.append(f"unrouted nets {unrouted}")
    if errors:
        fail(", ".join(errors))
    print("PASS pnr")


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("synth", "pnr"):
        sys.exit("usage: report.py synth STA_LOG | report.py pnr WORK_HOME")
    if sys.argv[1] == "synth":
        synth(sys.argv[2])
    else:
        pnr(sys.argv[2])


if __name__ == "__main__":
    main()
