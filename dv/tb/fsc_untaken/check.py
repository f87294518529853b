#!/usr/bin/env python3
"""Checks of the untaken-frame test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import CONFIRM_N, FRAMES, TAIL_FRAMES, UNTAKEN_FRAMES, UNTAKEN_FROM  # noqa: E402

SLIP_DROP = 3
PEND_BIT = 23


def main(late=False):
    args = fsclib.parse_args()
    (res, truth, events), = fsclib.segments(args.out)
    reports = [c for c, name, _ in events if name == "untaken"]
    counted = [c for c, name, _ in events if name == "untaken_done"]
    drops = [c for c, name, _ in events if name == "drop"]
    pulses = [c for c, name, _ in events if name == "frame_start"]
    dones = [c for c, name, _ in events if name == "done"]
    print("%d frames reported untaken, %d of them counted done, %d descriptor pulses, %d finished, "
          "%d dropped" % (len(reports), len(counted), len(pulses), len(dones), len(drops)),
          flush=True)
    failures = []
    fsclib.check_lock_start("untaken", res, truth, CONFIRM_N, 64)
    frames = truth["frame"]
    # The frame in which lock is declared starts as a tentative frame and counts as started
    started = [f for f in range(CONFIRM_N, FRAMES)
               if np.any((frames == f) & (truth["pos"] == 0))]
    untaken = started[UNTAKEN_FROM:UNTAKEN_FROM + UNTAKEN_FRAMES]
    kept = [f for f in started if f not in untaken]
    print("frames started in lock or tentatively: %d, untaken %d to %d, %d kept"
          % (len(started), untaken[0], untaken[-1], len(kept)), flush=True)

    # Nothing is dropped, because every untaken frame gives its entry back
    if len(reports) != UNTAKEN_FRAMES:
        failures.append("%d reports for %d untaken frames" % (len(reports), UNTAKEN_FRAMES))
    if drops or np.any(res["slip"] == SLIP_DROP):
        failures.append("%d frames dropped" % len(drops))
    # A report held back past the header decision finds the descriptor pulse gone out
    if len(counted) > len(reports) or (late and len(counted) != len(reports)):
        failures.append("%d frames counted done for %d reports" % (len(counted), len(reports)))

    # Every kept frame has a descriptor pulse, and an untaken one only if it is counted done
    if len(pulses) != len(kept) + len(counted):
        failures.append("%d descriptor pulses for %d kept and %d counted frames"
                        % (len(pulses), len(kept), len(counted)))
    if len(dones) < len(kept) - 2:
        failures.append("%d of %d kept frames finished" % (len(dones), len(kept)))
    if any(f in untaken for f in started[-TAIL_FRAMES:]):
        failures.append("no kept frame after the untaken run")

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
