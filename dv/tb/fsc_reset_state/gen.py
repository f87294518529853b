#!/usr/bin/env python3
"""Noise, then frames of one nonzero mode until lock, for the status before the first lock."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402

MODE = 5
FRAMES = 5
NOISE = 3000


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format()
    fsclib.write_cfg(args.out, fmt)
    stream = fsclib.Stream()
    fsclib.add_segment(stream, fmt, [], rng, noise_only=NOISE)
    fsclib.add_segment(stream, fmt, [MODE] * FRAMES, rng, esn0_db=20.0, freq=0.001)
    stream.segment_start = [0]
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    print("%d noise symbols, then %d frames of mode %d" % (NOISE, FRAMES, MODE), flush=True)


if __name__ == "__main__":
    main()
