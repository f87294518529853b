#!/usr/bin/env python3
"""Check the recovery test's LLR stream, erasures and counters against the sent frames."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

# Frames of clean input within which lock and valid LLRs must return
RECOVERY_FRAMES = 4
# Hard-decision errors allowed on unerased symbols at 30 dB
BER_LIMIT = 1e-3
# Symbols on each side of an event's affected span whose frames may carry erasures: the window
# span of 24 symbols and the flush that completes a frame with erased slots
ERASE_MARGIN = 32


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    frame_len = setup["frame_len"]
    layout = np.array(setup["layout"])
    data_index = np.cumsum(layout == waveform.TYPE_DATA) - 1
    count = sent.shape[1]
    bits = setup["bits"]
    build = "small" if lanes == 1 else "large"
    failures = []
    notes = []

    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.identify(frames, sent, bits)
    toplib.fill_indices(frames, trace["polls"])
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    if not frames:
        return toplib.fail("no frame received")

    # Find the frames that may carry erasures
    event_frames = set()
    for event in setup["events"]:
        first = event["first"][0] * frame_len + event["first"][1] - ERASE_MARGIN
        last = event["last"][0] * frame_len + event["last"][1] + ERASE_MARGIN
        event_frames.update(range(max(first, 0) // frame_len, last // frame_len + 1))

    # Check count, mode, erasures and decisions of every frame
    errors = checked = 0
    for number, frame in enumerate(frames):
        index = frame["index"]
        erased = int(np.count_nonzero(frame["erased"]))
        tag = "inferred" if frame.get("inferred") else ""
        print("  frame %2d at clock %7d: sent frame %2d %s, %d symbols, %d erased, %d of %d bits "
              "wrong" % (number, frame["clock"], index, tag, len(frame["labels"]), erased,
                         frame["errors"], frame["checked"]), flush=True)
        if len(frame["labels"]) != count:
            failures.append("frame %d carried %d data symbols, expected %d" % (
                number, len(frame["labels"]), count))
            continue
        if frame["beats"] != -(-count // lanes):
            failures.append("frame %d took %d beats" % (number, frame["beats"]))
        if index < 0:
            failures.append("frame %d at clock %d matches no sent frame" % (number, frame["clock"]))
            continue
        if index < setup["frames"] and frame["mode"] != setup["modes"][index]:
            # A header lost in an event leaves the mode unknown, which is harmless only while
            # every data symbol of the frame is erased
            header_hit = any(f == index and layout[p] == waveform.TYPE_HDR
                             for e in setup["events"] for f, p in e["affected"])
            if header_hit and erased == count:
                notes.append("sent frame %d lost its header in an event and carried mode %d, "
                             "sent %d, with every symbol erased" % (index, frame["mode"],
                                                                   setup["modes"][index]))
            else:
                failures.append("frame %d carried mode %d, sent frame %d has mode %d" % (
                    number, frame["mode"], index, setup["modes"][index]))
        if erased and index not in event_frames:
            failures.append("sent frame %d has %d erased symbols and no event" % (index, erased))
        errors += frame["errors"]
        checked += frame["checked"]

    # Check the order, where a gap needs a loss of frame lock
    toplib.check_order(frames, trace["polls"], failures)
    received = {frame["index"]: frame for frame in frames if frame["index"] >= 0}

    # Check that every affected symbol is erased
    for event in setup["events"]:
        missed = 0
        delivered = 0
        for frame_number, position in event["affected"]:
            if layout[position] != waveform.TYPE_DATA or frame_number not in received:
                continue
            delivered += 1
            if not received[frame_number]["erased"][data_index[position]]:
                missed += 1
        print("%s [%s]: %d affected data symbols delivered, %d of them not erased" % (
            event["name"], build, delivered, missed), flush=True)
        if missed:
            failures.append("%s: %d affected symbols left unerased" % (event["name"], missed))

    # Count the frames from the end of each event to the first clean frame
    for event in setup["events"]:
        end_frame = event["last"][0]
        clean = None
        for index in range(end_frame + 1, setup["frames"]):
            frame = received.get(index)
            if frame is None or np.any(frame["erased"]):
                continue
            if frame["errors"] <= BER_LIMIT * max(frame["checked"], 1):
                clean = index
                break
        if clean is None:
            failures.append("%s: no clean frame after the event" % event["name"])
            print("%s [%s]: event ends in frame %d, no clean frame follows" % (
                event["name"], build, end_frame), flush=True)
            continue
        lost = [i for i in range(end_frame - 4, clean) if i not in received]
        print("%s [%s]: event ends in frame %d, first clean frame %d, %d frames from the end of "
              "the event (limit %d), frames not delivered %s" % (
                  event["name"], build, end_frame, clean, clean - end_frame, RECOVERY_FRAMES,
                  lost), flush=True)
        if clean - end_frame > RECOVERY_FRAMES:
            failures.append("%s: first clean frame %d frames after the event, limit %d" % (
                event["name"], clean - end_frame, RECOVERY_FRAMES))

    # Find sent frames missing outside the lock losses
    indices = [f["index"] for f in frames if f["index"] >= 0]
    for index in range(min(indices), setup["frames"] - 1):
        if index not in received and index not in event_frames and all(
                not e["last"][0] < index <= e["last"][0] + RECOVERY_FRAMES
                for e in setup["events"]):
            failures.append("sent frame %d was not delivered" % index)

    # Compare the counters with the stream
    counters = trace["counters"]
    if len(counters) != len(toplib.COUNTERS):
        failures.append("the trace holds %d counters" % len(counters))
    else:
        erased_total = sum(int(np.count_nonzero(f["erased"])) for f in frames)
        print("counters: " + ", ".join("%s %d" % (name, counters[name]) for name in (
            "FRAME_LOCK", "FRAME_LOST", "FRAME_OUT", "ERASED_SYM", "DROPOUT", "CLIP", "IMPULSE",
            "OVERFLOW_SEG", "CYCLE_SLIP", "TIMING_SKIP", "TIMING_INSERT", "AGC_RELEARN",
            "FRAME_DROP")), flush=True)
        if counters["FRAME_OUT"] != len(frames):
            failures.append("FRAME_OUT %d, %d frames on the stream" % (counters["FRAME_OUT"],
                                                                       len(frames)))
        if counters["ERASED_SYM"] != erased_total:
            failures.append("ERASED_SYM %d, %d erased symbols on the stream" % (
                counters["ERASED_SYM"], erased_total))
        if counters["DROPOUT"] < 1 or counters["CLIP"] < 1:
            failures.append("DROPOUT %d and CLIP %d, each event expected" % (
                counters["DROPOUT"], counters["CLIP"]))
        if counters["FRAME_LOCK"] != counters["FRAME_LOST"] + 1:
            failures.append("FRAME_LOCK %d and FRAME_LOST %d, expected one more lock than losses"
                            % (counters["FRAME_LOCK"], counters["FRAME_LOST"]))
        toplib.check_overflow(trace["polls"], counters["OVERFLOW_SEG"], failures, notes)

    ber = errors / max(checked, 1)
    print("unerased symbols: %d of %d bits wrong (BER %.1e, limit %.0e)" % (errors, checked, ber,
                                                                          BER_LIMIT), flush=True)
    if ber > BER_LIMIT:
        failures.append("BER %.1e on unerased symbols" % ber)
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
