#!/usr/bin/env python3
"""Frames in lock with the front-end loop hold enabled, timed as the chain would deliver them, and
a stretch without timing lock."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
sys.path.insert(0, HERE)
import fsclib  # noqa: E402
import holdlib  # noqa: E402
from common import FRAMES, LEAD, REF_GUARD, TIMING_DROP  # noqa: E402

OP_TIMING_UNLOCK = 4


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format()
    fsclib.write_cfg(args.out, fmt)
    path = os.path.join(args.out, "cfg.txt")
    with open(path) as handle:
        words = [int(line, 16) for line in handle]
    holdlib.write_words(path, holdlib.hold_words(words[:-2], REF_GUARD) + words[-2:])
    print("hold on, guard %d, %d frames of %d symbols, %d samples per symbol, %d clocks of "
          "latency" % (REF_GUARD, FRAMES, fmt.frame_len, holdlib.SAMPLES, holdlib.LATENCY),
          flush=True)

    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=20.0, freq=0.001, lead=LEAD)

    # Drop the timing lock for a stretch while frame sync stays locked
    start = int(len(stream.i) * 0.45)
    for index in range(start, start + TIMING_DROP):
        stream.ops[index] = stream.ops.get(index, 0) | OP_TIMING_UNLOCK
    print("timing lock low over %d items from item %d" % (TIMING_DROP, start), flush=True)
    holdlib.write_timed(args.out, stream, args.lanes)


if __name__ == "__main__":
    main()
