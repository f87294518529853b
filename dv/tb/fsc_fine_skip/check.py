#!/usr/bin/env python3
"""A unique-word pair whose centre symbol a timing skip removes is not used, and the stage ends a
frame later. One whose centre item is kept, with or without the skip mark, is used and gives the
right second step, so the stage ends in that frame and the lock frame leaves clean."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CONFIRM_N, END_FRAME, FREQ, FREQ_TOL, FRAME_LEN, PILOT_LEN,  # noqa: E402
                    PILOT_SPACING, SEGMENTS, UW_LEN)
from lockframe import TYPE_DATA, fine_checks, fine_trace, landing_check  # noqa: E402


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    if len(parts) != len(SEGMENTS):
        fsclib.fail("%d segments for %d" % (len(parts), len(SEGMENTS)))
    per = PILOT_SPACING + PILOT_LEN
    failures = []
    for (name, pos), (res, truth, events) in zip(SEGMENTS, parts):
        fsclib.check_lock_start(name, res, truth, CONFIRM_N, UW_LEN)
        falls = [c for c, v in fine_trace(events) if v == 0]
        if not falls:
            fsclib.fail("%s: FINE never fell" % name)
        # The stage ends some 35 clocks after the centre of its last block, while that block's
        # frame still leaves the unit
        k = min(int(np.searchsorted(res["cycle"], falls[0])), len(res["cycle"]) - 1)
        end = int(truth["frame"][k])
        if end != END_FRAME[name]:
            failures.append("%s: the fine stage ended in frame %d, expected frame %d"
                            % (name, end, END_FRAME[name]))
            continue

        # A lock frame whose header is decided in the stage leaves wholly erased
        clean = max(CONFIRM_N, end + 1)
        if clean > CONFIRM_N:
            pick = np.nonzero((truth["frame"] == CONFIRM_N) & (truth["kind"] == TYPE_DATA)
                              & (truth["mid"] == 0))[0]
            erased = int(np.count_nonzero(res["tag"][pick]))
            print("%s: lock frame %d, %d of %d data symbols erased" % (name, CONFIRM_N, erased,
                                                                       len(pick)), flush=True)
            if erased != len(pick):
                failures.append("%s: %d of %d data symbols of lock frame %d erased, expected all"
                                % (name, erased, len(pick), CONFIRM_N))
        failures += fine_checks(name, res, truth, events, clean, int(truth["frame"].max()), FREQ,
                                per)
        failures += landing_check(name, res, truth, events, end + 1, FRAME_LEN, PILOT_LEN)

        # A pair formed with a wrong centre would move the loop frequency well past this bound
        omegas = np.array([v[1] for c, kind, v in events if kind == "loop" and c > falls[0]])
        error = float(np.max(np.abs(omegas / 2.0 ** 32 - FREQ)) * per) if len(omegas) else 1.0
        print("%s: loop frequency after the stage within %.5f turn per pilot period (bound %.4f)"
              % (name, error, FREQ_TOL), flush=True)
        if error > FREQ_TOL:
            failures.append("%s: loop frequency %.5f turn per pilot period off" % (name, error))
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
