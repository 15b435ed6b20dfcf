#!/usr/bin/env python3
"""Check that one test's own coverage files count a cover point as hit."""

import argparse
import pathlib
import sys

import coverage


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", default="", help="folder of the per-run coverage files")
    parser.add_argument("--test", required=True, help="test name that starts each file name")
    parser.add_argument("--point", required=True, help="cover point, such as cg.point.bin")
    args = parser.parse_args()

    # A build without counters cannot show the point, so the check fails
    if not args.runs:
        print(f"FAIL {args.test}: the bench was built with COVERAGE=0, so {args.point} "
              "cannot be read")
        return 1
    files = sorted(pathlib.Path(args.runs).glob(f"{args.test}.*.dat"))
    if not files:
        print(f"FAIL {args.test}: no coverage file of this test in {args.runs}")
        return 1

    # Add up the point over the test's files
    found = False
    count = 0
    for path in files:
        for row in path.read_text(errors="replace").splitlines():
            match = coverage.POINT.match(row)
            if not match:
                continue
            point = coverage.parse_point(match.group(1))
            if point.get("t") == "covergroup" and point.get("h") == args.point:
                found = True
                count += int(match.group(2))
    print(f"MEASURE {args.test}_cover {args.point} hit {count} times in {len(files)} file(s)")
    if not found:
        print(f"FAIL {args.test}: {args.point} is not in the coverage files")
        return 1
    if count == 0:
        print(f"FAIL {args.test}: {args.point} was not hit")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
