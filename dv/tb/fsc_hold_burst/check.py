#!/usr/bin/env python3
"""Decisions of the loop hold on a burst stream, against the clock budget, and across a FRAME
commit during a hold."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_hold"))
sys.path.insert(0, HERE)
import fsclib  # noqa: E402
import holdlib  # noqa: E402
from common import CASES, parse_args, samples_per_symbol  # noqa: E402

COMMIT_FRAME = 9
STATE_LOCK = 2
# Clocks from a change of the registered layout to the first decision made with it
LAYOUT_PATH = 3
# Groups after the commit in which the pilot block tracker may still be catching up
CATCH_UP = 16


def report(failures, starts, ends):
    for text in failures:
        print(text)
    print("%d ranges measured, the hold starts %.2f to %.2f symbols ahead of the guard and ends "
          "%.2f to %.2f symbols after it" % (len(starts), min(starts or [0]), max(starts or [0]),
                                             min(ends or [0]), max(ends or [0])), flush=True)


def main():
    args = parse_args()
    case = CASES[args.case]
    samples = samples_per_symbol(args.case, args.lanes)
    fmt = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["pilot_spacing"])
    guard = case["ref_guard"]
    runs, decided, rows = holdlib.held_runs(args.out, args.lanes)
    print("case %s: %d clocks, %d decisions held, %d held runs" % (
        args.case, len(rows), int(rows[:, 2].sum()), len(runs)), flush=True)

    if args.case == "budget":
        # The ranges pass half the frame, and the held groups of a frame stay at half of it
        intervals = holdlib.expected(args.out, {0: fmt}, guard, samples)
        covered = sum(h - l for f, l, h in intervals if f == 3) / (fmt.frame_len * samples)
        starts = np.load(os.path.join(args.out, "frame_starts.npy"))[:, 1]
        bounds = [holdlib.CENTRE0 + (s - guard) * samples for s in starts]
        held = [sum(max(0, min(b, r[1]) - max(a, r[0])) for r in runs) / (b - a)
                for a, b in zip(bounds[:-1], bounds[1:])]
        steady = [h for h in held if h > 0][1:-1]
        print("ranges cover %.3f of a frame, held fraction per frame %s" % (
            covered, ", ".join("%.3f" % h for h in held)), flush=True)
        if covered <= 0.5:
            fsclib.fail("the guard does not reach the budget")
        if len(steady) < 2 or max(held) > 0.51 or min(steady) < 0.45:
            fsclib.fail("held groups not at the budget of half the frame")
        print("TEST PASSED")
        return

    if args.case == "cover":
        intervals = holdlib.expected(args.out, {0: fmt}, guard, samples)
        failures, starts, ends = holdlib.measure(intervals, runs, args.lanes, samples=samples)
        report(failures, starts, ends)
        if failures or len(starts) < 6:
            fsclib.fail("bursts: ranges not held as specified, or fewer than 6 measured")
        print("TEST PASSED")
        return

    # Commit: the first decision made with the new layout, as a front-end sample
    new = fsclib.default_format(pilot_len=case["pilot_len"], pilot_spacing=case["new_spacing"],
                                frame_len=case["new_frame_len"])
    changed = np.nonzero(((rows[1:, 5] != rows[:-1, 5]) | (rows[1:, 6] != rows[:-1, 6])) &
                         (rows[1:, 3] == STATE_LOCK))[0] + 1
    # The derived bounds follow the fields a clock later, so one commit changes them in a few clocks
    if len(changed) == 0 or changed[-1] - changed[0] > LAYOUT_PATH:
        fsclib.fail("expected one layout change, saw changes at clocks %s" % changed.tolist())
    clock = int(changed[-1]) + LAYOUT_PATH
    count, group = int(rows[clock, 0]), int(rows[clock, 1])
    boundary = (count + ((group - count) & 0xFF)) * args.lanes
    intervals = holdlib.expected(args.out, {0: fmt, COMMIT_FRAME: new}, guard, samples)
    print("layout changed at clock %d, decisions by the new layout from sample %d (%.1f symbols "
          "into frame %d)" % (int(changed[0]), boundary, (boundary - [l for f, l, h in intervals if
                                                         f == COMMIT_FRAME][0]) / samples - guard,
                              COMMIT_FRAME), flush=True)

    # The range that holds at the commit is held in one run across it
    active = [(f, l, h) for f, l, h in intervals if l < boundary < h]
    if len(active) != 1 or not any(r[0] <= active[0][1] and r[1] >= active[0][2] for r in runs):
        fsclib.fail("the hold active at the commit was not kept across it: %s" % active)
    print("range of frame %d from %.1f to %.1f symbols held across the commit" % (
        active[0][0], active[0][1] / samples, active[0][2] / samples), flush=True)

    # Old ranges wholly before the commit and new ones after the catch-up are held as specified
    settle = boundary + CATCH_UP * args.lanes
    skip = {(f, l) for f, l, h in intervals if h > boundary and l < settle}
    failures, starts, ends = holdlib.measure(intervals, runs, args.lanes, skip=skip,
                                             samples=samples)
    report(failures, starts, ends)
    old_pilot = [(f, l, h) for f, l, h in
                 holdlib.expected(args.out, {0: fmt}, guard, samples)
                 if f == COMMIT_FRAME and l > settle]
    stray = [r for r in runs if any(r[1] > l and r[0] < h for _, l, h in old_pilot) and
             not any(r[1] > l and r[0] < h for f, l, h in intervals if f == COMMIT_FRAME)]
    if stray:
        fsclib.fail("held at the old layout's pilots after the commit: %s" % stray)
    if failures or len(starts) < 6:
        fsclib.fail("commit: ranges not held as specified, or fewer than 6 measured")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
