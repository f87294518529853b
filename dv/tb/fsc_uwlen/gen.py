#!/usr/bin/env python3
"""A FRAME commit in lock that changes UW_LEN, shorter in the first segment and longer in the second."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (COMMIT_FRAME, COMMIT_POS, CONFIRM_N, FRAME_LEN, FRAMES, LEAD,  # noqa: E402
                    OP_COMMIT, OP_LAYOUT, OP_RESET, UW_LEN, UW_STEP)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    # The stream always carries the 64-symbol word, whose first 48 symbols are the shorter word
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, pilot_len=0)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, miss_n=1)
    stream = fsclib.Stream()
    at = LEAD + COMMIT_FRAME * FRAME_LEN + COMMIT_POS
    for segment in range(2):
        if segment:
            stream.mark_op(OP_RESET)
        start = len(stream.i)
        before, after = (UW_LEN, UW_LEN - UW_STEP) if segment == 0 else (UW_LEN - UW_STEP, UW_LEN)
        print("segment %d: UW_LEN %d, commit to %d at frame %d position %d"
              % (segment, before, after, COMMIT_FRAME, COMMIT_POS), flush=True)
        fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=20.0, freq=0.001, lead=LEAD)
        stream.ops[start + 2 * at] = stream.ops.get(start + 2 * at, 0) | OP_COMMIT | OP_LAYOUT
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
