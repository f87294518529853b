#!/usr/bin/env python3
"""Lock kept over a short pause, lost at once at the idle rise and regained after the input resumes."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import LONG_IDLE  # noqa: E402

STATE_SEARCH = 0
STATE_LOCK = 2
# Clocks from the idle rise to the state change and to the item stream's lock flag
STATE_LATENCY = 2
OUTPUT_LATENCY = 40
FRAMES_TO_RELOCK = 4


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format()
    events = fsclib.load_events(args.out)
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    long_item = int(np.load(os.path.join(args.out, "long_item.npy"))[0])

    # Find the idle pulse
    rises = [c for c, name, v in events if name == "idle" and v[0] == 1]
    falls = [c for c, name, v in events if name == "idle" and v[0] == 0]
    if len(rises) != 1 or len(falls) != 1:
        fsclib.fail("expected one idle pulse, saw %d rises and %d falls" % (len(rises), len(falls)))
    rise, fall = rises[0], falls[0]
    if fall - rise != LONG_IDLE:
        fsclib.fail("idle pulse of %d clocks, the stimulus drives %d" % (fall - rise, LONG_IDLE))
    print("idle from clock %d to %d" % (rise, fall), flush=True)

    # Lock before the pauses and no loss over the short pause
    locks = [c for c, name, _ in events if name == "lock"]
    unlocks = [c for c, name, _ in events if name == "unlock"]
    if not locks or locks[0] > rise:
        fsclib.fail("no frame lock before the idle rise")
    if len(unlocks) != 1:
        fsclib.fail("expected one loss of lock, saw %d at %s" % (len(unlocks), unlocks))
    if not rise < unlocks[0] <= rise + STATE_LATENCY:
        fsclib.fail("loss of lock at clock %d, idle rose at %d" % (unlocks[0], rise))
    searches = [c for c, name, v in events if name == "state" and v[0] == STATE_SEARCH
                and c > locks[0]]
    if not searches or searches[0] != unlocks[0]:
        fsclib.fail("state did not return to search with the loss of lock")
    print("lock at clock %d held over the short pause, lost %d clocks after the idle rise" % (
        locks[0], unlocks[0] - rise), flush=True)

    # The item stream's lock flag falls with the state and stays low until the new lock
    lock_out = [(c, v[0]) for c, name, v in events if name == "lock_out"]
    falls_out = [c for c, v in lock_out if v == 0 and c > rise]
    if not falls_out or falls_out[0] > rise + OUTPUT_LATENCY:
        fsclib.fail("fsc_lock did not fall within %d clocks of the idle rise" % OUTPUT_LATENCY)
    print("fsc_lock fell %d clocks after the idle rise" % (falls_out[0] - rise), flush=True)

    # Items before the idle pause keep their frame positions
    before = np.nonzero(res["cycle"] < rise)[0]
    locked = before[res["lock"][before] == 1]
    if len(locked) == 0:
        fsclib.fail("no locked items before the idle pause")
    fsclib.check_layout(res, truth, int(locked[0]), int(locked[-1]) + 1, "before the pause")
    if len(before) != long_item:
        fsclib.fail("%d items left before the idle rise, %d were driven" % (len(before), long_item))

    # The reacquisition after the input resumes
    relocks = [c for c in locks if c > fall]
    if not relocks:
        fsclib.fail("no lock after the input resumed")
    after = np.nonzero((res["cycle"] > rise + OUTPUT_LATENCY))[0]
    stale = after[(res["lock"][after] == 1) & (res["cycle"][after] < relocks[0])]
    if len(stale):
        fsclib.fail("%d items with the lock flag between the idle rise and the new lock" % len(stale))
    first = after[res["lock"][after] == 1]
    if len(first) == 0:
        fsclib.fail("no locked items after the input resumed")
    frame = int(truth["frame"][first[0]])
    if frame >= FRAMES_TO_RELOCK:
        fsclib.fail("lock returned in frame %d of the resumed input" % frame)
    print("lock returned in frame %d of the resumed input, clock %d" % (frame, relocks[0]),
          flush=True)
    fsclib.check_layout(res, truth, int(first[0]), len(res["cycle"]), "after the pause")
    print("TEST PASSED")


if __name__ == "__main__":
    main()
