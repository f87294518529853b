#!/usr/bin/env python3
"""Erasure tags and descriptors of the frames around each loss of lock."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import EVENT_FRAMES, EVENTS  # noqa: E402

TYPE_DATA = 3
PENDING_BIT = 23


def flag_per_item(events, name, cycles):
    """Value of an output flag for each item, from the events that log its changes."""
    changes = [(c, v[0]) for c, n, v in events if n == name]
    times = np.array([c for c, _ in changes] or [0])
    values = np.array([v for _, v in changes] or [0])
    at = np.searchsorted(times, cycles, side="right") - 1
    return np.where(at >= 0, values[np.maximum(at, 0)], 0)


def main():
    args = fsclib.parse_args()
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    events = fsclib.load_events(args.out)
    modes = np.load(os.path.join(args.out, "modes.npy"))
    failures = []

    count = len(res["cycle"])
    if count != len(truth["frame"]):
        fsclib.fail("%d items out, %d driven" % (count, len(truth["frame"])))
    frame = truth["frame"]
    sent = np.where(frame >= 0, modes[np.maximum(frame, 0)], -1)
    lock = res["lock"] == 1
    tentative = flag_per_item(events, "tentative_out", res["cycle"]) == 1
    data = (res["type"] == TYPE_DATA) & (frame >= 0)
    mode = (res["dtab"] >> 16) & 0xF
    pending = (res["dtab"] >> PENDING_BIT) & 1
    erased_frames = [f + e for f, (_, e, _) in zip(EVENT_FRAMES, EVENTS) if e is not None]

    # Count the losses of lock, and check lock before each event
    unlocks = [c for c, n, _ in events if n == "unlock"]
    print("%s: losses of lock at clocks %s" % (args.case, unlocks), flush=True)
    if len(unlocks) != len(EVENT_FRAMES):
        failures.append("%d losses of lock, %d events" % (len(unlocks), len(EVENT_FRAMES)))
    for f in EVENT_FRAMES:
        start = np.nonzero((frame == f - 1) & (truth["pos"] == 0))[0]
        if len(start) == 0 or not lock[start[0]]:
            failures.append("frame %d did not start in lock" % (f - 1))

    # Check the tags of the data in lock of every frame with an erased header
    for f in erased_frames:
        sel = data & lock & (frame == f)
        untagged = np.nonzero(sel & (res["tag"] == 0))[0]
        print("frame %d, header erased: %d data items in lock, %d without the tag" % (
            f, int(sel.sum()), len(untagged)), flush=True)
        if len(untagged):
            k = untagged[0]
            failures.append("frame %d: %d data items in lock without the tag, the first at "
                            "position %d clock %d" % (f, len(untagged), truth["pos"][k],
                                                      res["cycle"][k]))

    # Check the mode of every untagged data item in lock
    clear = data & lock & (res["tag"] == 0)
    wrong = np.nonzero(clear & ((mode != sent) | (pending == 1)))[0]
    print("%d data items in lock without the tag, %d of them with another frame's mode or "
          "a pending descriptor" % (int(clear.sum()), len(wrong)), flush=True)
    for f in sorted(set(frame[wrong])):
        k = wrong[frame[wrong] == f]
        failures.append("frame %d: %d untagged data items in lock read mode %d, sent %d, "
                        "positions %d to %d" % (f, len(k), mode[k[0]], modes[f],
                                                truth["pos"][k[0]], truth["pos"][k[-1]]))

    # Check that decided frames keep the input's tags
    decided = data & lock & (mode == sent) & (pending == 0)
    extra = np.nonzero(decided & (res["tag"] == 1) & (truth["tag"] == 0))[0]
    print("%d data items in lock of decided frames, %d tagged beyond the input" % (
        int(decided.sum()), len(extra)), flush=True)
    if len(extra):
        k = extra[0]
        failures.append("%d data items of decided frames tagged, the first in frame %d at "
                        "position %d" % (len(extra), frame[k], truth["pos"][k]))

    # Check the descriptor of every frame started in lock or tentatively
    starts = np.nonzero((truth["pos"] == 0) & (truth["mid"] == 0) & (lock | tentative))[0]
    for k in starts:
        same = np.nonzero((frame == frame[k]) & (res["desc"] == res["desc"][k]))[0]
        if pending[same[-1]]:
            failures.append("frame %d started in lock and its descriptor is still pending at "
                            "its last item, clock %d" % (frame[k], res["cycle"][same[-1]]))
    print("%d frames started in lock or tentatively" % len(starts), flush=True)

    for failure in failures:
        print("check: ERROR " + failure, flush=True)
    print("TEST FAILED: %d checks failed" % len(failures) if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
