#!/usr/bin/env python3
"""Checks of the descriptor drop test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CONFIRM_N, FRAMES, STALL_FRAMES, TAIL_FRAMES  # noqa: E402

SLIP_DROP = 3
DESC_N = 16
PEND_BIT = 23


def main():
    args = fsclib.parse_args()
    (res, truth, events), = fsclib.segments(args.out)
    drops = [c for c, name, _ in events if name == "drop"]
    pulses = [c for c, name, _ in events if name == "frame_start"]
    print("%d frames dropped, %d descriptor pulses" % (len(drops), len(pulses)), flush=True)
    failures = []
    first = fsclib.check_lock_start("drop", res, truth, CONFIRM_N, 64)
    frames = truth["frame"]
    # The frame in which lock is declared starts as a tentative frame and takes its entry too
    started = [f for f in range(CONFIRM_N, FRAMES)
               if np.any((frames == f) & (truth["pos"] == 0))]
    dropped = []
    kept = []
    for f in started:
        items = np.nonzero(frames == f)[0]
        marked = res["slip"][items] == SLIP_DROP
        if marked.all():
            dropped.append(f)
        elif not marked.any():
            kept.append(f)
        else:
            failures.append("frame %d has %d of %d items marked dropped"
                            % (f, int(marked.sum()), len(items)))
    before = np.nonzero(frames < CONFIRM_N)[0]
    if np.any(res["slip"][before] == SLIP_DROP):
        failures.append("an item before the tentative frame is marked dropped")
    print("frames started in lock or tentatively: %d kept, %d dropped (%d to %d)"
          % (len(kept), len(dropped), dropped[0] if dropped else -1,
             dropped[-1] if dropped else -1), flush=True)
    if len(dropped) != len(drops):
        failures.append("%d frames marked dropped but %d drop events" % (len(dropped), len(drops)))
    if len(dropped) < STALL_FRAMES - 2 * DESC_N + 1 or len(dropped) > STALL_FRAMES:
        failures.append("%d frames dropped for a stall of %d frames" % (len(dropped), STALL_FRAMES))
    if len(pulses) != len(kept):
        failures.append("%d descriptor pulses for %d kept frames" % (len(pulses), len(kept)))
    if any(f in dropped for f in started[-TAIL_FRAMES:]):
        failures.append("frames dropped after the stall ended")

    # Every pilot and data item of a kept frame reads its own decided descriptor
    bad_mode = 0
    pending = 0
    checked = 0
    for f in kept:
        items = np.nonzero((frames == f) & (truth["kind"] >= 2))[0]
        words = res["dtab"][items]
        modes = (words >> 16) & 0xF
        numbers = words & 0xFFFF
        bad_mode += int(np.sum(modes != truth["mode"][items]))
        pending += int(np.sum((words >> PEND_BIT) & 1))
        if len(set(numbers.tolist())) != 1:
            failures.append("frame %d reads more than one descriptor" % f)
        checked += len(items)
    print("%d pilot and data items of kept frames: %d with a wrong mode, %d read a pending entry"
          % (checked, bad_mode, pending), flush=True)
    if bad_mode or pending:
        failures.append("%d wrong modes, %d pending entries" % (bad_mode, pending))
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:6])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
