# =============================================================================
# test_loop.py : loop assist arithmetic against ideal discriminators
# =============================================================================

import math
import random
import tempfile
import unittest
from pathlib import Path

from wbmodel import loop, loopvec, regs
from wbmodel.loop import MODE_AID, MODE_CARR3, MODE_DLL2, MODE_FLL2Q, MODE_HW, MODE_PLL4Q

CORDIC_GAIN = math.prod(math.sqrt(1.0 + 4.0 ** -i) for i in range(16))
ANGLE_UNITS = 2.0 ** 16 / (2.0 * math.pi)


# -----------------------------------------------------------------------------
# Ideal discriminators
# -----------------------------------------------------------------------------

def ideal_angle(x, y, four_quadrant):
    if x == 0 and y == 0:
        return 0.0
    if not four_quadrant and x < 0:
        x, y = -x, -y
    return math.atan2(y, x) * ANGLE_UNITS


def ideal_envelope(early, late):
    me, ml = math.hypot(*early), math.hypot(*late)
    return 0.0 if me + ml == 0 else (me - ml) / (me + ml) * 2 ** 15


def ideal_power(early, late):
    pe, pl = early[0] ** 2 + early[1] ** 2, late[0] ** 2 + late[1] ** 2
    return 0.0 if pe + pl == 0 else (pe - pl) / (pe + pl) * 2 ** 15


def ideal_fll(prev, current, four_quadrant):
    cross = prev[0] * current[1] - prev[1] * current[0]
    dot = prev[0] * current[0] + prev[1] * current[1]
    return ideal_angle(dot, cross, four_quadrant)


def angle_slack(x, y):
    # each of the 16 shifted adds can drop one LSB of the input
    return 4 + 16 * ANGLE_UNITS / max(math.hypot(x, y), 1.0)


def angle_error(a, b):
    return abs((a - b + 2 ** 15) % 2 ** 16 - 2 ** 15)


def random_pair(rng, bits):
    return (rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)),
            rng.randrange(-(1 << (bits - 1)), 1 << (bits - 1)))


class CordicTest(unittest.TestCase):

    def test_angle_table(self):
        table = tuple(round(math.atan(2.0 ** -i) * ANGLE_UNITS) for i in range(16))
        self.assertEqual(table, loop.ANGLE_TABLE)

    def test_angles_against_atan2(self):
        rng = random.Random(5)
        for _ in range(4000):
            x, y = random_pair(rng, rng.choice((8, 14, 24)))
            if abs(x) + abs(y) < 64:
                continue
            for four in (True, False):
                angle, magnitude = loop.cordic(x, y, four)
                self.assertLessEqual(angle_error(angle, ideal_angle(x, y, four)), angle_slack(x, y),
                                     (x, y, four))
                expect = CORDIC_GAIN * math.hypot(x, y)
                self.assertLessEqual(abs(magnitude - expect), 2e-4 * expect + 20, (x, y))

    def test_axes_and_extremes(self):
        big, low = (1 << 23) - 1, -(1 << 23)
        cases = {(big, 0): 0, (0, big): 16384, (low, 0): -32768, (0, low): -16384,
                 (big, big): 8192, (low, low): -24576}
        for (x, y), expect in cases.items():
            angle, magnitude = loop.cordic(x, y, True)
            self.assertLessEqual(angle_error(angle, expect), 4, (x, y, angle))
            self.assertLess(magnitude, 1 << 25)
        self.assertEqual(loop.cordic(0, 0, True), (0, 0))
        # the two-quadrant form folds the left half plane onto the right
        angle, _ = loop.cordic(low, 0, False)
        self.assertLessEqual(abs(angle), 4)
        angle, _ = loop.cordic(-1000, -1000, False)
        self.assertLessEqual(angle_error(angle, 8192), 4)


class DividerTest(unittest.TestCase):

    def test_against_exact_ratio(self):
        rng = random.Random(6)
        for _ in range(4000):
            d = rng.randrange(1, 1 << rng.choice((4, 16, 26, 32)))
            n = rng.randrange(-d, d + 1)
            q = loop.divide(n, d)
            exact = n / d * 2 ** 15
            self.assertLess(abs(q - exact), 1.0 + (exact > 32767 or exact < -32767), (n, d))
            self.assertLessEqual(abs(q), 32767)

    def test_limits(self):
        self.assertEqual(loop.divide(0, 0), 0)
        self.assertEqual(loop.divide(5, 5), 32767)
        self.assertEqual(loop.divide(-5, 5), -32767)
        self.assertEqual(loop.divide(1, 3), 10922)
        self.assertEqual(loop.divide(-1, 3), -10922)


class DiscriminatorTest(unittest.TestCase):
    """Bit-exact discriminators against atan2 and exact ratios."""

    def arms(self, rng):
        bits = rng.choice((10, 16, 23))
        arms = {arm: random_pair(rng, bits) for arm in ("ve", "e", "p", "l", "vl")}
        return arms

    def test_random_records(self):
        rng = random.Random(7)
        for _ in range(1500):
            arms = self.arms(rng)
            prev = random_pair(rng, rng.choice((10, 16, 23)))
            for mode in (0, MODE_PLL4Q | MODE_FLL2Q, loop.MODE_DLLPOW):
                disc = loop.discriminators(arms, mode, (prev[0], prev[1], 1))
                pll = ideal_angle(*arms["p"], bool(mode & MODE_PLL4Q))
                self.assertLessEqual(angle_error(disc.pll, pll), angle_slack(*arms["p"]))
                if mode & loop.MODE_DLLPOW:
                    dll, slack = ideal_power(arms["e"], arms["l"]), 60
                else:
                    dll, slack = ideal_envelope(arms["e"], arms["l"]), 12
                total = math.hypot(*arms["e"]) + math.hypot(*arms["l"])
                slack += 2 ** 15 * 40 / max(total, 1.0)
                self.assertLessEqual(abs(disc.dll - dll), slack, (arms, mode))
                fll = ideal_fll(prev, arms["p"], not mode & MODE_FLL2Q)
                # the common normalization leaves the smaller prompt fewer bits
                pi, pq, ci, cq = loop.fll_normalize([*prev, *arms["p"]])
                smaller = max(min(math.hypot(pi, pq), math.hypot(ci, cq)), 1.0)
                dot = (pi * ci + pq * cq) >> 9
                cross = (pi * cq - pq * ci) >> 9
                limit = 4 + 2 * ANGLE_UNITS / smaller + angle_slack(dot, cross)
                # a prompt normalized to a few LSB has no angle to compare
                if smaller >= 16:
                    self.assertLessEqual(angle_error(disc.fll, fll), limit,
                                         (prev, arms["p"], mode))

    def test_fll_invalid_and_side_peak(self):
        arms = {"ve": (0, 0), "e": (10, 0), "p": (100, 50), "l": (10, 0), "vl": (0, 0)}
        self.assertEqual(loop.discriminators(arms, 0, (5, 5, 0)).fll, 0)
        self.assertEqual(loop.discriminators(arms, 0, (5, 5, 0)).side_peak, 0)
        # est(P) = 100 + 25; est(VL) = 126
        arms["vl"] = (0, 126)
        self.assertEqual(loop.discriminators(arms, 0, (5, 5, 0)).side_peak, 1)
        arms["vl"] = (125, 0)
        self.assertEqual(loop.discriminators(arms, 0, (5, 5, 0)).side_peak, 0)
        small = {arm: arms[arm] for arm in ("e", "p", "l")}
        self.assertEqual(loop.discriminators(small, 0, (5, 5, 0)).side_peak, 0)


# -----------------------------------------------------------------------------
# Filters
# -----------------------------------------------------------------------------

def row(mode, **fields):
    values = {name: 0 for name in regs.LAYOUTS["LOOP"][1]}
    values["coef_mode"] = mode | MODE_HW
    for name, value in fields.items():
        values[name] = loop.unsigned(value, regs.LAYOUTS["LOOP"][1][name][1])
    return values


RATE = {"carr_freq": 1000, "code_rate": 0x0100_0000, "band": 1}
LOCKED = {"e": (500, 0), "p": (1000, 0), "l": (500, 0)}


class FilterTest(unittest.TestCase):

    def test_gain_rounds_down(self):
        self.assertEqual(loop.gain(3, 17, 1), (3 << 16) >> 17)
        self.assertEqual(loop.gain(3, 17, -1), -2)
        self.assertEqual(loop.gain(-1, 63, 1), -1)

    def test_second_order_step(self):
        # e_p of (1000, 1000) is 8192 within the CORDIC error
        arms = dict(LOCKED, p=(1000, 1000))
        e_p = loop.discriminators(arms, 0, (0, 0, 0)).pll
        loop_row = row(0, coef_pll_k1=3, coef_pll_s1=0, coef_pll_k2=1, coef_pll_s2=4,
                       int_freq=100 << 16, int_code=0x0100_0000 << 16)
        rate, new = loop.update(RATE, loop_row, 9, arms, 0)
        int_freq = (100 << 16) + (e_p << 16 >> 4)
        self.assertEqual(loop.signed(new["int_freq"], 48), int_freq)
        self.assertEqual(rate["carr_freq"], (int_freq + (3 * e_p << 16)) >> 16)
        self.assertEqual(rate["band"], 1)
        self.assertEqual(new["out_seq"], 9)
        self.assertEqual(new["prev_valid"], 1)
        self.assertEqual((new["prev_ip"], new["prev_qp"]), (1000, 1000))
        self.assertEqual(new["out_carr_freq"], rate["carr_freq"])
        # first-order DLL with no DLL gain keeps the base code rate
        self.assertEqual(rate["code_rate"], 0x0100_0000)

    def test_third_order_accumulates(self):
        arms = dict(LOCKED, p=(1000, 1000))
        loop_row = row(MODE_CARR3, coef_pll_k3=1, coef_pll_s3=0, int_accel=5)
        e_p = loop.discriminators(arms, 0, (0, 0, 0)).pll
        _, new = loop.update(RATE, loop_row, 0, arms, 0)
        self.assertEqual(loop.signed(new["int_accel"], 32), 5 + (e_p << 16))
        self.assertEqual(loop.signed(new["int_freq"], 48), 5 + (e_p << 16))

    def test_saturation_and_sticky_bits(self):
        top = (1 << 47) - 1
        arms = dict(LOCKED, p=(1000, 1000))
        loop_row = row(MODE_CARR3 | MODE_DLL2, coef_pll_k2=32767, coef_pll_k3=32767,
                       coef_dll_k2=32767, int_freq=top, int_accel=(1 << 31) - 1,
                       int_code=top, sat=0)
        arms["e"] = (5000, 0)
        rate, new = loop.update(RATE, loop_row, 0, arms, 0)
        self.assertEqual(new["sat"], 7)
        self.assertEqual(loop.signed(new["int_freq"], 48), top)
        self.assertEqual(rate["code_rate"], 0x4000_0000)
        # a quiet update keeps the bits
        _, again = loop.update(RATE, row(0, sat=5), 0, LOCKED, 0)
        self.assertEqual(again["sat"], 5)

    def test_code_word_clamp_sets_no_bit(self):
        rate, new = loop.update(RATE, row(0, int_code=-(1 << 20)), 0, LOCKED, 0)
        self.assertEqual(rate["code_rate"], 0)
        self.assertEqual(new["sat"], 0)

    def test_aiding(self):
        # aid ratio 1/4 on a carrier word 400 above the IF word
        loop_row = row(MODE_AID, coef_aid_k=1, coef_aid_s=2, int_freq=1400 << 16,
                       int_code=1 << 16)
        rate, _ = loop.update(RATE, loop_row, 0, LOCKED, 1000)
        self.assertEqual(rate["carr_freq"], 1400)
        self.assertEqual(rate["code_rate"], 1 + 100)

    def test_shadow_words_reseed(self):
        shadow = {"carr_freq": loop.unsigned(-2000, 32), "code_rate": 0x0200_0000, "band": 0}
        loop_row = row(MODE_AID, coef_aid_k=1, coef_aid_s=2, coef_pll_k1=5, int_freq=9 << 16)
        rate, new = loop.update(shadow, loop_row, 0, dict(LOCKED, p=(10, 10)), 0, True, True)
        self.assertEqual(rate["carr_freq"], shadow["carr_freq"])
        self.assertEqual(loop.signed(new["int_freq"], 48), -2000 << 16)
        self.assertEqual(rate["code_rate"], 0x0200_0000)
        self.assertEqual(loop.signed(new["int_code"], 48), (0x0200_0000 << 16) - (-500 << 16))
        self.assertEqual(new["out_code_rate"], 0x0200_0000)
        self.assertNotEqual(new["out_disc_pll"], 0)

    def test_software_mode(self):
        loop_row = row(0)
        loop_row["coef_mode"] = MODE_CARR3
        self.assertIsNone(loop.update(RATE, loop_row, 0, LOCKED, 0))

    def test_designed_gains(self):
        fields = loop.loop_coefficients(45e6, 1e-3, pll_bw=10.0, dll_bw=1.0)
        k, s = loop.signed(fields["coef_pll_k1"], 16), fields["coef_pll_s1"]
        hz_per_cycle = k / 2 ** s * 2 ** 16 * 45e6 / 2 ** 32
        self.assertAlmostEqual(hz_per_cycle, 1.414 * 10.0 / 0.53, delta=0.01)
        self.assertGreaterEqual(abs(k), 1 << 14)


# -----------------------------------------------------------------------------
# Unit vectors
# -----------------------------------------------------------------------------

class VectorTest(unittest.TestCase):

    def test_record_packing(self):
        packed = loopvec.pack_record(0xBEEF, 0x8765_4321, 6, [-1, 2])
        self.assertEqual(packed & 0xFFFF, 0xBEEF)
        self.assertEqual((packed >> 16) & 0xFFFF_FFFF, 0x8765_4321)
        self.assertEqual((packed >> 48) & 7, 6)
        self.assertEqual((packed >> 51) & 0xFFFFFF, 0xFFFFFF)
        self.assertEqual(packed >> 75, 2)

    def test_files(self):
        for build, arms in (("large", 5), ("small", 3)):
            with tempfile.TemporaryDirectory() as folder:
                path = Path(folder) / "vectors.txt"
                loopvec.main(["--build", build, "--seed", "3", "--count", "600", "--out", str(path)])
                lines = path.read_text().splitlines()
            self.assertGreaterEqual(len(lines), 600)
            writes = 0
            for line in lines:
                fields = line.split()
                self.assertEqual(len(fields), 9)
                record = int(fields[5], 16)
                self.assertLess(record.bit_length(), 51 + 48 * arms + 1)
                rate = regs.unpack("RATE", int(fields[3], 16))
                loop_row = regs.unpack("LOOP", int(fields[4], 16))
                new_rate = regs.unpack("RATE", int(fields[7], 16))
                new_loop = regs.unpack("LOOP", int(fields[8], 16))
                writes += int(fields[6])
                if fields[6] == "0":
                    self.assertEqual((rate, loop_row), (new_rate, new_loop))
                    self.assertFalse(loop_row["coef_mode"] & MODE_HW)
                else:
                    self.assertEqual(new_rate["band"], rate["band"])
                    self.assertEqual(new_loop["out_seq"], record & 0xFFFF)
                    self.assertLessEqual(new_rate["code_rate"], 0x4000_0000)
            self.assertGreater(writes, len(lines) // 2)
