#!/usr/bin/env python3
"""Frames in lock with one timing slip each, an insert after or a skip over the last position of
the unique word, the header or a pilot block, at three item rates and two unique-word lengths."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from common import (CONFIRM_N, ESN0, FIRST_SLIP_FRAME, FRAME_LEN, FREQ, LEAD, MISS_N,  # noqa: E402
                    SEGMENTS, SLIPS, fsclib, frame_format, frame_modes, slip_position)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed + 11 * args.lanes)
    fsclib.write_cfgs(args.out, [(frame_format(segment), None,
                                  dict(confirm_n=CONFIRM_N, miss_n=MISS_N))
                                 for segment in SEGMENTS])
    stream = fsclib.Stream()
    for number, segment in enumerate(SEGMENTS):
        if number:
            stream.mark_op(fsclib.OP_RESET | fsclib.OP_CFG_NEXT)
        fmt = frame_format(segment)
        slips = []
        for offset, (kind, target, block) in enumerate(SLIPS):
            pos = slip_position(fmt, target, block)
            slips.append((LEAD + (FIRST_SLIP_FRAME + offset) * FRAME_LEN + pos, kind))
        rate = 2.0 * args.lanes / segment.sps
        fsclib.add_segment(stream, fmt, frame_modes(), rng, esn0_db=ESN0, freq=FREQ,
                           phase0=rng.uniform(-np.pi, np.pi), lead=LEAD, slips=slips, rate=rate)
        print("segment %d: UW_LEN %d, %.2f items per clock, slips from frame %d: %s"
              % (number, segment.uw_len, rate, FIRST_SLIP_FRAME,
                 ", ".join("%s %s %d" % (kind, target, slip_position(fmt, target, block))
                           for kind, target, block in SLIPS)), flush=True)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
