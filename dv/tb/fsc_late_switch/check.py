#!/usr/bin/env python3
"""Lock in the second frame after the first clean unique word, with the lock frame and every later
frame clean, after a false candidate hands over to that word late."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from common import (CASES, FREQ, LOCK_FRAME, NEXT_FRAME, PILOT_LEN,  # noqa: E402
                    PILOT_SPACING, UW_LEN)
from lockframe import fine_checks  # noqa: E402

# Items leave the unit this many clocks after they arrived (frame sync design, tagging)
LATENCY = 19


def load_log(out):
    log = []
    with open(os.path.join(out, "late.txt")) as handle:
        for line in handle:
            parts = line.split()
            log.append((int(parts[0]), parts[1], [int(v) for v in parts[2:]]))
    return log


def at_clock(res, truth, cycle):
    """Frame and position of the item that leaves the unit at a clock."""
    k = min(int(np.searchsorted(res["cycle"], cycle)), len(res["cycle"]) - 1)
    return int(truth["frame"][k]), int(truth["pos"][k])


def first_step(events, since, loaded):
    """Clock and size of the first change of the loop frequency from its loaded value."""
    for cycle, name, v in events:
        if name != "stat" or cycle <= since:
            continue
        value = v[1] - (1 << 32) if v[1] >> 31 else v[1]
        if value != loaded:
            return cycle, value - loaded
    return None, 0


def main():
    args = fsclib.parse_args()
    case = CASES[args.case]
    label = args.case
    parts = fsclib.segments(args.out)
    if len(parts) != 1:
        fsclib.fail("%d segments, expected one" % len(parts))
    res, truth, events = parts[0]
    log = load_log(args.out)
    fsclib.check_lock_start(label, res, truth, LOCK_FRAME, UW_LEN)

    # One rejection, then the coarse load of the switch and exactly one answer after it
    rejected = [c for c, kind, _ in events if kind == "unconfirmed"]
    loads = [(c, v[0], v[1]) for c, kind, v in log if kind == "load"]
    answers = [(c, v[0]) for c, kind, v in log if kind == "answer"]
    takes = [c for c, kind, _ in log if kind == "take"]
    if len(rejected) != 1 or len(loads) != 2 or [v for _, v, _ in loads] != [0, 1]:
        fsclib.fail("%s: rejections at clocks %s and coarse loads %s, expected one rejection and "
                    "the switch to the backup after it" % (label, rejected, loads))
    switch, _, coarse = loads[1]
    frame, pos = at_clock(res, truth, switch + LATENCY)
    print("%s: candidate rejected at clock %d, coarse load of the switch at clock %d as frame %d "
          "position %d arrives" % (label, rejected[0], switch, frame, pos), flush=True)
    if len(answers) != 1 or answers[0][0] <= switch:
        fsclib.fail("%s: answers %s, expected one after the coarse load at clock %d"
                    % (label, answers, switch))
    answer_cycle, ok = answers[0]
    frame, pos = at_clock(res, truth, answer_cycle + LATENCY)
    print("%s: answer of the backup measurement with ok %d at clock %d, %d clocks after the load, "
          "as frame %d position %d arrives" % (label, ok, answer_cycle, answer_cycle - switch,
                                              frame, pos), flush=True)
    if case["answer"] is not None and ok != case["answer"]:
        fsclib.fail("%s: answer ok %d, expected %d" % (label, ok, case["answer"]))
    fine = case.get("fine_en", 1)
    if takes != ([answer_cycle] if ok and fine else []):
        fsclib.fail("%s: answers taken at clocks %s, expected %s" % (
            label, takes, [answer_cycle] if ok and fine else []))
    if not fine:
        # Without the fine stage the pilot loop alone pulls in from the coarse load of the switch,
        # which takes the lock frame, so the frames after it are judged in full and the lock frame
        # by its loop frequency only
        last = int(truth["frame"].max())
        period = PILOT_SPACING + PILOT_LEN
        failures = [text for text in fine_checks(label, res, truth, events, LOCK_FRAME, last, FREQ,
                                                 period) if "loop frequency" in text]
        failures += fine_checks(label, res, truth, events, LOCK_FRAME + 1, last, FREQ, period)
        if failures:
            fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
        print("TEST PASSED", flush=True)
        return

    # The first fine step comes from the backup's next frame, whichever path measured it
    cycle, step = first_step(events, switch, coarse << 16)
    if cycle is None:
        fsclib.fail("%s: no fine step after the switch" % label)
    step_frame, step_pos = at_clock(res, truth, cycle)
    print("%s: first step %+d (2^-32 turn per symbol) at clock %d as frame %d position %d leaves"
          % (label, step, cycle, step_frame, step_pos), flush=True)
    if step_frame != NEXT_FRAME:
        fsclib.fail("%s: first fine step as frame %d leaves, expected frame %d"
                    % (label, step_frame, NEXT_FRAME))

    # The lock frame and every later frame leave clean
    failures = fine_checks(label, res, truth, events, LOCK_FRAME, int(truth["frame"].max()), FREQ,
                           PILOT_SPACING + PILOT_LEN)
    if failures:
        fsclib.fail("%d checks failed: %s" % (len(failures), "; ".join(failures[:4])))
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
