#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

# Verilator 5.052 records a branch arm either as a branch point or, for an
# if-else chain or a case item, as a line point with one of these kinds.
LINE_KINDS = {"block"}
ARM_KINDS = {"if", "else", "elsif", "case"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
KNOWN_TYPES = {"line", "branch", "user", "covergroup", "toggle", "expr", "fsm_state", "fsm_arc"}

UNITS = [
    ("rsd_axi", "rsd_axi"),
    ("rsd_rq", "rsd_rq"),
    ("rsd_bank", "rsd_bank"),
    ("rsd_sched", "rsd_sched"),
    ("rsd_ref", "rsd_ref"),
    ("rsd_rmw", "rsd_rmw"),
    ("rsd_init", "rsd_init"),
    ("rsd_csr", "rsd_csr"),
    ("rsd_pc", "top"),
    ("rsd_hbmc", "top"),
    ("rsd_ram", "wrappers"),
    ("rsd_rst_sync", "wrappers"),
]

RTL_PATH = re.compile(r"(?:^|/)(rtl/[A-Za-z0-9_]+\.v)$")


class Failures:
    def __init__(self):
        self.messages = []

    def add(self, message):
        self.messages.append(message)


def unit_of(path):
    name = Path(path).stem
    for prefix, unit in UNITS:
        if name == prefix or name.startswith(prefix + "_"):
            return unit
    return None


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part.strip())
        if not match:
            return None
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            return None
        lines.update(range(first, last + 1))
    return lines


# DATA FILE
def read_data(path, failures):
    points = []
    try:
        text = Path(path).read_text(encoding="utf-8", errors="strict")
    except (OSError, UnicodeDecodeError) as error:
        failures.add(f"cannot read coverage data {path}: {error}")
        return points
    rows = text.splitlines()
    if not rows or not rows[0].startswith("# SystemC::Coverage-"):
        failures.add(f"{path} does not start with a Verilator coverage header")
        return points
    pattern = re.compile(r"C '(.*)' (\d+)")
    for number, row in enumerate(rows[1:], start=2):
        if not row.strip() or row.startswith("#"):
            continue
        match = pattern.fullmatch(row)
        if not match:
            failures.add(f"{path}:{number}: line does not parse")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                failures.add(f"{path}:{number}: field without a value")
                break
            fields[key] = value
        kind = fields.get("t")
        if kind not in KNOWN_TYPES:
            failures.add(f"{path}:{number}: unknown point type {kind!r}")
            continue
        fields["count"] = int(match.group(2))
        fields["row"] = number
        points.append(fields)
    return points


# EXCLUSIONS
def read_exclusions(path, rtl_files, failures):
    excluded = defaultdict(set)
    entries = []
    try:
        rows = Path(path).read_text(encoding="utf-8").splitlines()
    except OSError as error:
        failures.add(f"cannot read exclusions {path}: {error}")
        return excluded, entries
    for number, row in enumerate(rows, start=1):
        text = row.strip()
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"(\S+?)[,\s]+(\d+(?:-\d+)?)[,\s]*(.*)", text)
        if not match:
            failures.add(f"{path}:{number}: expected <file> <line or range> <reason>")
            continue
        file, span, reason = match.groups()
        if len(re.findall(r"[A-Za-z]{2,}", reason)) < 3:
            failures.add(f"{path}:{number}: exclusion of {file} {span} has no reason")
            continue
        if file not in rtl_files:
            failures.add(f"{path}:{number}: {file} is not an RTL file of the build")
            continue
        lines = parse_lines(span)
        if lines is None:
            failures.add(f"{path}:{number}: bad line range {span}")
            continue
        excluded[file] |= lines
        entries.append((path, number, file, lines))
    return excluded, entries


# TEST PLAN
def read_plan(path, failures):
    try:
        rows = Path(path).read_text(encoding="utf-8").splitlines()
    except OSError as error:
        failures.add(f"cannot read test plan {path}: {error}")
        return []
    names = []
    inside = False
    for index, row in enumerate(rows):
        underline = rows[index + 1] if index + 1 < len(rows) else ""
        if re.fullmatch(r"[-=~^\"']{3,}", underline.strip()) and row.strip():
            inside = row.strip().lower() == "cover points"
            continue
        if inside:
            match = re.match(r"\s*(?:\*\s+-\s+)?``([A-Za-z0-9_.]+)``", row)
            if match:
                names.append(match.group(1))
    if not names:
        failures.add(f"{path} has no cover point table under a 'Cover points' heading")
    if len(names) != len(set(names)):
        failures.add(f"{path} names a cover point twice")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="RTL line, branch and cover-point figures")
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--details", help="file for the uncovered lines, branches and cover points")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()
    failures = Failures()

    # RTL FILES OF THE BUILD
    try:
        listed = Path(args.rtl_list).read_text(encoding="utf-8").split()
    except OSError as error:
        print(f"FAIL cannot read {args.rtl_list}: {error}")
        return 1
    rtl_files = sorted({item for item in listed if RTL_PATH.search(item)})
    if not rtl_files:
        failures.add(f"{args.rtl_list} lists no RTL file")
    for file in rtl_files:
        if unit_of(file) is None:
            failures.add(f"{file} belongs to no unit")

    points = read_data(args.data, failures)
    excluded, exclusion_entries = read_exclusions(args.exclusions, set(rtl_files), failures)
    plan_names = read_plan(args.plan, failures)

    # LINES AND BRANCH ARMS
    line_hits = defaultdict(dict)  # file -> line -> hit
    arms = defaultdict(lambda: defaultdict(int))  # file -> (line, column, kind) -> count
    arm_lines = {}
    user_counts = defaultdict(int)
    for point in points:
        kind = point["t"]
        if kind in ("user", "covergroup"):
            name = point.get("o") if kind == "user" else point.get("h")
            if name:
                user_counts[name] += point["count"]
            continue
        match = RTL_PATH.search(point.get("f", ""))
        if not match or kind not in ("line", "branch"):
            continue
        file = match.group(1)
        if file not in rtl_files:
            failures.add(f"data row {point['row']}: {file} is not in {args.rtl_list}")
            continue
        option = point.get("o", "")
        if (kind == "line" and option not in LINE_KINDS | ARM_KINDS) or (
            kind == "branch" and option not in BRANCH_KINDS
        ):
            failures.add(f"data row {point['row']}: unknown {kind} point kind {option!r}")
            continue
        try:
            line = int(point["l"])
            column = int(point.get("n", "0"))
        except (KeyError, ValueError):
            failures.add(f"data row {point['row']}: point without a line number")
            continue
        statements = parse_lines(point["S"]) if point.get("S") else set()
        if statements is None:
            failures.add(f"data row {point['row']}: bad statement lines {point['S']!r}")
            continue
        for statement in statements:
            line_hits[file][statement] = line_hits[file].get(statement, False) or point["count"] > 0
        if kind == "branch" or option in ARM_KINDS:
            key = (line, column, option)
            arms[file][key] += point["count"]
            arm_lines[(file, key)] = statements or {line}

    # SECTIONS THAT MUST BE PRESENT
    if points and not any(point["t"] == "line" for point in points):
        failures.add("the data holds no line points (built without --coverage-line?)")
    if points and not any(point["t"] == "branch" for point in points):
        failures.add("the data holds no branch points")
    if points and not user_counts:
        failures.add("the data holds no cover points (built without --coverage-user?)")
    # A file of continuous assignments and instances has nothing that Verilator
    # counts, so only a file with procedural code must appear in the data.
    for file in rtl_files:
        if file in line_hits or excluded.get(file):
            continue
        try:
            procedural = re.search(r"\balways\b", Path(file).read_text(encoding="utf-8"))
        except OSError as error:
            failures.add(f"cannot read {file}: {error}")
            continue
        if procedural:
            failures.add(f"{file} has procedural code but no coverage points in the data")
        else:
            print(f"note: {file} holds no statement that Verilator counts")

    # STALE EXCLUSIONS
    for path, number, file, lines in exclusion_entries:
        if not any(line in lines for line in line_hits.get(file, {})):
            failures.add(f"{path}:{number}: exclusion of {file} matches no measured line")

    # FIGURES
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for file in rtl_files:
        unit = unit_of(file) or "none"
        skip = excluded.get(file, set())
        lines = {line: hit for line, hit in line_hits.get(file, {}).items() if line not in skip}
        per_unit[unit][0] += sum(lines.values())
        per_unit[unit][1] += len(lines)
        for line in sorted(line for line, hit in lines.items() if not hit):
            uncovered.append(f"{file}:{line}: line not run")
        for key, count in sorted(arms.get(file, {}).items()):
            if arm_lines[(file, key)] <= skip:
                continue
            per_unit[unit][3] += 1
            if count > 0:
                per_unit[unit][2] += 1
            else:
                uncovered.append(f"{file}:{key[0]}: {key[2]} arm at column {key[1]} not taken")

    print(f"{'unit':<10} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for unit in sorted(per_unit):
        line_hit, line_total, arm_hit, arm_total = per_unit[unit]
        totals = [a + b for a, b in zip(totals, per_unit[unit])]
        print(
            f"{unit:<10} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):6.1f}   "
            f"{arm_hit:>7}/{arm_total:<7} {percent(arm_hit, arm_total):6.1f}"
        )
    line_rate = percent(totals[0], totals[1])
    arm_rate = percent(totals[2], totals[3])
    print(
        f"{'total':<10} {totals[0]:>7}/{totals[1]:<7} {line_rate:6.1f}   "
        f"{totals[2]:>7}/{totals[3]:<7} {arm_rate:6.1f}"
    )
    if totals[1] == 0 or totals[3] == 0:
        failures.add("no RTL line or branch was measured")
    if line_rate < args.line_target:
        failures.add(f"line coverage {line_rate:.1f}% is below {args.line_target:.0f}%")
    if arm_rate < args.branch_target:
        failures.add(f"branch coverage {arm_rate:.1f}% is below {args.branch_target:.0f}%")

    # COVER POINTS
    missed = 0
    print()
    print(f"{'cover point':<28} {'hits':>10}")
    for name in plan_names:
        if name not in user_counts:
            print(f"{name:<28} {'absent':>10}")
            failures.add(f"cover point {name} is not in the data")
            missed += 1
        else:
            print(f"{name:<28} {user_counts[name]:>10}")
            if user_counts[name] == 0:
                failures.add(f"cover point {name} was never hit")
                missed += 1
                uncovered.append(f"cover point {name} never hit")
    print(f"cover points hit: {len(plan_names) - missed} of {len(plan_names)}")

    if args.details:
        Path(args.details).write_text("\n".join(uncovered) + "\n", encoding="utf-8")

    print()
    for message in failures.messages:
        print(f"FAIL {message}")
    if failures.messages:
        print(f"coverage check failed: {len(failures.messages)} problems")
        return 1
    print("coverage check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
