#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""

import argparse
import hashlib
import pathlib
import random
import re
import subprocess
import sys

HEADER = (
    "# Deliberate test bugs for mutation testing. Each row is applied to a copy of the\n"
    "# RTL by run.py and is never part of the product.\n"
)
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# FAULT OPERATORS
# Each entry is (name, pattern, replacement). Patterns see the code part of a
# line with the leading nonblocking assignment masked out.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("plus-one-to-minus-one", r"\+ 1\b", "- 1"),
    ("minus-one-to-plus-one", r"- 1\b", "+ 1"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("le-to-lt", r"(?<=\s)<=(?=\s)", "<"),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("bit-zero-to-one", r"1'b0", "1'b1"),
    ("bit-one-to-zero", r"1'b1", "1'b0"),
    ("negate-condition", r"\b(if|while) \(", None),
]

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire\s[^=]*;|reg\b|integer\b|genvar\b|localparam\b|parameter\b|"
    r"module\b|endmodule\b|`|for\s*\(|\.\w+\s*\()"
)
NONBLOCKING = re.compile(r"^(\s*[\w\[\]:+*\-. ]+?\s)<=(?=\s)")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||!|(?<=\s)[<>]=?(?=\s)")
CONTROL_NAME = re.compile(
    r"valid|ready|take|busy|held|pend|hit|grant|full|empty|stall|state|done|enable|_en(_|$)")
TARGET = re.compile(r"^\s*(?:assign\s+)?([\w.]+)(?:\[[^\]]*\])*\s*(?:=|##)")
REPLICATION = re.compile(r"\{\s*(\([^{}()]*\)|\w+)\s*\{")
RESET_BRANCH = re.compile(r"\bif\s*\(\s*!\s*rst_n\s*\)\s*begin\b")
BEGIN = re.compile(r"\bbegin\b")
END = re.compile(r"\bend\b")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def masked(text):
    """Hide the assignment arrow of a nonblocking assignment from the operators."""
    match = NONBLOCKING.match(text)
    if not match:
        return text
    return text[: match.end(1)] + "##" + text[match.end(1) + 2 :]


def faults(text):
    code = masked(code_part(text))
    # Replication counts are constant widths, and a fault there mostly changes
    # only the zero extension, which leaves the value alone.
    counts = [match.span(1) for match in REPLICATION.finditer(code)]
    found = []
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if any(start <= match.start() < end for start, end in counts):
                continue
            if replacement is None:
                close = matching_paren(code, match.end() - 1)
                if close is None:
                    continue
                new = code[: match.end()] + "!(" + code[match.end() : close] + ")" + code[close:]
            else:
                new = code[: match.start()] + replacement + code[match.end() :]
            found.append((name, new.replace("##", "<=")))
    return found


def matching_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def logic_lines(path):
    lines = []
    in_block_comment = False
    reset_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if "/*" in text:
            in_block_comment = "*/" not in text
            continue
        if in_block_comment:
            in_block_comment = "*/" not in text
            continue
        code = code_part(text)

        # Reset branches are left out. Most reset values guard nothing while the
        # matching valid bit is clear, so faults there are mostly equivalent.
        if reset_depth:
            ends = len(END.findall(code))
            if reset_depth > ends:
                reset_depth += len(BEGIN.findall(code)) - ends
                continue
            reset_depth = 0
        if "rst_n" in code:
            if RESET_BRANCH.search(code):
                reset_depth = 1
            continue

        if not code.strip() or DECLARATION.match(code) or '"' in code:
            continue
        if faults(text):
            lines.append((number, text))
    return lines


def kind_of(text):
    """A control line makes a decision or drives a handshake or state signal."""
    code = masked(code_part(text))
    target = TARGET.match(code)
    if CONTROL.search(code) or (target and CONTROL_NAME.search(target.group(1))):
        return "control"
    return "data"


def random_source(seed, path):
    """Write a fixed byte stream for shuf so every machine draws the same lines."""
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def find_line(lines, row):
    """Return the index of the row's line, which may have moved, or None when it is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return min(matches, key=lambda number: abs(number - index)) if matches else None


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip() or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: {path} has a row with {len(fields)} fields: {text}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", nargs="+", required=True, help="RTL files of the unit")
    parser.add_argument("--count", action="store_true",
                        help="print the logic lines of the files and draw nothing")
    parser.add_argument("--unit", help="unit name, e.g. rq")
    parser.add_argument("--control", type=int, help="faults in control lines")
    parser.add_argument("--data", type=int, help="faults in other logic lines")
    parser.add_argument("--test",
                        help="'unit <bench> [VAR=value ...]', 'sim <bench> <binary> [+arg ...]' or "
                             "'top <name> <banks> <depth> <seed> <cycles>'")
    parser.add_argument("--seed", default="rsd-hbmc")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    args = parser.parse_args()

    if args.count:
        kinds = [kind_of(text) for name in args.files for _, text in logic_lines(pathlib.Path(name))]
        print(f"{len(kinds)} logic lines, {kinds.count('control')} control, "
              f"{kinds.count('data')} data")
        return
    if None in (args.unit, args.control, args.data, args.test):
        parser.error("--unit, --control, --data and --test are needed to draw")

    table = pathlib.Path(args.table)
    rows = read_table(table)
    # A row's line may have moved since it was drawn, so it is taken where its
    # text now stands.
    taken = set()
    for row in rows:
        path = pathlib.Path(row["file"])
        index = find_line(path.read_text().splitlines(), row) if path.exists() else None
        if index is not None:
            taken.add((row["file"], str(index + 1)))
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    candidates = []
    for name in args.files:
        for number, text in logic_lines(pathlib.Path(name)):
            if (name, str(number)) not in taken:
                kind = kind_of(text)
                candidates.append(f"{name}\t{number}\t{kind}")
    if not candidates:
        sys.exit("error: no logic lines to draw from")

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    source = work / f"random_{args.unit}.bin"
    random_source(f"{args.seed}:{args.unit}", source)
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(candidates) + "\n",
        capture_output=True, text=True, check=True,
    ).stdout.splitlines()

    wanted = {"control": args.control, "data": args.data}
    new_rows = []
    for entry in shuffled:
        name, number, kind = entry.split("\t")
        if wanted[kind] == 0:
            continue
        text = pathlib.Path(name).read_text().splitlines()[int(number) - 1]
        choice = random.Random(f"{args.seed}:{name}:{number}").choice(faults(text))
        new_rows.append({
            "id": f"m{next_id:03d}", "unit": args.unit, "file": name, "line": number,
            "kind": kind, "old": text.strip(), "new": choice[1].strip(), "test": args.test,
            "waiver": "",
        })
        next_id += 1
        wanted[kind] -= 1
    if any(wanted.values()):
        sys.exit(f"error: not enough lines, still wanted {wanted}")

    fresh = not table.exists() or table.stat().st_size == 0
    with open(table, "a") as stream:
        if fresh:
            stream.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in new_rows:
            stream.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']}: {row['old']}  ->  {row['new']}")


if __name__ == "__main__":
    main()
