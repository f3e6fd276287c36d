#!/usr/bin/env python3
# =============================================================================
# cov_report.py : merge coverage data and report it per unit
# =============================================================================
"""Merge the coverage files of make coverage and report them per RTL unit.

Line figures count source lines. Verilator gives each of its line and branch
points the source lines of the statements that it covers (key S), and a line
is covered when a point that lists it was hit. Branch figures count its
branch points (t=branch, both arms of every if) together with the line
points of the arms of a case and of an else-if chain (o=case, o=elsif).
Points that differ only in their hierarchy, such as one module in two builds,
are folded into one point that is covered when either is.
"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["ingest", "common", "sched", "engine", "host", "dump", "loop", "meas", "acq", "top",
         "pkg", "if"]
TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
RTL = re.compile(r"(?:^|/)rtl/([a-z]+)/([\w.]+\.sv)$")


def fail(message):
    print(f"coverage report: {message}")
    sys.exit(1)


def check_runs(data, targets):
    files = []
    for target in targets:
        folder = data / target
        if not (folder / "status").exists():
            fail(f"{target} did not run")
        runs = sorted(folder.glob("*.dat"))
        if not runs:
            fail(f"{target} wrote no coverage file")
        for run in runs:
            text = run.read_text(errors="replace")
            if not text.startswith(HEADER):
                fail(f"{run} is empty or not a coverage file (a run that did not finish)")
        status = (folder / "status").read_text().strip()
        note = "" if status == "0" else f", target exit {status}, see {folder}/test.log"
        print(f"{target:12} {len(runs):3} runs{note}")
        files += runs
    return files


def parse(merged):
    points = defaultdict(int)
    spans = {}
    groups = defaultdict(int)
    lines = merged.read_text().splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{merged} has no coverage header")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            fail(f"{merged}:{number} not parsed: {line[:80]}")
        keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01") if field)
        count = int(match.group(2))
        kind = keys.get("t")
        if kind == "covergroup":
            groups[keys["h"]] += count
            continue
        if kind not in ("line", "branch", "toggle"):
            fail(f"{merged}:{number} has coverage type {kind}")
        where = RTL.search(keys["f"])
        # bound checkers, testbench and Verilator's own library are left out
        if not where or where.group(1) == "chk":
            continue
        unit = where.group(1)
        if unit not in UNITS:
            fail(f"{merged}:{number} names {keys['f']}, which is in no unit")
        if kind == "line" and keys.get("o") in ("case", "elsif"):
            kind = "branch"
        point = (unit, f"rtl/{unit}/{where.group(2)}", int(keys["l"]), keys["n"], kind,
                 keys.get("o", ""))
        points[point] += count
        if kind != "toggle":
            spans.setdefault(point, keys.get("S", ""))
    return points, spans, groups


def source_lines(points, spans):
    lines = defaultdict(bool)
    for point, span in spans.items():
        unit, path = point[:2]
        for part in filter(None, span.split(",")):
            first, _, last = part.partition("-")
            for number in range(int(first), int(last or first) + 1):
                lines[(unit, path, number)] |= points[point] > 0
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    files = check_runs(args.data, args.targets)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    points, spans, groups = parse(merged)
    lines = source_lines(points, spans)

    # Per unit
    totals = defaultdict(lambda: [0, 0])
    for (unit, _, _, _, kind, _), count in points.items():
        if kind != "line":
            totals[(unit, kind)][1] += 1
            totals[(unit, kind)][0] += count > 0
    for (unit, _, _), covered in lines.items():
        totals[(unit, "line")][1] += 1
        totals[(unit, "line")][0] += covered
    print(f"\n{'unit':8} {'lines':>16} {'branches':>16} {'toggles':>18}")
    empty = []
    for unit in UNITS:
        cells = []
        for kind in ("line", "branch", "toggle"):
            hit, total = totals[(unit, kind)]
            cells.append(f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-")
        if not any(totals[(unit, k)][1] for k in ("line", "branch", "toggle")):
            empty.append(unit)
        below = [k for k in ("line", "branch") if totals[(unit, k)][1]
                 and 100.0 * totals[(unit, k)][0] / totals[(unit, k)][1] < TARGET]
        mark = f"  below {TARGET:.0f} %: {', '.join(below)}" if below else ""
        print(f"{unit:8} {cells[0]:>16} {cells[1]:>16} {cells[2]:>18}{mark}")

    # Uncovered lines and branches, and covergroup bins
    with (args.out / "uncovered.txt").open("w") as out:
        for (unit, path, number), covered in sorted(lines.items()):
            if not covered:
                out.write(f"{unit:7} {path}:{number} line\n")
        for (unit, path, line, column, kind, comment), count in sorted(points.items()):
            if count == 0 and kind == "branch":
                out.write(f"{unit:7} {path}:{line}:{column} branch {comment}\n")
    with (args.out / "bins.txt").open("w") as out:
        for name, count in sorted(groups.items()):
            out.write(f"{count:10} {name}\n")
    hit = sum(1 for c in groups.values() if c)
    print(f"\ncovergroup bins: {hit} of {len(groups)} hit, see {args.out}/bins.txt")
    print(f"uncovered lines and branches: {args.out}/uncovered.txt")
    if empty:
        fail(f"no coverage data for {', '.join(empty)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
