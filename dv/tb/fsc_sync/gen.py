#!/usr/bin/env python3
"""Noise with one unique word, mode changes with header errors, slips, erasures, reset, and
acquisition at both edges of the pull-in range followed by loss of lock."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (EDGE, ERASE, FLIP_FRAMES, KILL_FROM, HDR_ERRORS, HDR_REP, INJECT_AT, LEAD, MODES,  # noqa: E402
                    NOISE_FRAMES, PAGE1_TABLE, SLIP_MODES, SLIPS)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(hdr_rep=HDR_REP)
    fsclib.write_cfg(args.out, fmt, page1_table=PAGE1_TABLE)
    stream = fsclib.Stream()
    print("segment 1: %d frame lengths of noise with one unique word" % NOISE_FRAMES, flush=True)
    fsclib.add_segment(stream, fmt, [], rng, esn0_db=10.0, noise_only=NOISE_FRAMES * fmt.frame_len,
                       inject_uw_at=INJECT_AT)
    stream.mark_op(1)
    print("segment 2: modes %s with %d header errors per bit, full rate" % (MODES, HDR_ERRORS),
          flush=True)
    first = len(stream.i)
    fsclib.add_segment(stream, fmt, MODES, rng, esn0_db=20.0, freq=0.005, hdr_errors=HDR_ERRORS,
                       lead=LEAD, dense=True)
    for frame in FLIP_FRAMES:
        # Ask for a page flip in the middle of the frame before, so it lands at this frame start
        index = first + 2 * (LEAD + (frame - 1) * fmt.frame_len + fmt.frame_len // 2)
        stream.ops[index] = stream.ops.get(index, 0) | 8
    stream.mark_op(1)
    print("segment 3: slips %s and erasure %s" % (SLIPS, ERASE), flush=True)
    fsclib.add_segment(stream, fmt, SLIP_MODES, rng, esn0_db=20.0, freq=-0.01, lead=LEAD,
                       slips=SLIPS, erase=ERASE)
    stream.mark_op(1)
    print("segment 4: relock after reset under traffic", flush=True)
    fsclib.add_segment(stream, fmt, [0] * 5, rng, esn0_db=20.0, freq=0.02, lead=LEAD)
    stream.mark_op(1)
    print("segment 5: frequency %+.3f turn per symbol" % EDGE, flush=True)
    fsclib.add_segment(stream, fmt, [0] * 6, rng, esn0_db=15.0, freq=EDGE, lead=LEAD)
    stream.mark_op(1)
    print("segment 6: frequency %+.3f turn per symbol, unique words gone from frame %d"
          % (-EDGE, KILL_FROM), flush=True)
    fsclib.add_segment(stream, fmt, [0] * 9, rng, esn0_db=15.0, freq=-EDGE, lead=LEAD,
                       kill_uw=set(range(KILL_FROM, 9)))
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
