#!/usr/bin/env python3
"""With one complete pilot block a frame, the frame in which lock is declared leaves the carrier
check of the data segments clean after every acquisition at 10 dB."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_fine_few"))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
import fsclib  # noqa: E402
from common import ACC_RUNS, CONFIRM_N, FRAME_LEN, PILOT_LEN, UW_LEN  # noqa: E402
from lockframe import landing_check, lock_block_checks  # noqa: E402

CASE = "acc_one"


def main():
    args = fsclib.parse_args()
    freqs = np.loadtxt(os.path.join(args.out, "runs.txt"), ndmin=1)
    parts = fsclib.segments(args.out)
    runs = ACC_RUNS[CASE]
    if len(parts) != runs or len(freqs) != runs:
        fsclib.fail("%d segments for %d runs" % (len(parts), runs))
    failures, lost, errors = [], [], []
    for run, ((res, truth, events), freq) in enumerate(zip(parts, freqs)):
        label = "run %d (%+.5f turn per symbol)" % (run, freq)
        fsclib.check_lock_start(label, res, truth, CONFIRM_N, UW_LEN)
        failures += landing_check(label, res, truth, events, CONFIRM_N, FRAME_LEN, PILOT_LEN)
        found, error = lock_block_checks(label, res, truth, events, CONFIRM_N)
        if found:
            lost.append("run %d (%.1f degrees)" % (run, error))
        errors.append(error)
    print("first pilot block of the lock frame %.1f degrees rms over %d acquisitions"
          % (float(np.sqrt(np.mean(np.square(errors)))), runs), flush=True)
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
    if lost:
        fsclib.fail("%d of %d lock frames failed the carrier check of the data segments: %s"
                    % (len(lost), runs, ", ".join(lost)))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
