#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the repository and run its test."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from draw import read_table  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPIED = ["Makefile", "rtl", "dv"]
MAX_WAIVED = 2


def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name)
        elif source.exists():
            shutil.copy2(source, target / name)


def apply(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = re.match(r"\s*", lines[index]).group(0)
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(command, cwd, log, timeout):
    """Return the exit code, or None after a wall-clock time-out."""
    with open(log, "a") as stream:
        stream.write("$ " + " ".join(command) + "\n")
        stream.flush()
        try:
            return subprocess.run(command, cwd=cwd, stdout=stream, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def run_test(copy, test, log, timeout, jobs):
    """Return 'pass', 'fail', 'build error' or 'time-out' for the test on a copy."""
    words = test.split()
    make = ["make", f"JOBS={jobs}"]
    if words[0] == "unit" and len(words) == 2:
        bench = f"dv/unit/{words[1]}"
        if run(make + ["-C", bench, "build"], copy, log, timeout) != 0:
            return "build error"
        code = run(make + ["-C", bench, "run"], copy, log, timeout)
        return "time-out" if code is None else ("pass" if code == 0 else "fail")
    if words[0] == "top" and len(words) == 6:
        name, banks, depth, seed, cycles = words[1:]
        binary = f"build/tb_{banks}_{depth}/Vtb_top"
        if run(make + [binary], copy, log, timeout) != 0:
            return "build error"
        test_log = copy / f"build/{name}.log"
        command = [binary, f"+TEST={name}", f"+SEED={seed}", f"+WATCHDOG={cycles}"]
        with open(test_log, "w") as stream:
            try:
                code = subprocess.run(command, cwd=copy, stdout=stream, stderr=subprocess.STDOUT,
                                      stdin=subprocess.DEVNULL, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                return "time-out"
        passed = re.search(rf"TEST PASSED {re.escape(name)}(\s|$)", test_log.read_text(), re.M)
        return "pass" if code == 0 and passed else "fail"
    return "bad test field"


def baseline(test, work, timeout, jobs):
    slug = re.sub(r"\W+", "_", test)
    copy = work / f"baseline_{slug}"
    copy_repository(copy)
    return run_test(copy, test, copy / "mutant.log", timeout, jobs)


def mutant(row, work, timeout, jobs):
    copy = work / row["id"]
    copy_repository(copy)
    if not apply(copy, row):
        return "line gone"
    outcome = run_test(copy, row["test"], copy / "mutant.log", timeout, jobs)
    if outcome == "fail":
        return "killed"
    if outcome == "pass":
        return "waived" if row["waiver"] else "survived"
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--ids", nargs="*", help="run only these mutants")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per step")
    parser.add_argument("--parallel", type=int, default=1, help="mutants run at once")
    parser.add_argument("--jobs", type=int, default=2, help="build jobs per mutant")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    if not table.exists():
        sys.exit(f"error: {table} is missing")
    rows = [row for row in read_table(table) if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit(f"error: no mutant to run in {table}")
    waived = [row["id"] for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"error: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # A test that fails without a fault cannot kill one.
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        tests = sorted({row["test"] for row in rows})
        clean = dict(zip(tests, pool.map(lambda t: baseline(t, work, args.timeout, args.jobs), tests)))
        for test, outcome in clean.items():
            print(f"baseline {test}: {outcome}")
        good = [row for row in rows if clean[row["test"]] == "pass"]
        outcomes = dict(zip([row["id"] for row in good],
                            pool.map(lambda r: mutant(r, work, args.timeout, args.jobs), good)))

    counts = {}
    for row in rows:
        outcome = outcomes.get(row["id"], "baseline fails")
        counts[outcome] = counts.get(outcome, 0) + 1
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{outcome}")
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    sys.exit(0 if set(counts) <= {"killed", "waived"} else 1)


if __name__ == "__main__":
    os.environ.pop("MAKEFLAGS", None)
    main()
