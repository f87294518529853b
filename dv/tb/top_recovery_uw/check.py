#!/usr/bin/env python3
"""Check the unique-word recovery test's recovery in frame lengths, erasures and placement."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

# Frame lengths from the first clean ADC sample within which the first frame without an erased
# symbol must start (the requirements' recovery figure)
RECOVERY_FRAMES = 4.0
# Hard-decision errors allowed on unerased symbols at 30 dB
BER_LIMIT = 1e-3
# Symbols on each side of a dropout's affected span whose frames may carry erasures: the window
# span of 24 symbols and the flush that completes a frame with erased slots
ERASE_MARGIN = 32
# Symbols before an input stop that may leave erased, per window of a batch (COLS windows of
# STEP 16), and for the four windows that wait to be assigned, the window that waits for the
# segment after it and the samples that the filter holds at the stop
STOP_MARGIN_PER_COLUMN = 16
STOP_MARGIN = 6 * 16 + 90


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    folder = os.path.abspath(args.out)
    failures = []
    stop_faults = []
    trace = toplib.caplib.read_trace(os.path.join(folder, "trace.txt"), stop_faults)
    trace["counters"] = trace["counters"].get("", {})
    failures += ["input stop at the end of the file: " + fault for fault in stop_faults]
    lanes = setup["lanes"]
    count = sent.shape[1]
    bits = setup["bits"]
    frame_len = setup["frame_len"]
    period = setup["period"]
    layout = np.array(setup["layout"])
    data = np.flatnonzero(layout == waveform.TYPE_DATA)
    build = "small" if lanes == 1 else "large"
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    frame_samples = frame_len * period
    print("%s [%s]: %.4f samples per symbol, unique word %d, %d data symbols per frame" % (
        setup["case"], build, setup["sps"], setup["uw_len"], count), flush=True)

    def start_sample(index):
        """ADC sample of the centre of the first unique-word symbol of a sent frame."""
        return (setup["lead"] + index * frame_len + setup["timing_offset"]) * period

    # Take the events with their first clean sample and the bench clock they began at
    events = setup["events"]
    marks = [m for m in trace["marks"] if m[1].startswith("pause")]
    if events[0]["name"] == "dropout":
        event = events[0]
        event["first_frame"] = event["affected"][0][0]
        event["last_frame"] = event["affected"][-1][0]
        starts = [p for p in trace["polls"] if p[1] * lanes >= event["start"]]
        ends = [p for p in trace["polls"] if p[1] * lanes >= event["clean"]]
        if not starts or not ends:
            return toplib.fail("no STATUS poll after the dropout")
        event["bench"], event["bench_end"] = starts[0][0], ends[0][0]
    else:
        if len(marks) != len(events):
            return toplib.fail("%d pauses in the trace, %d planned" % (len(marks), len(events)))
        for event, (clock, text) in zip(events, marks):
            event["adc"] = int(text.split()[1])
            event["start"] = event["clean"] = event["adc"] * lanes
            event["bench"], event["bench_end"] = clock, clock + event["length"]
            event["first_frame"] = event["last_frame"] = int(
                (event["clean"] / period - setup["lead"] - setup["timing_offset"]) // frame_len)
    for event in events:
        before = [p for p in polls if p[0] < event["bench"]]
        locked = bool(before) and bool(before[-1][2] & toplib.STATUS_FRAME_LOCK)
        print("%s: ADC samples %d to %d, first clean sample %d (frame %.2f), frame lock before it "
              "%s" % (event["name"], event["start"], event["clean"] - 1, event["clean"],
                      (event["clean"] / period - setup["lead"] - setup["timing_offset"])
                      / frame_len, "high" if locked else "low"), flush=True)
        if not locked:
            failures.append("%s: frame lock was low before it, so the stimulus tests no recovery"
                            % event["name"])

    # Assemble, place and judge every frame
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.place_frames(frames, sent, bits)
    toplib.infer_indices(frames, polls, frame_samples / lanes)
    toplib.judge_symbols(frames, sent, bits)
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    for number, frame in enumerate(frames):
        print(toplib.describe_frame(number, frame, count, lanes), flush=True)
    if not frames:
        return toplib.fail("no frame received")
    toplib.check_shape(frames, count, lanes, failures)
    toplib.check_placement(frames, failures)
    toplib.check_order(frames, polls, failures)
    received = {f["index"]: f for f in frames if f["index"] >= 0}
    for number, frame in enumerate(frames):
        if frame["index"] < 0:
            failures.append("frame %d at clock %d matches no sent frame" % (number,
                                                                             frame["clock"]))
        elif frame["index"] < setup["frames"] and frame["mode"] != setup["modes"][frame["index"]] \
                and not frame["erased"].all():
            failures.append("frame %d carried mode %d, sent frame %d has mode %d" % (
                number, frame["mode"], frame["index"], setup["modes"][frame["index"]]))

    # Every affected symbol that is delivered must be erased
    for event in events:
        if event["name"] == "dropout":
            affected = [(f, p) for f, p in event["affected"] if layout[p] == waveform.TYPE_DATA]
        else:
            index = event["first_frame"]
            centre = np.array([start_sample(index) + p * period for p in data])
            affected = [(index, int(p)) for p, c in zip(data, centre)
                        if c + toplib.FILTER_REACH >= event["clean"]]
        delivered = [(f, p) for f, p in affected if f in received]
        missed = [(f, p) for f, p in delivered
                  if not received[f]["erased"][int(np.searchsorted(data, p))]]
        print("%s: %d affected data symbols, %d delivered, %d of them not erased" % (
            event["name"], len(affected), len(delivered), len(missed)), flush=True)
        if missed:
            failures.append("%s: %d affected data symbols left unerased, the first in sent frame "
                            "%d at position %d" % (event["name"], len(missed), missed[0][0],
                                                   missed[0][1]))

    # Measure the recovery of each event in frame lengths from its first clean sample
    last_sent = setup["frames"] - 2
    recovered = {}
    for event in events:
        clean = None
        for index in range(event["last_frame"], last_sent + 1):
            frame = received.get(index)
            placed = frame is not None and frame["place"] is not None and \
                frame["place"][:2] == (index, 0) and not frame["shifts"]
            if not placed or np.any(frame["erased"]) or \
                    frame["errors"] > BER_LIMIT * max(frame["checked"], 1):
                continue
            clean = index
            break
        relock = [p for p in polls if p[0] > event["bench_end"] and p[2] & toplib.STATUS_FRAME_LOCK]
        relock_frames = None
        if relock:
            relock_frames = (relock[0][1] * lanes - event["clean"]) / frame_samples
        lost = [i for i in range(event["first_frame"], clean if clean is not None else last_sent)
                if i not in received]
        if clean is None:
            failures.append("%s: no clean frame after it" % event["name"])
            print("%s [%s]: no clean frame follows" % (event["name"], build), flush=True)
            continue
        figure = (start_sample(clean) - event["clean"]) / frame_samples
        recovered[event["name"]] = clean
        print("%s [%s]: RECOVERY %.2f frame lengths from the first clean ADC sample to the start "
              "of the first clean frame (sent frame %d), limit %.0f; frame lock seen again %s "
              "frame lengths after it; frames not delivered %s" % (
                  event["name"], build, figure, clean, RECOVERY_FRAMES,
                  "%.2f" % relock_frames if relock_frames is not None else "never", lost),
              flush=True)
        if figure > RECOVERY_FRAMES:
            failures.append("%s: the first clean frame (sent frame %d) starts %.2f frame lengths "
                            "after the first clean ADC sample, limit %.0f" % (
                                event["name"], clean, figure, RECOVERY_FRAMES))

    # Erasures and gaps only around the events and up to their first clean frames. A dropout that
    # reaches a unique word fails that bound of the carrier check, which erases the last data
    # segment of the frame before it.
    allowed = set()
    for event in events:
        if event["name"] == "dropout":
            frame, position = event["affected"][0]
            first = frame * frame_len + position - ERASE_MARGIN
            if position < setup["uw_len"] + ERASE_MARGIN:
                first = min(first, (frame - 1) * frame_len)
        else:
            margin = STOP_MARGIN_PER_COLUMN * 4 * lanes + STOP_MARGIN
            first = int(event["clean"] / period - setup["lead"] - setup["timing_offset"]) - margin
        allowed.update(range(max(first, 0) // frame_len,
                             recovered.get(event["name"], event["last_frame"]) + 1))
    for number, frame in enumerate(frames):
        if frame["index"] >= 0 and np.any(frame["erased"]) and frame["index"] not in allowed:
            failures.append("frame %d (sent frame %d) has %d erased symbols away from an event" % (
                number, frame["index"], int(np.count_nonzero(frame["erased"]))))
    indices = [f["index"] for f in frames if f["index"] >= 0]
    for index in range(min(indices), last_sent + 1):
        if index not in received and index not in allowed:
            failures.append("sent frame %d was not delivered" % index)

    # Count hard-decision errors, leaving out the first frame of every lock episode
    errors = checked = 0
    for number, frame in enumerate(frames):
        if number == 0 or toplib.lock_lost_between(polls, frames[number - 1]["end"],
                                                   frame["clock"]):
            continue
        errors += frame["errors"]
        checked += frame["checked"]
    ber = errors / max(checked, 1)
    print("unerased symbols after the first frame of each episode: %d of %d bits wrong (BER %.1e, "
          "limit %.0e)" % (errors, checked, ber, BER_LIMIT), flush=True)
    if ber > BER_LIMIT:
        failures.append("BER %.1e on unerased symbols" % ber)

    # Compare the counters with the stream and the events, then check the flushed frame
    counters = trace["counters"]
    names = ("DROPOUT", "INPUT_IDLE", "UW_UNCONFIRMED", "FRAME_DROP", "OVERFLOW_SEG")
    if toplib.check_stream_counters(counters, frames, failures, names):
        wanted = dict(FRAME_LOST=len(events), FRAME_LOCK=len(events) + 1, FRAME_DROP=0)
        if events[0]["name"] != "dropout":
            wanted["INPUT_IDLE"] = len(events)
        for name, value in wanted.items():
            if counters[name] != value:
                failures.append("%s %d, expected %d" % (name, counters[name], value))
        if events[0]["name"] == "dropout" and counters["DROPOUT"] < 1:
            failures.append("DROPOUT %d, the dropout expected" % counters["DROPOUT"])
        notes = []
        toplib.check_overflow(trace["polls"], counters["OVERFLOW_SEG"], failures, notes)
        for note in notes:
            print("note: %s" % note)
    for fault in toplib.check_flush_tails(trace, folder, counters.get("OVERFLOW_SEG", 0)):
        failures.append("frame completed by the idle flush: " + fault)

    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
