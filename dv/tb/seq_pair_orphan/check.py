#!/usr/bin/env python3
"""Compare every scenario's output with the sequencer model and check each symbol's position."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402


def check_scenario(out, lanes):
    exp, got, stats = seqlib.load(out)
    extra = {}
    with open(os.path.join(out, "extra.txt")) as handle:
        for line in handle:
            key, value = line.split()
            extra[key] = int(value)
    print("check: %d symbols, %d expected, %d expected erased, %d on-time items without midpoint"
          % (len(got), len(exp), int(exp[:, 2].sum()), extra["alone"]))
    allow, runs = seqlib.killed_suffix(exp, got, 4 * 4 * lanes + 30)
    print("check: windows discarded at the end of each episode: %s" % runs)
    errors = seqlib.compare(exp, got, allow=allow)
    if stats["overflow"]:
        errors.append("unexpected overflow of %d segments" % stats["overflow"])

    # Every clean symbol of the on-time selection names its position in its I part
    if len(got) == len(exp):
        clean = got[:, 2] == 0
        named = (got[:, 0] + 128) % 256
        wrong = np.nonzero(clean & (named != exp[:, 9] % 256))[0]
        print("check: %d clean symbols, %d at another position" % (int(clean.sum()), len(wrong)))
        for n in wrong[:5]:
            errors.append("symbol %d at frame position %d carries position %d"
                          % (n, exp[n, 9], named[n]))
    frames = int(np.sum(got[:, 6])) if len(got) else 0
    lasts = int(np.sum(got[:, 7])) if len(got) else 0
    print("check: %d frame starts and %d frame ends out" % (frames, lasts))
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "scenarios.txt")) as handle:
        names = handle.read().split()
    failed = 0
    for name in names:
        print("check: scenario %s" % name)
        errors = check_scenario(os.path.join(args.out, name), args.lanes)
        for error in errors:
            print("check: %s: %s" % (name, error))
        failed += len(errors)
    if failed:
        print("TEST FAILED: %d errors" % failed)
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
