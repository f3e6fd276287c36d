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

The exclusions are the rows of the table "Coverage exclusions" of
doc/test_plan.rst, each a file, a line range and a reason. An excluded line
and the branch points that start on it leave both counts. A row without a
reason, or one that matches no point, fails the report.
"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

# wb_gnss_top holds only instances and the packages only declarations, so
# neither has a line or branch point.
UNITS = ["ingest", "common", "sched", "engine", "host", "dump", "loop", "meas", "acq", "if"]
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


def exclusions(plan):
    rows = []
    text = plan.read_text().splitlines()
    try:
        start = next(i for i, l in enumerate(text) if "table:: Coverage exclusions" in l)
    except StopIteration:
        fail(f"{plan} has no table of coverage exclusions")
    rules = 0
    for line in text[start + 1:]:
        if re.match(r"^\s+=+ ", line):
            rules += 1
            if rules == 3:
                break
            continue
        if rules != 2 or not line.strip():
            continue
        match = re.match(r"^\s+(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if match:
            rows.append([match.group(1), int(match.group(2)),
                         int(match.group(3) or match.group(2)), 0])
        elif not re.match(r"^\s{20,}\S", line):
            fail(f"exclusion row not parsed: {line.strip()}")
    return rows


def excluded(rows, path, number):
    for row in rows:
        if row[0] == path and row[1] <= number <= row[2]:
            row[3] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--plan", type=Path, default=Path("doc/test_plan.rst"))
    parser.add_argument("targets", nargs="+")
    args = parser.parse_args()

    files = check_runs(args.data, args.targets)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)
    points, spans, groups = parse(merged)
    lines = source_lines(points, spans)
    rows = exclusions(args.plan)

    # Per unit, before and after the exclusions
    totals = defaultdict(lambda: [0, 0, 0, 0])
    kept_points, kept_lines = {}, {}
    for point, count in points.items():
        unit, path, number, _, kind, _ = point
        if kind == "line":
            continue
        out = kind == "branch" and excluded(rows, path, number)
        totals[(unit, kind)][1] += 1
        totals[(unit, kind)][0] += count > 0
        if not out:
            kept_points[point] = count
            totals[(unit, kind)][3] += 1
            totals[(unit, kind)][2] += count > 0
    for line, covered in lines.items():
        unit, path, number = line
        totals[(unit, "line")][1] += 1
        totals[(unit, "line")][0] += covered
        if not excluded(rows, path, number):
            kept_lines[line] = covered
            totals[(unit, "line")][3] += 1
            totals[(unit, "line")][2] += covered
    stale = [f"{r[0]}:{r[1]}-{r[2]}" for r in rows if r[3] == 0]
    if stale:
        fail(f"exclusions that match no point: {', '.join(stale)}")

    def cell(unit, kind, net):
        hit, total = totals[(unit, kind)][2:] if net else totals[(unit, kind)][:2]
        return f"{hit}/{total} {100.0 * hit / total:5.1f}%" if total else "-"

    empty = []
    print(f"\n{'unit':8} {'lines':>16} {'branches':>16} {'toggles':>18}   "
          f"{'lines, net':>16} {'branches, net':>16}")
    for unit in UNITS:
        if not any(totals[(unit, k)][1] for k in ("line", "branch", "toggle")):
            empty.append(unit)
        below = [k for k in ("line", "branch") if totals[(unit, k)][3]
                 and 100.0 * totals[(unit, k)][2] / totals[(unit, k)][3] < TARGET]
        mark = f"  below {TARGET:.0f} %: {', '.join(below)}" if below else ""
        print(f"{unit:8} {cell(unit, 'line', 0):>16} {cell(unit, 'branch', 0):>16} "
              f"{cell(unit, 'toggle', 0):>18}   {cell(unit, 'line', 1):>16} "
              f"{cell(unit, 'branch', 1):>16}{mark}")
    print("net: after the exclusions of doc/test_plan.rst")
    points, lines = kept_points, kept_lines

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
