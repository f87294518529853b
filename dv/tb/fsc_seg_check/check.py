#!/usr/bin/env python3
"""Checks of the carrier segment check test."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CHECK_FROM, CLEAN_FRAMES, HDR_REP, PILOT_LEN, PILOT_SPACING,  # noqa: E402
                    UW_LEN)

DATA = 3
HEAD = UW_LEN + 4 * HDR_REP
PERIOD = PILOT_SPACING + PILOT_LEN


def closed_entries(events):
    """Final segment verdicts of every frame, by frame number."""
    final = {}
    for _, name, values in events:
        if name == "segclose":
            _, frame, count, low, high, bad = values
            final[frame] = (count, low, high, bad)
    return final


def main():
    args = fsclib.parse_args()
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    stim = np.load(os.path.join(args.out, "stim_iq.npz"))
    events = fsclib.load_events(args.out)
    count = len(res["cycle"])
    failures = []
    final = closed_entries(events)
    judged = [v for _, name, v in events if name == "seg"]
    print("%d items out, %d bounds judged (%d untrusted), %d frames closed"
          % (count, len(judged), sum(v[2] for v in judged), len(final)), flush=True)

    # Take the carrier error of every locked data symbol from the rotation applied to it
    frame = truth["frame"][:count]
    pos = truth["pos"][:count]
    x = stim["i"][:count] + 1j * stim["q"][:count]
    y = res["i"] + 1j * res["q"]
    data = ((truth["kind"][:count] == DATA) & (truth["mid"][:count] == 0)
            & (truth["tag"][:count] == 0) & (res["lock"] == 1) & (frame >= CHECK_FROM)
            & (np.abs(x) > 0))
    applied = np.angle(y * np.conj(x))
    error = np.angle(np.exp(1j * (applied + truth["phase"][:count])))
    wrong = np.abs(error) > np.pi / 4

    # Apply the demapper's segment rule with the closed verdicts of the item's frame
    desc_frame = res["dtab"] & 0xFFFF
    segment = (pos - HEAD) // PERIOD
    erased = res["tag"] == 1
    unjudged = np.zeros(count, dtype=bool)
    for k in np.nonzero(data)[0]:
        verdict = final.get(int(desc_frame[k]))
        if verdict is None:
            unjudged[k] = True
            continue
        _, low, high, bad = verdict
        if bad and low <= segment[k] + 1 and segment[k] <= high:
            erased[k] = True
    checked = data & ~unjudged
    last = int(frame[count - 1])
    late = data & unjudged & (frame < last)
    if np.any(late):
        failures.append("%d locked data symbols of frames before the last one without a closed "
                        "verdict" % np.count_nonzero(late))

    # Count the erased share in clean tracking and the unerased wrong symbols everywhere
    clean = checked & (frame < CHECK_FROM + CLEAN_FRAMES)
    events_part = checked & (frame >= CHECK_FROM + CLEAN_FRAMES)
    bad = checked & wrong & ~erased
    print("clean tracking: %d locked data symbols, %d erased (%.2f%%), %d wrong by the carrier"
          % (np.count_nonzero(clean), np.count_nonzero(clean & erased),
             100.0 * np.count_nonzero(clean & erased) / max(1, np.count_nonzero(clean)),
             np.count_nonzero(clean & wrong)), flush=True)
    print("with events: %d locked data symbols, %d erased (%.2f%%), %d wrong by the carrier, "
          "%d of them unerased" % (np.count_nonzero(events_part),
                                   np.count_nonzero(events_part & erased),
                                   100.0 * np.count_nonzero(events_part & erased)
                                   / max(1, np.count_nonzero(events_part)),
                                   np.count_nonzero(events_part & wrong),
                                   np.count_nonzero(events_part & wrong & ~erased)), flush=True)
    print("%d data symbols of the last frame not judged before the end of the stream"
          % np.count_nonzero(data & unjudged & (frame == last)), flush=True)
    if np.count_nonzero(events_part & wrong) == 0:
        failures.append("no data symbol was wrong by the carrier, so the events test nothing")
    if np.any(bad):
        first = np.nonzero(bad)[0][:5]
        failures.append("%d unerased wrong data symbols, first at frames %s positions %s"
                        % (np.count_nonzero(bad), list(frame[first]), list(pos[first])))
    for failure in failures:
        print("  %s" % failure)
    if failures:
        fsclib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
