#!/usr/bin/env python3
"""Acquisitions at random carrier offsets over the acquisition range, at 10 and 30 dB, from reset
and by RELOCK after a change of offset."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (ACCEPT_FRAC, CONFIRM_N, FRAME_LEN, FRAMES, FREQ_RANGE, HDR_REP, HIGH_ESN0,  # noqa: E402
                    HIGH_RUNS, LEAD, LOW_ESN0, LOW_RUNS, PILOT_LEN, PILOT_SPACING, RELOCK_AT,
                    RELOCK_FRAMES, RELOCK_PAIRS, UW_LEN, UW_PATTERN)


def main():
    args = fsclib.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, uw_pattern=UW_PATTERN,
                                hdr_rep=HDR_REP, pilot_len=PILOT_LEN,
                                pilot_spacing=PILOT_SPACING)
    fsclib.write_cfg(args.out, fmt, confirm_n=CONFIRM_N, accept_frac=ACCEPT_FRAC, fine_en=1,
                     fine_uw=1, fine_pilot=1)
    stream = fsclib.Stream()
    runs = [LOW_ESN0] * LOW_RUNS + [HIGH_ESN0] * HIGH_RUNS
    freqs = rng.uniform(-FREQ_RANGE, FREQ_RANGE, len(runs))
    freqs[LOW_RUNS:] = [FREQ_RANGE, -FREQ_RANGE]
    with open(os.path.join(args.out, "runs.txt"), "w") as handle:
        for run, (esn0, freq) in enumerate(zip(runs, freqs)):
            if run:
                stream.mark_op(1)
            print("run %d: %.0f dB, %+.5f turn per symbol" % (run, esn0, freq), flush=True)
            fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=esn0, freq=freq,
                               lead=LEAD, phase0=rng.uniform(-np.pi, np.pi))
            handle.write("%.1f %.9f 0\n" % (esn0, freq))

        # Lock at one offset, change it at a frame start and write RELOCK while the old lock runs
        run = len(runs)
        for pair in range(RELOCK_PAIRS):
            first = rng.uniform(-FREQ_RANGE, FREQ_RANGE)
            second = first + rng.choice([-1.0, 1.0]) * rng.uniform(0.05, 0.15)
            second = float(np.clip(second, -FREQ_RANGE, FREQ_RANGE))
            stream.mark_op(1)
            print("run %d: %.0f dB, %+.5f turn per symbol from reset" % (run, LOW_ESN0, first),
                  flush=True)
            fsclib.add_segment(stream, fmt, [0] * FRAMES, rng, esn0_db=LOW_ESN0, freq=first,
                               lead=LEAD, phase0=rng.uniform(-np.pi, np.pi))
            handle.write("%.1f %.9f 0\n" % (LOW_ESN0, first))
            start = len(stream.i)
            fsclib.add_segment(stream, fmt, [0] * RELOCK_FRAMES, rng, esn0_db=LOW_ESN0,
                               freq=second, lead=0, phase0=rng.uniform(-np.pi, np.pi))
            stream.ops[start + 2 * int(RELOCK_AT * FRAME_LEN)] = 2
            print("run %d: %.0f dB, %+.5f turn per symbol after RELOCK" % (run + 1, LOW_ESN0,
                                                                            second), flush=True)
            handle.write("%.1f %.9f 1\n" % (LOW_ESN0, second))
            run += 2
    fsclib.write_stim(args.out, stream, args.lanes, rng)


if __name__ == "__main__":
    main()
