#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the rows of dv/mutants/mutants.tsv.

Each mutant is applied to a copy of the repository under build/mutants and
the row's test target runs there. A failing test kills the mutant. A mutant
whose copy does not lint is reported as not building, and a wall-clock
time-out is not a kill. With --ci only the units listed in
dv/mutants/ci_units.txt run, a row that dv/mutants/waivers.txt lists is not
run again, and the run fails on any other survivor or time-out.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"


def read_list(path):
    if not path.exists():
        return {}
    out = {}
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            out[key] = reason.strip()
    return out


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            fields = line.split("\t")
            yield dict(zip(["id", "unit", "file", "line", "kind", "op", "old", "new", "test"],
                           fields))


def copy_repo(dest):
    if dest.exists():
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    shutil.copytree(ROOT, dest, ignore=ignore)


def run_one(row, timeout):
    dest = WORK / row["id"]
    copy_repo(dest)
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--top-module", "wb_gnss_top",
                           "-f", "rtl/large.f"], cwd=dest, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "no build", lint.stdout[-2000:] + lint.stderr[-2000:]

    # A first pass runs one build and one seed of the test. Only a mutant that
    # survives it runs the whole test, so a survivor has met every case.
    log = ""
    for quick in (True, False):
        env = dict(os.environ, MAKEFLAGS="")
        command = ["make", "--no-print-directory", row["test"]] + (["UNIT_QUICK=1"] if quick else [])
        try:
            test = subprocess.run(command, cwd=dest, env=env, capture_output=True, text=True,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            return row["id"], "time-out", log[-2000:]
        log = test.stdout + test.stderr
        # a compile error names a line and a column, a failing simulation does not
        if re.search(r"%Error(-\w+)?: \S+:\d+:\d+:", log):
            return row["id"], "no build", log[-2000:]
        if test.returncode != 0:
            return row["id"], "killed", log[-2000:]
    return row["id"], "survived", log[-2000:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    args = parser.parse_args()

    units = read_list(ROOT / "dv" / "mutants" / "ci_units.txt") if args.ci else None
    waivers = read_list(ROOT / "dv" / "mutants" / "waivers.txt")
    ids = set(filter(None, args.ids.split(",")))
    todo = [r for r in rows() if (units is None or r["unit"] in units) and (not ids or r["id"] in ids)]
    WORK.mkdir(parents=True, exist_ok=True)

    # In CI a waived row is decided already and is not run again.
    results = {r["id"]: "waived" for r in todo if args.ci and r["id"] in waivers}
    run = [r for r in todo if r["id"] not in results]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, log in pool.map(lambda r: run_one(r, args.timeout), run):
            results[ident] = verdict
            (WORK / f"{ident}.log").write_text(log)

    bad = 0
    for row in todo:
        verdict = results[row["id"]]
        note = ""
        if verdict == "waived":
            note = f" ({waivers[row['id']]})"
        elif verdict in ("survived", "time-out"):
            if row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            else:
                bad += 1
        print(f"{row['id']:4} {row['unit']:7} {verdict:9} {row['test']:12} {row['file']}:{row['line']}"
              f"{note}")
    killed = sum(1 for v in results.values() if v == "killed")
    print(f"{killed} killed, {len(todo) - killed} not killed, {bad} unwaived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
