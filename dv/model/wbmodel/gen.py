# =============================================================================
# gen.py : write named test cases for the testbench
# =============================================================================

import argparse
import sys
import time
from pathlib import Path

from . import cases, cases_probe


def lookup(name):
    """The case function of a name, also for a probe seed that is not listed."""
    return cases.CASES.get(name) or cases_probe.named(name)


def default_parent(case, build):
    if build in ("small", "large32"):
        return cases.BUILD_DIR / build
    return cases.COMMITTED_DIR if case.committed else cases.BUILD_DIR


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.gen",
                                     description="Write top-level test cases.")
    parser.add_argument("names", nargs="*", help="case names (default: every case)")
    parser.add_argument("--out", type=Path,
                        help="parent folder of the case folders (default: dv/tests/cases for "
                             "committed cases, build/model/cases for the others, "
                             "build/model/cases/small and build/model/cases/large32 for those "
                             "builds)")
    parser.add_argument("--build", choices=("large", "large32", "small"), default="large",
                        help="build to generate for (small: L1 cases only, large32: channels "
                             "0 to 31 only)")
    parser.add_argument("--committed", action="store_true", help="only the committed cases")
    parser.add_argument("--list", action="store_true", help="list the cases and exit")
    args = parser.parse_args(argv)

    if args.list:
        for name in cases.CASES:
            print(name)
        return 0

    names = args.names or list(cases.CASES)
    unknown = [name for name in names if lookup(name) is None]
    if unknown:
        parser.error(f"unknown case: {', '.join(unknown)}")

    for name in names:
        start = time.time()
        case = lookup(name)()
        if args.committed and not case.committed:
            continue
        if args.build == "small":
            case = cases.small_build(case)
        elif args.build == "large32":
            case = cases.large32_build(case)
        parent = args.out or default_parent(case, args.build)
        records = cases.write_case(case, parent / name)
        print(f"{case.name:24s} {len(records):5d} records  {time.time() - start:5.1f} s  "
              f"{parent / name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
