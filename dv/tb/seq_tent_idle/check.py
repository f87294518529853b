#!/usr/bin/env python3
"""Compare every scenario's output with the NumPy reference."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import scenarios  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    failed = scenarios.check(args.out, args.lanes)
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
