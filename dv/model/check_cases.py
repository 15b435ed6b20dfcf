#!/usr/bin/env python3
# Regenerate and cross-check every case

import argparse
import filecmp
import os
import subprocess
import sys

import cross_check
import gen_cases
import gen_ckpt
import gen_pool_cases
import gen_seq_cases

HERE = os.path.dirname(os.path.abspath(__file__))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--build", default="build/model")
    parser.add_argument("--large", default="build/cases")
    parser.add_argument("--future", default="build/cases-future")
    parser.add_argument("--pool", default="build/cases-pool")
    args = parser.parse_args()
    problems = []

    # Regenerate the committed files and compare them
    fresh = os.path.join(args.build, "cases")
    vectors = os.path.join(fresh, "keynorm", "vectors.txt")
    subprocess.run([sys.executable, os.path.join(HERE, "gen_keynorm.py"), "--out", vectors],
                   check=True)
    subprocess.run([sys.executable, os.path.join(HERE, "gen_cases.py"), "--out", fresh],
                   check=True)
    subprocess.run([sys.executable, os.path.join(HERE, "gen_ckpt.py"), "--out", fresh],
                   check=True)
    subprocess.run([sys.executable, os.path.join(HERE, "gen_seq_cases.py"), "--out", fresh],
                   check=True)
    compared = [os.path.join("keynorm", "vectors.txt")]
    for name in list(gen_cases.SMALL) + list(gen_seq_cases.CASES):
        compared += [os.path.join(name, file) for file in ("mem.hex", "expect.hex", "job.txt")]
    for name in gen_ckpt.CKPT:
        compared += [os.path.join(name, file)
                     for file in ("mem.hex", "expect.hex", "job.txt", "order.txt")]
    for path in compared:
        committed = os.path.join(args.cases, path)
        if not os.path.exists(committed):
            problems.append("%s is not committed" % committed)
        elif not filecmp.cmp(committed, os.path.join(fresh, path), shallow=False):
            problems.append("%s differs from a fresh run of the generator" % committed)
    print("check: %d committed files compared with a fresh run" % len(compared))

    # Cross-check the committed, large and future cases against NumPy
    directories = [os.path.join(args.cases, name)
                   for name in list(gen_cases.SMALL) + list(gen_seq_cases.CASES)]
    directories += [os.path.join(args.cases, name) for name in gen_ckpt.CKPT]
    directories += [os.path.join(args.pool, name) for name in gen_pool_cases.cases()]
    directories += [os.path.join(args.large, name)
                    for name in list(gen_cases.LARGE) + list(gen_pool_cases.LARGE)]
    directories += [os.path.join(args.future, name) for name in gen_cases.FUTURE]
    for directory in directories:
        if not os.path.exists(os.path.join(directory, "job.txt")):
            problems.append("%s is missing" % directory)
            continue
        if os.path.exists(os.path.join(directory, "order.txt")):
            jobs, found = cross_check.check_ckpt_case(directory)
        else:
            jobs, found = cross_check.check_case(directory)
        print("cross-check: %-22s %2d jobs %s" % (os.path.basename(directory), jobs,
                                                   "FAIL" if found else "ok"))
        problems += ["%s: %s" % (os.path.basename(directory), text) for text in found]

    for problem in problems:
        print("  " + problem)
    if problems:
        print("FAIL test-model: %d problem(s)" % len(problems))
        sys.exit(1)
    print("PASS test-model: %d cases agree with the NumPy order" % len(directories))


if __name__ == "__main__":
    main()
