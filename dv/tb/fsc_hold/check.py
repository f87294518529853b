#!/usr/bin/env python3
"""Hold of every clock against the model of the interface rule, from the dumped flywheel."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fsclib  # noqa: E402
from common import REF_GUARD, REF_LEAD  # noqa: E402
from pkd_model import fsc as model  # noqa: E402

STATE_LOCK = 2
LATENCY = model.REF_LATENCY
# Clocks after each lock in which the pilot block tracker may still be catching up
CATCH_UP = 8


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format()
    rows = np.loadtxt(os.path.join(args.out, "hold.txt"), dtype=np.int64, ndmin=2)
    state, pos, hold = rows[:, 0], rows[:, 1], rows[:, 2].astype(bool)
    timing = rows[:, 3].astype(bool)
    # The hold needs both frame lock and the registered timing lock
    locked = (state == STATE_LOCK) & timing
    unlocked_timing = int(np.sum((state == STATE_LOCK) & ~timing))
    print("%d clocks, %d locked, %d in frame lock without timing lock, %d held" % (
        len(rows), int(locked.sum()), unlocked_timing, int(hold.sum())), flush=True)
    head = fmt.uw_len + 4 * fmt.hdr_rep
    layout = (fmt.frame_len, head, head + fmt.pilot_spacing, fmt.pilot_spacing + fmt.pilot_len,
              fmt.pilot_len, REF_LEAD, REF_GUARD)
    want = model.ref_hold(pos, locked, [layout] * len(pos))

    # Lock must be reached, the timing drop must fall in frame lock, and nothing is held outside lock
    if not locked.any():
        fsclib.fail("never locked")
    if unlocked_timing == 0:
        fsclib.fail("the timing lock drop did not fall in frame lock")
    rises = np.nonzero(locked & ~np.concatenate([[False], locked[:-1]]))[0]
    late = np.zeros(len(rows), bool)
    for rise in rises:
        late[rise:rise + LATENCY + CATCH_UP] = True
    missed = want & ~hold & ~late
    extra = hold & ~want
    print("clocks differing from the model: %d missed, %d extra (%d allowed in the catch-up after "
          "lock)" % (int(missed.sum()), int(extra.sum()), int((want & ~hold & late).sum())),
          flush=True)
    if missed.any() or extra.any():
        bad = np.nonzero(missed | extra)[0][:5]
        fsclib.fail("hold differs from the model at clocks %s" % bad.tolist())
    shifted = np.zeros(len(rows), bool)
    shifted[:-LATENCY] = hold[LATENCY:]
    if (shifted & ~locked).any():
        fsclib.fail("held outside lock or without timing lock")

    # Held clocks per locked frame against the clocks of the frame before
    q = (pos + REF_LEAD) % fmt.frame_len
    wraps = np.nonzero(np.diff(q) < -fmt.frame_len // 2)[0] + 1
    frames = [(a, b, int(shifted[a:b].sum())) for a, b in zip(wraps[:-1], wraps[1:])
              if locked[a:b].all()]
    fractions = [f2[2] / (f1[1] - f1[0]) for f1, f2 in zip(frames[:-1], frames[1:])
                 if f1[1] == f2[0]]
    print("held clocks per frame against the frame before: %s" % ", ".join(
        "%.3f" % f for f in fractions), flush=True)
    if not fractions:
        fsclib.fail("no two whole frames in lock")

    # Without the budget the ranges would cover more than half of the frame
    period = fmt.pilot_spacing + fmt.pilot_len
    covered = np.zeros(fmt.frame_len, bool)
    covered[:head + REF_GUARD] = True
    covered[fmt.frame_len - REF_GUARD:] = True
    for first in range(head + fmt.pilot_spacing, fmt.frame_len, period):
        covered[max(first - REF_GUARD, 0):first + fmt.pilot_len + REF_GUARD] = True
    print("ranges without the budget: %.3f of the frame" % covered.mean(), flush=True)
    if covered.mean() <= 0.5:
        fsclib.fail("the guard does not reach the budget")
    if max(fractions) > 0.5 + 2.0 / min(b - a for a, b, _ in frames) or min(fractions) < 0.45:
        fsclib.fail("held clocks not at the budget of half the frame before")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
