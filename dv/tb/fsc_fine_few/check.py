#!/usr/bin/env python3
"""The fine frequency stage ends before the header of the frame in which lock is declared, so that
frame leaves clean, and the loop frequency meets its bound from that frame on."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import ACC_RUNS, CONFIRM_N, PILOT_LEN, UW_LEN, period, scenario  # noqa: E402
from lockframe import fine_checks  # noqa: E402

def check_recovery(args):
    """Lock from reset and again after the dropout, both lock frames clean."""
    sc = scenario(args.case)
    parts = fsclib.segments(args.out)
    if len(parts) != 1:
        fsclib.fail("%d segments for 1 scenario" % len(parts))
    res, truth, events = parts[0]
    seg = relock.Segment(sc, res, truth, events)
    unlock = relock.check_first_lock(seg)
    relock.check_relock(seg, unlock)
    relock.check_positions(seg, unlock)
    per = period(args.case)
    # The first lock is judged on what left the unit before the dropout reached it
    erased = (relock.symbol_index(sc.drop_frame, sc.erase_end) - relock.DROPOUT - relock.LEAD)
    drop_start = seg.arrival(erased // relock.FRAME_LEN, erased % relock.FRAME_LEN)
    failures = fine_checks("%s from reset" % args.case, res, truth, events, sc.confirm_n,
                           erased // relock.FRAME_LEN - 1, relock.FREQ, per,
                           until=drop_start + relock.LATENCY)
    failures += fine_checks("%s after the dropout" % args.case, res, truth, events, sc.lock_frame,
                            sc.frames - 1, relock.FREQ, per)
    return failures


def check_acquisitions(args):
    """Every acquisition at 10 dB locks in frame CONFIRM_N with that frame clean."""
    freqs = np.loadtxt(os.path.join(args.out, "runs.txt"), ndmin=1)
    parts = fsclib.segments(args.out)
    if len(parts) != ACC_RUNS[args.case] or len(freqs) != len(parts):
        fsclib.fail("%d segments for %d runs" % (len(parts), ACC_RUNS[args.case]))
    per = period(args.case)
    failures = []
    for run, ((res, truth, events), freq) in enumerate(zip(parts, freqs)):
        label = "%s run %d (%+.5f turn per symbol)" % (args.case, run, freq)
        on = np.nonzero(res["lock"] == 1)[0]
        if len(on) == 0:
            failures.append("%s never locked" % label)
            continue
        frame, pos = int(truth["frame"][on[0]]), int(truth["pos"][on[0]])
        if frame != CONFIRM_N or pos < UW_LEN - 1:
            failures.append("%s locked in frame %d at position %d" % (label, frame, pos))
        if np.any(res["lock"][on[0]:] == 0):
            failures.append("%s lost lock" % label)
        # At 10 dB the phase that the completing block sets is off by the first-step error over
        # the symbols until the second step lands, and 8-symbol blocks pass the reset SEG_THRESH
        # at times in tracking as well, so the segment verdicts and data phases are only reported
        failures += fine_checks(label, res, truth, events, CONFIRM_N, int(truth["frame"].max()),
                                freq, per, strict=False)
    return failures


def main():
    args = fsclib.parse_args()
    print("case %s: pilot blocks of %d every %d data symbols" % (args.case, PILOT_LEN,
                                                                period(args.case) - PILOT_LEN),
          flush=True)
    failures = check_acquisitions(args) if args.case in ACC_RUNS else check_recovery(args)
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
