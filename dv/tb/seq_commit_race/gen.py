#!/usr/bin/env python3
"""A SEQ commit requested three, four and five clocks after the clock in which the first symbol of
the first frame in lock forms on the T/2 stream, so that it applies in the clock in which the
episode starts or in one of the two after, while the sequencer still reads idle."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_commit_start"))
import gen  # noqa: E402

OFFSETS = [3, 4, 5]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    gen.write(args.out, args.lanes, args.seed, OFFSETS)


if __name__ == "__main__":
    main()
