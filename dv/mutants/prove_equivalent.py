#!/usr/bin/env python3
# =============================================================================
# prove_equivalent.py : eqy proof that a mutant changes no output
# =============================================================================
"""Prove mutants of dv/mutants/mutants.tsv equivalent to the design with eqy.

A mutant is proved by dv/mutants/eqy/<id>.eqy, an eqy configuration with the
placeholders @GOLD_FILES@ and @GATE_FILES@ for its file lists and @NAME@ for
each parameter of a build, and dv/mutants/eqy/<id>.f, the sources it reads.
The gold design is the repository, the gate design a copy of the same sources
with the row applied to its file. The proof runs on every build in BUILDS and
prints one PASS or FAIL line per build.

A proof passes only if eqy exits with 0, reports every partition proved and
names every entity that the configuration names. A time-out, a missing tool,
a row whose line cannot be found or any other outcome fails it.
"""

import argparse
import os
import re
import shutil
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

ROOT = run_mutants.ROOT
PROOFS = ROOT / "dv" / "mutants" / "eqy"

# top-level parameters of each build
BUILDS = {
    "large": {"NUM_CHANNELS": 64, "NUM_ARMS": 6, "NUM_BANDS": 2, "CODE_SLOTS": 36},
    "small": {"NUM_CHANNELS": 16, "NUM_ARMS": 3, "NUM_BANDS": 1, "CODE_SLOTS": 16},
}


def proved_ids():
    return sorted(path.stem for path in PROOFS.glob("*.eqy"))


def sources(ident):
    out = []
    for line in (PROOFS / f"{ident}.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            out.append(line)
    return out


def write_gate(row, gate_dir):
    """The row's file with the mutant applied, or None if its line is gone."""
    text = (ROOT / row["file"]).read_text()
    lines = text.splitlines(keepends=True)
    index = run_mutants.find_line(row, lines)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutated = "".join(lines)
    if mutated == text:
        return None
    gate_dir.mkdir(parents=True, exist_ok=True)
    path = gate_dir / Path(row["file"]).name
    path.write_text(mutated)
    return path


def prove(ident, build, out, jobs, timeout):
    name = f"mutant_eqy_{ident}_{build}"
    row = next((r for r in run_mutants.rows() if r["id"] == ident), None)
    if row is None:
        return name, f"{ident} is not a row of {run_mutants.TABLE.name}"

    work = out / ident / build
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    gate_file = write_gate(row, work / "gate")
    if gate_file is None:
        return name, f"line {row['line']} of {row['file']} not found"

    files = sources(ident)
    if row["file"] not in files:
        return name, f"{row['file']} is not read by {ident}.f"
    gold = [str(ROOT / f) for f in files]
    gate = [str(gate_file) if f == row["file"] else str(ROOT / f) for f in files]
    (work / "gold.f").write_text("\n".join(gold) + "\n")
    (work / "gate.f").write_text("\n".join(gate) + "\n")

    config = (PROOFS / f"{ident}.eqy").read_text()
    config = config.replace("@GOLD_FILES@", str(work / "gold.f"))
    config = config.replace("@GATE_FILES@", str(work / "gate.f"))
    for key, value in BUILDS[build].items():
        config = config.replace(f"@{key}@", str(value))
    left = sorted(set(re.findall(r"@\w+@", config)))
    if left:
        return name, f"no value for {', '.join(left)}"
    (work / f"{ident}.eqy").write_text(config)

    if shutil.which("eqy") is None:
        return name, "eqy not found"
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / "eqy"), str(work / f"{ident}.eqy")]
    # the runner's helper stops eqy and its solvers together on a time-out
    code, log = run_mutants.run_make(command, work, dict(os.environ), timeout)
    if code is None:
        return name, f"time-out after {timeout} s"
    (work / "eqy.log").write_text(log)

    # An entity that the configuration names but the design lacks would
    # leave the proof weaker than written, so it fails the proof.
    if re.search(r"Cannot find", log):
        return name, "a name in the configuration matches nothing, see eqy.log"
    if code != 0 or "DONE (PASS" not in log:
        return name, f"eqy did not prove the designs equivalent (exit {code}), see eqy.log"

    # every partition must have a strategy that proved it
    listing = work / "eqy" / "partition.list"
    if not listing.exists():
        return name, "eqy wrote no partition list"
    partitions = listing.read_text().split("\n")
    names = [line.split()[1] for line in partitions if line.strip()]
    proved = [n for n in names
              if any(p.read_text().split()[:1] == ["PASS"]
                     for p in (work / "eqy" / "strategies" / n).glob("*/status"))]
    if not names or len(proved) != len(names):
        return name, f"{len(names) - len(proved)} of {len(names)} partitions not proved"
    return name, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="row ids, every proof if none")
    parser.add_argument("--out", default=str(ROOT / "build" / "mutant_eqy"))
    parser.add_argument("--builds", default=",".join(BUILDS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    sys.stdout.reconfigure(line_buffering=True)

    ids = args.ids or proved_ids()
    builds = [b for b in args.builds.split(",") if b]
    unknown = [b for b in builds if b not in BUILDS]
    missing = [i for i in ids if not (PROOFS / f"{i}.eqy").exists()]
    if not ids or unknown or missing:
        print(f"nothing to prove: ids {ids or 'none'}, unknown builds {unknown}, "
              f"no configuration for {missing}")
        print("FAIL mutant_eqy")
        return 1

    passed = failed = 0
    for ident in ids:
        for build in builds:
            name, error = prove(ident, build, Path(args.out), args.jobs, args.timeout)
            if error:
                failed += 1
                print(f"FAIL {name} ({error})")
            else:
                passed += 1
                print(f"PASS {name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
