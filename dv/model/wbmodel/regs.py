# =============================================================================
# regs.py : register map and row packing from the C header
# =============================================================================

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "wb_gnss_regs.h"

ROWS = ("CFG", "RATE", "DYN", "SHADOW", "LOOP", "SEC")
ACC_W = 24


def _load(path=HEADER):
    text = Path(path).read_text()
    values = {name: int(number, 0)
              for name, number in re.findall(r"#define\s+WB_(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", text)}
    layouts = {}
    for row in ROWS:
        fields = {}
        for name, value in values.items():
            match = re.fullmatch(row + r"_(\w+)_LSB", name)
            if match:
                field = match.group(1).lower()
                fields[field] = (value, values[f"{row}_{match.group(1)}_WIDTH"])
        layouts[row] = (values[f"{row}_ROW_BITS"], fields)
    return values, layouts


VALUES, LAYOUTS = _load()

# Register offsets
ID = VALUES["ID"]
CTRL = VALUES["CTRL"]
BAND_STATUS = VALUES["BAND_STATUS"]
HEAD_L1 = VALUES["HEAD_L1"]
HEAD_L5 = VALUES["HEAD_L5"]
THRESHOLD = VALUES["THRESHOLD"]
IRQ_STATUS = VALUES["IRQ_STATUS"]
IRQ_MASK = VALUES["IRQ_MASK"]
ADC_STATUS = VALUES["ADC_STATUS"]
ACTIVE_LO = VALUES["ACTIVE_LO"]
TRACK_READY_LO = VALUES["TRACK_READY_LO"]
DATA_READY_LO = VALUES["DATA_READY_LO"]
ID_VALUE = VALUES["ID_VALUE"]
CODE_BASE = VALUES["CODE_BASE"]
CMD_ENABLE = VALUES["CMD_ENABLE"]
CMD_DISABLE = VALUES["CMD_DISABLE"]
CTRL_RUN = VALUES["CTRL_RUN"]
CAPTURE_READY = VALUES["CAPTURE_READY"]
IRQ_RESULT = VALUES["IRQ_RESULT"]
IRQ_ERROR = VALUES["IRQ_ERROR"]


def channel_base(channel):
    return VALUES["CHAN_BASE"] + channel * VALUES["CHAN_STRIDE"]


def page(channel, name):
    return channel_base(channel) + VALUES["PAGE_" + name]


def row_width(row, arms=0):
    width = LAYOUTS[row][0]
    if row == "DYN":
        width += arms * 2 * ACC_W
    return width


def dyn_fields(arm_names):
    """Dynamic row fields with the working accumulators appended."""
    width, fields = LAYOUTS["DYN"]
    fields = dict(fields)
    for index, arm in enumerate(arm_names):
        fields[f"acc_{arm}_i"] = (width + 2 * ACC_W * index, ACC_W)
        fields[f"acc_{arm}_q"] = (width + 2 * ACC_W * index + ACC_W, ACC_W)
    return fields


def fields_of(row, arm_names=()):
    return dyn_fields(arm_names) if row == "DYN" else LAYOUTS[row][1]


def pack(row, values, arm_names=()):
    fields = fields_of(row, arm_names)
    packed = 0
    for name, value in values.items():
        lsb, width = fields[name]
        if value < 0 or value >> width:
            raise ValueError(f"{row}.{name} = {value} does not fit {width} bits")
        packed |= value << lsb
    return packed


def unpack(row, packed, arm_names=()):
    return {name: (packed >> lsb) & ((1 << width) - 1)
            for name, (lsb, width) in fields_of(row, arm_names).items()}


def field_mask(row, names, arm_names=()):
    fields = fields_of(row, arm_names)
    mask = 0
    for name in names:
        lsb, width = fields[name]
        mask |= ((1 << width) - 1) << lsb
    return mask


def words(packed, width):
    return [(packed >> (32 * index)) & 0xFFFFFFFF for index in range(-(-width // 32))]
