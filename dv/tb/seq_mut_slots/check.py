#!/usr/bin/env python3
"""Compare every output symbol with the NumPy reference."""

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

    # Compare the symbols of the scenario
    exp, got, stats = seqlib.load(os.path.join(args.out, "slots"))
    print("check: %d symbols, %d expected" % (len(got), len(exp)))
    allow, runs = seqlib.killed_suffix(exp, got, 8 * 4 * args.lanes)
    print("check: windows discarded at the end: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])

    for error in errors:
        print("check: slots: %s" % error)
    if errors:
        print("TEST FAILED: %d errors" % len(errors))
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
