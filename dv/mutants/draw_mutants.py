#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw RTL lines and faults for the mutant table
# =============================================================================
"""Draw mutant lines with shuf and append them to dv/mutants/mutants.tsv.

Lines are shared between the units by their number of candidate lines, and
half of each unit's share is drawn from control logic. Every fault comes from
the fixed operator list below. Rows already in the table are kept, and a new
draw only adds rows, numbered after the last one.

A unit takes part once its folders hold RTL and its test target is defined
in dv/unit/<unit>/<unit>.mk. With --units only the named units draw, so a
unit that joins later gets its own share without new rows for the others.
With --since only lines added or changed since that git revision are drawn,
so a change to the RTL can get rows of its own.
Lines that an earlier row already took, by position or by text, are not drawn
again.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

UNITS = {
    "ingest": (["rtl/ingest", "rtl/common"], "unit_ingest"),
    "sched": (["rtl/sched"], "unit_sched"),
    "engine": (["rtl/engine"], "unit_engine"),
    "host": (["rtl/host"], "unit_host"),
    "dump": (["rtl/dump"], "unit_dump"),
    "loop": (["rtl/loop"], "unit_loop"),
    "meas": (["rtl/meas"], "unit_meas"),
    "acq": (["rtl/acq"], "unit_acq"),
}


def present(unit):
    """A unit draws when it has RTL and a test target."""
    dirs, target = UNITS[unit]
    has_rtl = any(any((ROOT / folder).glob("*.sv")) for folder in dirs)
    makefile = ROOT / "dv" / "unit" / unit / f"{unit}.mk"
    has_test = makefile.exists() and re.search(rf"^{target}\s*:", makefile.read_text(), re.M)
    return has_rtl and bool(has_test)

# operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r"(?<=\w|\)|\]) \+ (?=\w|\(|\{)", " - "),
    ("sub_to_add", r"(?<=\w|\)|\]) - (?=\w|\(|\{)", " + "),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<=]) < (?!=)", " <= "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?=\w|\()", ""),
    ("xor_to_or", r"(?<=\w|\)|\]) \^ (?=\w|\()", " | "),
]

CONTROL = re.compile(
    r"\b(if|else|case|state|valid|ready|req|gnt|done|stop|enable|busy|pending|"
    r"live|full|empty|grant|issue|start|end|flip|ack|err|we|en)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"logic|typedef|assert|assume|cover|\$|wb_\w+\s+#|\.|\)|for\s*\()")

# elaboration-time guards and generate selections are not logic
STRUCTURE = re.compile(r"begin\s*:\s*g_|\$error|\$fatal")


def candidates(unit):
    dirs, _ = UNITS[unit]
    rows = []
    for folder in dirs:
        for path in sorted((ROOT / folder).glob("*.sv")):
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(code) or STRUCTURE.search(code):
                    continue
                ops = [op for op in OPERATORS if re.search(op[1], code)]
                if ops:
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((str(path.relative_to(ROOT)), number, text, kind, ops))
    return rows


def changed_lines(revision):
    """Lines of the working tree added or changed since a git revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", text).groups()
            count = 1 if count is None else int(count)
            lines.setdefault(path, set()).update(range(int(start), int(start) + count))
    return lines


def shuf(items, count, seed):
    """Pick count items with shuf and a fixed random source."""
    if count <= 0 or not items:
        return []
    source = ROOT / "build" / "mutants" / f"random_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(bytes((seed * 7919 + i * 104729) % 251 for i in range(1 << 16)))
    lines = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=lines, capture_output=True, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def shares(sizes, total):
    whole = sum(sizes.values())
    raw = {u: total * n / whole for u, n in sizes.items()}
    out = {u: int(v) for u, v in raw.items()}
    for u in sorted(raw, key=lambda u: raw[u] - out[u], reverse=True)[: total - sum(out.values())]:
        out[u] += 1
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", default="", help="comma-separated units to draw for")
    parser.add_argument("--since", default="", help="draw only lines changed since this revision")
    args = parser.parse_args()

    chosen = [u for u in filter(None, args.units.split(","))] or list(UNITS)
    unknown = [u for u in chosen if u not in UNITS]
    if unknown:
        sys.exit(f"unknown units: {', '.join(unknown)}")
    missing = [u for u in chosen if not present(u)]
    if args.units and missing:
        sys.exit(f"units without RTL or test target: {', '.join(missing)}")
    chosen = [u for u in chosen if u not in missing]

    existing = []
    if TABLE.exists():
        existing = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    taken = {tuple(l.split("\t")[2:4]) for l in existing}
    taken_text = {(l.split("\t")[2], l.split("\t")[6]) for l in existing}

    pools = {u: [c for c in candidates(u) if (c[0], str(c[1])) not in taken
                 and (c[0], c[2].strip()) not in taken_text] for u in chosen}
    if args.since:
        changed = changed_lines(args.since)
        pools = {u: [c for c in pool if c[1] in changed.get(c[0], ())]
                 for u, pool in pools.items()}
        pools = {u: pool for u, pool in pools.items() if pool}
        if not pools:
            sys.exit(f"no candidate line changed since {args.since}")
    share = shares({u: len(p) for u, p in pools.items()}, args.count)

    rows = []
    for unit, pool in pools.items():
        control = [c for c in pool if c[3] == "control"]
        data = [c for c in pool if c[3] == "data"]
        # half from control lines, the rest from data lines when control runs short
        want = min(share[unit] - share[unit] // 2, len(control))
        picked = shuf(control, want, args.seed) + shuf(data, share[unit] - want, args.seed + 1)
        for path, number, text, kind, ops in picked:
            op = shuf(ops, 1, args.seed + number)[0]
            new = re.sub(op[1], op[2], text, count=1)
            rows.append((unit, kind, path, str(number), op[0], text.strip(), new.strip(),
                         UNITS[unit][1]))

    next_id = 1 + max([int(l.split("\t")[0][1:]) for l in existing] or [0])
    header = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of the\n"
              "# RTL to show that the named test catches it. The product is never changed.\n"
              "# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n")
    with TABLE.open("w") as out:
        out.write(header)
        for line in existing:
            out.write(line + "\n")
        for i, (unit, kind, path, number, op, old, new, test) in enumerate(rows):
            out.write("\t".join([f"M{next_id + i:02d}", unit, path, number, kind, op, old, new,
                                 test]) + "\n")
    print(f"{len(rows)} rows added, {len(existing) + len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
