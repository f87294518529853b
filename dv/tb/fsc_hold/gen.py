#!/usr/bin/env python3
"""Frames in lock with the front-end loop hold enabled, a guard that reaches the hold budget and a
stretch without timing lock."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import FRAMES, LEAD, REF_GUARD, REF_LEAD  # noqa: E402

REF_HOLD_BIT = 30
REF_GUARD_LSB = 24
REF_LEAD_LSB = 20
OP_TIMING_UNLOCK = 4
TIMING_DROP = 300


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format()
    fsclib.write_cfg(args.out, fmt)

    # Set the hold fields in the configuration words
    path = os.path.join(args.out, "cfg.txt")
    with open(path) as handle:
        words = [int(line, 16) for line in handle]
    words[4] |= 1 << REF_HOLD_BIT
    words[5] |= REF_GUARD << REF_GUARD_LSB
    words[7] |= REF_LEAD << REF_LEAD_LSB
    with open(path, "w") as handle:
        handle.write("".join("%08x\n" % word for word in words))
    print("hold on, lead %d, guard %d, %d frames of %d symbols" % (REF_LEAD, REF_GUARD, FRAMES,
                                                                   fmt.frame_len), flush=True)

    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=20.0, freq=0.001, lead=LEAD)

    # Drop the timing lock for a stretch of one item per clock while frame sync stays locked
    start = int(len(stream.i) * 0.6)
    for index in range(start, start + TIMING_DROP):
        stream.ops[index] = stream.ops.get(index, 0) | OP_TIMING_UNLOCK
    print("timing lock low for %d clocks from item %d" % (TIMING_DROP, start), flush=True)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
