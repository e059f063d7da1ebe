#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^cover (\S+) (\d+)$")
EXCLUSION = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\t+(\S.*)$")
NO_POINTS = re.compile(r"^(\S+)\t+(\S.*)$")
PROCEDURE = re.compile(r"\b(always|always_comb|always_ff|always_latch|initial|final)\b")
LINE_KINDS = {"block", "case", "if", "else", "elsif"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else", "case"}


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            return None
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def span_lines(fields):
    text = fields.get("S", fields.get("l", ""))
    lines = []
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            return None
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def read_listing(path, pattern, form, problems):
    """Yields each entry of a listing file that matches pattern, with its place in the file."""
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                problems.append(f"{path}:{number}: not '{form}': {text}")
                continue
            yield match, f"{path}:{number}"


def read_exclusions(path, problems):
    entries = []
    for match, where in read_listing(path, EXCLUSION, "file:line[-line]<tab>reason", problems):
        first = int(match.group(2))
        last = int(match.group(3) or first)
        entries.append({"file": os.path.normpath(match.group(1)), "first": first,
                        "last": last, "reason": match.group(4), "used": 0, "where": where})
    return entries


def read_no_points(path, problems):
    return {os.path.normpath(match.group(1)): where
            for match, where in read_listing(path, NO_POINTS, "file<tab>reason", problems)}


def procedures(path):
    with open(path, encoding="latin-1") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    found = []
    for number, line in enumerate(text.split("\n"), 1):
        if PROCEDURE.search(line.split("//", 1)[0]):
            found.append(number)
    return found


def excluded(entries, path, line):
    for entry in entries:
        if entry["file"] == path and entry["first"] <= line <= entry["last"]:
            entry["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of .dat files")
    parser.add_argument("--output", required=True, help="folder for the merged data and lists")
    parser.add_argument("--tests", required=True, help="tests that must have written data")
    parser.add_argument("--rtl", required=True, help="shipped RTL files")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--no-points", required=True, help="shipped files that have no points")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--merge", default="verilator_coverage")
    parser.add_argument("--cover-logs", default="", help="logs of the runs that report cover points")
    parser.add_argument("--cover-expected", default="", help="points reported only when hit")
    args = parser.parse_args()

    root = os.getcwd()
    problems = []
    shipped = sorted(os.path.normpath(path) for path in args.rtl.split())
    tests = sorted(set(args.tests.split()))

    # Data files against the tests that must have written them
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    owner = {}
    for path in files:
        name = os.path.basename(path)[:-len(".dat")]
        for test in tests:
            if name.startswith(test + "-") or name.startswith("test-" + test + "-"):
                if len(test) > len(owner.get(path, "")):
                    owner[path] = test
    runs = defaultdict(list)
    for path, test in owner.items():
        runs[test].append(path)
    missing = [test for test in tests if not runs[test]]
    strays = [path for path in files if path not in owner]
    empty = [path for path in files if os.path.getsize(path) == 0]
    print(f"data: {len(files)} files from {len(tests) - len(missing)} of {len(tests)} tests")
    for test in missing:
        problems.append(f"no coverage data from test {test}")
    for path in strays:
        problems.append(f"data file of no known test: {path}")
    for path in empty:
        problems.append(f"empty data file: {path}")
    if not files:
        problems.append(f"no coverage data in {args.data}")
        finish(problems, None, None, [], args.target)

    # Merge
    os.makedirs(args.output, exist_ok=True)
    merged = os.path.join(args.output, "merged.dat")
    result = subprocess.run([args.merge, "--write", merged] + files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        problems.append(f"{args.merge} failed: {result.stderr.strip()[-400:]}")
        finish(problems, None, None, [], args.target)

    # Points of the shipped RTL and of the testbench cover points
    exclusions = read_exclusions(args.exclusions, problems)
    no_points = read_no_points(args.no_points, problems)
    with_points = set()
    line_hits = {}
    branch_hits = {}
    line_excluded = set()
    branch_excluded = set()
    covers = defaultdict(int)
    # Cover points that the top-level testbench counts and prints as "cover NAME HITS"
    for name in args.cover_expected.split():
        covers[name] += 0
    for path in args.cover_logs.split():
        if not os.path.exists(path):
            problems.append(f"no log of a run that reports cover points: {path}")
            continue
        reported = 0
        with open(path, encoding="latin-1") as handle:
            for raw in handle:
                match = COVER.match(raw.rstrip("\n"))
                if match:
                    covers[match.group(1)] += int(match.group(2))
                    reported += 1
        if reported == 0:
            problems.append(f"no cover points in {path}")

    with open(merged, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if text == HEADER:
                continue
            match = POINT.match(text)
            fields = parse_key(match.group(1)) if match else None
            if fields is None or "t" not in fields:
                problems.append(f"unparsed line {number} of {merged}: {text[:120]!r}")
                continue
            count = int(match.group(2))
            kind = fields["t"]
            if kind == "covergroup":
                name = fields.get("h", "").replace("__vlAnonCG_", "")
                covers[name] += count
                continue
            if kind == "user":
                module = fields.get("page", "/").split("/", 1)[1]
                covers[f"{module}.{fields.get('o', '')}"] += count
                continue
            if "f" not in fields:
                problems.append(f"unparsed line {number} of {merged}: no file in {text[:120]!r}")
                continue
            path = relative(fields["f"], root)
            if kind not in ("line", "branch"):
                problems.append(f"unparsed line {number} of {merged}: point type {kind}")
                continue
            if path not in shipped:
                continue
            with_points.add(path)
            if kind == "line":
                lines = span_lines(fields)
                if lines is None or fields.get("o") not in LINE_KINDS:
                    problems.append(f"unparsed line {number} of {merged}: {text[:120]!r}")
                    continue
                for line in lines:
                    key = (path, line)
                    if key in line_excluded or excluded(exclusions, path, line):
                        line_excluded.add(key)
                        line_hits.pop(key, None)
                        continue
                    line_hits[key] = line_hits.get(key, 0) + count
            else:
                if fields.get("o") not in BRANCH_KINDS or not fields.get("l", "").isdigit():
                    problems.append(f"unparsed line {number} of {merged}: {text[:120]!r}")
                    continue
                line = int(fields["l"])
                key = (path, line, fields.get("n", ""), fields["o"])
                if key in branch_excluded or excluded(exclusions, path, line):
                    branch_excluded.add(key)
                    continue
                branch_hits[key] = branch_hits.get(key, 0) + count

    for entry in exclusions:
        if entry["file"] not in shipped:
            problems.append(f"{entry['where']}: {entry['file']} is not shipped RTL")
        elif entry["used"] == 0:
            problems.append(f"{entry['where']}: exclusion matches no point")

    # Every file without points is listed, and no listed file has points or a procedural block
    for path in shipped:
        where = no_points.get(path)
        if where is None:
            if path not in with_points:
                problems.append(f"{path} has no points and is not listed in {args.no_points}")
            continue
        if path in with_points:
            problems.append(f"{where}: {path} has points")
        blocks = procedures(path)
        if blocks:
            problems.append(f"{where}: {path} has procedural blocks (line {blocks[0]})")
    for path, where in sorted(no_points.items()):
        if path not in shipped:
            problems.append(f"{where}: {path} is not shipped RTL")

    # Per-file figures, lowest first
    per_file = {path: [0, 0, 0, 0] for path in shipped}
    for (path, _), count in line_hits.items():
        per_file[path][0] += 1
        per_file[path][1] += count > 0
    for (path, *_), count in branch_hits.items():
        per_file[path][2] += 1
        per_file[path][3] += count > 0
    print(f"{'file':34} {'lines':>18} {'branches':>19}")
    order = sorted(per_file, key=lambda path: percent(per_file[path][1], per_file[path][0]))
    for path in order:
        lines, lines_hit, branches, branches_hit = per_file[path]
        if lines == 0 and branches == 0:
            print(f"{path:34} {'no points':>13}{' (listed)' if path in no_points else ''}")
            continue
        print(f"{path:34} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}%"
              f" {branches_hit:5}/{branches:<5} {percent(branches_hit, branches):5.1f}%")

    # Missed lines and branches for the record
    with open(os.path.join(args.output, "missed.txt"), "w") as handle:
        for (path, line), count in sorted(line_hits.items()):
            if count == 0:
                handle.write(f"line\t{path}:{line}\n")
        for (path, line, column, kind), count in sorted(branch_hits.items()):
            if count == 0:
                handle.write(f"branch\t{path}:{line}\tcolumn {column}\t{kind}\n")

    lines = (sum(1 for count in line_hits.values() if count), len(line_hits))
    branches = (sum(1 for count in branch_hits.values() if count), len(branch_hits))
    print(f"excluded: {len(line_excluded)} lines and {len(branch_excluded)} branches "
          f"by {len(exclusions)} entries of {args.exclusions}")

    print("cover points:")
    for name in sorted(covers):
        print(f"  {'hit' if covers[name] else 'missed':6} {name} ({covers[name]})")
    if not covers:
        problems.append("no cover points in the data")
    for name in sorted(covers):
        if covers[name] == 0:
            problems.append(f"cover point missed: {name}")
    finish(problems, lines, branches, covers, args.target)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def finish(problems, lines, branches, covers, target):
    if lines is not None:
        print(f"line coverage: {lines[0]} of {lines[1]} lines, {percent(*lines):.2f}% "
              f"(target {target:g}%)")
        print(f"branch coverage: {branches[0]} of {branches[1]} branches, "
              f"{percent(*branches):.2f}% (target {target:g}%)")
        if lines[1] == 0 or percent(*lines) < target:
            problems.append(f"line coverage below {target:g}%")
        if branches[1] == 0 or percent(*branches) < target:
            problems.append(f"branch coverage below {target:g}%")
    for problem in problems:
        print(f"FAIL: {problem}")
    hit = sum(1 for count in covers.values() if count) if covers else 0
    figures = ""
    if lines is not None:
        figures = (f"lines {percent(*lines):.2f}%, branches {percent(*branches):.2f}%, "
                   f"cover points {hit} of {len(covers)} hit")
    else:
        figures = "no figures"
    print(f"coverage: {figures}, {'failed' if problems else 'passed'}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
