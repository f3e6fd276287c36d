# =============================================================================
# samples.py : ADC formats and the sample file
# =============================================================================

import numpy as np

FMT_SIGN_MAG = 0
FMT_OFFSET_BIN = 1
FMT_TWOS_COMP = 2
FORMAT_NAMES = {"sign_mag": FMT_SIGN_MAG, "offset_bin": FMT_OFFSET_BIN,
                "twos_comp": FMT_TWOS_COMP}

# level for each code 0..3
CODE_LEVELS = {
    FMT_SIGN_MAG:   np.array([+1, +3, -1, -3], dtype=np.int8),
    FMT_OFFSET_BIN: np.array([-3, -1, +1, +3], dtype=np.int8),
    FMT_TWOS_COMP:  np.array([+1, +3, -3, -1], dtype=np.int8),
}


def encode(levels, fmt):
    """Two-bit ADC codes for levels {-3, -1, +1, +3}."""
    table = CODE_LEVELS[fmt]
    lookup = np.zeros(7, dtype=np.uint8)
    for code, level in enumerate(table):
        lookup[level + 3] = code
    return lookup[levels.astype(np.int64) + 3]


def decode(codes, fmt):
    return CODE_LEVELS[fmt][codes]


def write_hex(path, codes_l1, codes_l5):
    """One line per adc_clk cycle, one hex digit {l5[1:0], l1[1:0]}."""
    if len(codes_l1) != len(codes_l5) or len(codes_l1) % 8:
        raise ValueError("sample count must match and be a multiple of 8")
    digits = (codes_l5.astype(np.uint8) << 2) | codes_l1.astype(np.uint8)
    text = np.array(list("0123456789abcdef"))[digits]
    with open(path, "w") as handle:
        handle.write("\n".join(text))
        handle.write("\n")


def read_hex(path):
    """ADC codes of both bands, shape (2, samples)."""
    with open(path) as handle:
        digits = np.array([int(line, 16) for line in handle if line.strip()],
                          dtype=np.uint8)
    return np.stack([digits & 3, (digits >> 2) & 3])


def levels_from_file(path, formats):
    codes = read_hex(path)
    return np.stack([decode(codes[band], formats[band]) for band in range(2)])
