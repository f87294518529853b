#!/usr/bin/env python3
"""Frames in lock with the loop hold on, delivered in bursts as at decimated rates, with a guard
past the budget, or across a FRAME commit of a new frame length and pilot spacing during a hold."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_hold"))
sys.path.insert(0, HERE)
import fsclib  # noqa: E402
import holdlib  # noqa: E402
from common import (BURST_PERIOD, CASES, FRAMES, FRAMES_SMOOTH, LEAD, parse_args,  # noqa: E402
                    samples_per_symbol)

OP_COMMIT = 0x80
COMMIT_FRAME = 9


def main():
    args = parse_args()
    case = CASES[args.case]
    rng = np.random.default_rng(args.seed)
    samples = samples_per_symbol(args.case, args.lanes)
    frames = FRAMES if case["burst"] else FRAMES_SMOOTH
    fmt = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["pilot_spacing"])
    words = fsclib.cfg_words(fmt)
    holdlib.write_words(os.path.join(args.out, "cfg.txt"),
                        holdlib.hold_words(words, case["ref_guard"]) +
                        [fsclib.mode_word(fmt), fsclib.mode_word(fmt)])
    print("case %s: %s, %d samples per symbol" % (args.case, case, samples), flush=True)

    stream = fsclib.Stream()
    if "new_spacing" in case:
        new = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["new_spacing"],
                                    frame_len=case["new_frame_len"])
        holdlib.write_words(os.path.join(args.out, "cfg2.txt"),
                            holdlib.hold_words(fsclib.cfg_words(new), case["ref_guard"]))
        fsclib.add_segment(stream, fmt, [0] * COMMIT_FRAME, rng, esn0_db=20.0, freq=0.001,
                           lead=LEAD)
        fsclib.add_segment(stream, new, [0] * (frames - COMMIT_FRAME), rng, esn0_db=20.0,
                           freq=0.001, lead=0)
        # Ask for the commit in the frame before, so that it applies at the new frame's start
        at = next(k for k in range(len(stream.i))
                  if stream.frame[k] == COMMIT_FRAME - 1 and stream.pos[k] == 100)
        stream.ops[at] = stream.ops.get(at, 0) | OP_COMMIT
        print("commit of frame length %d and pilot spacing %d requested at item %d" % (
            new.frame_len, new.pilot_spacing, at), flush=True)
    else:
        fsclib.add_segment(stream, fmt, [0] * frames, rng, esn0_db=20.0, freq=0.001, lead=LEAD)
    holdlib.write_timed(args.out, stream, args.lanes,
                        burst_period=BURST_PERIOD if case["burst"] else 0, samples=samples,
                        latency=case.get("latency", holdlib.LATENCY))


if __name__ == "__main__":
    main()
