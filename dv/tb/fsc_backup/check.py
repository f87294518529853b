#!/usr/bin/env python3
"""Lock frame after copies of the unique word in the data before the first clean unique word."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import EARLY, EXPECT, FRAMES, RUN_AT, UW_LEN  # noqa: E402

TYPE_DATA = 3


def tentative_runs(events):
    """Clock ranges of fsc_tentative, each with whether lock followed it without a break."""
    rises = [c for c, name, v in events if name == "tentative_out" and v[0] == 1]
    falls = [c for c, name, v in events if name == "tentative_out" and v[0] == 0]
    locks = {c for c, name, v in events if name == "lock_out" and v[0] == 1}
    runs = []
    for start in rises:
        end = min([c for c in falls if c > start], default=1 << 62)
        runs.append((start, end, end in locks))
    return runs


def main():
    args = fsclib.parse_args()
    case = args.case
    runs = len(RUN_AT[case])
    res = fsclib.load_out(args.out)
    truth = fsclib.load_truth(args.out)
    events = fsclib.load_events(args.out)
    if len(res["cycle"]) != len(truth["pos"]):
        fsclib.fail("%d items out for %d in" % (len(res["cycle"]), len(truth["pos"])))

    lock_frame, first_frame, clean_frame = EXPECT[case]
    fsclib.check_lock_start(case, res, truth, lock_frame, UW_LEN)
    unlocks = [c for c, name, _ in events if name == "unlock"]
    if unlocks:
        fsclib.fail("lock lost at clock %d" % unlocks[0])

    # Every copy is taken as a candidate once and rejected once, the first ones by the pilot test
    # before the first symbol of their unique-word check a frame later leaves the unit, and none later
    # than 40 clocks after the last one
    rejections = sorted(c for c, name, v in events if name == "unconfirmed" for _ in range(v[0]))
    print("%s: %d candidates rejected, %d copies sent" % (case, len(rejections), runs), flush=True)
    if len(rejections) != runs:
        fsclib.fail("%d candidates rejected, expected %d" % (len(rejections), runs))
    early = 0
    for start, cycle in zip(RUN_AT[case], rejections):
        check = np.nonzero((truth["frame"] == 1) & (truth["pos"] == start) & (truth["mid"] == 0))[0][0]
        last = np.nonzero((truth["frame"] == 1) & (truth["pos"] == start + UW_LEN - 1)
                          & (truth["mid"] == 0))[0][0]
        print("%s: copy from frame 0 position %d rejected at clock %d, its check window leaves "
              "from clock %d" % (case, start, cycle, res["cycle"][check]), flush=True)
        early += int(cycle < res["cycle"][check])
        if cycle > res["cycle"][last] + 40:
            fsclib.fail("copy from position %d rejected at clock %d, after its check window "
                        "left by clock %d" % (start, cycle, res["cycle"][last]))
    if early != EARLY[case]:
        fsclib.fail("%d copies rejected before their check, expected %d" % (early, EARLY[case]))

    late = first_frame != lock_frame

    # A tentative frame that is given up reaches nothing. A copy is rejected at its pilot blocks
    # before its next frame begins, so it opens no tentative frame
    cycles = res["cycle"]
    kept = np.zeros(len(cycles), dtype=bool)
    given_up = 0
    for begin, end, locked in tentative_runs(events):
        inside = (cycles >= begin) & (cycles < end)
        if locked:
            kept |= inside
        else:
            given_up += 1
    want = 0
    print("%s: %d tentative frames given up" % (case, given_up), flush=True)
    if given_up != want:
        fsclib.fail("%d tentative frames given up, expected %d" % (given_up, want))

    # A frame is delivered when its first symbol is, and then wholly
    delivered = (res["lock"] == 1) | kept
    for frame in range(FRAMES):
        first = np.nonzero((truth["frame"] == frame) & (truth["pos"] == 0))[0][0]
        if bool(delivered[first]) != (frame >= first_frame):
            fsclib.fail("frame %d is %sdelivered, the first frame delivered must be %d" % (
                frame, "" if delivered[first] else "not ", first_frame))
    start = np.nonzero(truth["frame"] == first_frame)[0][0]
    gaps = np.nonzero(~delivered[start:])[0]
    if len(gaps):
        k = start + gaps[0]
        fsclib.fail("item %d of frame %d position %d not delivered" % (
            k, truth["frame"][k], truth["pos"][k]))
    if late and kept.any():
        fsclib.fail("a tentative frame was kept, although its start came before the backup")
    if not late and not kept[start]:
        fsclib.fail("frame %d did not start tentatively" % first_frame)
    print("%s: frame %d delivered first, every item after it delivered" % (case, first_frame),
          flush=True)
    fsclib.check_layout(res, truth, start, len(truth["pos"]), case)

    # Count the erased data of each delivered frame
    clean = None
    for frame in range(first_frame, FRAMES):
        data = (truth["frame"] == frame) & (truth["kind"] == TYPE_DATA) & (truth["mid"] == 0)
        erased = int(np.count_nonzero(res["tag"][data]))
        print("%s: frame %d, %d of %d data symbols erased" % (
            case, frame, erased, int(np.count_nonzero(data))), flush=True)
        if erased == 0 and clean is None:
            clean = frame
    if clean != clean_frame:
        fsclib.fail("first frame without erasure is %s, expected %d" % (clean, clean_frame))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
