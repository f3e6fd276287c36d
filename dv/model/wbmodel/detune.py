# =============================================================================
# detune.py : a case copy with wrong loop gains
# =============================================================================

import argparse
import math
import sys
from pathlib import Path

from . import cases, gen, loop

GROUPS = {"pll": ("pll1", "pll2", "pll3"), "fll": ("fll1", "fll2"), "dll": ("dll1", "dll2")}


# -----------------------------------------------------------------------------
# Gain change
# -----------------------------------------------------------------------------

def scale_gain(row, name, factor):
    """Scale one gain of a loop row; a power of two moves the shift only."""
    index = loop.GAIN_NAMES.index(name)
    k_name = "coef_" + loop.COEF_NAMES[2 * index]
    s_name = "coef_" + loop.COEF_NAMES[2 * index + 1]
    k = loop.signed(row[k_name], 16)
    if k == 0:
        return
    if factor == 0:
        row[k_name] = 0
        return
    steps = math.log2(abs(factor))
    if steps == int(steps) and 0 <= row[s_name] - int(steps) < 64:
        row[s_name] -= int(steps)
        k = -k if factor < 0 else k
    else:
        k = int(round(k * factor))
        if not -(1 << 15) <= k < 1 << 15:
            raise ValueError(f"gain {name} times {factor} does not fit the mantissa")
    row[k_name] = loop.unsigned(k, 16)


def parse_scale(text):
    name, _, factor = text.partition("=")
    names = GROUPS.get(name, (name,))
    if any(item not in loop.GAIN_NAMES for item in names) or not factor:
        raise argparse.ArgumentTypeError(f"expected GAIN=FACTOR, got {text}")
    return names, float(factor)


# -----------------------------------------------------------------------------
# Copy with the design's lock bounds
# -----------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(
        prog="python3 -m wbmodel.detune",
        description="Write a case whose hardware-loop channels run with scaled gains. The "
                    "records and rows follow the scaled gains, and lock.txt is that of the "
                    "case as designed, so only the lock check can fail.")
    parser.add_argument("name", help="case with lock.txt")
    parser.add_argument("--scale", type=parse_scale, action="append", required=True,
                        help="GAIN=FACTOR, GAIN one of pll, fll, dll or a single gain "
                             f"({', '.join(loop.GAIN_NAMES)})")
    parser.add_argument("--out", type=Path, required=True, help="parent folder of the copy")
    args = parser.parse_args(argv)

    directory = args.out / args.name
    cases.write_case(gen.lookup(args.name)(), directory)
    lock = directory / "lock.txt"
    if not lock.is_file():
        parser.error(f"{args.name} writes no lock.txt")
    design = lock.read_text()
    window = directory / "transient.txt"
    design_window = window.read_text() if window.is_file() else None

    case = gen.lookup(args.name)()
    for setup in case.setups:
        if setup.loop.get("coef_mode", 0) & loop.MODE_HW:
            for names, factor in args.scale:
                for name in names:
                    scale_gain(setup.loop, name, factor)
    cases.write_case(case, directory)
    lock.write_text(design)
    if design_window is not None:
        window.write_text(design_window)
    print(f"{args.name}: gains scaled, lock bounds of the design kept, in {directory}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
