#!/usr/bin/env python3
"""Frames after an erasure, with copies of the unique word in the data of the first frame."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CONFIRM, ERASE_LEN, ESN0, FRAME_LEN, FRAMES, FREQ, HDR_REP, LEAD,  # noqa: E402
                    PILOT_LEN, PILOT_SPACING, RUN_AT, UW_LEN)


def main():
    args = fsclib.parse_args()
    if args.case not in RUN_AT:
        fsclib.fail("unknown case %s" % args.case)
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM[args.case], fine_en=1, fine_uw=0,
                     fine_pilot=1)

    # Copy the unique word onto a QPSK point and its negation
    run = np.exp(3j * np.pi / 4) * fmt.uw_symbols()
    overwrite = [(LEAD + at, run) for at in RUN_AT[args.case]]
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=ESN0, freq=FREQ, lead=LEAD,
                       erase=[(0, ERASE_LEN)], overwrite=overwrite)
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    print("case %s: %d frames, CONFIRM_N %d, erased up to frame 0 position %d, unique-word "
          "copies ending at frame 0 positions %s" % (
              args.case, FRAMES, CONFIRM[args.case], ERASE_LEN - LEAD - 1,
              [at + UW_LEN - 1 for at in RUN_AT[args.case]]), flush=True)


if __name__ == "__main__":
    main()
