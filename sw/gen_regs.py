#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register header, register package and row tables
# =============================================================================
"""Write sw/wb_gnss_regs.h, rtl/pkg/wb_regs_pkg.sv and doc/rows.rst.

Row layouts and enumerations are read from the packed structures and enums of
rtl/pkg/wb_pkg.sv. The register offsets and register fields are the tables
below, copied from the interface specification. With --check nothing is
written, and the run fails when a committed file differs from its output.
"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "pkg" / "wb_pkg.sv"
ACQ_PKG = ROOT / "rtl" / "acq" / "wb_acq_pkg.sv"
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
    ("ADC_STATUS", 0x028),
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
    ("CAPTURE_READY", 1 << 0),
    ("IRQ_RESULT", 1 << 0),
    ("IRQ_MEAS", 1 << 1),
    ("IRQ_ACQ", 1 << 2),
    ("IRQ_ERROR", 1 << 3),
    ("MEAS_ARM", 1),
    ("ACQ_START", 1),
    ("ACQ_ABORT", 2),
]

# values that only software needs
HEADER_VALUES = [
    ("ACQ_CAPTURE_L1", 1 << 0),
    ("ACQ_CAPTURE_L5", 1 << 1),
]

ROWS = [
    ("cfg_row_t", "CFG"),
    ("rate_row_t", "RATE"),
    ("dyn_row_t", "DYN"),
    ("shadow_row_t", "SHADOW"),
    ("loop_row_t", "LOOP"),
    ("sec_row_t", "SEC"),
]

# ----------------------------------------------------------------------------
# Register fields: register, field, lsb, width
# ----------------------------------------------------------------------------
# A width given as a name or an expression of names is taken from the package
# parameters or enums, so a field that the packages size cannot drift from them.
REG_FIELDS = [
    ("ID", "MINOR", 0, 8),
    ("ID", "MAJOR", 8, 8),
    ("ID", "TAG", 16, 16),
    ("BUILD", "CHANNELS", 0, 8),
    ("BUILD", "ARMS", 8, 4),
    ("BUILD", "BANDS", 12, 2),
    ("BUILD", "SLOTS", 16, "SLOT_W"),
    ("CTRL", "RUN", 0, 1),
    ("CTRL", "L1_FMT", 1, "adc_fmt_e"),
    ("CTRL", "L5_FMT", 3, "adc_fmt_e"),
    ("BAND_STATUS", "L1_OVERFLOW", 0, 1),
    ("BAND_STATUS", "L1_GAP", 1, 1),
    ("BAND_STATUS", "L5_OVERFLOW", 2, 1),
    ("BAND_STATUS", "L5_GAP", 3, 1),
    ("THRESHOLD", "VALUE", 0, "THRESH_W"),
    ("ADC_STATUS", "CAPTURE_READY", 0, 1),
    ("WORST_LAG", "LAG", 0, "POS_W"),
    ("STATUS", "STATE", 0, "own_state_e"),
    ("STATUS", "STOPPING", 2, 1),
    ("STATUS", "COMMIT", 3, 1),
    ("STATUS", "WAITING", 4, 1),
    ("STATUS", "CAUSE", 8, "chan_cause_e"),
    ("COMMIT", "GROUPS", 0, "COMMIT_MASK_W"),
    ("MEAS_SAMPLE", "SAMPLE", 0, "SAMPLE_OFS_W"),
    ("MEAS_STATUS", "ARMED", 0, 1),
    ("MEAS_STATUS", "DONE", 1, 1),
    ("MEAS_STATUS", "ARMED_CNT", 8, 7),
    ("MEAS_STATUS", "WRITTEN", 16, 7),
    ("MEAS_STATUS", "GEN", 24, 8),
    ("ACQ_STATUS", "STATE", 0, "acq_state_e"),
    ("ACQ_STATUS", "CAUSE", 4, "acq_cause_e"),
    ("ACQ_CTRL", "CAPTURE", 0, "MAX_BANDS"),
    ("ACQ_CTRL", "BAND", 2, "band_e"),
    ("ACQ_CTRL", "DATA", 3, 1),
    ("ACQ_HYP_START", "DELAY", 0, "PERIOD_W"),
    ("ACQ_HYP_STEP", "STEP", 0, "STEP_W"),
    ("ACQ_HYP_COUNT", "COUNT", 0, "HYP_W"),
    ("ACQ_DOPP_COUNT", "COUNT", 0, "BIN_W"),
    ("ACQ_COH_LEN", "BLOCKS", 0, "COH_LEN_W"),
    ("ACQ_NONCOH", "COUNT", 0, "NONCOH_W"),
    ("ACQ_WINDOW", "CODE", 0, "WIN_CODE_W"),
    ("ACQ_WINDOW", "BINS", 16, "WIN_BINS_W"),
    ("ACQ_PERIOD", "SAMPLES", 0, "PERIOD_W"),
    ("ACQ_PEAK_POWER_HI", "POWER", 0, "POW_W - 32"),
    ("ACQ_PEAK_BIN", "BIN", 0, "BIN_W"),
    ("ACQ_PEAK_HYP", "HYP", 0, "HYP_W"),
    ("ACQ_SECOND_POWER_HI", "POWER", 0, "POW_W - 32"),
    ("ACQ_SECOND_BIN", "BIN", 0, "BIN_W"),
    ("ACQ_SECOND_HYP", "HYP", 0, "HYP_W"),
]

# Tracking and data record words, byte offsets from PAGE_TRACK or PAGE_DATA.
# The dump values follow from word 2, sign extended, I then Q for each arm.
REC_WORDS = [("HDR", 0x000), ("BLK", 0x004), ("VALUES", 0x008)]
REC_FIELDS = [
    ("HDR", "SEQ", 0, "SEQ_W"),
    ("HDR", "OFFSET", 16, "SAMPLE_OFS_W"),
]
REC_HDR_WORDS = 2

# record order of the arms, by arm count
REC_ARMS = {6: ("VE", "E", "P", "L", "VL"), 3: ("E", "P", "L")}

# Measurement record words, byte offsets from the record of a channel
MREC_WORDS = [
    ("FLAGS", 0x000),
    ("CHIP", 0x004),
    ("FRAC", 0x008),
    ("COUNT", 0x00C),
    ("CYCLES", 0x010),
    ("PHASE", 0x014),
    ("BLK", 0x018),
    ("SAMPLE", 0x01C),
]
MREC_FIELDS = [
    ("FLAGS", "VALID", 0, 1),
    ("FLAGS", "MISSED", 1, 1),
    ("FLAGS", "REASON", 2, "meas_miss_e"),
    ("FLAGS", "GEN", 8, 8),
    ("CHIP", "CHIP", 0, "CHIP_W"),
    ("COUNT", "PRIM_CNT", 0, "PRIM_CNT_W"),
    ("COUNT", "SEC_IDX", 16, "SEC_IDX_W"),
    ("SAMPLE", "SAMPLE", 0, "SAMPLE_OFS_W"),
]

# Enumerations of the package, written as values with the prefix given
ENUMS = [
    ("own_state_e", "OWN_", "STATE_"),
    ("chan_cause_e", "CAUSE_", "CAUSE_"),
    ("adc_fmt_e", "FMT_", "FMT_"),
    ("band_e", "BAND_", "BAND_"),
    ("code_src_e", "CODE_SRC_", "CODE_SRC_"),
    ("meas_miss_e", "MISS_", "MISS_"),
    ("acq_state_e", "ACQ_", "ACQ_STATE_"),
    ("acq_cause_e", "ACQ_CAUSE_", "ACQ_CAUSE_"),
]

# Bit numbers of the package, written as one-bit masks
BIT_GROUPS = [("GRP_", "COMMIT_"), ("MODE_", "MODE_"), ("SAT_", "SAT_")]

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


def read_enums(text, params):
    """Enum name to (width, [(item, value)])."""
    enums = {}
    pattern = r"typedef\s+enum\s+logic\s*\[([^:\]]+):0\]\s*\{(.*?)\}\s*(\w+)\s*;"
    radix = {"b": 2, "d": 10, "h": 16}
    for msb, body, name in re.findall(pattern, text, re.S):
        items = [(item, int(digits.replace("_", ""), radix[base.lower()]))
                 for item, base, digits in re.findall(r"(\w+)\s*=\s*\d*'([bdhBDH])([0-9a-fA-F_]+)", body)]
        if not items:
            raise ValueError(f"{name}: no values")
        enums[name] = (eval_expr(msb, params) + 1, items)
    return enums


def resolve_fields(table, params, enums, words):
    """Fields as (word, field, lsb, width), checked against their words."""
    out = []
    for word, field, lsb, width in table:
        if word not in words:
            raise ValueError(f"{word}.{field}: no such word")
        if isinstance(width, str):
            width = enums[width][0] if width in enums else eval_expr(width, params)
        if width < 1 or lsb + width > 32:
            raise ValueError(f"{word}.{field}: bits {lsb + width - 1}:{lsb} do not fit a word")
        out.append((word, field, lsb, width))
    for word in words:
        used = 0
        for _, field, lsb, width in (f for f in out if f[0] == word):
            mask = ((1 << width) - 1) << lsb
            if used & mask:
                raise ValueError(f"{word}.{field}: overlaps another field")
            used |= mask
    return out


# ----------------------------------------------------------------------------
# Writers
# ----------------------------------------------------------------------------
def banner_c(name, text):
    rule = "/* " + "=" * 73 + " */"
    return f"{rule}\n/* {name} : {text} */\n{rule}\n"


def define(name, value):
    return f"#define WB_{name:<36} {value}"


def hex_define(name, value, digits):
    return define(name, f"0x{value:0{digits}X}u")


def field_lines(prefix, fields):
    lines = []
    for word, field, lsb, width in fields:
        tag = f"{prefix}{word}_{field}"
        lines.append(define(f"{tag}_SHIFT", f"{lsb}u"))
        lines.append(hex_define(f"{tag}_MASK", ((1 << width) - 1) << lsb, 8))
    return lines


def header_text(rows, pages, builds, model):
    lines = [banner_c("wb_gnss_regs.h", "Whitebeam-GNSS register map")]
    lines.append("/* Generated by sw/gen_regs.py from rtl/pkg/wb_pkg.sv, rtl/acq/wb_acq_pkg.sv,")
    lines.append("   rtl/cfg and the register tables of the interface specification. */")
    lines.append("")
    lines.append("#ifndef WB_GNSS_REGS_H")
    lines.append("#define WB_GNSS_REGS_H")
    lines.append("")
    lines.append("/* Regions */")
    lines += [hex_define(name, value, 5) for name, value in REGIONS]
    lines.append("")
    lines.append("/* Global registers */")
    lines += [hex_define(name, value, 3) for name, value in GLOBAL_REGS]
    lines.append("")
    lines.append("/* Channel page */")
    lines += [hex_define(f"PAGE_{name}", value, 3) for name, value in PAGE_REGS]
    lines.append("#define WB_CHAN(c) (WB_CHAN_BASE + (c) * WB_CHAN_STRIDE)")
    lines.append("")
    lines.append("/* Measurement region, offsets from WB_MEAS_BASE */")
    lines += [hex_define(name, value, 4) for name, value in MEAS_REGS]
    lines.append("")
    lines.append("/* Acquisition region, offsets from WB_ACQ_BASE */")
    lines += [hex_define(name, value, 4) for name, value in ACQ_REGS]
    lines.append("")
    lines.append("/* Register fields, shift and mask in place */")
    lines += field_lines("", model["reg_fields"])
    lines.append("")
    lines.append("/* Values */")
    lines += [hex_define(name, value, 8) for name, value in VALUES + HEADER_VALUES]
    lines.append("")
    lines.append("/* Enumerations */")
    for enum, strip, prefix in ENUMS:
        for item, value in model["enums"][enum][1]:
            lines.append(define(prefix + item[len(strip):], f"{value}u"))
    lines.append("")
    lines.append("/* Commit groups, loop mode bits and sticky saturation bits, as masks */")
    for strip, prefix in BIT_GROUPS:
        for name, bit in model["bits"][strip]:
            lines.append(hex_define(prefix + name[len(strip):], 1 << bit, 8))

    lines.append("")
    lines.append("/* Tracking and data records, byte offsets from WB_PAGE_TRACK or WB_PAGE_DATA */")
    lines += [hex_define(f"REC_{name}", value, 3) for name, value in REC_WORDS]
    lines += field_lines("REC_", model["rec_fields"])
    lines.append("#define WB_REC_VALUE(arm, iq) (WB_REC_VALUES + 8u * (arm) + 4u * (iq))")
    lines.append(define("REC_I", "0u"))
    lines.append(define("REC_Q", "1u"))
    lines.append("/* Arm index in record order, the data record holding DP alone */")
    labels = {}
    for build, arms in builds:
        labels.setdefault(arms, build.upper())
    for arms, label in labels.items():
        for index, arm in enumerate(REC_ARMS[arms]):
            lines.append(define(f"REC_{label}_{arm}", f"{index}u"))
    lines.append(define("REC_DP", "0u"))
    lines.append("/* Record words by build; the data record exists only with six arms */")
    for build, arms in builds:
        lines.append(define(f"REC_TRACK_WORDS_{build.upper()}",
                            f"{REC_HDR_WORDS + 2 * len(REC_ARMS[arms])}u"))
    lines.append(define("REC_DATA_WORDS", f"{REC_HDR_WORDS + 2}u"))

    lines.append("")
    lines.append("/* Measurement record, byte offsets from WB_MEAS_REC + c * WB_MEAS_REC_STRIDE */")
    lines += [hex_define(f"MREC_{name}", value, 3) for name, value in MREC_WORDS]
    lines += field_lines("MREC_", model["mrec_fields"])

    for row, prefix in rows:
        fields, width = row
        lines.append("")
        lines.append(f"/* {prefix} row, {width} bits */")
        lines.append(define(f"{prefix}_ROW_BITS", f"{width}u"))
        for field, lsb, fwidth in fields:
            tag = f"{prefix}_{field.upper()}"
            lines.append(define(f"{tag}_LSB", f"{lsb}u"))
            lines.append(define(f"{tag}_WIDTH", f"{fwidth}u"))
    lines.append("")
    lines.append("/* Dynamic page bits, the row and the working accumulators, by build */")
    lines.append("/* Without the data arm, DLINE_DATA and BUF_DATA read as zero and ignore writes. */")
    for build, page_bits in pages:
        lines.append(define(f"DYN_PAGE_BITS_{build.upper()}", f"{page_bits}u"))
    lines.append("")
    lines.append("#endif")
    return "\n".join(lines) + "\n"


def sv_text():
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
    return "\n".join(lines) + "\n"


def rst_table(caption, heads, widths, rows):
    sep = "   " + " ".join("=" * w for w in widths)
    lines = [f".. table:: {caption}", "", sep]
    lines.append(("   " + " ".join(h.ljust(w) for h, w in zip(heads, widths))).rstrip())
    lines.append(sep)
    for cells in rows:
        lines.append(("   " + " ".join(str(c).ljust(w) for c, w in zip(cells, widths))).rstrip())
    lines += [sep, ""]
    return lines


def rst_text(rows, banks):
    lines = [".. " + "=" * 76, ".. rows.rst : state bank row layouts, generated", ".. " + "=" * 76, ""]
    title = "Whitebeam-GNSS Row Layouts"
    lines += ["=" * len(title), title, "=" * len(title), ""]
    lines.append("This file is generated by ``sw/gen_regs.py`` from the packed structures of")
    lines.append("the package. Bit 0 of a row is bit 0 of its first word in the channel page.")
    lines.append("")
    for n, ((fields, width), prefix) in enumerate(rows, start=1):
        head = f"{n}. {prefix} row"
        lines += [head, "=" * len(head), ""]
        lines.append(f"The {prefix.lower()} row is {width} bits wide, with the fields below.")
        lines.append("")
        lines += rst_table(f"{prefix} row fields", ["Field", "LSB", "Width"], [18, 6, 6],
                           [(field, lsb, fwidth) for field, lsb, fwidth in fields])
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
    names = [name for name, _ in banks]
    table_rows = []
    for index, (prefix, _) in enumerate(banks[0][1]):
        table_rows.append([prefix] + [widths[index][1] for _, widths in banks])
    lines += rst_table("Stored bits per bank row", ["Bank"] + names, [10] + [8] * len(names),
                       table_rows)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="compare the committed files with the output and write nothing")
    args = parser.parse_args()

    text = PKG.read_text()
    acq_text = ACQ_PKG.read_text()
    params = read_params(text)
    params.update(read_params(acq_text))
    structs = read_structs(text, params)
    enums = read_enums(text, params)
    rows = []
    for struct, prefix in ROWS:
        rows.append((layout(structs[struct]), prefix))
    builds = read_builds()
    banks = [(name, bank_widths(rows, params, arms)) for name, arms in builds]
    pages = [(name, structs_width(rows, "DYN") + arms * 2 * params["ACC_W"])
             for name, arms in builds]

    registers = [name for name, _ in GLOBAL_REGS + PAGE_REGS + MEAS_REGS + ACQ_REGS]
    model = {
        "reg_fields": resolve_fields(REG_FIELDS, params, enums, registers),
        "rec_fields": resolve_fields(REC_FIELDS, params, enums, [name for name, _ in REC_WORDS]),
        "mrec_fields": resolve_fields(MREC_FIELDS, params, enums, [name for name, _ in MREC_WORDS]),
        "enums": enums,
        "bits": {strip: [(name, value) for name, value in params.items() if name.startswith(strip)]
                 for strip, _ in BIT_GROUPS},
    }
    for strip, _ in BIT_GROUPS:
        if not model["bits"][strip]:
            raise ValueError(f"no parameters named {strip}*")

    outputs = {
        ROOT / "sw" / "wb_gnss_regs.h": header_text(rows, pages, builds, model),
        ROOT / "rtl" / "pkg" / "wb_regs_pkg.sv": sv_text(),
        ROOT / "doc" / "rows.rst": rst_text(rows, banks),
    }
    if args.check:
        stale = [path.relative_to(ROOT) for path, body in outputs.items()
                 if not path.exists() or path.read_text() != body]
        for path in stale:
            print(f"FAIL {path} differs from the output of sw/gen_regs.py (run make regs)")
        if not stale:
            print(f"PASS regs: {len(outputs)} generated files match the packages")
        return 1 if stale else 0
    for path, body in outputs.items():
        path.write_text(body)
    return 0


if __name__ == "__main__":
    sys.exit(main())
