#!/usr/bin/env python3
"""Frames after an erasure, with a false unique word in the data just before the first clean
unique word."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CASES, CONFIRM_N, ERASE_LEN, ESN0, FRAME_LEN, FRAMES, FREQ, HDR_REP,  # noqa: E402
                    LEAD, MODE, PILOT_LEN, PILOT_SPACING, UW_LEN)


def main():
    args = fsclib.parse_args()
    if args.case not in CASES:
        fsclib.fail("unknown case %s" % args.case)
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, fine_en=case.get("fine_en", 1), fine_uw=0,
                     fine_pilot=1)

    # Send one QPSK point times the unique-word pattern in the data of frame 0
    start = FRAME_LEN + UW_LEN - 1 - case["distance"] - (UW_LEN - 1)
    run = np.exp(3j * np.pi / 4) * fmt.uw_symbols()
    run = run * np.exp(2j * np.pi * case.get("copy_freq", 0.0) * np.arange(UW_LEN))
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [MODE] * FRAMES, rng, esn0_db=ESN0, freq=FREQ, lead=LEAD,
                       erase=[(0, ERASE_LEN)], overwrite=[(LEAD + start, run)],
                       dense=case["dense"])
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    print("case %s: %d frames, false window at positions %d to %d of frame 0, %d symbols before "
          "the end of frame 1's unique word, %s" % (
              args.case, FRAMES, start, start + UW_LEN - 1, case["distance"],
              "full rate" if case["dense"] else "random rate"), flush=True)


if __name__ == "__main__":
    main()
