# =============================================================================
# test_cases.py : generated test cases and committed case folders
# =============================================================================

import re
import tempfile
import unittest
from pathlib import Path

from wbmodel import cases, cases_acq, tlm

SCRIPT_LINE = re.compile(
    r"(#.*|W [0-9a-f]{5} [0-9a-f]{8}|WE [0-9a-f]{5} [0-9a-f]{8}|R [0-9a-f]{5} [0-9a-f]{8} [0-9a-f]{8}"
    r"|RE [0-9a-f]{5}|RANY [0-9a-f]{5} [0-9a-f]{8}(?: [0-9a-f]{8})+"
    r"|POLL [0-9a-f]{5} [0-9a-f]{8} [0-9a-f]{8} \d+|PLAY|WAIT_BLOCK \d+|WAIT_CLK \d+"
    r"|IRQ (?:result|meas|acq|error) [01]|RESET \d+|RANGE [0-9a-f]{5} [0-9a-f]{8} [0-9a-f]{8}"
    r"|POLL_GAP \d+|MARK|WITHIN \d+|WAIT_HEAD \d+ \d+|ENABLE_RETRY \d+ \d+|END)")
RECORD_LINE = re.compile(r"[TD] \d+ [0-9a-f]{4} [0-9a-f]{8} [0-7] (\d)((?: [0-9a-f]{8})+)")
CASE_FILES = ("samples.hex", "host.txt", "expect.txt", "case.json")
# measurement cases whose channels stop before a dump, never run or run too
# briefly for one, so that no record is cut
NO_DUMP_CASES = ("meas_visit_disable", "meas_reset", "meas_scan_arm", "meas_carrier_wrap",
                 "meas_start_tail", "meas_start_near", "meas_start_stop")
# written outside CI by make accept and make pull_in (minutes and hundreds of
# MB) and by make gls
OUTSIDE_CI_CASES = ("accept_100ms", "loop_pull_in_300ms", "accept_gate")


def check_folder(test, folder, build):
    script = (folder / "host.txt").read_text().splitlines()
    for number, line in enumerate(script, 1):
        test.assertRegex(line, SCRIPT_LINE, f"{folder.name} host.txt:{number}")
        if line.split()[0] in ("W", "R", "WE", "RE", "POLL", "RANY"):
            address = int(line.split()[1], 16)
            test.assertEqual(address % 4, 0)
    test.assertEqual(script[-1], "END")
    test.assertEqual(sum(line == "PLAY" for line in script), 1)

    arms = len(build.track_arms)
    for line in (folder / "expect.txt").read_text().splitlines():
        if line.startswith("#"):
            continue
        match = RECORD_LINE.fullmatch(line)
        test.assertIsNotNone(match, line)
        count = int(match.group(1))
        test.assertEqual(count, arms if line[0] == "T" else 1)
        test.assertEqual(len(match.group(2).split()), 2 * count)

    lines = (folder / "samples.hex").read_text().splitlines()
    test.assertEqual(len(lines) % 8, 0)
    test.assertTrue(all(re.fullmatch(r"[0-9a-f]", line) for line in lines[:1000]))


class CaseTest(unittest.TestCase):

    def test_every_case_generates(self):
        with tempfile.TemporaryDirectory() as temp:
            for name, make in cases.CASES.items():
                if name in OUTSIDE_CI_CASES:
                    continue
                case = make()
                records = cases.write_case(case, Path(temp) / name)
                # a search alone produces no tracking record
                if isinstance(case, cases_acq.AcqCase):
                    self.assertIn("POLL 34004", (Path(temp) / name / "host.txt").read_text())
                else:
                    self.assertTrue(records or name in NO_DUMP_CASES, name)
                check_folder(self, Path(temp) / name, case.build)

    def test_small_build_variant(self):
        with tempfile.TemporaryDirectory() as temp:
            case = cases.small_build(cases.CASES["l1_ca"]())
            cases.write_case(case, Path(temp) / case.name)
            check_folder(self, Path(temp) / case.name, tlm.SMALL)
        with self.assertRaises(ValueError):
            cases.small_build(cases.CASES["l5"]())

    def test_committed_folders_are_current(self):
        committed = [name for name, make in cases.CASES.items() if make().committed]
        self.assertTrue(committed)
        with tempfile.TemporaryDirectory() as temp:
            for name in committed:
                cases.write_case(cases.CASES[name](), Path(temp) / name)
                for file_name in CASE_FILES:
                    fresh = (Path(temp) / name / file_name).read_text()
                    stored = (cases.COMMITTED_DIR / name / file_name).read_text()
                    self.assertEqual(fresh, stored, f"{name}/{file_name} is stale, rerun wbmodel.gen")

    def test_committed_cases_on_plain_path(self):
        for name, make in cases.CASES.items():
            case = make()
            if not case.committed:
                continue
            levels = cases.file_levels(case, cases.case_levels(case))[1]
            ram = cases.code_ram(case)
            fast, _ = tlm.run_channels(case.build, cases.channels(case, ram), levels, ram, case.blocks)
            plain, _ = tlm.run_channels(case.build, cases.channels(case, ram), levels, ram,
                                        case.blocks, plain=True)
            self.assertEqual([record.line() for record in fast], [record.line() for record in plain], name)


if __name__ == "__main__":
    unittest.main()
