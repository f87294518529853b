#!/usr/bin/env python3
"""Tracking under frequency offset and phase noise, a phase jump, and an SNR sweep."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (FRAME_LEN, JUMP, JUMP_FRAME, JUMP_POS, LEAD, PHASE_NOISE,  # noqa: E402
                    PILOT_LEN, PILOT_SPACING, SNR_AVG, SNR_FRAMES, SNR_POINTS, TRACK_ESN0,
                    TRACK_FRAMES, TRACK_FREQ)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, snr_avg=SNR_AVG)
    stream = fsclib.Stream()
    jump_at = LEAD + JUMP_FRAME * FRAME_LEN + JUMP_POS
    print("segment 1: %.3f turn per symbol, phase noise %.4f rad, jump of %.2f turn at symbol %d"
          % (TRACK_FREQ, PHASE_NOISE, JUMP, jump_at), flush=True)
    fsclib.add_segment(stream, fmt, [0] * TRACK_FRAMES, rng, esn0_db=TRACK_ESN0, freq=TRACK_FREQ,
                       phase_noise=PHASE_NOISE, jumps=[(jump_at, 2 * np.pi * JUMP)], lead=LEAD)
    for esn0 in SNR_POINTS:
        stream.mark_op(1)
        print("segment at %.0f dB" % esn0, flush=True)
        fsclib.add_segment(stream, fmt, [0] * SNR_FRAMES, rng, esn0_db=esn0, lead=LEAD,
                           phase0=rng.uniform(-np.pi, np.pi))
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
