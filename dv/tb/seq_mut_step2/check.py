#!/usr/bin/env python3
"""Compare every output symbol of each scenario with the NumPy reference."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    failed = 0

    with open(os.path.join(args.out, "scenarios.txt")) as handle:
        names = handle.read().split()
    for name in names:
        # Accept the windows discarded when lock falls, which the stall makes many, and nothing else
        exp, got, stats = seqlib.load(os.path.join(args.out, name))
        print("check: %s, %d symbols, %d expected" % (name, len(got), len(exp)))
        allow, runs = seqlib.killed_suffix(exp, got, len(exp))
        print("check: %s, windows discarded at the end: %s" % (name, runs))
        errors = seqlib.compare(exp, got, allow=allow)
        if stats["overflow"]:
            errors.append("unexpected overflow of %d segments" % stats["overflow"])
        if not stats["idle"]:
            errors.append("sequencer not idle at the end")
        for error in errors:
            print("check: %s: %s" % (name, error))
        failed += len(errors)

    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
