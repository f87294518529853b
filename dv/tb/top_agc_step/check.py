#!/usr/bin/env python3
"""Check relock after the AGC test's level steps from the LLR stream and the counters."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

BER_LIMIT = 1e-3
CLOCK_NS = 3.125
# Settling bound of the front end after a 20 dB step, beyond 4 * RELEARN samples for a rise, in samples,
# and the window over which the output power must stay within the tolerance
AGC_BOUND = 40960
AGC_WINDOW = 4096
AGC_TOLERANCE = 0.10


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    frame_len = setup["frame_len"]
    build = "small" if lanes == 1 else "large"
    failures = []
    notes = []

    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.identify(frames, sent, setup["bits"])
    toplib.fill_indices(frames, trace["polls"])
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    if not frames:
        return toplib.fail("no frame received")
    toplib.print_frames(frames)
    toplib.check_order(frames, trace["polls"], failures)
    received = {frame["index"]: frame for frame in frames if frame["index"] >= 0}
    for frame in frames:
        if len(frame["labels"]) != sent.shape[1]:
            failures.append("a frame at clock %d carried %d data symbols" % (
                frame["clock"], len(frame["labels"])))

    # Measure relock after each step
    steps = setup["steps"]
    stops = [steps[1]["frame"], setup["frames"] - 1]
    for step, stop in zip(steps, stops):
        first = step["frame"] + 1
        clean = toplib.first_clean(received, first, stop, BER_LIMIT)
        step_clock = trace["play"] + step["sample"] // lanes
        end_clock = trace["play"] + (stop * frame_len * setup["period"]) // lanes
        lost, back = toplib.lock_returns(trace["polls"], step_clock, end_clock)
        wrong = sum(received[i]["errors"] for i in range(step["frame"], clean or stop)
                    if i in received)
        if clean is None:
            failures.append("step %s: no clean frame before sent frame %d" % (step["name"], stop))
            print("step %s [%s]: no clean frame follows" % (step["name"], build), flush=True)
            continue
        symbols = clean * frame_len - step["symbol"]
        print("step %s [%s]: first clean frame %d, %d frames after the step, time to relock %d "
              "symbols (%.1f us at %.0f Mbaud)" % (
                  step["name"], build, clean, clean - step["frame"], symbols,
                  symbols / setup["rate"], setup["rate"]), flush=True)
        if lost is None:
            print("  frame lock held through the step", flush=True)
        elif back is None:
            failures.append("step %s: frame lock lost and not regained" % step["name"])
        else:
            print("  frame lock lost %.1f us after the step and back %.1f us after it" % (
                (lost - step_clock) * CLOCK_NS / 1000, (back - step_clock) * CLOCK_NS / 1000),
                flush=True)
        print("  %d unerased bits wrong from the step to the clean frame" % wrong, flush=True)

    # Check AGC settling from the polled gain
    bounds = (setup["relearn"] + AGC_BOUND, AGC_BOUND)
    polls = trace["polls"]
    for number, (step, bound) in enumerate(zip(steps, bounds)):
        level = setup["levels"][number + 1]
        start = step["sample"]
        stop = steps[1]["sample"] if number == 0 else setup["clocks"] * lanes
        track = [(adc * lanes - start, (p[4] >> 16) ** 2 * level / 65536.0 / 65536.0)
                 for p in polls for adc in (p[1],) if start <= adc * lanes < stop]
        settled = None
        for k, (offset, power) in enumerate(track):
            window = [pw for off, pw in track[k:] if off - offset <= AGC_WINDOW]
            if all(abs(pw / setup["target"] - 1.0) <= AGC_TOLERANCE for pw in window):
                settled = offset
                break
        if settled is None:
            failures.append("step %s: AGC output power never within %d%% of the target" % (
                step["name"], 100 * AGC_TOLERANCE))
            print("step %s [%s]: AGC never settled" % (step["name"], build), flush=True)
            continue
        print("step %s [%s]: AGC output power within %d%% of the target %d samples after the step "
              "(bound %d)" % (step["name"], build, 100 * AGC_TOLERANCE, settled, bound), flush=True)
        if settled > bound:
            failures.append("step %s: AGC settled %d samples after the step, bound %d" % (
                step["name"], settled, bound))

    # Check the counters
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    ("IMPULSE", "CLIP", "DROPOUT", "AGC_RELEARN", "OVERFLOW_SEG")):
        if counters["AGC_RELEARN"] != 1:
            failures.append("AGC_RELEARN %d, exactly one relearn expected for the up step" %
                            counters["AGC_RELEARN"])
        toplib.check_overflow(polls, counters["OVERFLOW_SEG"], failures, notes)
    for note in notes:
        print("note: %s" % note)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
