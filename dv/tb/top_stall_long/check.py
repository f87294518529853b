#!/usr/bin/env python3
"""Check the long-stall test's frames, order, erasures, drops and counters against the model."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

# Hard-decision errors allowed on unerased symbols at 30 dB
BER_LIMIT = 1e-3
# Frames after the one in which the stall ends from which every frame must be whole and clean
RECOVERY_FRAMES = 4
# Clocks by which the LLR port trails the ADC input, so frames this early may see the stall
OUTPUT_LAG = 4000


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    frame_len = setup["frame_len"]
    count = sent.shape[1]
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

    # Sent frames whose input overlaps the stall, and the first that must be clean again
    symbol_clock = setup["period"] / lanes
    start_clock = setup["stall_at"] - OUTPUT_LAG
    end_clock = setup["stall_at"] + setup["stall"]
    first_hit = int((start_clock / symbol_clock - setup["lead"]) // frame_len)
    last_hit = int((end_clock / symbol_clock - setup["lead"]) // frame_len)
    clean_from = last_hit + RECOVERY_FRAMES
    print("[%s] stall of %d clocks from ADC clock %d, %.2f times the record queue's %d clocks, "
          "frames %d to %d may carry erasures or be dropped, every frame from %d must be clean" % (
              build, setup["stall"], setup["stall_at"], setup["stall"] / setup["fill_clocks"],
              int(setup["fill_clocks"]), first_hit, last_hit, clean_from), flush=True)

    # Count, mode, beats and decisions of every frame
    errors = checked = 0
    for number, frame in enumerate(frames):
        index = frame["index"]
        erased = int(np.count_nonzero(frame["erased"]))
        if len(frame["labels"]) != count:
            failures.append("frame %d carried %d data symbols, expected %d" % (
                number, len(frame["labels"]), count))
            continue
        if frame["beats"] != -(-count // lanes):
            failures.append("frame %d took %d beats" % (number, frame["beats"]))
        if index < 0:
            failures.append("frame %d at clock %d matches no sent frame" % (number, frame["clock"]))
            continue
        if frame["mode"] != setup["modes"][index]:
            failures.append("frame %d carried mode %d, sent frame %d has mode %d" % (
                number, frame["mode"], index, setup["modes"][index]))
        if erased and not first_hit <= index < clean_from:
            failures.append("sent frame %d has %d erased symbols away from the stall" % (
                index, erased))
        if frame["errors"] > BER_LIMIT * max(frame["checked"], 1):
            failures.append("sent frame %d has %d of %d unerased bits wrong" % (
                index, frame["errors"], frame["checked"]))
        errors += frame["errors"]
        checked += frame["checked"]
    print("[%s] %d of %d unerased bits wrong" % (build, errors, checked), flush=True)

    # Order, and every missing frame dropped whole and counted
    received = {f["index"]: f for f in frames if f["index"] >= 0}
    indices = [f["index"] for f in frames if f["index"] >= 0]
    for before, after in zip(indices, indices[1:]):
        if after <= before:
            failures.append("sent frame %d received after sent frame %d" % (after, before))
    missing = [i for i in range(min(indices), max(indices)) if i not in received]
    print("[%s] sent frames %d to %d delivered, %d missing: %s" % (
        build, min(indices), max(indices), len(missing), missing), flush=True)
    for index in missing:
        if not first_hit <= index < clean_from:
            failures.append("sent frame %d missing away from the stall" % index)
    for index in range(clean_from, setup["frames"] - 1):
        frame = received.get(index)
        if frame is None:
            failures.append("sent frame %d after the recovery was not delivered" % index)
        elif np.any(frame["erased"]):
            failures.append("sent frame %d after the recovery carries erasures" % index)
    clean = [i for i in range(last_hit + 1, setup["frames"])
             if i in received and not np.any(received[i]["erased"])]
    if clean:
        print("[%s] stall ends in frame %d, first clean frame %d, %d frames later (limit %d)" % (
            build, last_hit, clean[0], clean[0] - last_hit, RECOVERY_FRAMES), flush=True)
    else:
        failures.append("no clean frame after the stall")

    # Counters against the stream
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    names=("OVERFLOW_SEG", "FRAME_DROP", "NO_BANK")):
        if counters["OVERFLOW_SEG"] < 1:
            failures.append("OVERFLOW_SEG %d, the stall must overflow the window store" %
                            counters["OVERFLOW_SEG"])
        if counters["FRAME_DROP"] != len(missing):
            failures.append("FRAME_DROP %d, %d frames missing from the stream" % (
                counters["FRAME_DROP"], len(missing)))
        for name in ("FRAME_LOST", "NO_BANK"):
            if counters[name]:
                failures.append("%s %d, expected none" % (name, counters[name]))
    for note in notes:
        print("note: " + note, flush=True)
    for failure in failures:
        print("check: ERROR " + failure, flush=True)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
