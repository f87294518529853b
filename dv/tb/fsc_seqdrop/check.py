#!/usr/bin/env python3
"""Compare the sequencer output of the dropped-frame stream with the NumPy reference."""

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
    exp, got, stats = seqlib.load(os.path.join(args.out, "drop"))
    print("check: %d symbols, %d expected, %d placeholders expected"
          % (len(got), len(exp), int(exp[:, 10].sum())))
    allow, runs = seqlib.killed_suffix(exp, got, 2 * 4 * args.lanes + 4)
    print("check: windows discarded at the end of the episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])
    frames = sorted(set(int(f) for f in exp[:, 8]))
    print("check: frames in the output %s" % frames)
    for error in errors[:10]:
        print("check: %s" % error)
    if errors:
        print("TEST FAILED: %d errors" % len(errors))
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
