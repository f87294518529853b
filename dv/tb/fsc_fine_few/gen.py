#!/usr/bin/env python3
"""Frames with one or two complete pilot blocks each, at the reset frame sync settings: lock, a
dropout and lock again at 40 dB, or acquisitions at 10 dB from reset at random carrier offsets."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import (ACC_ACCEPT_FRAC, ACC_ESN0, ACC_FRAMES, ACC_FREQ, ACC_LEAD, ACC_RUNS,  # noqa: E402
                    CONFIRM_N, FRAME_LEN, HDR_REP, PILOT_LEN, SPACING, UW_LEN, scenario)


def fine_fields(**fields):
    """The reset fine frequency settings, stated so that the test keeps them."""
    return dict(confirm_n=CONFIRM_N, fine_en=1, fine_uw=0, fine_pilot=1, **fields)


def main():
    args = fsclib.parse_args()
    if args.case not in SPACING:
        fsclib.fail("unknown case %s" % args.case)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=SPACING[args.case])
    stream = fsclib.Stream()
    rng = np.random.default_rng(args.seed + 7 * args.lanes)
    if args.case in ACC_RUNS:
        fsclib.write_cfg(args.out, fmt, **fine_fields(accept_frac=ACC_ACCEPT_FRAC))
        freqs = rng.uniform(-ACC_FREQ, ACC_FREQ, ACC_RUNS[args.case])
        with open(os.path.join(args.out, "runs.txt"), "w") as handle:
            for run, freq in enumerate(freqs):
                if run:
                    stream.mark_op(fsclib.OP_RESET)
                print("run %d: %.0f dB, %+.5f turn per symbol" % (run, ACC_ESN0, freq), flush=True)
                fsclib.add_segment(stream, fmt, [0] * ACC_FRAMES, rng, esn0_db=ACC_ESN0,
                                   freq=freq, lead=ACC_LEAD, phase0=rng.uniform(-np.pi, np.pi))
                handle.write("%.9f\n" % freq)
    else:
        sc = scenario(args.case)
        fsclib.write_cfg(args.out, fmt, **fine_fields(miss_n=relock.MISS_N))
        relock.add_scenario(stream, sc, args.lanes, args.seed, 0)
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
