#!/usr/bin/env python3
"""Timing skips and inserts on and next to the last position of the unique word, the header, a
pilot block and a pilot block cut by the frame end, in frame lock, at full rate and at random
item counts."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (ESN0_DB, EVENTS, FRAME_LEN, FREQ, HDR_REP, LEAD, MODES, PILOT_LEN,  # noqa: E402
                    PILOT_SPACING, UW_LEN, slips)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt)
    stream = fsclib.Stream()
    marks = slips()
    print("%d slips per segment in %d events" % (len(marks), 2 * len(EVENTS) + 1), flush=True)

    # Place the slips at full rate, then at random item counts after a reset
    print("segment 1: full rate", flush=True)
    fsclib.add_segment(stream, fmt, MODES, rng, esn0_db=ESN0_DB, freq=FREQ, lead=LEAD,
                       slips=marks, dense=True)
    stream.mark_op(1)
    print("segment 2: random item counts", flush=True)
    fsclib.add_segment(stream, fmt, MODES, rng, esn0_db=ESN0_DB, freq=-FREQ, lead=LEAD,
                       slips=marks)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
