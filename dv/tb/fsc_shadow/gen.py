#!/usr/bin/env python3
"""Frames after an erasure, with copies of the unique word before or after the first clean one."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CASES, COPY_FREQ, ERASE_LEN, ESN0, FRAME_LEN, FRAMES, FREQ, HDR_REP,  # noqa: E402
                    LEAD, PILOT_LEN, PILOT_SPACING, UW_LEN)


def main():
    args = fsclib.parse_args()
    if args.case not in CASES:
        fsclib.fail("unknown case %s" % args.case)
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=2, fine_en=1, fine_uw=0, fine_pilot=1)

    # Copy the unique word onto a QPSK point turning at its own frequency
    ramp = np.exp(2j * np.pi * COPY_FREQ * np.arange(UW_LEN))
    run = np.exp(3j * np.pi / 4) * fmt.uw_symbols() * ramp
    overwrite = [(LEAD + frame * FRAME_LEN + at, run) for frame, at in case["runs"]]
    erase = [(0, ERASE_LEN)]
    erase += [(LEAD + frame * FRAME_LEN + at, length) for frame, at, length in case.get("erase", [])]
    slips = [(LEAD + frame * FRAME_LEN + at, kind) for frame, at, kind in case.get("slips", [])]
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [5] * FRAMES, rng, esn0_db=ESN0, freq=FREQ, lead=LEAD,
                       erase=erase, overwrite=overwrite, slips=slips)
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    print("case %s: %d frames, unique-word copies at %s, erasures %s, slips %s" % (
        args.case, FRAMES, case["runs"], case.get("erase", []), case.get("slips", [])),
        flush=True)


if __name__ == "__main__":
    main()
