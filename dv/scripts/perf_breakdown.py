#!/usr/bin/env python3
"""Cycle breakdown of a probed test run"""

import re
import sys


def parse_counts(text):
    return {key: int(value) for key, value in re.findall(r"(\w+)=(\d+)", text)}


def main():
    if len(sys.argv) != 2:
        print("usage: perf_breakdown.py LOG", file=sys.stderr)
        return 2
    with open(sys.argv[1], encoding="utf-8") as handle:
        lines = handle.read().splitlines()

    window = None
    top = {}
    banks = {}
    for line in lines:
        match = re.search(r"measuring cycles (\d+) to (\d+)", line)
        if match:
            window = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.match(r"perf bank (\S+) cycle (\d+) (.*)", line)
        if match:
            banks.setdefault(int(match.group(2)), {})[match.group(1)] = parse_counts(match.group(3))
            continue
        match = re.match(r"perf cycle (\d+) (.*)", line)
        if match:
            top[int(match.group(1))] = parse_counts(match.group(2))
    if window is None:
        print("no measured window in the log", file=sys.stderr)
        return 1
    if not top:
        print("no probe lines in the log, run with +perf=N", file=sys.stderr)
        return 1

    # Take the widest probe interval inside the window and sum the banks
    first = min((c for c in top if c >= window[0]), default=None)
    last = max((c for c in top if c <= window[1]), default=None)
    if first is None or last is None or last <= first:
        print("no two probe lines inside the window %d to %d" % window, file=sys.stderr)
        return 1
    span = last - first
    print("window cycles %d to %d, probe lines %d to %d (%d cycles)" % (window + (first, last, span)))

    for key in top[last]:
        delta = top[last][key] - top[first][key]
        print("  %-24s %8d  %.4f a cycle" % (key, delta, delta / span))
    if first in banks and last in banks:
        total = {}
        for name, counts in banks[last].items():
            for key, value in counts.items():
                total[key] = total.get(key, 0) + value - banks[first][name][key]
        print("  banks, summed over %d" % len(banks[last]))
        for key, delta in total.items():
            print("  %-24s %8d  %.4f a cycle" % (key, delta, delta / span))
    return 0


if __name__ == "__main__":
    sys.exit(main())
