#!/usr/bin/env python3
# =============================================================================
# vbuild.py : Verilator build that keeps unchanged objects
# =============================================================================
"""Verilate into an object folder and compile only what changed.

Usage: vbuild.py [--opt LEVEL] [--verilator PROGRAM] -- VERILATOR_ARGUMENTS

The arguments are those of a Verilator --binary build, with -Mdir and -o.
Verilator rewrites every generated file, so a file whose content is the same
as before gets its old time back and make keeps its object. The Verilator
runtime objects are compiled once per compile command and copied from
build/vlt_runtime into every folder that uses the same command.

LEVEL (-O0 unless VBUILD_OPT says otherwise) applies to the model code that
runs every cycle. Code that runs once is compiled at -O0, and the runtime,
which is compiled only once, at -O1.
"""

import hashlib
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RUNTIME = ROOT / "build" / "vlt_runtime"
GENERATED = (".cpp", ".h", ".mk", ".dat", ".d")
DEFAULT_OPT = "-O0"
SLOW_OPT = "-O0"
RUNTIME_OPT = "-O1"


def jobs(value):
    count = int(value)
    if count > 0:
        return count
    return len(os.sched_getaffinity(0))


def parse(argv):
    opt = os.environ.get("VBUILD_OPT", DEFAULT_OPT)
    program = "verilator"
    while argv and argv[0] in ("--opt", "--verilator"):
        if argv[0] == "--opt":
            opt = argv[1]
        else:
            program = argv[1]
        argv = argv[2:]
    if argv and argv[0] == "--":
        argv = argv[1:]

    # Verilate only, make runs here
    args, make_flags, mdir, top, prefix, build_jobs = [], [], None, None, None, 0
    i = 0
    while i < len(argv):
        word = argv[i]
        value = argv[i + 1] if i + 1 < len(argv) else None
        if word == "--binary":
            args += ["--main", "--exe", "--timing"]
        elif word == "--build":
            pass
        elif word == "-MAKEFLAGS":
            make_flags += value.split()
            i += 1
        elif word in ("-Mdir", "--Mdir"):
            mdir = value
            args += [word, value]
            i += 1
        elif word == "--top-module":
            top = value
            args += [word, value]
            i += 1
        elif word == "--prefix":
            prefix = value
            args += [word, value]
            i += 1
        elif word in ("-j", "--build-jobs"):
            build_jobs = jobs(value)
            args += ["-j", value] if word == "-j" else []
            i += 1
        else:
            args.append(word)
        i += 1
    if mdir is None or (top is None and prefix is None):
        sys.exit("vbuild.py: -Mdir and --top-module are required")
    return (program, opt, args, make_flags, Path(mdir), prefix or f"V{top}",
            build_jobs or jobs(0))


def digest(path):
    return hashlib.sha1(path.read_bytes()).hexdigest()


def snapshot(mdir):
    files = {}
    for path in mdir.iterdir():
        if path.is_file() and path.suffix in GENERATED:
            files[path.name] = (digest(path), path.stat().st_mtime_ns)
    return files


def keep_times(mdir, before):
    kept = 0
    for name, (sha, mtime) in before.items():
        path = mdir / name
        if path.is_file() and digest(path) == sha:
            os.utime(path, ns=(mtime, mtime))
            kept += 1
    return kept


def global_objects(mdir, prefix):
    names = []
    collect = False
    for line in (mdir / f"{prefix}_classes.mk").read_text().splitlines():
        if line.startswith("VM_GLOBAL_FAST") or line.startswith("VM_GLOBAL_SLOW"):
            collect = True
            continue
        if collect:
            word = line.strip().rstrip("\\").strip()
            if word:
                names.append(f"{word}.o")
            if not line.rstrip().endswith("\\"):
                collect = False
    return names


def make_command(mdir, prefix, opt, make_flags, count):
    return ["make", "--no-print-directory", "-C", str(mdir), "-f", f"{prefix}.mk", f"-j{count}",
            f"OPT_FAST={opt}", f"OPT_SLOW={SLOW_OPT}", f"OPT_GLOBAL={RUNTIME_OPT}"] + make_flags


def runtime_key(base, objects):
    # The dry run prints the compile command of each runtime object, which
    # holds every define and flag that the object depends on.
    dry = subprocess.run(base + ["-B", "-n"] + objects, capture_output=True, text=True)
    if dry.returncode != 0:
        return None
    text = "\n".join(l for l in dry.stdout.splitlines() if "Entering" not in l
                     and "Leaving" not in l)
    return hashlib.sha1(text.encode()).hexdigest()[:16]


def main():
    program, opt, args, make_flags, mdir, prefix, count = parse(sys.argv[1:])
    mdir.mkdir(parents=True, exist_ok=True)

    # Objects of another optimization level or make setting are dropped.
    stamp = mdir / "vbuild.stamp"
    setting = " ".join([opt, SLOW_OPT, RUNTIME_OPT] + make_flags)
    if not stamp.exists() or stamp.read_text() != setting:
        for path in mdir.iterdir():
            if path.is_file() and path.suffix in (".o", ".gch", ".a"):
                path.unlink()
    stamp.write_text(setting)

    # Verilate, then give unchanged files their old times
    before = snapshot(mdir)
    # Verilator may skip a run whose inputs look unchanged by its own record,
    # which names files outside a copied tree, so it always runs here.
    verilate = subprocess.run([program, "--no-skip-identical"] + args)
    if verilate.returncode != 0:
        print(f"vbuild: build of {mdir} failed", flush=True)
        return verilate.returncode
    kept = keep_times(mdir, before)
    print(f"vbuild: {kept} of {len(snapshot(mdir))} generated files unchanged")

    # Runtime objects from the shared folder
    base = make_command(mdir, prefix, opt, make_flags, count)
    objects = global_objects(mdir, prefix)
    key = runtime_key(base, objects) if objects else None
    cached = RUNTIME / key if key else None
    if cached and cached.is_dir():
        for name in objects:
            if not (mdir / name).exists() and (cached / name).exists():
                shutil.copy2(cached / name, mdir / name)
                os.utime(mdir / name)

    build = subprocess.run(base)
    if build.returncode != 0:
        print(f"vbuild: build of {mdir} failed", flush=True)
        return build.returncode

    if cached and not cached.is_dir() and all((mdir / n).exists() for n in objects):
        RUNTIME.mkdir(parents=True, exist_ok=True)
        staging = Path(tempfile.mkdtemp(dir=RUNTIME))
        for name in objects:
            shutil.copy2(mdir / name, staging / name)
        try:
            staging.rename(cached)
        except OSError:
            shutil.rmtree(staging)
    return 0


if __name__ == "__main__":
    sys.exit(main())
