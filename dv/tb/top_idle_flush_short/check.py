#!/usr/bin/env python3
"""Check the frame that the input-idle flush completes at IDLE_TIMEOUT 1 against the flush rule of
the chain latency section, and every frame before it."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    failures = []

    # Read the trace, which takes the flushed frame apart from the others
    trace = toplib.caplib.read_trace(os.path.join(args.out, "trace.txt"), failures)
    trace["counters"] = trace["counters"].get("", {})
    lanes = setup["lanes"]
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.place_frames(frames, sent, setup["bits"])
    toplib.judge_symbols(frames, sent, setup["bits"])
    print("%d frames before the flushed one" % len(frames), flush=True)
    for number, frame in enumerate(frames):
        print(toplib.describe_frame(number, frame, sent.shape[1], lanes), flush=True)

    # Check the frames before the stop
    toplib.check_shape(frames, sent.shape[1], lanes, failures)
    toplib.check_placement(frames, failures)
    toplib.check_order(frames, trace["polls"], failures)
    for number, frame in enumerate(frames):
        if frame["index"] < 0:
            failures.append("frame %d matches no sent frame" % number)
        elif np.any(frame["erased"]) or len(frame["wrong"]):
            failures.append("frame %d (sent frame %d) has %d erased symbols and %d wrong" % (
                number, frame["index"], int(np.count_nonzero(frame["erased"])),
                len(frame["wrong"])))
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures, ("INPUT_IDLE", "OVERFLOW_SEG")):
        for name, value in dict(FRAME_LOCK=1, FRAME_LOST=0, FRAME_DROP=0).items():
            if counters[name] != value:
                failures.append("%s %d, expected %d" % (name, counters[name], value))

    # Check the flushed frame against the flush rule
    failures += toplib.check_flush_tails(trace, args.out, trace["counters"].get("OVERFLOW_SEG", 0))

    for failure in failures:
        print("check: ERROR %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
