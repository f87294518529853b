#!/usr/bin/env python3
"""Frames in lock, then timing lock low for 200 clocks from a clock that carries a full set of items."""

import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
import fsclib  # noqa: E402

OP_STR_UNLOCK = 0x4
OP_IDLE = 0x40
# First stimulus clock searched for the fall, well inside frame lock
FALL_FROM = {1: 15000, 4: 5000}
LOW_CLOCKS = 200


def main():
    args = fsclib.parse_args()

    # Take the frames of the input-idle test without its idle stops
    print("generating the frames of the input-idle test", flush=True)
    subprocess.check_call([sys.executable, os.path.join(HERE, "..", "fsc_idle", "gen.py"),
                           "--out", args.out, "--lanes", str(args.lanes), "--seed", str(args.seed)])
    path = os.path.join(args.out, "stim.txt")
    clocks = [line.split() for line in open(path).read().splitlines()]
    for fields in clocks:
        fields[0] = "%x" % (int(fields[0], 16) & ~OP_IDLE)

    # Lower timing lock from a clock with an item in every lane
    fall = next(n for n in range(FALL_FROM[args.lanes], len(clocks))
                if int(clocks[n][1], 16) == args.lanes)
    for n in range(fall, fall + LOW_CLOCKS):
        clocks[n][0] = "%x" % (int(clocks[n][0], 16) | OP_STR_UNLOCK)
    before = sum(int(fields[1], 16) for fields in clocks[:fall])
    with open(path, "w") as handle:
        handle.write("\n".join(" ".join(fields) for fields in clocks) + "\n")
    with open(os.path.join(args.out, "fall.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (fall, before, LOW_CLOCKS))
    print("str_lock low from stimulus clock %d for %d clocks, %d items before it" % (
        fall, LOW_CLOCKS, before), flush=True)


if __name__ == "__main__":
    main()
