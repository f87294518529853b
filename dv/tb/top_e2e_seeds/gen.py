#!/usr/bin/env python3
"""End-to-end stimulus drawn from the seed of each case."""

import argparse
import os
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True)
    args = parser.parse_args()
    print("case %s: end-to-end stimulus and random initial state from seed %d" % (args.case,
                                                                                  args.seed),
          flush=True)
    gen = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_e2e", "gen.py")
    return subprocess.call([sys.executable, gen, "--out", args.out, "--lanes", str(args.lanes),
                            "--seed", str(args.seed)])


if __name__ == "__main__":
    sys.exit(main())
