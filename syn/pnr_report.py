#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : timing, size and run figures of laid-out blocks
# =============================================================================
import json
import re
import sys
from pathlib import Path

CLOCK_PERIOD_PS = 1667
MEMORY_LIMIT_KB = 24 * 1024 * 1024

# Steps whose log must carry a run-time line. Every other step log that has
# one is listed too.
STEPS = [
    "1_2_yosys",
    "2_1_floorplan",
    "2_2_floorplan_macro",
    "2_4_floorplan_pdn",
    "3_3_place_gp",
    "3_4_place_resized",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "5_3_fillcell",
    "6_report",
    "generate_abstract",
]

ELAPSED_RE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                        r"Peak memory: (\d+)KB\.")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_summary(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    summary = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{path}: unparsed line '{line}'")
        summary[fields[0]] = fields[1]
    for key in keys + ["clock_period_ps"]:
        if key not in summary:
            raise ReportError(f"{path}: no {key}")
    if float(summary["clock_period_ps"]) != CLOCK_PERIOD_PS:
        raise ReportError(f"{path}: clk period {summary['clock_period_ps']} ps")
    values = {}
    for key in keys:
        try:
            values[key] = None if summary[key] == "none" else float(summary[key])
        except ValueError as error:
            raise ReportError(f"{path}: {key} {summary[key]} unparsed") from error
    return values


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path}: no {key}")
        values[key] = float(metrics[key])
    return values


def read_step(path):
    if not path.is_file():
        raise ReportError(f"{path} missing")
    for line in reversed(path.read_text(errors="replace").splitlines()):
        match = ELAPSED_RE.search(line)
        if match:
            hours, minutes, seconds, memory = match.groups()
            elapsed = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            return elapsed, int(memory)
    raise ReportError(f"{path}: no run-time line")


# -----------------------------------------------------------------------------
# One block
# -----------------------------------------------------------------------------
def block_figures(work):
    block = work.name.removeprefix("pnr_")
    designs = sorted(path.name for path in (work / "logs" / "asap7").glob("*"))
    if len(designs) != 1:
        raise ReportError(f"{work}: expected one design, found {designs}")
    design = designs[0]
    logs = work / "logs" / "asap7" / design / "base"
    results = work / "results" / "asap7" / design / "base"

    setup = read_summary(work / "sta_WC" / "summary.txt", [
        "worst_setup_slack_all_clocks_ps",
        "total_negative_slack_ps",
        "worst_slack_from_registers_ps",
        "worst_slack_from_inputs_ps",
        "worst_slack_to_outputs_ps",
        "clock_insertion_ps",
    ])
    hold = read_summary(work / "sta_BC" / "summary.txt",
                        ["worst_hold_slack_ps", "total_negative_hold_slack_ps"])
    # a block with the ADC clock is signed off on its domain and both crossings
    clocks = read_summary(work / "sta_WC" / "summary.txt", ["clock_count"])["clock_count"]
    if clocks not in (1, 2):
        raise ReportError(f"{work.name}: {clocks:.0f} clocks, the flow times clk and adc_clk")
    if clocks == 2:
        crossings = read_summary(work / "sta_WC" / "summary.txt", [
            "adc_domain_slack_ps",
            "crossing_into_core_slack_ps",
            "crossing_out_of_core_slack_ps",
        ])
        adc_hold = read_summary(work / "sta_BC" / "summary.txt",
                                ["adc_domain_hold_slack_ps"])
    final = read_metrics(logs / "6_report.json", [
        "finish__clock__skew__setup",
        "finish__design__instance__count",
        "finish__design__instance__count__macros",
        "finish__design__instance__utilization",
        "finish__design__core__area",
    ])
    route = read_metrics(logs / "5_2_route.json", [
        "detailedroute__route__drc_errors",
        "detailedroute__antenna__violating__nets",
    ])
    names = sorted(set(STEPS) | {path.stem for path in logs.glob("*.log")
                                 if not path.stem.endswith(".tmp")})
    steps = [(name, *read_step(logs / f"{name}.log")) for name in names]
    # the abstract is one LEF and a Liberty model per corner
    for name in (f"{design}.lef", f"{design}_WC.lib", f"{design}_BC.lib"):
        if not (results / name).is_file():
            raise ReportError(f"{results / name} missing")

    figures = [
        ("Setup WNS at WC (ps)", setup["worst_setup_slack_all_clocks_ps"], ">= 0"),
        ("Setup TNS at WC (ps)", setup["total_negative_slack_ps"], None),
        ("  from registers (ps)", setup["worst_slack_from_registers_ps"], None),
        ("  from inputs (ps)", setup["worst_slack_from_inputs_ps"], None),
        ("  to outputs (ps)", setup["worst_slack_to_outputs_ps"], None),
        ("Hold WNS at BC (ps)", hold["worst_hold_slack_ps"], ">= 0"),
        ("Hold TNS at BC (ps)", hold["total_negative_hold_slack_ps"], None),
    ]
    if clocks == 2:
        figures += [
            ("ADC setup WNS at WC (ps)", crossings["adc_domain_slack_ps"], ">= 0"),
            ("ADC to core at WC (ps)", crossings["crossing_into_core_slack_ps"], ">= 0"),
            ("Core to ADC at WC (ps)", crossings["crossing_out_of_core_slack_ps"], ">= 0"),
            ("ADC hold WNS at BC (ps)", adc_hold["adc_domain_hold_slack_ps"], ">= 0"),
        ]
    figures += [
        ("Clock skew (ps)", final["finish__clock__skew__setup"], None),
        ("Clock insertion at WC (ps)", setup["clock_insertion_ps"], None),
        ("Cells", final["finish__design__instance__count"], None),
        ("Macros", final["finish__design__instance__count__macros"], None),
        ("Utilization (%)", 100 * final["finish__design__instance__utilization"], None),
        ("Core area (um2)", final["finish__design__core__area"], None),
        ("DRC violations", route["detailedroute__route__drc_errors"], "== 0"),
        ("Antenna violations", route["detailedroute__antenna__violating__nets"], "== 0"),
    ]
    return block, figures, steps


def misses(figures, steps):
    found = []
    for name, value, target in figures:
        if target and value is None:
            found.append(f"{name} not measured")
        elif target == ">= 0" and value < 0:
            found.append(f"{name} {value:.1f}")
        if target == "== 0" and value != 0:
            found.append(f"{name} {value:.0f}")
    for step, _, memory in steps:
        if memory > MEMORY_LIMIT_KB:
            found.append(f"{step} peak memory {memory / 1048576:.1f} GB")
    return found


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main(works):
    failures = []
    for work in map(Path, works):
        try:
            block, figures, steps = block_figures(work)
        except ReportError as error:
            failures.append(f"{work.name}: {error}")
            continue

        print(f"== {block}")
        for name, value, target in figures:
            if value is None:
                text = "none"
            elif value != int(value):
                text = f"{value:,.1f}"
            else:
                text = f"{value:,.0f}"
            print(f"  {name:<24} {text:>12}  {target or ''}")
        print(f"  {'Step':<24} {'Time (s)':>12}  Peak memory (GB)")
        for step, elapsed, memory in steps:
            print(f"  {step:<24} {elapsed:>12,.0f}  {memory / 1048576:.1f}")
        total = sum(elapsed for _, elapsed, _ in steps)
        print(f"  {'total':<24} {total:>12,.0f}  {max(m for _, _, m in steps) / 1048576:.1f}")
        failures += [f"{block}: {miss}" for miss in misses(figures, steps)]

    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        print("usage: pnr_report.py BUILD_DIR...", file=sys.stderr)
        sys.exit(2)
    sys.exit(main(sys.argv[1:]))
