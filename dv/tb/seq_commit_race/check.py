#!/usr/bin/env python3
"""Check that a SEQ commit in the clock in which an episode starts, or in one of the two after,
leaves the first frame either taken or kept out, exactly as the NumPy reference gives either."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_commit_start"))
import check  # noqa: E402

sys.path.insert(0, HERE)
import gen  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    _, failed = check.check_runs(args.out, args.lanes, gen.OFFSETS)
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
