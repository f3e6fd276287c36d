# =============================================================================
# test_acq.py : acquisition model self-tests
# =============================================================================

import tempfile
import unittest
from dataclasses import replace
from pathlib import Path

import numpy as np

from wbmodel import acq, acqvec, codes, signal, tlm

M7 = acqvec.M7
M7_CHIPS = acqvec.M7_CHIPS
LEVELS = np.array([-3, -1, 1, 3], dtype=np.int8)


def noise(seed, count=acq.SNAPSHOT_SAMPLES):
    return LEVELS[np.random.default_rng(seed).integers(0, 4, count)]


def small_config(**changes):
    config = acq.AcqConfig(code=acq.code_config(M7), code_rate=acqvec.EIGHTH, hyp_start=1000,
                           hyp_step=3, hyp_count=20, dopp_start=12_345_678, dopp_step=-400_000,
                           dopp_count=3, coh_len=100, noncoh=3, window_code=4, window_bins=1,
                           period=1016)
    return replace(config, **changes)


def plain_cell(config, levels, chips, hyp, bin_index):
    """One cell written out sample by sample from the correlation rules."""
    length = len(chips)
    delay = config.hyp_start + hyp * config.hyp_step
    word = (config.dopp_start + bin_index * config.dopp_step) % (1 << 32)
    power = 0
    for segment in range(config.noncoh):
        sum_i = sum_q = 0
        for n in range(8 * config.coh_len * segment, 8 * config.coh_len * (segment + 1)):
            phi = ((n - delay) * config.code_rate) % (length << 32)
            bit = int(chips[phi >> 32]) ^ (config.code["boc_en"] & (phi >> 31) & 1)
            sign = -1 if bit else 1
            p = ((n * word) % (1 << 32)) >> 29
            sum_i += sign * int(levels[n]) * tlm.CARRIER_COS[p]
            sum_q -= sign * int(levels[n]) * tlm.CARRIER_SIN[p]
        power += sum_i * sum_i + sum_q * sum_q
    return power


class CorrelationTest(unittest.TestCase):

    def test_fft_matches_direct_sums(self):
        memory = codes.memory_code(5, 700)
        ram = {10 * codes.SLOT_WORDS + i: w for i, w in enumerate(codes.memory_code_words(memory))}
        configs = [
            small_config(),
            small_config(code=acq.code_config(M7, boc=True), hyp_step=64, hyp_count=15,
                         hyp_start=0, coh_len=32, noncoh=20),
            small_config(code=acq.code_config(None, 700, track_slot=10), code_rate=0x3FFF_0000,
                         hyp_start=2700, period=2800, hyp_count=33, hyp_step=1),
            small_config(code=acq.code_config(codes.gps_l5_code(1)), data=True,
                         code_rate=acq.MAX_CODE_RATE, hyp_start=40000, period=40920,
                         coh_len=5625, noncoh=1, dopp_count=2),
        ]
        for index, config in enumerate(configs):
            levels = noise(index)
            fast = acq.search(config, levels, ram)
            slow = acq.search(config, levels, ram, direct=True)
            np.testing.assert_array_equal(fast.powers, slow.powers, err_msg=f"config {index}")

    def test_cells_match_plain_loop(self):
        memory = codes.memory_code(6, 300)
        ram = {2 * codes.SLOT_WORDS + i: w for i, w in enumerate(codes.memory_code_words(memory))}
        configs = [
            (small_config(coh_len=40, noncoh=2), M7_CHIPS),
            (small_config(code=acq.code_config(M7, boc=True), coh_len=32, noncoh=1,
                          hyp_start=1015, dopp_step=0x9000_0000), M7_CHIPS),
            (small_config(code=acq.code_config(None, 300, boc=True, data_slot=2), data=True,
                          code_rate=0x2345_6789, period=1100, coh_len=33, noncoh=2), memory),
        ]
        for index, (config, chips) in enumerate(configs):
            levels = noise(20 + index)
            result = acq.search(config, levels, ram)
            for hyp, bin_index in ((0, 0), (7, 1), (config.hyp_count - 1, 2)):
                self.assertEqual(result.powers[bin_index, hyp],
                                 plain_cell(config, levels, chips, hyp, bin_index),
                                 f"config {index} cell {hyp}, {bin_index}")

    def test_largest_power_fits(self):
        config = small_config(coh_len=acq.SNAPSHOT_BLOCKS, noncoh=1, dopp_start=0, dopp_step=0,
                              dopp_count=1, hyp_start=0, hyp_step=1, hyp_count=1)
        chips = acq.replica(config, M7_CHIPS, 0, acq.SNAPSHOT_SAMPLES)
        levels = (3 * (1 - 2 * chips.astype(np.int8))).astype(np.int8)
        result = acq.search(config, levels)
        self.assertEqual(result.peak.power, 45 * acq.SNAPSHOT_SAMPLES ** 2)
        self.assertLess(result.peak.power, 1 << acq.POWER_BITS)
        self.assertEqual(result.registers()[1], (acq.OFFSET["PEAK_POWER_HI"],
                                                 result.peak.power >> 32))


class FloatSanityTest(unittest.TestCase):

    def test_peak_against_float_correlator(self):
        case = [c for c in acqvec.unit_cases() if c.name == "two_satellites"][0]
        config = case.config
        levels = acqvec.snapshot_levels(case)[config.band]
        result = acq.search(config, levels)

        # float search: exact carrier and code, no table
        total = 8 * config.coh_len * config.noncoh
        n = np.arange(total)
        chips_per_sample = config.code_rate / 2 ** 32
        powers = np.zeros((config.dopp_count, config.hyp_count))
        for bin_index, word in enumerate(config.words):
            signed = word - (1 << 32) if word >= 1 << 31 else word
            carrier = np.exp(-2j * np.pi * signed / 2 ** 32 * n)
            mixed = levels[:total] * carrier
            for hyp, delay in enumerate(config.delays):
                chip = np.floor((n - delay) * chips_per_sample).astype(np.int64) % len(M7_CHIPS)
                sums = (mixed * (1 - 2 * M7_CHIPS[chip].astype(float))).reshape(
                    config.noncoh, -1).sum(axis=1)
                powers[bin_index, hyp] = np.sum(np.abs(sums) ** 2)
        peak = np.unravel_index(np.argmax(powers), powers.shape)
        self.assertEqual((result.peak.bin, result.peak.hyp), tuple(int(x) for x in peak))

        # the table has gain sqrt(5) and costs under 0.3 dB against an exact carrier
        ratio = result.powers[peak] / powers[peak] / 5.0
        self.assertGreater(10 * np.log10(ratio), -0.3)
        self.assertLess(10 * np.log10(ratio), 0.1)
        correlation = np.corrcoef(result.powers.ravel(), powers.ravel())[0, 1]
        self.assertGreater(correlation, 0.98)

    def test_detection_margin(self):
        # peak over the mean noise cell, against the textbook C/N0 T
        case = [c for c in acqvec.unit_cases() if c.name == "peak_first_bin"][0]
        config = case.config
        levels = acqvec.snapshot_levels(case)[config.band]
        result = acq.search(config, levels)
        source = case.sources[0]
        delays = config.delays
        far = np.abs(delays - source.delay) > 16
        noise_power = result.powers[:, far].mean()
        segment = 8 * config.coh_len / signal.SAMPLE_RATE
        expected = 1 + 10 ** (source.cn0 / 10) * segment
        measured = result.peak.power / noise_power
        # two-bit samples, half-chip code offset and the table lose a few dB
        self.assertGreater(10 * np.log10(measured / expected), -4.0)
        self.assertLess(10 * np.log10(measured / expected), 0.5)


class PeakRuleTest(unittest.TestCase):

    def rule(self, powers, **changes):
        settings = dict(hyp_start=0, hyp_step=10, hyp_count=powers.shape[1],
                        dopp_count=powers.shape[0], period=100, window_code=10, window_bins=0)
        settings.update(changes)
        config = small_config(**settings)
        return acq.pick_peaks(config, np.array(powers, dtype=np.int64))

    def test_new_peak_in_window_keeps_second(self):
        peak, second = self.rule(np.array([[5, 0, 0, 9, 0, 0, 0, 0, 12, 0]]))
        self.assertEqual((peak.power, peak.hyp), (12, 8))
        self.assertEqual((second.power, second.hyp), (9, 3))
        peak, second = self.rule(np.array([[5, 0, 0, 9, 11, 0, 0, 0, 0, 0]]))
        self.assertEqual((peak.power, peak.hyp), (11, 4))
        self.assertEqual((second.power, second.hyp), (5, 0))

    def test_circular_distance(self):
        # hypotheses 0 and 9 are 10 samples apart round the period
        peak, second = self.rule(np.array([[7, 0, 0, 0, 3, 0, 0, 0, 0, 6]]))
        self.assertEqual(peak.hyp, 0)
        self.assertEqual((second.power, second.hyp), (3, 4))

    def test_ties_and_bins(self):
        peak, second = self.rule(np.array([[4, 0, 0], [4, 0, 0]]))
        self.assertEqual((peak.bin, second.bin, second.power), (0, 1, 4))
        peak, second = self.rule(np.array([[4, 0, 0], [4, 0, 0]]), window_bins=1)
        self.assertEqual((peak.bin, second.power, second.bin, second.hyp), (0, 0, 0, 0))

    def test_empty_second(self):
        peak, second = self.rule(np.array([[0, 3, 0]]), window_code=50)
        self.assertEqual((peak.power, peak.hyp), (3, 1))
        self.assertEqual((second.power, second.bin, second.hyp), (0, 0, 0))


class StartCheckTest(unittest.TestCase):

    def refused(self, build=tlm.LARGE, head=0x100, held=(False, False), **changes):
        config = acqvec.m7_config(**changes)
        return bool(acq.start_refusals(config, build, head, held))

    def test_limits(self):
        self.assertFalse(self.refused())
        self.assertFalse(self.refused(coh_len=32, noncoh=1))
        self.assertFalse(self.refused(coh_len=1875, noncoh=3))
        self.assertTrue(self.refused(coh_len=1876, noncoh=3))
        self.assertTrue(self.refused(coh_len=31, noncoh=1))
        self.assertFalse(self.refused(hyp_step=64, hyp_count=16, hyp_start=1015))
        self.assertTrue(self.refused(hyp_step=8, hyp_count=128))
        self.assertFalse(self.refused(hyp_step=8, hyp_count=127))
        self.assertTrue(self.refused(code_rate=acq.MAX_CODE_RATE + 1))
        self.assertFalse(self.refused(code_rate=acq.MAX_CODE_RATE))

    def test_code(self):
        memory = acq.code_config(None, 8192, track_slot=34)
        self.assertFalse(self.refused(code=memory))
        self.assertTrue(self.refused(code=dict(memory, code_len=8193)))
        self.assertTrue(self.refused(code=memory, build=tlm.SMALL))
        self.assertFalse(self.refused(code=dict(memory, data_slot=0), data=True))
        self.assertFalse(self.refused(code=acq.code_config(M7, length=acq.MIN_CODE_LEN)))

    def test_capture_start(self):
        self.assertFalse(self.refused(start_blk=0x100 + 2048))
        self.assertTrue(self.refused(start_blk=0x100 + 2049))
        self.assertFalse(self.refused(head=0xFFFF_FFFF, start_blk=0))
        self.assertTrue(self.refused(head=5, start_blk=5))
        self.assertTrue(self.refused(capture=0))
        self.assertFalse(self.refused(capture=0, held=(True, False)))
        self.assertFalse(self.refused(capture=0, start_blk=0, held=(True, False)))
        self.assertTrue(self.refused(capture=acq.CAPTURE_L5, held=(False, True)))
        self.assertFalse(self.refused(capture=acq.CAPTURE_L5, held=(True, False)))
        self.assertTrue(self.refused(capture=acq.CAPTURE_L5, held=(True, False), build=tlm.SMALL))


class VectorFileTest(unittest.TestCase):

    def test_files_read_back(self):
        cases = {case.name: case for case in acqvec.unit_cases()}
        with tempfile.TemporaryDirectory() as folder:
            for name in ("data_memory", "code_wrap", "search_l5"):
                case = cases[name]
                directory = Path(folder) / name
                acqvec.write_case(case, tlm.LARGE, directory)
                info = dict(line.split() for line in (directory / "case.txt").read_text().splitlines())
                words = np.array([int(line, 16) for line in
                                  (directory / "snap.hex").read_text().split()], dtype=np.uint64)
                offset = (case.config.start_blk - int(info["first"], 16)) % (1 << 32)
                words = words[offset: offset + acq.SNAPSHOT_BLOCKS]
                band = case.config.band
                half = (words >> np.uint64(16 * band)) & np.uint64(0xFFFF)
                pairs = (half[:, None] >> (2 * np.arange(8, dtype=np.uint64))) & np.uint64(3)
                pairs = pairs.ravel().astype(np.int64)
                levels = np.where(pairs & 1, 3, 1) * np.where(pairs & 2, -1, 1)
                ram = {}
                if (directory / "coderam.hex").exists():
                    for line in (directory / "coderam.hex").read_text().splitlines():
                        address, word = line.split()
                        ram[int(address, 16)] = int(word, 16)
                written = {}
                for line in (directory / "regs.txt").read_text().splitlines():
                    address, value = line.split()
                    written[int(address, 16)] = int(value, 16)
                cfg_words = [written[acq.OFFSET["CODE"] + 4 * i] for i in range(acq.CODE_WORDS)]
                packed = sum(word << (32 * i) for i, word in enumerate(cfg_words))
                code = acq.regs.unpack("CFG", packed)
                config = replace(case.config, code=code)
                self.assertEqual(written[acq.OFFSET["CTRL"]], case.config.ctrl)
                result = acq.search(config, levels.astype(np.int8), ram)
                expect = [tuple(int(x, 16) for x in line.split())
                          for line in (directory / "expect.txt").read_text().splitlines()]
                self.assertEqual(expect, result.registers(), name)


class TopCaseTest(unittest.TestCase):

    def test_cases_write_every_search(self):
        from wbmodel import cases
        with tempfile.TemporaryDirectory() as folder:
            for name in ("acq_l1ca", "acq_e1", "acq_l5"):
                case = cases.CASES[name]()
                cases.write_case(case, Path(folder) / name)
                script = (Path(folder) / name / "host.txt").read_text().splitlines()
                polls = [line for line in script if line.startswith("POLL 34004 00000003")]
                self.assertEqual(len(polls), len(case.searches), name)
                reads = [line for line in script if line.startswith("R 34080 ")]
                self.assertEqual(len(reads), len(case.searches), name)


if __name__ == "__main__":
    unittest.main()
