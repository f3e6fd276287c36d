#!/usr/bin/env python3
# =============================================================================
# report.py : cells, flip-flops, macros and timing of synthesized builds
# =============================================================================
import gzip
import os
import re
import sys
from collections import Counter, deque
from pathlib import Path

FLOPS_PER_CHANNEL_MAX = 32
CLOCK_PERIOD_PS = 1667
BANK_DEPTH = 64

# worst setup slack of the clock crossings and of the ADC domain
CROSSING_KEYS = ("crossing_into_core_slack_ps", "crossing_out_of_core_slack_ps",
                 "adc_domain_slack_ps")

# Per-channel banks by the hierarchy of their RAM wrapper. The data-prompt
# results stream exists only in builds with six arms.
PER_CHANNEL_BANKS = [
    ("config",                    "u_sched.u_banks.u_cfg.u_ram"),
    ("rate",                      "u_sched.u_banks.u_rate.u_ram"),
    ("dynamic",                   "u_sched.u_banks.u_dyn.u_ram"),
    ("shadow",                    "u_sched.u_banks.u_shadow.u_ram"),
    ("loop",                      "u_sched.u_banks.u_loop.u_ram"),
    ("secondary",                 "u_sched.u_banks.u_sec.u_ram"),
    ("results, tracking, half 0", "u_dump.u_track.g_half[0].u_ram"),
    ("results, tracking, half 1", "u_dump.u_track.g_half[1].u_ram"),
    ("results, data, half 0",     "u_dump.g_data.u_data.g_half[0].u_ram"),
    ("results, data, half 1",     "u_dump.g_data.u_data.g_half[1].u_ram"),
]

MACRO_RE = re.compile(r"^fake(ram7|regfile)_(\d+)x(\d+)$")
INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\(")
MACRO_TAIL_RE = re.compile(r"(\.g_macros)?\.g_row\[\d+\]\.g_col\[\d+\]\.g_\w+\.u_macro$")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Liberty cell classes
# -----------------------------------------------------------------------------
OUTPUT_PINS = {}


def liberty_classes(lib_files):
    classes = {}
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
    pin_re = re.compile(r"^\s*(pin|bus)\s*\(\s*\"?([\w$]+)")
    for lib in lib_files:
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as handle:
            cell = None
            pin = None
            for line in handle:
                match = cell_re.match(line)
                if match:
                    cell = match.group(1)
                    classes[cell] = "logic"
                    OUTPUT_PINS[cell] = set()
                    continue
                match = pin_re.match(line)
                if match and cell:
                    pin = match.group(2)
                elif cell and pin and re.match(r"^\s*direction\s*:\s*output", line):
                    OUTPUT_PINS[cell].add(pin)
                elif cell and re.match(r"^\s*ff\s*\(", line):
                    classes[cell] = "flop"
                elif cell and re.match(r"^\s*latch\s*\(", line) and not cell.startswith("ICG"):
                    classes[cell] = "latch"
                elif cell and re.match(r"^\s*memory\s*\(", line):
                    classes[cell] = "macro"
    if not classes:
        raise ReportError("no Liberty cells read")
    return classes


# -----------------------------------------------------------------------------
# Flow results
# -----------------------------------------------------------------------------
def build_paths(work):
    build = work.name.removeprefix("syn_")
    base = f"asap7/wb_gnss_{build}/base"
    paths = {
        "stat": work / "reports" / base / "synth_stat.txt",
        "netlist": work / "results" / base / "1_2_yosys.v",
        "summary": work / "sta" / "summary.txt",
        "paths": work / "sta" / "paths.tsv",
        "near": work / "sta" / "near_paths.tsv",
    }
    for name, path in paths.items():
        if not path.is_file() or path.stat().st_size == 0:
            raise ReportError(f"{build}: {name} file {path} missing")
    return build, paths


def read_stat(path, classes):
    total = None
    counts = Counter()
    lines = [line.rstrip() for line in path.read_text().splitlines()]
    # A netlist with kept modules (the port registers) is counted from the
    # totals of its design hierarchy, which include every submodule.
    marks = [n for n, line in enumerate(lines) if line.strip() == "=== design hierarchy ==="]
    if marks:
        lines = lines[marks[-1]:]
        headers = [n for n, line in enumerate(lines) if "Count including submodules" in line]
        if len(headers) < 2:
            raise ReportError(f"{path}: no cell totals in the design hierarchy")
        lines = lines[headers[1]:]
    for line in lines:
        match = re.match(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells$", line)
        if match:
            if total is not None:
                raise ReportError(f"{path}: more than one module in the statistics")
            total = int(match.group(1))
            continue
        match = re.match(r"^\s*(\d+)\s+[\d.Ee+-]+\s+(\S+)$", line)
        if match and total is not None:
            cell = match.group(2)
            # the instances of kept modules follow, and their cells are
            # already in the totals
            if cell == "submodules":
                break
            if cell not in classes:
                raise ReportError(f"{path}: cell {cell} is in no Liberty file")
            counts[cell] += int(match.group(1))
    if total is None:
        raise ReportError(f"{path}: no cell count")
    if sum(counts.values()) != total:
        raise ReportError(f"{path}: cell types add up to {sum(counts.values())}, not {total}")
    return total, counts


CONSTANT_RE = re.compile(r"\d+'[bhdo][0-9a-fA-FxXzZ_]+")
NET_RE = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\s*\[\d+(?::\d+)?\])?")
CONNECTION_RE = re.compile(r"^\.(\w+)\((.*)\),?$")


def nets_of(expression):
    nets = []
    for token in NET_RE.findall(CONSTANT_RE.sub(" ", expression)):
        match = re.match(r"^([A-Za-z_][\w$]*)\s*\[(\d+):(\d+)\]$", token)
        if match:
            high, low = int(match.group(2)), int(match.group(3))
            step = 1 if high >= low else -1
            nets += [f"{match.group(1)}[{bit}]" for bit in range(low, high + step, step)]
        else:
            nets.append(re.sub(r"\s+", "", token))
    return nets


def read_instances(path, classes):
    """Cells of the netlist with their input and output nets."""
    instances = []
    current = None
    for line in path.read_text().splitlines():
        match = INSTANCE_RE.match(line)
        if match and match.group(1) in classes:
            current = {"cell": match.group(1), "name": match.group(2).removeprefix("\\"),
                       "inputs": [], "outputs": []}
            instances.append(current)
            continue
        if current is None:
            continue
        if line.strip() == ");":
            current = None
            continue
        match = CONNECTION_RE.match(line.strip())
        if match:
            side = "outputs" if match.group(1) in OUTPUT_PINS[current["cell"]] else "inputs"
            current[side] += nets_of(match.group(2))
    return [(i["cell"], i["name"]) for i in instances], instances


def cell_units(instances):
    """Unit of every cell, by name or else by the nearest named cell it feeds.

    Logic cells lose their names in the flat netlist, so each one is counted
    in the unit of the first named register or macro found downstream of it.
    Cells that feed only output ports stay unattributed.
    """
    driver = {}
    for index, instance in enumerate(instances):
        for net in instance["outputs"]:
            driver[net] = index
    unit = [None] * len(instances)
    queue = deque()
    for index, instance in enumerate(instances):
        if not instance["name"].startswith("_"):
            unit[index] = unit_of(instance["name"], 1)
            queue.append(index)
    while queue:
        index = queue.popleft()
        for net in instances[index]["inputs"]:
            source = driver.get(net)
            if source is not None and unit[source] is None:
                unit[source] = unit[index]
                queue.append(source)
    return [u or "(unattributed)" for u in unit]


def read_summary(path):
    summary = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: unparsed line '{line}'")
        summary[fields[0]] = fields[1]
    for key in ("clock_period_ps", "worst_setup_slack_ps", "failing_endpoints", "flip_flops",
                "latches", "near_margin_ps", "near_endpoints", *CROSSING_KEYS):
        if key not in summary:
            raise ReportError(f"{path}: no {key}")
    if float(summary["clock_period_ps"]) != CLOCK_PERIOD_PS:
        raise ReportError(f"{path}: clk period {summary['clock_period_ps']} ps, "
                          f"not {CLOCK_PERIOD_PS} ps")
    return summary


def read_paths(path):
    rows = []
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("slack_ps"):
        raise ReportError(f"{path}: no header")
    for line in lines[1:]:
        fields = line.split("\t")
        if len(fields) != 4:
            raise ReportError(f"{path}: unparsed line '{line}'")
        rows.append((float(fields[0]), int(fields[1]), fields[2], fields[3]))
    return rows


# -----------------------------------------------------------------------------
# Figures of one build
# -----------------------------------------------------------------------------
def unit_of(name, levels):
    if name.startswith("_"):
        return "(unnamed)"
    parts = re.sub(r"\[\d+\]", "", name).split(".")
    return ".".join(parts[:min(levels, len(parts) - 1)]) or "(top)"


def register_group(pin):
    name = pin.rsplit("/", 1)[0]
    name = re.sub(r"\$\w+$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def analyse(work, classes):
    build, paths = build_paths(work)
    total, counts = read_stat(paths["stat"], classes)
    instances, connected = read_instances(paths["netlist"], classes)
    units = cell_units(connected)
    summary = read_summary(paths["summary"])
    # path groups come sorted one by one, so the worst of all are sorted here
    timing_paths = sorted(read_paths(paths["paths"]), key=lambda row: row[0])
    near_paths = read_paths(paths["near"])
    if len(near_paths) != int(summary["near_endpoints"]):
        raise ReportError(f"{build}: {len(near_paths)} near paths listed, timing counted "
                          f"{summary['near_endpoints']}")
    margin = float(summary["near_margin_ps"])
    if any(slack > margin for slack, _, _, _ in near_paths):
        raise ReportError(f"{build}: a listed near path has {margin} ps of slack or more")

    flops = sum(n for cell, n in counts.items() if classes[cell] == "flop")
    latches = sum(n for cell, n in counts.items() if classes[cell] == "latch")
    if flops != int(summary["flip_flops"]) or latches != int(summary["latches"]):
        raise ReportError(f"{build}: statistics give {flops} flops and {latches} latches, "
                          f"timing {summary['flip_flops']} and {summary['latches']}")
    if len(instances) != total:
        raise ReportError(f"{build}: netlist has {len(instances)} cells, statistics {total}")

    macros = [(cell, name) for cell, name in instances if MACRO_RE.match(cell)]
    if len(macros) != sum(n for cell, n in counts.items() if MACRO_RE.match(cell)):
        raise ReportError(f"{build}: macro instances disagree with the statistics")

    banks = {}
    for cell, name in macros:
        wrapper = MACRO_TAIL_RE.sub("", name)
        banks.setdefault(wrapper, []).append(cell)

    flop_units = Counter(unit_of(name, 2) for cell, name in instances if classes[cell] == "flop")
    cells_by_unit = Counter(units)
    flops_by_unit = Counter(u for (cell, _), u in zip(instances, units) if classes[cell] == "flop")

    return {
        "build": build,
        "total": total,
        "flops": flops,
        "latches": latches,
        "macros": Counter(cell for cell, _ in macros),
        "banks": banks,
        "flop_units": flop_units,
        "cell_units": cells_by_unit,
        "flop_top_units": flops_by_unit,
        "summary": summary,
        "paths": timing_paths,
        "near": near_paths,
        "margin": margin,
    }


# -----------------------------------------------------------------------------
# Printing
# -----------------------------------------------------------------------------
def table(title, header, rows):
    print(f"\n{title}")
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    for row in [header, ["-" * w for w in widths]] + rows:
        print("  " + "  ".join(str(cell).ljust(w) for cell, w in zip(row, widths)))


def check_banks(figures):
    failures = []
    rows = []
    for label, wrapper in PER_CHANNEL_BANKS:
        cells = figures["banks"].get(wrapper)
        optional = "data" in label and figures["build"] == "small"
        if not cells:
            verdict = "absent" if optional else "FAIL, no macro"
            if not optional:
                failures.append(f"{figures['build']}: {label} bank has no macro")
            rows.append([label, wrapper, "-", verdict])
            continue
        depths = {int(MACRO_RE.match(cell).group(2)) for cell in cells}
        verdict = "ok" if depths == {BANK_DEPTH} else f"FAIL, depth {sorted(depths)}"
        if verdict != "ok":
            failures.append(f"{figures['build']}: {label} bank is not {BANK_DEPTH} deep")
        rows.append([label, wrapper, f"{len(cells)} x {cells[0]}", verdict])
    return rows, failures


def main(argv):
    if len(argv) < 2:
        raise ReportError("usage: report.py BUILD_DIR...")
    lib_files = os.environ.get("WB_LIBS", "").split()
    if not lib_files:
        raise ReportError("WB_LIBS names no Liberty files")
    classes = liberty_classes(lib_files)
    results = [analyse(Path(arg), classes) for arg in argv[1:]]
    misses = []

    # cells and timing
    rows = []
    for figures in results:
        summary = figures["summary"]
        rows.append([figures["build"], figures["total"], figures["flops"], figures["latches"],
                     sum(figures["macros"].values()), summary["worst_setup_slack_ps"],
                     summary.get("worst_slack_from_registers_ps", "-"),
                     summary["failing_endpoints"], summary.get("total_negative_slack_ps", "-")])
        if figures["latches"]:
            misses.append(f"{figures['build']}: {figures['latches']} latches")
        if float(summary["worst_setup_slack_ps"]) < 0:
            misses.append(f"{figures['build']}: setup slack {summary['worst_setup_slack_ps']} ps "
                          f"at WC against {CLOCK_PERIOD_PS} ps")
        if figures["near"]:
            misses.append(f"{figures['build']}: {len(figures['near'])} endpoints under the "
                          f"{figures['margin']:.0f} ps margin before placement")
    table("Synthesis and timing at WC",
          ["build", "cells", "flops", "latches", "macros", "WNS ps", "WNS reg ps",
           "failing", "TNS ps"], rows)

    # clock crossings
    rows = []
    for figures in results:
        values = [figures["summary"][key] for key in CROSSING_KEYS]
        rows.append([figures["build"], *values])
        for key, value in zip(CROSSING_KEYS, values):
            if value == "none":
                misses.append(f"{figures['build']}: {key} not timed")
            elif float(value) < 0:
                misses.append(f"{figures['build']}: {key} {value}")
    table("Clock crossings and ADC domain at WC, worst setup slack",
          ["build", "adc_clk to clk ps", "clk to adc_clk ps", "adc_clk ps"], rows)

    # cells and flops of every instance of the top
    for figures in results:
        units = sorted(figures["cell_units"], key=lambda u: (u.startswith("("), u))
        rows = [[unit, figures["cell_units"][unit], figures["flop_top_units"][unit]]
                for unit in units]
        if sum(figures["cell_units"].values()) != figures["total"] \
                or sum(figures["flop_top_units"].values()) != figures["flops"]:
            raise ReportError(f"{figures['build']}: unit counts do not add up to the totals")
        rows.append(["total", figures["total"], figures["flops"]])
        table(f"Cells and flip-flops by unit, {figures['build']} (logic counted in the unit of "
              f"the register or macro it feeds)", ["unit", "cells", "flops"], rows)

    # flops per added channel
    by_build = {figures["build"]: figures for figures in results}
    if "large" in by_build and "large32" in by_build:
        added = (by_build["large"]["flops"] - by_build["large32"]["flops"]) / 32
        verdict = "ok" if added <= FLOPS_PER_CHANNEL_MAX else "FAIL"
        print(f"\nFlip-flops per added channel: ({by_build['large']['flops']} - "
              f"{by_build['large32']['flops']}) / 32 = {added:.2f} "
              f"(at most {FLOPS_PER_CHANNEL_MAX}) {verdict}")
        if verdict != "ok":
            misses.append(f"flip-flops per added channel {added:.2f}")
        units = sorted(set(by_build["large"]["flop_units"]) | set(by_build["large32"]["flop_units"]))
        rows = []
        for unit in units:
            at_64 = by_build["large"]["flop_units"][unit]
            at_32 = by_build["large32"]["flop_units"][unit]
            rows.append([unit, at_64, at_32, f"{(at_64 - at_32) / 32:.2f}"])
        table("Flip-flops by unit", ["unit", "large", "large32", "per channel"], rows)
    else:
        print("\nFlip-flops per added channel: not measured (needs large and large32)")

    # macros
    for figures in results:
        rows = [[cell, n] for cell, n in sorted(figures["macros"].items())]
        table(f"Macros, {figures['build']}", ["macro", "instances"], rows)
        rows = [[wrapper, len(cells), cells[0]] for wrapper, cells in sorted(figures["banks"].items())]
        table(f"Macro banks, {figures['build']}", ["hierarchy", "instances", "macro"], rows)
        rows, failures = check_banks(figures)
        table(f"Per-channel banks, {figures['build']}", ["bank", "hierarchy", "macros", "check"], rows)
        misses += failures

    # worst paths
    for figures in results:
        seen = set()
        rows = []
        for slack, depth, start, end in figures["paths"]:
            group = register_group(end)
            if group in seen:
                continue
            seen.add(group)
            rows.append([f"{slack:.1f}", depth, start, end])
            if len(rows) == 5:
                break
        table(f"Five worst endpoint groups on clk, {figures['build']}",
              ["slack ps", "depth", "startpoint", "endpoint"], rows)

        by_unit = {}
        for slack, depth, start, end in figures["paths"]:
            if slack >= 0:
                break
            unit = unit_of(end.rsplit("/", 1)[0], 2)
            count, worst, deepest = by_unit.get(unit, (0, slack, depth))
            by_unit[unit] = (count + 1, min(worst, slack), max(deepest, depth))
        if by_unit:
            rows = [[unit, n, f"{worst:.1f}", deepest]
                    for unit, (n, worst, deepest) in sorted(by_unit.items(), key=lambda item: item[1][1])]
            table(f"Failing endpoints by unit, {figures['build']} "
                  f"(of the worst {len(figures['paths'])})",
                  ["unit", "endpoints", "worst ps", "max depth"], rows)

    # every endpoint close to the clock period
    for figures in results:
        rows = [[f"{slack:.1f}", depth, start, end] for slack, depth, start, end in figures["near"]]
        table(f"Endpoints with less than {figures['margin']:.0f} ps of slack on clk, "
              f"{figures['build']} ({len(rows)})",
              ["slack ps", "depth", "startpoint", "endpoint"], rows or [["-", "-", "none", "-"]])

    print()
    if misses:
        for miss in misses:
            print(f"MISSED: {miss}")
        return 1
    print("All synthesis targets met")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main(sys.argv))
    except (ReportError, OSError, ValueError) as error:
        print(f"report: {error}", file=sys.stderr)
        sys.exit(2)
