#!/usr/bin/env python3
"""Loss of lock with the input stopped, a frame that ends before its first symbol forms, episodes
begun on a tentative frame that is kept and one that is abandoned, and a frame that ends before
its first symbol forms followed by an inserted item at its position."""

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
    scenarios.generate(args.out, args.lanes, args.seed,
                       ["idle_loss", "untaken_lone", "tentative_kept", "tentative_lost",
                        "untaken_insert"])


if __name__ == "__main__":
    main()
