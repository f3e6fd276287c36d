#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run every unit and top-level test, one summary line
# =============================================================================
"""Run the test targets and print 'N passed, M failed'.

A target that is listed in dv/known_issues.txt may fail without failing the
run, and its failure is printed as known. Any other failure, a missing target
or a time-out fails the run. Targets run side by side, as many as there are
processors (--jobs or WB_TEST_JOBS to change), and their results are printed
in the order of the list. The wall and processor time of every target and
top-level case are written to build/logs/times.txt, longest first.
"""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# make target, wall-clock time-out in seconds; the time-outs hold with every
# target sharing two processors. Each top-level case has its own limit of
# processor time, so the time-out of test_top only backs it up, and it leaves
# room for a machine that other jobs load.
TARGETS = [
    ("unit_ingest", 900),
    ("unit_sched", 900),
    ("unit_engine", 900),
    ("unit_host", 900),
    ("unit_dump", 900),
    ("unit_loop", 900),
    ("unit_meas", 900),
    ("unit_acq", 900),
    ("unit_model", 900),
    ("test_top", 3600),
    ("formal_chan_regs", 900),
    ("formal_epoch_split", 900),
    ("formal_shadow", 900),
    ("formal_sched", 2400),
    ("mutant_eqy_M09", 900),
    ("mutant_eqy_M84", 900),
]

# Targets start in this order, longest processor time first, so that short
# ones fill the processors at the end. A target not named here starts last.
FIRST = ["test_top", "unit_sched", "formal_sched", "mutant_eqy_M84", "mutant_eqy_M09",
         "unit_acq", "unit_engine", "formal_epoch_split", "unit_model", "unit_dump",
         "unit_host", "unit_meas", "unit_loop", "formal_chan_regs", "formal_shadow",
         "unit_ingest"]

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
RESULT = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)")


def known_issues():
    path = ROOT / "dv" / "known_issues.txt"
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#")[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def processors():
    return len(os.sched_getaffinity(0))


def wait_usage(proc, timeout):
    """Wait for the target and return its processor time, None after a time-out.

    The processor time is that of make and every process it waited for.
    """
    end = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            proc.returncode = os.waitstatus_to_exitcode(status)
            return usage.ru_utime + usage.ru_stime
        if time.time() > end:
            return None
        time.sleep(0.2)


def run(target, timeout, jobs):
    start = time.time()
    # The target runs in its own process group, so a time-out also stops the
    # builds and simulations that make started.
    proc = subprocess.Popen(["make", "--no-print-directory", f"-j{jobs}", "-Otarget", target],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(proc.stdout.read()))
    reader.start()
    cpu = wait_usage(proc, timeout)
    code = proc.returncode
    if cpu is None:
        os.killpg(proc.pid, signal.SIGKILL)
        _, status, usage = os.wait4(proc.pid, 0)
        # reaped here, so Popen must not wait for the number again
        proc.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        code = -1
    reader.join()
    out = "".join(chunks)
    if code == -1:
        out += f"\ntime-out after {timeout} s\n"
    log = ROOT / "build" / "logs" / f"{target}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(out)
    return out, code, time.time() - start, cpu


def case_times(names):
    """Wall and processor seconds of the named top-level cases of this run."""
    rows = []
    for name in names:
        path = ROOT / "build" / "tb_run" / name / "time"
        words = path.read_text().split() if path.exists() else []
        if len(words) == 3:
            wall, user, system = (float(w) for w in words)
            rows.append((f"test_top:{path.parent.name}", wall, user + system))
    return rows


def write_times(rows, jobs):
    """Table of every target and top-level case, longest processor time first."""
    path = ROOT / "build" / "logs" / "times.txt"
    lines = [f"# {jobs} jobs on {processors()} processors; seconds",
             f"# {'test':<44} {'wall':>8} {'processor':>10}"]
    for name, wall, cpu in sorted(rows, key=lambda r: -r[2]):
        lines.append(f"{name:<46} {wall:8.1f} {cpu:10.1f}")
    path.write_text("\n".join(lines) + "\n")


def write_case_times(run_dir):
    """Write dv/tb/top_times.txt from the time files of the cases in run_dir."""
    names = []
    for line in (ROOT / "dv" / "tests" / "top_tests.txt").read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            names.append(words[0])
    rows = []
    for name in names:
        path = Path(run_dir) / name / "time"
        words = path.read_text().split() if path.exists() else []
        if len(words) != 3:
            print(f"no time for {name} in {run_dir}")
            return 1
        rows.append((name, float(words[1]) + float(words[2])))
    rule = "# " + "=" * 77
    lines = [rule, "# top_times.txt : processor seconds of each top-level case", rule,
             "# Generated by dv/run_tests.py --write-case-times from one run of make test.",
             "# dv/tb/run_top.sh starts the longest case first and a case not listed",
             "# before all of them."]
    for name, seconds in sorted(rows, key=lambda r: -r[1]):
        lines.append(f"{name:<34} {seconds:7.1f}")
    (ROOT / "dv" / "tb" / "top_times.txt").write_text("\n".join(lines) + "\n")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("WB_TEST_JOBS", "0")) or processors())
    parser.add_argument("--write-case-times", metavar="RUN_DIR", nargs="?",
                        const=str(ROOT / "build" / "tb_run"),
                        help="write dv/tb/top_times.txt from the top-level runs in RUN_DIR "
                             "and run nothing")
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)
    if args.write_case_times:
        return write_case_times(args.write_case_times)

    known = known_issues()
    passed = failed = known_failed = 0
    order = sorted(TARGETS, key=lambda t: FIRST.index(t[0]) if t[0] in FIRST else len(FIRST))
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    futures = {target: pool.submit(run, target, timeout, max(1, args.jobs))
               for target, timeout in order}
    times = []
    top_cases = []
    for target, _ in TARGETS:
        out, code, seconds, cpu = futures[target].result()
        times.append((target, seconds, cpu))
        cases = [m.groups() for m in map(RESULT.match, out.splitlines()) if m]
        if target == "test_top":
            top_cases = [name for _, name in cases]
        summary = [m for m in map(SUMMARY.match, out.splitlines()) if m]
        if cases:
            for verdict, name in cases:
                if verdict == "PASS":
                    passed += 1
                    print(f"PASS  {target}:{name}")
                elif name in known or f"{target}:{name}" in known:
                    known_failed += 1
                    print(f"KNOWN {target}:{name}")
                else:
                    failed += 1
                    print(f"FAIL  {target}:{name}")
            if code != 0 and not any(v == "FAIL" for v, _ in cases):
                failed += 1
                print(f"FAIL  {target} (exit {code}, see build/logs/{target}.log)")
        elif summary:
            good, bad = (int(x) for x in summary[-1].groups())
            passed += good
            if bad or code != 0:
                if target in known:
                    known_failed += max(bad, 1)
                    print(f"KNOWN {target} ({bad} failed)")
                else:
                    failed += max(bad, 1)
                    print(f"FAIL  {target} ({bad} failed, exit {code}, see build/logs/{target}.log)")
            else:
                print(f"PASS  {target} ({good} tests)")
        elif code == 0:
            failed += 1
            print(f"FAIL  {target} (no test results in its output)")
        elif target in known:
            known_failed += 1
            print(f"KNOWN {target} (exit {code})")
        else:
            failed += 1
            print(f"FAIL  {target} (exit {code}, see build/logs/{target}.log)")
        print(f"      {target}: {seconds:.0f} s, {cpu:.0f} s of processor time")
    pool.shutdown()
    write_times(times + case_times(top_cases), args.jobs)
    if known_failed:
        print(f"{known_failed} known failures, listed in dv/known_issues.txt")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
