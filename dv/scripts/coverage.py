#!/usr/bin/env python3
"""Merge the tests' coverage and judge it"""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

MERGE_TOOL = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")


def fail(message):
    print(f"coverage: {message}")
    return 1


def parse_args():
    parser = argparse.ArgumentParser(description="Merge and judge line, branch and cover point coverage")
    parser.add_argument("--work", required=True, help="folder holding one subfolder per test")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--rtl", required=True, help="RTL folder whose files are counted")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--target", type=float, required=True, help="percent of lines and of branches")
    parser.add_argument("--results", required=True, help="folder for one verdict file per cover point")
    parser.add_argument("--large-only", help="list of the lines and branches that only the large build reaches")
    parser.add_argument("--write-large-only", action="store_true",
                        help="write that list from a run with every build counting lines, instead of judging")
    parser.add_argument("--large-tests", nargs="*", default=[], help="tests of the large build")
    parser.add_argument("--large-work", help="folder of the large build's tests when writing the list")
    parser.add_argument("tests", nargs="+")
    return parser.parse_args()


# Read exclusions: FILE | TEXT | REASON, one a line
def read_exclusions(path):
    exclusions = []
    errors = 0
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split(" | ")]
            if len(fields) != 3 or not all(fields):
                print(f"coverage: {path}:{number}: expected FILE | TEXT | REASON")
                errors += 1
                continue
            exclusions.append({"file": fields[0], "text": fields[1], "reason": fields[2], "used": 0})
    return exclusions, errors


# Read the cover point list: NAME and its meaning, one a line
def read_cover_points(path):
    names = []
    with open(path) as handle:
        for raw in handle:
            line = raw.strip()
            if line and not line.startswith("#"):
                names.append(line.split()[0])
    return names


# Parse one merged data file into points
def read_points(path):
    points = []
    bad = 0
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                bad += 1
                print(f"coverage: unparsed line in {path}: {line[:120]!r}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                bad += 1
                print(f"coverage: point without file, line or type in {path}: {line[:120]!r}")
                continue
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points, bad


# Expand a point's line set such as "4-5,8"
def point_lines(point):
    lines = {int(point["l"])}
    for part in point.get("S", "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Report the stored list of lines and branches that only the large build reaches. Each is
# counted as missed in this run unless another test reached it.
def report_large_only(path, lines, branches):
    try:
        with open(path) as handle:
            entries = [raw.rstrip("\n") for raw in handle]
    except OSError:
        return fail(f"missing {path}")
    header = [entry for entry in entries if entry.startswith("#")]
    items = [entry for entry in entries if entry and not entry.startswith("#")]
    print("coverage: lines and branches come from the small and formal builds and the unit tests, and")
    print("coverage: the large build's top-level tests count cover points only")
    for entry in header:
        print(f"coverage: {entry.lstrip('# ')}")
    print(f"coverage: {len(items)} lines and branches were reached only by the large build:")
    missing = 0
    for entry in items:
        name, _, rest = entry.partition(":")
        number, _, text = rest.partition(":")
        if not number.isdigit():
            missing += 1
            print(f"coverage: unparsed line in {path}: {entry!r}")
            continue
        number = int(number)
        if text.strip().startswith("branch "):
            hit = any(key[0] == number and value for key, value in branches.get(name, {}).items())
        else:
            hit = lines.get(name, {}).get(number, False)
        print(f"  {entry}{'  (also reached here)' if hit else ''}")
    return 1 if missing else 0


# Write the lines and branches that the large build's tests reach and no other test does
def write_large_only(args, files, count_code, describe):
    large = set(args.large_tests)
    sets = {True: [], False: []}
    for path in files:
        test = os.path.basename(os.path.dirname(path))
        points, bad = read_points(path)
        if bad:
            return fail(f"{bad} lines of {path} could not be parsed")
        sets[test in large].append(points)
    if not sets[True] or not sets[False]:
        return fail("need the data of large-build tests and of the other tests")
    counted = {}
    for key, groups in sets.items():
        counted[key] = count_code([point for points in groups for point in points])
    large_lines, large_branches, _ = counted[True]
    other_lines, other_branches, _ = counted[False]
    found = []
    for name in sorted(large_lines):
        for number in sorted(large_lines[name]):
            if large_lines[name][number] and not other_lines.get(name, {}).get(number, False):
                found.append(describe(name, number))
    for name in sorted(large_branches):
        for key in sorted(large_branches[name]):
            if large_branches[name][key] and not other_branches.get(name, {}).get(key, False):
                found.append(describe(name, key[0], key[1], key[2]))
    commit = subprocess.run(["git", "log", "-1", "--format=%h %cd", "--date=short"],
                            stdout=subprocess.PIPE, stderr=subprocess.DEVNULL, text=True).stdout.strip()
    with open(args.large_only, "w") as handle:
        handle.write("# Lines and branches that only the large build's tests reach. Generated by\n")
        handle.write(f"# make coverage-large-only on commit {commit or 'unknown'}\n")
        for entry in found:
            handle.write(entry + "\n")
    print(f"coverage: {len(found)} lines and branches only the large build reaches, written to {args.large_only}")
    return 0


def main():
    args = parse_args()
    root = os.getcwd()
    rtl = os.path.relpath(os.path.realpath(args.rtl), root)
    macros = os.path.join(rtl, "macros") + os.sep
    os.makedirs(args.out, exist_ok=True)
    status = 0

    # Collect every test's data
    files = []
    for test in args.tests:
        work = args.work
        if args.write_large_only and args.large_work and test in args.large_tests:
            work = args.large_work
        path = os.path.join(work, test, "coverage.dat")
        if os.path.isfile(path) and os.path.getsize(path) > 0:
            files.append(path)
        else:
            status |= fail(f"missing {path}")
    print(f"coverage: {len(files)} of {len(args.tests)} tests left coverage data")
    if not files:
        return fail("nothing to merge")

    # Merge with Verilator's tool
    merged = os.path.join(args.out, "merged.dat")
    print(f"coverage: merging into {merged}")
    result = subprocess.run([MERGE_TOOL, "--write", merged, "--write-info",
                             os.path.join(args.out, "coverage.info")] + files,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        print(result.stdout)
        return fail(f"{MERGE_TOOL} failed with status {result.returncode}")

    points, bad = read_points(merged)
    if bad:
        status |= fail(f"{bad} lines of {merged} could not be parsed")
    if not points:
        return fail(f"{merged} holds no points")

    exclusions, errors = read_exclusions(args.exclusions)
    if errors:
        status |= fail(f"{errors} malformed lines in {args.exclusions}")
    source_cache = {}

    def source_line(name, number):
        if name not in source_cache:
            try:
                with open(name) as handle:
                    source_cache[name] = handle.read().split("\n")
            except OSError:
                source_cache[name] = []
        text = source_cache[name]
        return text[number - 1] if 0 < number <= len(text) else ""

    # A rule whose text opens a block covers the block: a function to its endfunction, and an
    # `ifdef or `ifndef to its `endif
    def rule_matches(exclusion, name, number):
        text = exclusion["text"]
        if exclusion["file"] != name:
            return False
        if text.startswith("function "):
            block_end = "endfunction"
        elif text.startswith("`ifdef") or text.startswith("`ifndef"):
            block_end = "`endif"
        else:
            return text in source_line(name, number)
        for start in range(number, 0, -1):
            line = source_line(name, start)
            if text in line:
                return True
            if start < number and block_end in line:
                return False
        return False

    def excluded(name, number):
        for exclusion in exclusions:
            if rule_matches(exclusion, name, number):
                exclusion["used"] += 1
                return True
        return False

    # Sum lines and branches per RTL file, a line or branch hit when any instance hit it
    def count_code(points):
        lines = defaultdict(dict)
        branches = defaultdict(dict)
        user = defaultdict(int)
        for point in points:
            kind = point["t"]
            if kind == "user":
                name = point.get("o") or point.get("h", "").split(".")[-1]
                user[name] += point["count"]
                continue
            name = os.path.relpath(os.path.realpath(point["f"]), root)
            if not name.startswith(rtl + os.sep) or name.startswith(macros):
                continue
            hit = point["count"] > 0
            if kind == "branch" or (kind == "line" and point.get("o") == "case"):
                number = int(point["l"])
                if not excluded(name, number):
                    key = (number, point.get("n", ""), point.get("o", ""))
                    branches[name][key] = branches[name].get(key, False) or hit
            if kind in ("line", "branch"):
                for number in point_lines(point):
                    if not excluded(name, number):
                        lines[name][number] = lines[name].get(number, False) or hit
        return lines, branches, user

    def describe(name, number, column=None, comment=None):
        if column is None:
            return f"{name}:{number}: {source_line(name, number).strip()}"
        return f"{name}:{number}: branch {comment} at column {column}"

    if args.write_large_only:
        if status:
            return fail("not writing the list, because some data is missing")
        return write_large_only(args, files, count_code, describe)

    lines, branches, user = count_code(points)

    for exclusion in exclusions:
        if exclusion["used"] == 0:
            status |= fail(f"exclusion matches no point: {exclusion['file']} | {exclusion['text']}")

    # Report per file and in total
    report = []
    total = [0, 0, 0, 0]
    header = f"{'File':40} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}"
    report.append(header)
    report.append("-" * len(header))
    below = []
    for name in sorted(set(lines) | set(branches)):
        line_hit = sum(lines[name].values())
        line_all = len(lines[name])
        branch_hit = sum(branches[name].values())
        branch_all = len(branches[name])
        total = [total[0] + line_hit, total[1] + line_all, total[2] + branch_hit, total[3] + branch_all]
        line_pct = 100.0 * line_hit / line_all if line_all else 100.0
        branch_pct = 100.0 * branch_hit / branch_all if branch_all else 100.0
        mark = ""
        if line_pct < args.target or branch_pct < args.target:
            mark = "  below target"
            below.append(name)
        report.append(f"{name:40} {line_hit:6}/{line_all:<6} {line_pct:6.1f} {branch_hit:6}/{branch_all:<6} "
                      f"{branch_pct:6.1f}{mark}")
    line_pct = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_pct = 100.0 * total[2] / total[3] if total[3] else 0.0
    report.append("-" * len(header))
    report.append(f"{'Total':40} {total[0]:6}/{total[1]:<6} {line_pct:6.1f} {total[2]:6}/{total[3]:<6} "
                  f"{branch_pct:6.1f}")
    print("\n".join(report))

    # List what was missed, for the test writer
    with open(os.path.join(args.out, "missed.txt"), "w") as handle:
        for name in sorted(lines):
            missed = sorted(number for number, hit in lines[name].items() if not hit)
            for number in missed:
                handle.write(f"{name}:{number}: {source_line(name, number).strip()}\n")
        for name in sorted(branches):
            for (number, column, comment), hit in sorted(branches[name].items()):
                if not hit:
                    handle.write(f"{name}:{number}: branch {comment} at column {column}\n")
    print(f"coverage: lines and branches missed are listed in {os.path.join(args.out, 'missed.txt')}")

    # Name what only the large build reaches, since its top-level tests count no lines here
    if args.large_only:
        status |= report_large_only(args.large_only, lines, branches)

    if total[1] == 0 or total[3] == 0:
        status |= fail("no RTL line or branch was counted")
    if line_pct < args.target:
        status |= fail(f"lines at {line_pct:.1f} % are below {args.target:g} %")
    if branch_pct < args.target:
        status |= fail(f"branches at {branch_pct:.1f} % are below {args.target:g} %")
    if below:
        print(f"coverage: {len(below)} files below {args.target:g} %: {' '.join(below)}")

    # Judge the cover points
    names = read_cover_points(args.cover_points)
    if not names:
        status |= fail(f"no cover points listed in {args.cover_points}")
    # Give each cover point a verdict of its own, so one can be listed as a known failure
    hit = 0
    os.makedirs(args.results, exist_ok=True)
    for name in names:
        if name not in user:
            verdict = f"FAIL cover_{name} (not in the data)"
        elif user[name] == 0:
            verdict = f"FAIL cover_{name} (never hit)"
        else:
            hit += 1
            verdict = f"PASS cover_{name}"
            print(f"coverage: cover point {name} hit {user[name]} times")
        if verdict.startswith("FAIL"):
            print(f"coverage: cover point {name} was never hit")
        with open(os.path.join(args.results, f"cover_{name}"), "w") as handle:
            handle.write(verdict + "\n")
    for name in sorted(set(user) - set(names)):
        status |= fail(f"cover point {name} is not listed in {args.cover_points}")
    print(f"coverage: {hit} of {len(names)} cover points hit")

    # Name the tests that hit each cover point
    hits = defaultdict(list)
    for path in files:
        test = os.path.basename(os.path.dirname(path))
        test_points, _ = read_points(path)
        for point in test_points:
            if point["t"] == "user" and point["count"] > 0:
                name = point.get("o") or point.get("h", "").split(".")[-1]
                if test not in hits[name]:
                    hits[name].append(test)
    with open(os.path.join(args.out, "cover_tests.txt"), "w") as handle:
        for name in names:
            handle.write(f"{name}: {' '.join(sorted(hits[name])) or 'none'}\n")
    print(f"coverage: the tests that hit each cover point are listed in {os.path.join(args.out, 'cover_tests.txt')}")

    if status == 0:
        print("coverage: target met")
    return status


if __name__ == "__main__":
    sys.exit(main())
