#!/usr/bin/env python3
"""Frames without pilot blocks at a phase and frequency offset, confirmed over several frames."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402

CONFIRM_N = 4
FRAMES = 8
ESN0 = 20.0
FREQ = 0.0004


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)

    # Leave out the pilot blocks, so that only the unique word can move the phase
    fmt = fsclib.default_format(pilot_len=0)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N)

    stream = fsclib.Stream()
    phase0 = rng.uniform(-np.pi, np.pi)
    fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=ESN0, freq=FREQ, phase0=phase0)
    fsclib.write_stim(args.out, stream, args.lanes, rng)
    print("%d frames without pilots at %.0f dB, %+.4f turn per symbol, phase %+.2f rad, "
          "CONFIRM_N %d" % (FRAMES, ESN0, FREQ, phase0, CONFIRM_N), flush=True)


if __name__ == "__main__":
    main()
