#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the rows of dv/mutants/mutants.tsv.

Each mutant is applied to a copy of the repository under build/mutants and
the row's test target runs there. A failing test kills the mutant. A mutant
whose copy does not elaborate in slang, or whose test does not compile, is
reported as not building, and a wall-clock time-out is not a kill. With --ci only the units listed in
dv/mutants/ci_units.txt run, a row that dv/mutants/waivers.txt lists is not
run again, and the run fails on any other survivor, time-out or row that
does not build.

A row with an eqy configuration in dv/mutants/eqy is proved equivalent by
dv/mutants/prove_equivalent.py instead of being run against its test. With
--ci the proof is not repeated, because `make test` runs it as
`make mutant_eqy_<id>`. A row may not be both waived and proved.

A row names its line by number and text. When the number no longer holds
that text, the line is found by its text, and among equal lines by its rank
in the file as it was when the row was added. A row whose line cannot be
found is reported as gone and fails the run.

Before the mutants, every test target in use runs its first pass on the
unchanged repository, which must pass. Its build folder, build/<target>, is
then copied into each mutant's copy, so a mutant recompiles only the files
that its change touches.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from timed_run import run_timed  # noqa: E402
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


def copy_repo(dest, test):
    if dest.exists():
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    shutil.copytree(ROOT, dest, ignore=ignore)

    # Times are kept, so make and dv/vbuild.py see only the mutated file as new.
    for name in (test, "vlt_runtime"):
        built = ROOT / "build" / name
        if built.is_dir():
            shutil.copytree(built, dest / "build" / name, symlinks=True,
                            ignore=shutil.ignore_patterns("*.log"))


def drawn_text(row):
    """The file as it was in the commit that added the row, if git has it."""
    try:
        commit = subprocess.run(
            ["git", "log", "--reverse", "--format=%H", "-S", f"{row['id']}\t{row['unit']}\t",
             "--", f":/{TABLE.relative_to(ROOT)}"],
            cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
        if not commit:
            return None
        return subprocess.run(["git", "show", f"{commit[0]}:{row['file']}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return None


def find_line(row, lines):
    """Index of the row's line in the current file, or None."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    same = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(same) == 1:
        return same[0]
    if not same:
        return None
    drawn = drawn_text(row)
    if drawn is None:
        return None
    old_lines = drawn.splitlines()
    if index >= len(old_lines) or old_lines[index].strip() != row["old"]:
        return None
    rank = sum(1 for text in old_lines[:index] if text.strip() == row["old"])
    old_count = sum(1 for text in old_lines if text.strip() == row["old"])
    return same[rank] if old_count == len(same) else None


BUILD_FAILED = re.compile(r"^vbuild: build of \S+ failed$", re.M)

# processor seconds of every make run, by mutant or test, over every thread
USAGE = {}
USAGE_LOCK = threading.Lock()


def run_make(command, cwd, env, timeout, account=None):
    code, out, cpu = run_timed(command, cwd, env, timeout)
    if account:
        with USAGE_LOCK:
            USAGE[account] = USAGE.get(account, 0.0) + cpu
    if code is None:
        return None, ""
    return code, out


def unlisted_failures(test, log):
    """Case failures of a test that dv/known_issues.txt does not list."""
    known = read_list(ROOT / "dv" / "known_issues.txt")
    names = re.findall(r"^FAIL\s+(\S+)", log, re.M)
    return [n for n in names if n not in known and f"{test}:{n}" not in known]


def first_pass(test, timeout):
    """Run the first pass of a test target on the unchanged repository."""
    env = dict(os.environ, MAKEFLAGS="")
    start = time.time()
    code, out = run_make(["make", "--no-print-directory", test, "UNIT_QUICK=1"], ROOT, env,
                         timeout, f"first pass of {test}")
    return code == 0 and not unlisted_failures(test, out), out, time.time() - start


def run_one(row, timeout, keep):
    dest = WORK / row["id"]
    start = time.time()
    try:
        return mutate_and_test(row, dest, timeout) + (time.time() - start,)
    finally:
        if not keep and dest.exists():
            shutil.rmtree(dest, ignore_errors=True)


def mutate_and_test(row, dest, timeout):
    copy_repo(dest, row["test"])
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(row, lines)
    if index is None:
        return row["id"], "line gone", ""
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # slang elaborates the large build in under a second, where a Verilator
    # lint takes several. A compile error in the unit's build is caught below.
    code, lint = run_make(["slang", "--quiet", "--top", "wb_gnss_top", "-f", "rtl/large.f"],
                          dest, dict(os.environ), timeout, row["id"])
    if code != 0:
        return row["id"], "no build", lint[-2000:]

    # A first pass runs one build and one seed of the test. Only a mutant that
    # survives it runs the whole test, so a survivor has met every case.
    log = ""
    for quick in (True, False):
        env = dict(os.environ, MAKEFLAGS="")
        command = ["make", "--no-print-directory", row["test"]] + (["UNIT_QUICK=1"] if quick else [])
        code, log = run_make(command, dest, env, timeout, row["id"])
        if code is None:
            return row["id"], "time-out", log[-2000:]
        if "No rule to make target" in log:
            return row["id"], "no test", log[-2000:]
        # A compile error names a line and a column, which a failing simulation
        # does not. A C++ compile error is caught by the line of dv/vbuild.py.
        if re.search(r"%Error(-\w+)?: \S+:\d+:\d+:", log) or BUILD_FAILED.search(log):
            return row["id"], "no build", log[-2000:]
        # some testbenches report a failing case only by its FAIL line
        if code != 0 or unlisted_failures(row["test"], log):
            return row["id"], "killed", log[-2000:]
    return row["id"], "survived", log[-2000:]


def write_times(wall):
    """Wall and processor seconds of every run, longest processor time first."""
    lines = [f"# {'run':<30} {'wall':>8} {'processor':>10}"]
    for name in sorted(wall, key=lambda n: -USAGE.get(n, 0.0)):
        lines.append(f"{name:<32} {wall[name]:8.1f} {USAGE.get(name, 0.0):10.1f}")
    (WORK / "times.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ci", action="store_true")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    units = read_list(ROOT / "dv" / "mutants" / "ci_units.txt") if args.ci else None
    waivers = read_list(ROOT / "dv" / "mutants" / "waivers.txt")
    proofs = {path.stem for path in (ROOT / "dv" / "mutants" / "eqy").glob("*.eqy")}
    both = sorted(set(waivers) & proofs)
    if both:
        print(f"rows both waived and proved: {', '.join(both)}")
        return 1
    ids = set(filter(None, args.ids.split(",")))
    todo = [r for r in rows() if (units is None or r["unit"] in units) and (not ids or r["id"] in ids)]
    if units is not None:
        empty = sorted(u for u in units if not any(r["unit"] == u for r in todo))
        if empty and not ids:
            print(f"units in ci_units.txt without rows in the table: {', '.join(empty)}")
            return 1
    WORK.mkdir(parents=True, exist_ok=True)

    # In CI a waived row is decided already and is not run again.
    results = {r["id"]: "waived" for r in todo if args.ci and r["id"] in waivers}
    took = {}

    # A proved row runs its proof rather than its test, outside CI.
    for row in todo:
        if row["id"] not in proofs:
            continue
        if args.ci:
            results[row["id"]] = "equivalent"
            continue
        start = time.time()
        code, log = run_make([sys.executable, str(ROOT / "dv" / "mutants" / "prove_equivalent.py"),
                              "--out", str(WORK / "eqy"), row["id"]], ROOT, dict(os.environ),
                             args.timeout)
        results[row["id"]] = "equivalent" if code == 0 else "unproved"
        took[row["id"]] = f"{time.time() - start:4.0f} s"
        (WORK / f"{row['id']}.log").write_text(log)
    run = [r for r in todo if r["id"] not in results]

    # Every test in use must pass unchanged before a failure can kill a mutant.
    tests = sorted({r["test"] for r in run})
    took_wall = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        checks = dict(zip(tests, pool.map(lambda t: first_pass(t, args.timeout), tests)))
    for test in tests:
        took_wall[f"first pass of {test}"] = checks[test][2]
    broken = [t for t in tests if not checks[t][0]]
    for test in tests:
        (WORK / f"{test}.log").write_text(checks[test][1])
        print(f"first pass of {test} on the unchanged repository: "
              f"{'FAIL' if test in broken else 'PASS'}")
    if broken:
        print(f"no mutant run, because {', '.join(broken)} fails unchanged")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, log, seconds in pool.map(
                lambda r: run_one(r, args.timeout, args.keep), run):
            results[ident] = verdict
            took[ident] = f"{seconds:4.0f} s"
            took_wall[ident] = seconds
            (WORK / f"{ident}.log").write_text(log)

    bad = 0
    for row in todo:
        verdict = results[row["id"]]
        note = ""
        if verdict == "waived":
            note = f" ({waivers[row['id']]})"
        elif verdict == "equivalent":
            note = f" (eqy, sequential: make mutant_eqy_{row['id']})"
        elif verdict in ("survived", "time-out", "line gone", "no test", "no build", "unproved"):
            if row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            else:
                bad += 1
        print(f"{row['id']:4} {row['unit']:7} {verdict:9} {took.get(row['id'], '-'):>6} "
              f"{row['test']:12} {row['file']}:{row['line']}{note}")
    write_times(took_wall)
    killed = sum(1 for v in results.values() if v == "killed")
    proved = sum(1 for v in results.values() if v == "equivalent")
    print(f"{killed} killed, {proved} proved equivalent, {len(todo) - killed - proved} neither, "
          f"{bad} unwaived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
