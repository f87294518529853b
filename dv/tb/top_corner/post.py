#!/usr/bin/env python3
"""Erasures and decisions of the timing corners against the model's slip repair."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import waveform  # noqa: E402

from gen import FORMAT, PER_KIND, SLIP_ERASE  # noqa: E402

STEP = 16
# Isolated decision errors are noise, a dense group is a symbol out of place
CLUSTER = 3
SPAN = 16
NEAR = 32


def repairs(frames, fmt, what):
    """Matched repairs of a dump, printed, and the number of runs no slip explains."""
    matches, unexplained, offsets = scenario.slip_runs(frames, fmt, SLIP_ERASE)
    print("%s: %d frames, model repair erases offsets %s around a skip, %s around an insert" % (
        what, len(frames), offsets["skip"], offsets["insert"]))
    for kind, position in matches:
        frame, pos = divmod(position, fmt.frame_len)
        print("  %-6s frame %3d position %3d, %2d into its window" % (kind, frame, pos, pos % STEP))
    for run in unexplained:
        print("TEST FAILED: %s: erased positions %s match no slip" % (what, run))
    return matches, len(unexplained)


def check_edge(out, fmt):
    frames = scenario.read_dump(os.path.join(out, "frames_edge.txt"))
    matches, failed = repairs(frames, fmt, "2 samples per symbol")
    log = os.path.join(out, "run.log")
    skips = scenario.counter_from_log(log, scenario.CNT["TIMING_SKIP"])
    inserts = scenario.counter_from_log(log, scenario.CNT["TIMING_INSERT"])
    print("  %d repairs, counters TIMING_SKIP %s and TIMING_INSERT %s since reset" % (
        len(matches), skips, inserts))
    if skips is None or inserts is None:
        print("TEST FAILED: slip counters missing from the log")
        failed += 1
    elif len(matches) > skips + inserts:
        print("TEST FAILED: more repairs than counted slips")
        failed += 1
    if not any(kind in ("skip", "burst") for kind, _ in matches):
        print("TEST FAILED: no dropped symbol was marked, so the strobe limit was never reached")
        failed += 1
    wrong = scenario.decision_errors(frames, fmt)
    print("  %d unerased symbols decided wrong" % len(wrong))
    for n in range(len(wrong) - CLUSTER + 1):
        if wrong[n + CLUSTER - 1] - wrong[n] < SPAN:
            print("TEST FAILED: %d wrong decisions within %d symbols from frame %d position %d" % (
                CLUSTER, SPAN, wrong[n] // fmt.frame_len, wrong[n] % fmt.frame_len))
            failed += 1
            break
    return failed


def check_slips(out, fmt):
    frames = scenario.read_dump(os.path.join(out, "frames_slip.txt"))
    matches, failed = repairs(frames, fmt, "injected slips")
    for kind in ("skip", "insert"):
        count = sum(1 for k, _ in matches if k == kind)
        boundary = sorted({p % fmt.frame_len for k, p in matches if k == kind and p % STEP == 0})
        print("  %d %s repairs, at window starts %s" % (count, kind, boundary))
        if count != PER_KIND:
            print("TEST FAILED: %d %s repairs seen, %d injected" % (count, kind, PER_KIND))
            failed += 1
        if not boundary:
            print("TEST FAILED: no %s fell on a window boundary" % kind)
            failed += 1

    # A slip marked away from the symbol it concerns leaves symbols one place off, unflagged
    wrong = scenario.decision_errors(frames, fmt)
    places = [p for _, p in matches]
    lags = [w - min(places, key=lambda p: abs(p - w)) for w in wrong] if places else []
    near = sorted({lag for lag in lags if abs(lag) <= NEAR})
    print("  %d unerased symbols decided wrong, %d within %d symbols of a repair, offsets %s" % (
        len(wrong), sum(1 for lag in lags if abs(lag) <= NEAR), NEAR, near))
    if wrong:
        print("TEST FAILED: unerased symbols decided wrong around the injected slips")
        failed += 1
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    fmt = waveform.FrameFormat(**FORMAT)
    failed = check_edge(args.out, fmt) + check_slips(args.out, fmt)
    if failed:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
