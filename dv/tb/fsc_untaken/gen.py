#!/usr/bin/env python3
"""Frames of alternating QPSK and 32APSK modes for the untaken-frame test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CONFIRM_N, FRAME_LEN, FRAMES, LEAD  # noqa: E402


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N)
    stream = fsclib.Stream()
    modes = [0 if k % 2 == 0 else 3 for k in range(FRAMES)]
    print("%d frames of %d symbols, modes alternating 0 and 3" % (FRAMES, FRAME_LEN), flush=True)
    fsclib.add_segment(stream, fmt, modes, rng, esn0_db=25.0, freq=0.001, lead=LEAD,
                       dense=True)
    fsclib.write_stim(args.out, stream, args.lanes, rng, full=True)


if __name__ == "__main__":
    main()
