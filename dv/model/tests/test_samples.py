# =============================================================================
# test_samples.py : ADC formats and sample file
# =============================================================================

import tempfile
import unittest
from pathlib import Path

import numpy as np

from wbmodel import samples, signal


class FormatTest(unittest.TestCase):

    def test_code_tables(self):
        # code 00, 01, 10, 11 for each format
        expected = {samples.FMT_SIGN_MAG: [1, 3, -1, -3],
                    samples.FMT_OFFSET_BIN: [-3, -1, 1, 3],
                    samples.FMT_TWOS_COMP: [1, 3, -3, -1]}
        for fmt, levels in expected.items():
            self.assertEqual(samples.decode(np.arange(4), fmt).tolist(), levels)

    def test_encode_decode_round_trip(self):
        levels = np.array([-3, -1, 1, 3, 3, -1], dtype=np.int8)
        for fmt in samples.CODE_LEVELS:
            codes = samples.encode(levels, fmt)
            self.assertTrue(((codes >= 0) & (codes <= 3)).all())
            np.testing.assert_array_equal(samples.decode(codes, fmt), levels)

    def test_hex_file_round_trip(self):
        rng = np.random.default_rng(3)
        codes = rng.integers(0, 4, (2, 64)).astype(np.uint8)
        with tempfile.TemporaryDirectory() as folder:
            path = Path(folder) / "samples.hex"
            samples.write_hex(path, codes[0], codes[1])
            lines = path.read_text().splitlines()
            self.assertEqual(len(lines), 64)
            self.assertEqual(int(lines[5], 16), (codes[1][5] << 2) | codes[0][5])
            np.testing.assert_array_equal(samples.read_hex(path), codes)

    def test_partial_block_is_refused(self):
        with tempfile.TemporaryDirectory() as folder:
            with self.assertRaises(ValueError):
                samples.write_hex(Path(folder) / "x.hex", np.zeros(12, np.uint8), np.zeros(12, np.uint8))


class QuantizerTest(unittest.TestCase):

    def test_noise_only_level_shares(self):
        scenario = signal.Scenario(samples=80000, seed=4)
        levels = signal.generate(scenario)
        for band in range(2):
            share_outer = np.mean(np.abs(levels[band]) == 3)
            # P(|x| > sigma) for Gaussian noise is 0.317
            self.assertAlmostEqual(share_outer, 0.317, delta=0.01)
            self.assertAlmostEqual(float(np.mean(levels[band] > 0)), 0.5, delta=0.01)


if __name__ == "__main__":
    unittest.main()
