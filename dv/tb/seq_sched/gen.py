#!/usr/bin/env python3
"""Reference and narrow network schedules and bit-exact outputs."""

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
    scenarios.generate(args.out, args.lanes, args.seed, ["sched", "sched_narrow"])


if __name__ == "__main__":
    main()
