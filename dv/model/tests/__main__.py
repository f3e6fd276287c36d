# =============================================================================
# __main__.py : run the model tests with one result line each
# =============================================================================

import sys
import unittest
from pathlib import Path


class LineResult(unittest.TextTestResult):

    def addSuccess(self, test):
        super().addSuccess(test)
        self.stream.write(f"PASS {test.id()}\n")

    def addFailure(self, test, err):
        super().addFailure(test, err)
        self.stream.write(f"FAIL {test.id()}\n")

    def addError(self, test, err):
        super().addError(test, err)
        self.stream.write(f"FAIL {test.id()}\n")

    def addSkip(self, test, reason):
        # a skipped check has not run, so it counts as failed
        super().addSkip(test, reason)
        self.stream.write(f"FAIL {test.id()} (skipped: {reason})\n")


def main():
    root = Path(__file__).resolve().parent.parent
    suite = unittest.defaultTestLoader.discover(str(root / "tests"), top_level_dir=str(root))
    runner = unittest.TextTestRunner(stream=sys.stdout, verbosity=0, resultclass=LineResult)
    result = runner.run(suite)
    failed = len(result.failures) + len(result.errors) + len(result.skipped)
    passed = result.testsRun - failed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and result.testsRun else 1


if __name__ == "__main__":
    sys.exit(main())
