#!/usr/bin/env python3
"""Layout results table"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        header = re.fullmatch(r"==== (.+)", line.strip())
        if header:
            current = header.group(1)
            sections[current] = {}
            continue
        if not line.strip():
            continue
        entry = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if current is None or entry is None:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        sections[current][entry.group(1)] = float(entry.group(2))
    if "end" not in sections:
        raise ReportError(f"{path}: cut off before its end marker")
    return sections


def field(sections, path, section, name):
    if section not in sections:
        raise ReportError(f"{path}: no section '{section}'")
    if name not in sections[section]:
        raise ReportError(f"{path}: no '{name}' in section '{section}'")
    return sections[section][name]


def count_violations(path):
    # The router writes a type, a source and a box line for each violation, and an empty file
    # when none is left
    if not path.is_file():
        raise ReportError(f"missing router DRC report {path}")
    patterns = (
        re.compile(r"violation type: \S.*"),
        re.compile(r"srcs:( \S+)*"),
        re.compile(r"bbox = \(-?[\d.]+, -?[\d.]+\) - \(-?[\d.]+, -?[\d.]+\) on Layer \S+"),
    )
    count = 0
    expected = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        if not patterns[expected].fullmatch(stripped):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if expected == 0:
            count += 1
        expected = (expected + 1) % len(patterns)
    if expected != 0:
        raise ReportError(f"{path}: cut off inside a violation")
    return count


def read_run_time(path):
    if not path.is_file():
        raise ReportError(f"missing run time {path}")
    match = re.fullmatch(r"run time (\d+) s", path.read_text().strip())
    if match is None:
        raise ReportError(f"{path}: cannot parse '{path.read_text().strip()}'")
    return int(match.group(1))


def read_equiv(path, netlist):
    if not path.is_file():
        return None, None
    # A proof older than the routed netlist belongs to an earlier layout
    if not netlist.is_file() or path.stat().st_mtime < netlist.stat().st_mtime:
        return None, None
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        values[key] = value
    if "exit" not in values or not values["exit"].lstrip("-").isdigit():
        raise ReportError(f"{path}: no exit status")
    if not values.get("seconds", "").isdigit():
        raise ReportError(f"{path}: no run time")
    return int(values["exit"]), int(values["seconds"])


def read_run(work_dir, nickname, equiv_dir):
    reports = work_dir / "reports" / "asap7" / nickname / "base"
    signoff = reports / "6_signoff.rpt"
    sections = read_sections(signoff)
    run = {
        "cells": int(field(sections, signoff, "cells", "cells")),
        "macros": int(field(sections, signoff, "cells", "macros")),
        "area": field(sections, signoff, "cells", "area"),
        "unrouted": int(field(sections, signoff, "routing", "unrouted")),
        "drc": count_violations(reports / "5_route_drc.rpt"),
        "seconds": read_run_time(work_dir / "time.txt"),
    }
    for corner in CORNERS:
        run[f"setup {corner}"] = field(sections, signoff, f"timing {corner}", "setup")
        run[f"hold {corner}"] = field(sections, signoff, f"timing {corner}", "hold")
    netlist = work_dir / "results" / "asap7" / nickname / "base" / "6_final.v"
    run["equiv"], run["equiv seconds"] = (
        read_equiv(equiv_dir / nickname / "summary.txt", netlist) if equiv_dir else (None, None))
    return run


def judge(run, need_equiv):
    faults = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if run[f"{check} {corner}"] < 0:
                faults.append(f"{check} slack at {corner}")
    if run["unrouted"]:
        faults.append("unrouted nets")
    if run["drc"]:
        faults.append("DRC violations")
    if need_equiv and run["equiv"] != 0:
        faults.append("no equivalence proof")
    return faults


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr-dir", type=Path, required=True)
    parser.add_argument("--equiv-dir", type=Path)
    parser.add_argument("--need-equiv", action="store_true")
    parser.add_argument("runs", nargs="+", help="layout folders named TOP_buildN")
    options = parser.parse_args()

    columns = ["run", "cells", "macros", "area um2"]
    columns += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
    columns += ["unrouted", "DRC", "equiv", "layout s", "equiv s", "verdict"]
    rows = []
    failed = False
    for nickname in options.runs:
        try:
            run = read_run(options.pnr_dir / nickname, nickname, options.equiv_dir)
        except ReportError as error:
            print(f"FAIL {nickname}: {error}")
            rows.append([nickname] + ["?"] * (len(columns) - 2) + ["FAIL"])
            failed = True
            continue
        faults = judge(run, options.need_equiv)
        failed = failed or bool(faults)
        for fault in faults:
            print(f"FAIL {nickname}: {fault}")
        equiv = {None: "not run", 0: "proved"}.get(run["equiv"], f"exit {run['equiv']}")
        row = [nickname, f"{run['cells']:,}", str(run["macros"]), f"{run['area']:,.0f}"]
        row += [f"{run[f'{check} {corner}']:.1f}" for corner in CORNERS for check in ("setup", "hold")]
        row += [str(run["unrouted"]), str(run["drc"]), equiv, str(run["seconds"])]
        row += ["--" if run["equiv seconds"] is None else str(run["equiv seconds"])]
        row += ["FAIL" if faults else "PASS"]
        rows.append(row)

    widths = [max(len(column), *(len(row[index]) for row in rows)) for index, column in enumerate(columns)]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    for row in rows:
        print("  ".join(value.ljust(width) for value, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
