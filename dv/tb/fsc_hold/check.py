#!/usr/bin/env python3
"""Hold of every clock against the rule of the interface section, from the dumped flywheel."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import REF_GUARD, REF_LEAD  # noqa: E402

STATE_LOCK = 2
# Clocks from the flywheel register to the hold output
LATENCY = 3
# Clocks after each lock in which the pilot block tracker may still be catching up
CATCH_UP = 8


def expected_hold(locked, pos, fmt):
    """The rule applied to every clock, with the per-frame budget."""
    frame_len = fmt.frame_len
    head = fmt.uw_len + 4 * fmt.hdr_rep
    period = fmt.pilot_spacing + fmt.pilot_len
    starts = np.arange(head + fmt.pilot_spacing, frame_len, period)
    hold = np.zeros(len(pos), bool)
    count = 0
    previous = 0
    for clock in range(len(pos)):
        q = (int(pos[clock]) + REF_LEAD) % frame_len
        wrap = q < previous
        inside = (q < head + REF_GUARD or q >= frame_len - REF_GUARD or
                  (fmt.pilot_len > 0 and np.any((q >= starts - REF_GUARD) &
                                                (q < starts + fmt.pilot_len + REF_GUARD))))
        hold[clock] = locked[clock] and count < frame_len // 2 and inside
        if wrap or not locked[clock]:
            count = 0
        elif hold[clock]:
            count += (q - previous) % (1 << 16)
        previous = q
    return hold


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
    want = np.zeros(len(rows), bool)
    want[LATENCY:] = expected_hold(locked, pos, fmt)[:-LATENCY]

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
    print("clocks differing from the rule: %d missed, %d extra (%d allowed in the catch-up after "
          "lock)" % (int(missed.sum()), int(extra.sum()), int((want & ~hold & late).sum())),
          flush=True)
    if missed.any() or extra.any():
        bad = np.nonzero(missed | extra)[0][:5]
        fsclib.fail("hold differs from the rule at clocks %s" % bad.tolist())

    # Held symbols per locked frame, from the wraps of the led position
    q = (pos + REF_LEAD) % fmt.frame_len
    step = np.concatenate([[0], np.diff(q) % fmt.frame_len])
    held_step = np.zeros(len(q), np.int64)
    held_step[:-LATENCY] = np.where(hold[LATENCY:], step[:-LATENCY], 0)
    wraps = np.nonzero(np.diff(q) < 0)[0] + 1
    fractions = []
    for start, end in zip(wraps[:-1], wraps[1:]):
        if locked[start:end].all():
            fractions.append(held_step[start:end].sum() / fmt.frame_len)
    print("held fraction per locked frame: %s" % ", ".join("%.3f" % f for f in fractions),
          flush=True)
    if not fractions:
        fsclib.fail("no whole frame in lock")

    # Without the budget the ranges would cover more than half of the frame
    head = fmt.uw_len + 4 * fmt.hdr_rep
    period = fmt.pilot_spacing + fmt.pilot_len
    covered = np.zeros(fmt.frame_len, bool)
    covered[:head + REF_GUARD] = True
    covered[fmt.frame_len - REF_GUARD:] = True
    for first in range(head + fmt.pilot_spacing, fmt.frame_len, period):
        covered[max(first - REF_GUARD, 0):first + fmt.pilot_len + REF_GUARD] = True
    print("ranges without the budget: %.3f of the frame" % covered.mean(), flush=True)
    if covered.mean() <= 0.5:
        fsclib.fail("the guard does not reach the budget")
    if max(fractions) > 0.5 + 8.0 / fmt.frame_len or min(fractions) < 0.5:
        fsclib.fail("held fraction not at the budget of half a frame")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
