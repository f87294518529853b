#!/usr/bin/env python3
"""Decisions of the loop hold against the held ranges of the sent frames, and no hold without
timing lock."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_common"))
sys.path.insert(0, HERE)
import fsclib  # noqa: E402
import holdlib  # noqa: E402
from common import REF_GUARD  # noqa: E402

STATE_LOCK = 2
# Clocks from the registered timing lock to the decision
PATH = 2


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format()
    runs, decided, rows = holdlib.held_runs(args.out, args.lanes)
    state, timing, hold = rows[:, 3], rows[:, 4].astype(bool), rows[:, 2].astype(bool)
    print("%d clocks, %d in lock, %d decisions held, %d held runs" % (
        len(rows), int(((state == STATE_LOCK) & timing).sum()), int(hold.sum()), len(runs)))

    # Nothing is held while timing lock is low, once the low lock has reached the decision
    drop = (state == STATE_LOCK) & ~timing
    if not drop.any():
        fsclib.fail("the timing lock drop did not fall in frame lock")
    blind = np.zeros(len(rows) + PATH, bool)
    blind[np.nonzero(drop)[0] + PATH] = True
    if (hold & blind[:len(hold)]).any():
        fsclib.fail("held without timing lock")

    # Every range between the first held run and the timing drop, and after the restart
    intervals = holdlib.expected(args.out, {0: fmt}, REF_GUARD)
    drop_groups = [int(rows[c, 0]) * args.lanes for c in np.nonzero(drop)[0]]
    gap = (min(drop_groups) - 2 * fmt.frame_len * holdlib.SAMPLES,
           max(drop_groups) + 5 * fmt.frame_len * holdlib.SAMPLES)
    skip = {(frame, low) for frame, low, high in intervals if high > gap[0] and low < gap[1]}
    pieces = [r for r in runs if r[1] <= gap[0]], [r for r in runs if r[0] >= gap[1]]
    starts, ends, failures, measured = [], [], [], 0
    for piece in pieces:
        found, s, e = holdlib.measure(intervals, piece, args.lanes, skip=skip)
        failures += found
        starts += s
        ends += e
        measured += len(s)
    for text in failures:
        print(text)
    print("%d ranges measured, the hold starts %.2f to %.2f symbols ahead of the guard and ends "
          "%.2f to %.2f symbols after it" % (measured, min(starts or [0]), max(starts or [0]),
                                             min(ends or [0]), max(ends or [0])))
    if failures:
        fsclib.fail("%d ranges not held as specified" % len(failures))
    if measured < 6 or not pieces[1]:
        fsclib.fail("too few ranges measured, or no hold after the timing drop")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
