#!/usr/bin/env python3
"""A FRAME commit during the confirm state, without and with a change of the frame layout."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (COMMIT_FRAME, COMMIT_POS, CONFIRM_N, FRAME_LEN, FRAMES, LEAD,  # noqa: E402
                    OP_COMMIT, OP_LAYOUT)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N)
    stream = fsclib.Stream()
    at = LEAD + COMMIT_FRAME * FRAME_LEN + COMMIT_POS
    for segment, op in enumerate((OP_COMMIT, OP_COMMIT | OP_LAYOUT)):
        if segment:
            stream.mark_op(1)
        start = len(stream.i)
        print("segment %d: commit%s at frame %d position %d"
              % (segment, " with a layout change" if op & OP_LAYOUT else "", COMMIT_FRAME,
                 COMMIT_POS), flush=True)
        fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=20.0, freq=0.001, lead=LEAD)
        stream.ops[start + 2 * at] = stream.ops.get(start + 2 * at, 0) | op
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
