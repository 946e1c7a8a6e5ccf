#!/usr/bin/env python3
"""List the wall and CPU time of every test and build of the last run"""

import argparse
import glob
import os
import re
import sys


def main():
    parser = argparse.ArgumentParser(description="Times of the last make test")
    parser.add_argument("--build", default="build", help="build folder of the run")
    parser.add_argument("--cores", type=int, nargs="*", default=[8, 2])
    args = parser.parse_args()

    # Read the TIME lines that run_check.sh writes into each log
    rows = []
    pattern = re.compile(r"^TIME (build|run) wall ([0-9.]+) cpu ([0-9.]+)$")
    for log in sorted(glob.glob(os.path.join(args.build, "work", "*", "*.log"))):
        name = os.path.basename(os.path.dirname(log))
        stages = {}
        with open(log, errors="replace") as handle:
            for line in handle:
                match = pattern.match(line.strip())
                if match:
                    stages[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        if stages:
            rows.append((name, stages.get("build", (0.0, 0.0)), stages.get("run", (0.0, 0.0))))

    # Add the shared testbench builds
    # Each line of build.time is a stage: its name, wall, user and system seconds
    for path in sorted(glob.glob(os.path.join(args.build, "tb_*", "build.time"))):
        name = os.path.basename(os.path.dirname(path))
        wall = cpu = 0.0
        finished = False
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) != 4:
                    continue
                wall += float(fields[1])
                cpu += float(fields[2]) + float(fields[3])
                finished = fields[0] in ("compile", "build")
        if not finished:
            print(f"test_times: {path} holds no time, so its build did not finish")
            continue
        rows.append((name + " (build)", (wall, cpu), (0.0, 0.0)))

    if not rows:
        print(f"test_times: no timed logs under {args.build}")
        return 1

    # Print the longest first
    rows.sort(key=lambda row: row[1][1] + row[2][1], reverse=True)
    print(f"{'Check':44} {'build wall':>10} {'build cpu':>10} {'run wall':>10} {'run cpu':>10}")
    total_cpu = 0.0
    longest = 0.0
    for name, build, run in rows:
        print(f"{name:44} {build[0]:10.1f} {build[1]:10.1f} {run[0]:10.1f} {run[1]:10.1f}")
        total_cpu += build[1] + run[1]
        longest = max(longest, build[0] + run[0])
    print(f"{len(rows)} checks, {total_cpu:.0f} s of CPU time in all, longest single check {longest:.0f} s of wall time")
    for cores in args.cores:
        print(f"on {cores} cores: about {total_cpu / cores:.0f} s of CPU time a core")
    return 0


if __name__ == "__main__":
    sys.exit(main())
