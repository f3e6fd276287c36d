#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register header, register package and row tables
# =============================================================================
"""Write sw/wb_gnss_regs.h, rtl/pkg/wb_regs_pkg.sv and doc/rows.rst.

Row layouts are read from the packed structures of rtl/pkg/wb_pkg.sv. The
register offsets are the table below.
"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "pkg" / "wb_pkg.sv"
CFG = ROOT / "rtl" / "cfg"

# ----------------------------------------------------------------------------
# Register offsets
# ----------------------------------------------------------------------------
GLOBAL_REGS = [
    ("ID", 0x000),
    ("BUILD", 0x004),
    ("CTRL", 0x008),
    ("BAND_STATUS", 0x00C),
    ("HEAD_L1", 0x010),
    ("HEAD_L5", 0x014),
    ("THRESHOLD", 0x018),
    ("WORST_LAG", 0x01C),
    ("IRQ_STATUS", 0x020),
    ("IRQ_MASK", 0x024),
    ("ACTIVE_LO", 0x030),
    ("ACTIVE_HI", 0x034),
    ("TRACK_READY_LO", 0x040),
    ("TRACK_READY_HI", 0x044),
    ("DATA_READY_LO", 0x048),
    ("DATA_READY_HI", 0x04C),
    ("IF_L1", 0x050),
    ("IF_L5", 0x054),
]

MEAS_REGS = [
    ("MEAS_BLK", 0x000),
    ("MEAS_SAMPLE", 0x004),
    ("MEAS_CMD", 0x008),
    ("MEAS_STATUS", 0x00C),
    ("MEAS_REC", 0x1000),
    ("MEAS_REC_STRIDE", 0x020),
]

ACQ_REGS = [
    ("ACQ_CMD", 0x000),
    ("ACQ_STATUS", 0x004),
    ("ACQ_CTRL", 0x008),
    ("ACQ_START_BLK", 0x00C),
    ("ACQ_CODE_RATE", 0x010),
    ("ACQ_HYP_START", 0x014),
    ("ACQ_HYP_STEP", 0x018),
    ("ACQ_HYP_COUNT", 0x01C),
    ("ACQ_DOPP_START", 0x020),
    ("ACQ_DOPP_STEP", 0x024),
    ("ACQ_DOPP_COUNT", 0x028),
    ("ACQ_COH_LEN", 0x02C),
    ("ACQ_NONCOH", 0x030),
    ("ACQ_WINDOW", 0x034),
    ("ACQ_PERIOD", 0x038),
    ("ACQ_CODE", 0x040),
    ("ACQ_PEAK_POWER_LO", 0x080),
    ("ACQ_PEAK_POWER_HI", 0x084),
    ("ACQ_PEAK_BIN", 0x088),
    ("ACQ_PEAK_HYP", 0x08C),
    ("ACQ_SECOND_POWER_LO", 0x090),
    ("ACQ_SECOND_POWER_HI", 0x094),
    ("ACQ_SECOND_BIN", 0x098),
    ("ACQ_SECOND_HYP", 0x09C),
    ("ACQ_SUM_LO", 0x0A0),
    ("ACQ_SUM_HI", 0x0A4),
    ("ACQ_CYCLES", 0x0A8),
]

PAGE_REGS = [
    ("CFG", 0x000),
    ("RATE", 0x040),
    ("DYN", 0x080),
    ("SHADOW", 0x100),
    ("LOOP", 0x140),
    ("SEC", 0x180),
    ("CMD", 0x1C0),
    ("STATUS", 0x1C4),
    ("COMMIT", 0x1C8),
    ("TRACK", 0x200),
    ("DATA", 0x280),
]

REGIONS = [
    ("GLOBAL_BASE", 0x00000),
    ("CHAN_BASE", 0x10000),
    ("CHAN_STRIDE", 0x400),
    ("CODE_BASE", 0x20000),
    ("MEAS_BASE", 0x30000),
    ("ACQ_BASE", 0x34000),
]

VALUES = [
    ("ID_VALUE", 0x57420100),
    ("CMD_ENABLE", 1),
    ("CMD_DISABLE", 2),
    ("CTRL_RUN", 1 << 0),
    ("IRQ_RESULT", 1 << 0),
    ("IRQ_MEAS", 1 << 1),
    ("IRQ_ACQ", 1 << 2),
    ("IRQ_ERROR", 1 << 3),
    ("MEAS_ARM", 1),
    ("ACQ_START", 1),
    ("ACQ_ABORT", 2),
]

ROWS = [
    ("cfg_row_t", "CFG"),
    ("rate_row_t", "RATE"),
    ("dyn_row_t", "DYN"),
    ("shadow_row_t", "SHADOW"),
    ("loop_row_t", "LOOP"),
    ("sec_row_t", "SEC"),
]

ENUM_WIDTHS = {"band_e": 1, "code_src_e": 1}

# fields of the dynamic row kept only by a build with the data arm
DATA_FIELDS = ("dline_data", "buf_data")


# ----------------------------------------------------------------------------
# Package parsing
# ----------------------------------------------------------------------------
def read_params(text):
    """Integer parameters written as plain arithmetic.

    Parameters set by a system or package function, and those that depend on
    them, are left out. A row field that needs one fails in read_structs.
    """
    params = {}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        if "$" in expr or re.search(r"\w\s*\(", expr):
            continue
        try:
            params[name] = eval_expr(expr, params)
        except KeyError:
            continue
    return params


def read_builds():
    """Build name and arm count from the build constants."""
    builds = []
    for path in sorted(CFG.glob("wb_cfg_*.sv")):
        arms = re.search(r"localparam\s+int\s+NUM_ARMS\s*=\s*(\d+)\s*;", path.read_text())
        if not arms:
            raise ValueError(f"{path.name}: no NUM_ARMS")
        builds.append((path.stem[len("wb_cfg_"):], int(arms.group(1))))
    return builds


def bank_widths(rows, params, arms):
    """Stored bits of each bank row in a build with the given arm count."""
    widths = []
    for (fields, width), prefix in rows:
        if prefix == "DYN":
            if arms < params["MAX_ARMS"]:
                width -= sum(w for name, _, w in fields if name in DATA_FIELDS)
            width += arms * 2 * params["ACC_W"]
        widths.append((prefix, width))
    return widths


def eval_expr(expr, params):
    expr = re.sub(r"\b([A-Z_][A-Z0-9_]*)\b", lambda m: str(params[m.group(1)]), expr)
    if not re.fullmatch(r"[0-9+\-*() ]+", expr):
        raise ValueError(f"cannot evaluate '{expr}'")
    return int(eval(expr))  # arithmetic on digits only, checked above


def read_structs(text, params):
    structs = {}
    pattern = r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;"
    for body, name in re.findall(pattern, text, re.S):
        fields = []
        for line in body.splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            m = re.fullmatch(r"(\w+)\s*(\[([^:]+):0\])?\s*(\w+)\s*;", line)
            if not m:
                raise ValueError(f"{name}: cannot parse '{line}'")
            kind, _, msb, field = m.groups()
            if msb is not None:
                width = eval_expr(msb, params) + 1
            elif kind in ENUM_WIDTHS:
                width = ENUM_WIDTHS[kind]
            elif kind == "logic":
                width = 1
            elif kind in structs:
                fields += [(f"{field}_{sub}", w) for sub, w in structs[kind]]
                continue
            else:
                raise ValueError(f"{name}: unknown type '{kind}'")
            fields.append((field, width))
        structs[name] = fields
    return structs


def layout(fields):
    """Return (name, lsb, width) with the last field at bit 0."""
    out = []
    lsb = 0
    for field, width in reversed(fields):
        out.append((field, lsb, width))
        lsb += width
    return out, lsb


def structs_width(rows, prefix):
    return next(width for (_, width), name in rows if name == prefix)


# ----------------------------------------------------------------------------
# Writers
# ----------------------------------------------------------------------------
def banner_c(name, text):
    rule = "/* " + "=" * 73 + " */"
    return f"{rule}\n/* {name} : {text} */\n{rule}\n"


def write_header(rows, pages, path):
    lines = [banner_c("wb_gnss_regs.h", "Whitebeam-GNSS register map"), ""]
    lines.append("/* Generated by sw/gen_regs.py from rtl/pkg/wb_pkg.sv. */")
    lines.append("")
    lines.append("#ifndef WB_GNSS_REGS_H")
    lines.append("#define WB_GNSS_REGS_H")
    lines.append("")
    lines.append("/* Regions */")
    for name, value in REGIONS:
        lines.append(f"#define WB_{name:<28} 0x{value:05X}u")
    lines.append("")
    lines.append("/* Global registers */")
    for name, value in GLOBAL_REGS:
        lines.append(f"#define WB_{name:<28} 0x{value:03X}u")
    lines.append("")
    lines.append("/* Channel page */")
    for name, value in PAGE_REGS:
        lines.append(f"#define WB_PAGE_{name:<23} 0x{value:03X}u")
    lines.append("#define WB_CHAN(c)                      (WB_CHAN_BASE + (c) * WB_CHAN_STRIDE)")
    lines.append("")
    lines.append("/* Measurement region, offsets from WB_MEAS_BASE */")
    for name, value in MEAS_REGS:
        lines.append(f"#define WB_{name:<28} 0x{value:04X}u")
    lines.append("")
    lines.append("/* Acquisition region, offsets from WB_ACQ_BASE */")
    for name, value in ACQ_REGS:
        lines.append(f"#define WB_{name:<28} 0x{value:04X}u")
    lines.append("")
    lines.append("/* Values */")
    for name, value in VALUES:
        lines.append(f"#define WB_{name:<28} 0x{value:08X}u")
    for row, prefix in rows:
        fields, width = row
        lines.append("")
        lines.append(f"/* {prefix} row, {width} bits */")
        lines.append(f"#define WB_{prefix}_ROW_BITS{'':<{max(0, 18 - len(prefix))}} {width}u")
        for field, lsb, fwidth in fields:
            tag = f"{prefix}_{field.upper()}"
            lines.append(f"#define WB_{tag}_LSB{'':<{max(0, 24 - len(tag))}} {lsb}u")
            lines.append(f"#define WB_{tag}_WIDTH{'':<{max(0, 22 - len(tag))}} {fwidth}u")
    lines.append("")
    lines.append("/* Dynamic page bits, the row and the working accumulators, by build */")
    lines.append("/* Without the data arm, DLINE_DATA and BUF_DATA read as zero and ignore writes. */")
    for build, page_bits in pages:
        tag = f"DYN_PAGE_BITS_{build.upper()}"
        lines.append(f"#define WB_{tag:<28} {page_bits}u")
    lines.append("")
    lines.append("#endif")
    path.write_text("\n".join(lines) + "\n")


def write_sv(path):
    rule = "// " + "=" * 77
    lines = [rule, "// wb_regs_pkg.sv : register offsets, generated", rule]
    lines.append("// Generated by sw/gen_regs.py.")
    lines.append("// Not every unit uses every offset.")
    lines.append("// verilator lint_off UNUSEDPARAM")
    lines.append("package wb_regs_pkg;")
    for name, value in GLOBAL_REGS:
        lines.append(f"  localparam logic [11:0] REG_{name} = 12'h{value:03X};")
    for name, value in PAGE_REGS:
        lines.append(f"  localparam logic [9:0] PAGE_{name} = 10'h{value:03X};")
    for name, value in MEAS_REGS + ACQ_REGS:
        lines.append(f"  localparam logic [13:0] {name} = 14'h{value:04X};")
    for name, value in VALUES:
        lines.append(f"  localparam logic [31:0] {name} = 32'h{value:08X};")
    lines.append("endpackage")
    lines.append("// verilator lint_on UNUSEDPARAM")
    path.write_text("\n".join(lines) + "\n")


def write_rst(rows, banks, path):
    lines = [".. " + "=" * 76, ".. rows.rst : state bank row layouts, generated", ".. " + "=" * 76, ""]
    title = "Whitebeam-GNSS Row Layouts"
    lines += ["=" * len(title), title, "=" * len(title), ""]
    lines.append("This file is generated by ``sw/gen_regs.py`` from the packed structures of")
    lines.append("the package. Bit 0 of a row is bit 0 of its first word in the channel page.")
    lines.append("")
    for n, ((fields, width), prefix) in enumerate(rows, start=1):
        head = f"{n}. {prefix} row"
        lines += [head, "=" * len(head), ""]
        lines.append(f"The {prefix.lower()} row is {width} bits wide.")
        lines.append("")
        lines.append(f".. table:: {prefix} row fields")
        lines.append("")
        sep = "   " + " ".join(["=" * 18, "=" * 6, "=" * 6])
        lines.append(sep)
        lines.append("   " + " ".join(["Field".ljust(18), "LSB".ljust(6), "Width".ljust(6)]))
        lines.append(sep)
        for field, lsb, fwidth in fields:
            lines.append("   " + " ".join([field.ljust(18), str(lsb).ljust(6), str(fwidth).ljust(6)]))
        lines.append(sep)
        lines.append("")
    n = len(rows) + 1
    head = f"{n}. Bank rows by build"
    lines += [head, "=" * len(head), ""]
    lines.append("Each bank row holds the fields that its build uses. A build without the data")
    lines.append("arm leaves ``dline_data`` and ``buf_data`` out of the dynamic bank row and")
    lines.append("the write-back buffer, and keeps the other fields in the order above. In the")
    lines.append("channel page those two fields read as zero and ignore writes, so the page")
    lines.append("layout is the same in every build. The dynamic bank row also holds the")
    lines.append("working accumulators, 48 bits per arm. The stored widths are listed below.")
    lines.append("")
    lines.append(".. table:: Stored bits per bank row")
    lines.append("")
    names = [name for name, _ in banks]
    sep = "   " + " ".join(["=" * 10] + ["=" * 8] * len(names))
    lines.append(sep)
    lines.append("   " + " ".join(["Bank".ljust(10)] + [name.ljust(8) for name in names]))
    lines.append(sep)
    for index, (prefix, _) in enumerate(banks[0][1]):
        cells = [str(widths[index][1]).ljust(8) for _, widths in banks]
        lines.append("   " + " ".join([prefix.ljust(10)] + cells))
    lines.append(sep)
    lines.append("")
    path.write_text("\n".join(lines))


def main():
    text = PKG.read_text()
    params = read_params(text)
    structs = read_structs(text, params)
    rows = []
    for struct, prefix in ROWS:
        rows.append((layout(structs[struct]), prefix))
    builds = read_builds()
    banks = [(name, bank_widths(rows, params, arms)) for name, arms in builds]
    pages = [(name, structs_width(rows, "DYN") + arms * 2 * params["ACC_W"])
             for name, arms in builds]
    write_header(rows, pages, ROOT / "sw" / "wb_gnss_regs.h")
    write_sv(ROOT / "rtl" / "pkg" / "wb_regs_pkg.sv")
    write_rst(rows, banks, ROOT / "doc" / "rows.rst")
    return 0


if __name__ == "__main__":
    sys.exit(main())
