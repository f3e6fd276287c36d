# =============================================================================
# loopvec.py : loop assist unit test vectors
# =============================================================================

import argparse
import math
import random
import sys
from pathlib import Path

from . import loop, regs
from .loop import (MODE_AID, MODE_CARR3, MODE_DLL2, MODE_DLLPOW, MODE_FLL2Q, MODE_HW,
                   MODE_PLL4Q, unsigned)

ARMS = {"large": ("ve", "e", "p", "l", "vl"), "small": ("e", "p", "l")}
BIG = (1 << 23) - 1
LOW = -(1 << 23)
HEADER_W = 51
SEQ_W = 16
BLK_W = 32


# -----------------------------------------------------------------------------
# Packing
# -----------------------------------------------------------------------------

def pack_record(seq, blk, offset, values):
    """{values, header}, header = {offset, blk, seq} with seq at bit 0."""
    packed = seq | (blk << SEQ_W) | (offset << (SEQ_W + BLK_W))
    for index, value in enumerate(values):
        packed |= unsigned(value, loop.VALUE_W) << (HEADER_W + loop.VALUE_W * index)
    return packed


def hex_row(row, values):
    width = regs.row_width(row)
    return f"{regs.pack(row, values):0{-(-width // 4)}x}"


def hex_record(packed, arms):
    width = HEADER_W + 2 * loop.VALUE_W * len(arms)
    return f"{packed:0{-(-width // 4)}x}"


# -----------------------------------------------------------------------------
# One vector
# -----------------------------------------------------------------------------

class Vector:
    """Rows and record of one loop request, with the model's answer."""

    def __init__(self, build, rate, loop_row, arms, seq=0, blk=0, offset=0, if_word=0,
                 carr_applied=False, code_applied=False):
        self.build = build
        self.rate = rate
        self.loop = loop_row
        self.arms = arms
        self.seq, self.blk, self.offset = seq, blk, offset
        self.if_word = if_word
        self.carr_applied, self.code_applied = carr_applied, code_applied

    def values(self):
        return [part for arm in ARMS[self.build] for part in self.arms[arm]]

    def line(self):
        result = loop.update(self.rate, self.loop, self.seq, self.arms, loop.signed(self.if_word, 32),
                             self.carr_applied, self.code_applied)
        write = result is not None
        new_rate, new_loop = result if write else (self.rate, self.loop)
        record = pack_record(self.seq, self.blk, self.offset, self.values())
        return " ".join([str(int(self.carr_applied)), str(int(self.code_applied)),
                         f"{unsigned(self.if_word, 32):08x}", hex_row("RATE", self.rate),
                         hex_row("LOOP", self.loop), hex_record(record, ARMS[self.build]),
                         str(int(write)), hex_row("RATE", new_rate), hex_row("LOOP", new_loop)])


def zero_loop():
    return {name: 0 for name in regs.LAYOUTS["LOOP"][1]}


def gains(**values):
    """Coefficient fields from gains given as (k, s) by name (pll1, ...)."""
    fields = {}
    for name, (k_name, s_name) in zip(loop.GAIN_NAMES, zip(loop.COEF_NAMES[0::2], loop.COEF_NAMES[1::2])):
        k, s = values.get(name, (0, 0))
        fields["coef_" + k_name] = unsigned(k, 16)
        fields["coef_" + s_name] = s
    return fields


def tracking_loop(mode, **changes):
    """A loop row with modest gains on every path and a running state."""
    row = zero_loop()
    row.update(gains(pll1=(20000, 14), pll2=(300, 14), pll3=(40, 16), fll1=(9000, 14),
                     fll2=(50, 16), dll1=(12000, 15), dll2=(200, 16), aid=(21791, 25)))
    row.update(coef_mode=mode | MODE_HW, int_freq=unsigned(0x0D95_C28F << 16, 48),
               int_accel=unsigned(-1234567, 32), int_code=unsigned(0x05D1_745D << 16, 48),
               prev_ip=unsigned(600000, 24), prev_qp=unsigned(-90000, 24), prev_valid=1)
    for name, value in changes.items():
        row[name] = unsigned(value, regs.LAYOUTS["LOOP"][1][name][1])
    return row


def rate_row(carr=0x0D95_C28F, code=0x05D1_745D, band=0):
    return {"carr_freq": unsigned(carr, 32), "code_rate": code, "band": band}


def arms_of(build, prompt, early=(300000, 20000), late=(260000, 15000), very=(90000, 5000)):
    arms = {"e": early, "p": prompt, "l": late}
    if build == "large":
        arms.update(ve=very, vl=very)
    return arms


# -----------------------------------------------------------------------------
# Directed vectors
# -----------------------------------------------------------------------------

def directed(build):
    vectors = []
    add = vectors.append
    base_rate = rate_row()
    if_word = 0x0D95_8106

    # discriminator angles: both axes, every octant, extremes and zero
    points = [(BIG, 0), (0, BIG), (LOW, 0), (0, LOW), (BIG, BIG), (LOW, LOW), (BIG, LOW),
              (LOW, BIG), (0, 0), (1, 0), (-1, 0), (0, 1), (0, -1), (-1, -1)]
    for octant in range(8):
        for fine in (0.1, 0.4):
            angle = math.pi / 4 * (octant + fine)
            points.append((round(BIG * math.cos(angle)), round(BIG * math.sin(angle))))
            points.append((round(1000 * math.cos(angle)), round(1000 * math.sin(angle))))
    for mode in (0, MODE_PLL4Q, MODE_FLL2Q, MODE_PLL4Q | MODE_DLLPOW):
        for point in points:
            add(Vector(build, base_rate, tracking_loop(mode), arms_of(build, point), seq=17,
                       blk=0x1234, offset=5, if_word=if_word))

    # CORDIC magnitudes of the early and late arms at the extremes
    for early, late in ((BIG, BIG), (LOW, LOW)), ((LOW, BIG), (BIG, LOW)), ((0, 0), (0, 0)), \
            ((0, 0), (LOW, LOW)), ((BIG, 0), (0, 0)), ((1, 1), (0, 1)):
        for mode in (0, MODE_DLLPOW):
            add(Vector(build, base_rate, tracking_loop(mode), arms_of(build, (5000, 10), early, late)))

    # FLL: previous prompt at the extremes, small, and not valid
    for prev in ((BIG, 0), (LOW, LOW), (0, 0), (1, -1), (-300, 200), (BIG, BIG)):
        for prompt in ((BIG, BIG), (LOW, 3), (7, -5), (0, 0)):
            for mode in (0, MODE_FLL2Q):
                add(Vector(build, base_rate, tracking_loop(mode, prev_ip=prev[0], prev_qp=prev[1]),
                           arms_of(build, prompt)))
    for mode in (0, MODE_FLL2Q):
        add(Vector(build, base_rate, tracking_loop(mode, prev_valid=0, prev_ip=BIG, prev_qp=5),
                   arms_of(build, (40000, 30000))))

    # side peak on either very early or very late
    if build == "large":
        for ve, vl in (((400000, 0), (0, 0)), ((0, 0), (0, 400001)), ((300000, 0), (0, 0)),
                       ((BIG, BIG), (LOW, LOW))):
            arms = arms_of(build, (300000, 200000))
            arms.update(ve=ve, vl=vl)
            add(Vector(build, base_rate, tracking_loop(0), arms))

    # integrators saturating in both directions, with and without the third order
    push = gains(pll1=(32767, 0), pll2=(32767, 0), pll3=(32767, 0), fll1=(32767, 0),
                 fll2=(32767, 0), dll1=(32767, 0), dll2=(32767, 0), aid=(32767, 0))
    top48, top32 = (1 << 47) - 1, (1 << 31) - 1
    for sign in (1, -1):
        prompt = (BIG // 2, sign * BIG)
        early, late = ((BIG, 0), (0, 0)) if sign > 0 else ((0, 0), (BIG, 0))
        for mode in (0, MODE_CARR3, MODE_DLL2, MODE_CARR3 | MODE_DLL2, MODE_AID):
            row = tracking_loop(mode, int_freq=sign * (top48 - 5), int_accel=sign * (top32 - 5),
                                int_code=sign * (top48 - 5), prev_ip=BIG // 2, prev_qp=0)
            row.update(push)
            add(Vector(build, base_rate, row, arms_of(build, prompt, early, late), if_word=if_word))
            # the outputs alone clamping
            row = tracking_loop(mode, int_freq=sign * (top48 - 1000), int_code=sign * (top48 - 1000))
            row.update(gains(pll1=(32767, 0), dll1=(32767, 0), aid=(32767, 0)))
            add(Vector(build, base_rate, row, arms_of(build, prompt, early, late), if_word=if_word))

    # code rate word clamped to 0 and to the largest word, setting no bit
    for int_code in (-(5 << 16), 0x4000_0003 << 16, 0x4000_0000 << 16, 0x3FFF_FFFF << 16):
        add(Vector(build, base_rate, tracking_loop(0, int_code=int_code, coef_dll_k1=0),
                   arms_of(build, (1000, 0))))

    # sticky bits survive an update that clamps nothing
    add(Vector(build, base_rate, tracking_loop(0, sat=7), arms_of(build, (1000, 0))))
    add(Vector(build, base_rate, tracking_loop(MODE_CARR3, sat=2), arms_of(build, (1000, 0))))

    # filter orders and discriminator forms, aiding on and off
    for mode in range(0, 1 << 7, 2):
        add(Vector(build, base_rate, tracking_loop(mode), arms_of(build, (123456, -65432)),
                   seq=mode, if_word=if_word))

    # shadow words re-seed the integrators
    for carr, code in ((True, False), (False, True), (True, True)):
        for mode in (MODE_AID, MODE_AID | MODE_CARR3 | MODE_DLL2, 0):
            shadow_rate = rate_row(carr=-0x1234_5678, code=0x0600_0000)
            add(Vector(build, shadow_rate, tracking_loop(mode), arms_of(build, (99999, 88888)),
                       if_word=if_word, carr_applied=carr, code_applied=code))
        # the re-seeded code integrator clamping
        row = tracking_loop(MODE_AID)
        row.update(gains(aid=(-32768, 0)))
        add(Vector(build, rate_row(carr=0x7FFF_FFFF, code=0x4000_0000), row,
                   arms_of(build, (5, 5)), if_word=-0x8000_0000, carr_applied=carr,
                   code_applied=code))

    # software-loop mode writes nothing
    for mode in (0, MODE_CARR3 | MODE_AID):
        row = tracking_loop(mode)
        row["coef_mode"] = mode
        add(Vector(build, base_rate, row, arms_of(build, (5, 5)), carr_applied=True))

    # band kept, every bit of the record header carried
    add(Vector(build, rate_row(band=1 if build == "large" else 0), tracking_loop(0),
               arms_of(build, (77, 66)), seq=0xFFFF, blk=0xFFFF_FFFF, offset=7))
    return vectors


# -----------------------------------------------------------------------------
# Random vectors
# -----------------------------------------------------------------------------

def random_value(rng):
    scale = rng.choice((4, 12, 18, 23, 24))
    return rng.randrange(-(1 << (scale - 1)), 1 << (scale - 1)) if scale < 24 else \
        rng.randrange(LOW, BIG + 1)


def random_vector(build, rng):
    fields = regs.LAYOUTS["LOOP"][1]
    row = {name: rng.getrandbits(width) for name, (_, width) in fields.items()}
    for name in loop.COEF_NAMES[1::2]:
        row["coef_" + name] = rng.choice((rng.randrange(64), rng.randrange(8, 28)))
    row["coef_mode"] |= MODE_HW if rng.random() < 0.9 else 0
    if rng.random() < 0.5:
        row["int_freq"] = unsigned(rng.randrange(-(1 << 40), 1 << 40), 48)
        row["int_code"] = unsigned(rng.randrange(0, 0x4000_0000 << 16), 48)
    rate = {"carr_freq": rng.getrandbits(32), "code_rate": rng.randrange(0x4000_0001),
            "band": rng.getrandbits(1) if build == "large" else 0}
    arms = {arm: (random_value(rng), random_value(rng)) for arm in ARMS[build]}
    return Vector(build, rate, row, arms, seq=rng.getrandbits(16), blk=rng.getrandbits(32),
                  offset=rng.randrange(8), if_word=rng.getrandbits(32),
                  carr_applied=rng.random() < 0.15, code_applied=rng.random() < 0.15)


def vectors(build, seed, count):
    rng = random.Random(seed)
    result = directed(build)
    while len(result) < count:
        result.append(random_vector(build, rng))
    return result


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.loopvec",
                                     description="Write loop assist unit test vectors.")
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2000,
                        help="total vectors; the directed ones come first and are always written")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args(argv)
    lines = [vector.line() for vector in vectors(args.build, args.seed, args.count)]
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
