#!/usr/bin/python3
# ============================================================================
# pa_coverage.py : merge and check the coverage of the last make test
# ============================================================================
import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER_NAME = re.compile(r"\b(pa_\w+)\.(c_\w+)\b")
SIMULATES = re.compile(r"\bmake -s unit NAME=|\brun_case\.sh (?!--build)")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# ============================================================================
# Inputs
# ============================================================================
def expected_files(test_list, out):
    """Data file of every test in the list that runs a simulation model."""
    files = {}
    with open(test_list) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            command = " ".join(fields[1:])
            if SIMULATES.search(command):
                files[fields[0]] = os.path.join(out, fields[0], "coverage.dat")
    return files


def read_points(path):
    """Points of one data file as {key fields: count}, or an error text."""
    with open(path, errors="replace") as handle:
        text = handle.read()
    lines = text.split("\n")
    if not lines[0].startswith("# SystemC::Coverage"):
        return None, "no coverage header"
    if not text.endswith("\n"):
        return None, "truncated"
    points = {}
    for number, line in enumerate(lines[1:-1], 2):
        match = POINT.match(line)
        if not match:
            return None, f"line {number} not understood"
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points[match.group(1)] = (fields, int(match.group(2)))
    if not points:
        return None, "no points"
    return points, None


def read_exclusions(path, root):
    """Rows of (file, first line, last line, text, reason). The text must
    match one line, and a function header covers the function to its end."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 3 or not all(parts):
                fail(f"{path} line {number}: expected 'file | source text | reason'")
            source, text, reason = parts
            with open(os.path.join(root, source)) as handle_src:
                lines = handle_src.read().split("\n")
            hits = [n for n, src in enumerate(lines, 1) if text in src]
            if len(hits) != 1:
                fail(f"{path} line {number}: '{text}' is on {len(hits)} lines of {source}")
            first = last = hits[0]
            if re.search(r"\bfunction\b", lines[first - 1]):
                while last < len(lines) and "endfunction" not in lines[last - 1]:
                    last += 1
            rows.append((source, first, last, text, reason))
    return rows


# ============================================================================
# Report
# ============================================================================
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--plan", default="doc/test_plan.rst")
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    os.makedirs(args.work, exist_ok=True)

    if not os.path.isfile(os.path.join(args.out, "times.tsv")):
        fail(f"no make test run in {args.out}, run make test first")

    # Data files of the last run
    files = expected_files(args.tests, args.out)
    per_test = {}
    problems = []
    for test, path in sorted(files.items()):
        if not os.path.isfile(path):
            problems.append(f"{test}: {path} is missing")
            continue
        points, error = read_points(path)
        if error:
            problems.append(f"{test}: {path} {error}")
            continue
        per_test[test] = points
    for problem in problems:
        print(f"coverage: {problem}")
    if problems:
        fail(f"{len(problems)} of {len(files)} data files missing or unreadable")
    print(f"coverage: {len(files)} data files read")

    merged = os.path.join(args.work, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + sorted(
        files.values()), capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail("verilator_coverage could not merge the data files")
    merged_points, error = read_points(merged)
    if error:
        fail(f"{merged} {error}")

    # Code points of rtl/, one per source position whatever the model
    code = {}
    covers = defaultdict(int)
    for key, (fields, count) in merged_points.items():
        kind = fields.get("t")
        if kind == "user":
            module = fields.get("page", "").split("/")[-1].split("__")[0]
            covers[(module, fields.get("o"))] += count
            continue
        if kind not in ("line", "branch"):
            continue
        source = os.path.relpath(os.path.join(root, fields["f"]), root)
        if not source.startswith("rtl/"):
            continue
        position = (source, int(fields["l"]), fields["n"], kind, fields.get("o", ""))
        if position in code:
            code[position][1] += count
        else:
            code[position] = [key, count]

    # Exclusions
    excluded = set()
    for source, first, last, text, reason in read_exclusions(args.exclusions, root):
        matched = [p for p in code if p[0] == source and first <= p[1] <= last]
        if not matched:
            fail(f"exclusion {source}:{first} '{text}' matches no coverage point")
        hits = sum(code[p][1] for p in matched)
        print(f"coverage: excluded {len(matched)} points at {source}:{first}-{last} "
              f"(hit {hits} times): {reason}")
        excluded.update(matched)

    # Filtered database for verilator_coverage and annotation
    kept = os.path.join(args.work, "rtl.dat")
    with open(kept, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for position, (key, count) in sorted(code.items()):
            if position not in excluded:
                key = re.sub("\x01h\x02[^\x01]*", "\x01h\x02" + position[0], key)
                handle.write(f"C '{key}' {count}\n")

    table = defaultdict(lambda: [0, 0, 0, 0])
    for position, (key, count) in code.items():
        if position in excluded:
            continue
        row = table[position[0]]
        column = 0 if position[3] == "line" else 2
        row[column + 1] += 1
        row[column] += count > 0
    print()
    print(f"  {'file':34} {'line':>16} {'branch':>16}")
    total = [0, 0, 0, 0]
    for source in sorted(table):
        row = table[source]
        total = [a + b for a, b in zip(total, row)]
        print(f"  {source:34} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f} "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f"  {'total':34} {total[0]:5}/{total[1]:<5} {line_pct:5.1f} "
          f"{total[2]:5}/{total[3]:<5} {branch_pct:5.1f}")
    print()
    summary = subprocess.run(["verilator_coverage", kept], capture_output=True, text=True)
    print(summary.stdout.rstrip())
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.work, "annotate"),
                    kept], capture_output=True, text=True, cwd=root)

    # Cover points of the test plan
    with open(args.plan) as handle:
        listed = sorted(set(COVER_NAME.findall(handle.read())))
    hit_by = defaultdict(list)
    for test, points in per_test.items():
        for fields, count in points.values():
            if fields.get("t") == "user" and count:
                module = fields.get("page", "").split("/")[-1].split("__")[0]
                hit_by[(module, fields.get("o"))].append(test)
    missed = 0
    print()
    print(f"coverage: {len(listed)} cover points listed in {args.plan}")
    for point in listed:
        name = ".".join(point)
        if point not in covers:
            state = "NOT FOUND"
            missed += 1
        elif covers[point] == 0:
            state = "NOT HIT"
            missed += 1
        else:
            tests = sorted(hit_by[point])
            state = f"{covers[point]:9d}  {', '.join(tests[:3])}" + (
                f" and {len(tests) - 3} more" if len(tests) > 3 else "")
        print(f"  {name:52} {state}")

    status = 0
    if line_pct < LINE_LIMIT:
        print(f"coverage: line coverage {line_pct:.1f} % is below {LINE_LIMIT:.0f} %")
        status = 1
    if branch_pct < BRANCH_LIMIT:
        print(f"coverage: branch coverage {branch_pct:.1f} % is below {BRANCH_LIMIT:.0f} %")
        status = 1
    if missed:
        print(f"coverage: {missed} listed cover points not hit")
        status = 1
    print("coverage: passed" if status == 0 else "coverage: failed")
    return status


if __name__ == "__main__":
    sys.exit(main())
