#!/usr/bin/env python3
"""Frames in lock with a short pause of the item stream and a pause that raises the input-idle
flag mid-frame, then frames from a new timing phase."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (FRAMES_AFTER, FRAMES_BEFORE, LONG_AT_FRAME, LONG_IDLE, LONG_QUIET,  # noqa: E402
                    OP_IDLE, SHORT_AT_FRAME, SHORT_CLOCKS)


def first_item(truth_frame, truth_pos, frame, pos):
    """Index of the on-time item at a frame position."""
    for index in range(len(truth_frame)):
        if truth_frame[index] == frame and truth_pos[index] == pos:
            return index
    raise ValueError("no item at frame %d position %d" % (frame, pos))


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format()
    fsclib.write_cfg(args.out, fmt)

    # Cut the second segment short of its start so that it begins mid-frame, as a resumed ADC does
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [1] * FRAMES_BEFORE, rng, esn0_db=20.0, freq=0.001)
    fsclib.add_segment(stream, fmt, [2] * FRAMES_AFTER, rng, esn0_db=20.0, freq=0.001,
                       phase0=1.1, lead=137)
    first_segment = stream.segment_start[1]
    short_item = first_item(stream.frame[:first_segment], stream.pos[:first_segment],
                            SHORT_AT_FRAME, 500)
    long_item = first_item(stream.frame[:first_segment], stream.pos[:first_segment],
                           LONG_AT_FRAME, 300)

    # Drop the rest of the first segment after the long pause
    keep = list(range(long_item)) + list(range(first_segment, len(stream.i)))
    for name in ("i", "q", "tag", "mid", "slip", "kind", "pos", "frame", "mode", "sym", "phase",
                 "dense"):
        values = getattr(stream, name)
        setattr(stream, name, [values[k] for k in keep])
    stream.segment_start = [0]
    fsclib.write_stim(args.out, stream, args.lanes, rng)

    # Insert the pauses between the clocks of the items
    path = os.path.join(args.out, "stim.txt")
    with open(path) as handle:
        lines = handle.read().splitlines()
    empty = " ".join(["0 0"] + ["0 0 0"] * args.lanes)
    idle = " ".join(["%x 0" % OP_IDLE] + ["0 0 0"] * args.lanes)
    out = []
    items = 0
    marks = {short_item: [empty] * SHORT_CLOCKS,
             long_item: [empty] * LONG_QUIET + [idle] * LONG_IDLE + [empty] * 16}
    for line in lines:
        for at in sorted(marks):
            if at is not None and items >= at:
                out.extend(marks.pop(at))
        out.append(line)
        items += int(line.split()[1], 16)
    if marks:
        fsclib.fail("pause not placed")
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("short pause of %d clocks at item %d, idle pause of %d + %d clocks at item %d" % (
        SHORT_CLOCKS, short_item, LONG_QUIET, LONG_IDLE, long_item), flush=True)
    np.save(os.path.join(args.out, "long_item.npy"), np.array([long_item]))


if __name__ == "__main__":
    main()
