#!/usr/bin/env python3
"""Lock at one carrier offset, then step the offset at a frame start while the lock runs."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (ACCEPT_FRAC, AFTER_FRAMES, BEFORE_FRAMES, CONFIRM_N, ESN0_DB,  # noqa: E402
                    FRAME_LEN, HDR_REP, LEAD, OFFSET_MAX, PILOT_LEN, PILOT_SPACING, STEP_MAX,
                    STEP_MIN, UW_LEN, UW_PATTERN)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, uw_pattern=UW_PATTERN,
                                hdr_rep=HDR_REP, pilot_len=PILOT_LEN,
                                pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, accept_frac=ACCEPT_FRAC, fine_en=1)
    stream = fsclib.Stream()

    # Draw the offsets, the second one a step of either sign away from the first
    first = rng.uniform(-OFFSET_MAX, OFFSET_MAX)
    step = rng.choice([-1.0, 1.0]) * rng.uniform(STEP_MIN, STEP_MAX)
    second = first + step
    print("%.0f dB, %+.5f turn per symbol for %d frames, then %+.5f (step %+.5f) for %d frames"
          % (ESN0_DB, first, BEFORE_FRAMES, second, step, AFTER_FRAMES), flush=True)

    # Keep the carrier phase continuous across the step
    phase0 = rng.uniform(-np.pi, np.pi)
    fsclib.add_segment(stream, fmt, [0] * BEFORE_FRAMES, rng, esn0_db=ESN0_DB, freq=first,
                       lead=LEAD, phase0=phase0)
    count = len(stream.i) // 2
    fsclib.add_segment(stream, fmt, [0] * AFTER_FRAMES, rng, esn0_db=ESN0_DB, freq=second,
                       lead=0, phase0=phase0 + 2 * np.pi * first * count)
    with open(os.path.join(args.out, "offsets.txt"), "w") as handle:
        handle.write("%.9f %.9f\n" % (first, second))
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
