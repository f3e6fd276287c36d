# =============================================================================
# test_codes.py : code generator self-tests
# =============================================================================

import unittest

import numpy as np

from wbmodel import codes


def first_chips(chips, count):
    return int("".join(str(int(bit)) for bit in chips[:count]), 2)


class GpsCaTest(unittest.TestCase):

    def test_selector_and_state_forms_match_textbook(self):
        for prn in codes.CA_PRN:
            direct = codes.gps_ca_direct(prn)
            for form in ("selector", "state"):
                tracking, data = codes.generator_chips(codes.gps_ca_code(prn, form))
                np.testing.assert_array_equal(tracking, direct, err_msg=f"PRN {prn} {form}")
                np.testing.assert_array_equal(data, direct)

    def test_first_ten_chips(self):
        for prn, (_, _, octal) in codes.CA_PRN.items():
            tracking, _ = codes.generator_chips(codes.gps_ca_code(prn))
            self.assertEqual(first_chips(tracking, 10), octal, f"PRN {prn}")

    def test_balance_and_cross_correlation(self):
        levels = {prn: codes.chips_to_levels(codes.gps_ca_direct(prn)).astype(int)
                  for prn in codes.CA_PRN}
        for prn, level in levels.items():
            self.assertEqual(level.sum(), -1)
        # Gold code cross-correlation takes the values -1, -65 and 63 only
        allowed = {-1, -65, 63}
        for shift in range(0, 1023, 97):
            value = int(np.dot(levels[1], np.roll(levels[2], shift)))
            self.assertIn(value, allowed)


class GpsL5Test(unittest.TestCase):

    def test_initial_states_match_code_advance(self):
        for prn in codes.L5_PRN:
            pilot, data = codes.generator_chips(codes.gps_l5_code(prn))
            np.testing.assert_array_equal(data, codes.gps_l5_direct(prn, "I"))
            np.testing.assert_array_equal(pilot, codes.gps_l5_direct(prn, "Q"))

    def test_xa_short_cycle(self):
        code = codes.gps_l5_code(1)
        bits, states, counts = codes.lfsr_outputs(code.a, codes.L5_LENGTH)
        self.assertEqual(states[8190], code.a.init)
        self.assertEqual(counts[8190], 0)
        self.assertEqual(counts[8189], 8189)
        np.testing.assert_array_equal(bits[8190:], bits[: codes.L5_LENGTH - 8190])

    def test_xb_polynomials_are_maximal(self):
        self.assertEqual(codes.lfsr_period(codes.L5_XB_TAPS, 13), 8191)
        self.assertEqual(codes.lfsr_period(codes.L5_XA_TAPS, 13), 8191)


class GalileoE5aTest(unittest.TestCase):

    def test_generator_matches_fibonacci_form(self):
        for prn in codes.E5A_START:
            pilot, data = codes.generator_chips(codes.galileo_e5a_code(prn))
            np.testing.assert_array_equal(data, codes.galileo_e5a_direct(prn, "I"))
            np.testing.assert_array_equal(pilot, codes.galileo_e5a_direct(prn, "Q"))

    def test_first_chips_of_e5a_i_prn1(self):
        _, data = codes.generator_chips(codes.galileo_e5a_code(1))
        self.assertEqual(first_chips(data, 24), 0x3CEA9D)

    def test_polynomials_are_maximal(self):
        self.assertEqual(codes.lfsr_period(codes.E5A_POLY_1 >> 1, 14), 16383)
        self.assertEqual(codes.lfsr_period(codes.E5A_POLY_2 >> 1, 14), 16383)


class GeneratorStateTest(unittest.TestCase):

    def test_state_at_chip_restarts_sequence(self):
        code = codes.gps_l5_code(2)
        pilot, data = codes.generator_chips(code)
        for chip in (0, 1, 8189, 8190, 8191, 10229):
            a, b, b2, count_a, count_b = codes.generator_state(code, chip)
            out_a = codes.parity(a & code.a.out)
            self.assertEqual(out_a ^ codes.parity(b & code.b.out), pilot[chip])
            self.assertEqual(out_a ^ codes.parity(b2 & code.b.out), data[chip])


class MemoryAndSecondaryTest(unittest.TestCase):

    def test_memory_code_words_round_trip(self):
        chips = codes.memory_code(7)
        self.assertEqual(len(chips), codes.MEMORY_CODE_CHIPS)
        self.assertEqual(int(chips.sum()), codes.MEMORY_CODE_CHIPS // 2)
        words = codes.memory_code_words(chips)
        self.assertEqual(len(words), codes.SLOT_WORDS)
        self.assertTrue(all(0 <= word < 1 << 32 for word in words))
        ram = [0] * (3 * codes.SLOT_WORDS)
        ram[2 * codes.SLOT_WORDS: 3 * codes.SLOT_WORDS] = words
        np.testing.assert_array_equal(codes.code_ram_chips(ram, 2, len(chips)), chips)

    def test_memory_codes_differ_by_seed(self):
        first = codes.chips_to_levels(codes.memory_code(1)).astype(int)
        second = codes.chips_to_levels(codes.memory_code(2)).astype(int)
        self.assertLess(abs(int(np.dot(first, second))), 300)

    def test_boc_half_chips(self):
        chips = np.array([0, 1, 1, 0], dtype=np.uint8)
        np.testing.assert_array_equal(codes.boc_chips(chips), [0, 1, 1, 0, 1, 0, 0, 1])

    def test_secondary_lengths(self):
        lengths = {name: len(bits) for name, bits in codes.SECONDARY.items()}
        self.assertEqual(lengths, {"CS25": 25, "NH10": 10, "NH20": 20, "CS20": 20})


if __name__ == "__main__":
    unittest.main()
