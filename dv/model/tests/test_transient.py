# =============================================================================
# test_transient.py : check of the prompt angles over a transient window
# =============================================================================

import contextlib
import io
import math
import tempfile
import unittest
from pathlib import Path

from wbmodel import tlm, transient

PROMPT_ARM = tlm.LARGE.track_arms.index("p")
ARMS = len(tlm.LARGE.track_arms)
SIZE = 100000.0
BOUND = 2.0 / 360.0


def record_line(seq, angle):
    words = []
    for arm in range(ARMS):
        turn = angle if arm == PROMPT_ARM else 0.0
        words += [int(round(SIZE * math.cos(2.0 * math.pi * turn))) & tlm.MASK24,
                  int(round(SIZE * math.sin(2.0 * math.pi * turn))) & tlm.MASK24]
    return f"T 0 {seq:04x} {1000 + seq:08x} 3 {ARMS} " + " ".join(f"{word:06x}" for word in words)


class TransientCheckTest(unittest.TestCase):

    def run_check(self, offset_deg, seqs=range(10), window_lines=None):
        # expected angles on both sides of the Costas wrap, so the fold counts
        expected = [0.24 + 0.003 * seq for seq in range(10)]
        with tempfile.TemporaryDirectory() as folder:
            case_dir = Path(folder)
            lines = window_lines or [f"B 0 0.5 {BOUND:.6f}"] + [
                f"W 0 {seq:04x} {angle:.6f}" for seq, angle in enumerate(expected)]
            (case_dir / "transient.txt").write_text("\n".join(lines) + "\n")
            records = case_dir / "records.txt"
            records.write_text("\n".join(record_line(seq, expected[seq] + offset_deg / 360.0)
                                         for seq in seqs) + "\n")
            with contextlib.redirect_stdout(io.StringIO()):
                return transient.main([str(case_dir), str(records), "--build", "large"])

    def test_inside_bound_passes(self):
        self.assertEqual(self.run_check(1.5), 0)
        self.assertEqual(self.run_check(-1.5), 0)

    def test_outside_bound_fails(self):
        self.assertEqual(self.run_check(2.5), 1)
        self.assertEqual(self.run_check(-2.5), 1)

    def test_missing_record_fails(self):
        self.assertEqual(self.run_check(0.0, seqs=range(9)), 1)

    def test_unparsed_line_fails(self):
        self.assertEqual(self.run_check(0.0, window_lines=["B 0 0.5"]), 1)
        self.assertEqual(self.run_check(0.0, window_lines=["# nothing"]), 1)


if __name__ == "__main__":
    unittest.main()
