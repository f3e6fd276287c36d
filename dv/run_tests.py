#!/usr/bin/env python3
# =============================================================================
# run_tests.py : run every unit and top-level test, one summary line
# =============================================================================
"""Run the test targets and print 'N passed, M failed'.

A target that is listed in dv/known_issues.txt may fail without failing the
run, and its failure is printed as known. Any other failure, a missing target
or a time-out fails the run.
"""

import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# make target, time-out in seconds
TARGETS = [
    ("unit_ingest", 300),
    ("unit_sched", 300),
    ("unit_engine", 300),
    ("unit_host", 300),
    ("unit_dump", 300),
    ("unit_acq", 300),
    ("unit_model", 300),
    ("test_top", 900),
]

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


def run(target, timeout):
    start = time.time()
    try:
        proc = subprocess.run(["make", "--no-print-directory", target], cwd=ROOT,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout)
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        out += f"\ntime-out after {timeout} s\n"
        code = -1
    log = ROOT / "build" / "logs" / f"{target}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(out)
    return out, code, time.time() - start


def main():
    known = known_issues()
    passed = failed = known_failed = 0
    for target, timeout in TARGETS:
        out, code, seconds = run(target, timeout)
        cases = [m.groups() for m in map(RESULT.match, out.splitlines()) if m]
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
        print(f"      {target}: {seconds:.0f} s")
    if known_failed:
        print(f"{known_failed} known failures, listed in dv/known_issues.txt")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
