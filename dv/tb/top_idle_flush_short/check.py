#!/usr/bin/env python3
"""Check the frame that the input-idle flush completes at a short IDLE_TIMEOUT against the flush
rule of the chain latency section, and every frame before it."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import frame_model, waveform  # noqa: E402

# Reset window geometry and front-end guard, with the filter block and its reach at DEC_STAGES 0
STEP = 16
K1 = 48
WINDOW_LEAD = 8
GUARD_PRE = 32
FILTER_BLOCK = 128
FILTER_REACH = 66
COLS = {1: 4, 4: 16}
# Distance of a midpoint strobe instant from U, in ADC samples, below which either side is accepted
STROBE_TOLERANCE = 0.5


def rule_positions(setup, lanes, adc_clocks, index, first_frame):
    """First erased data symbol of the flushed frame by the flush rule, as positions that number more
    than one only when a midpoint strobe instant lies within STROBE_TOLERANCE of U."""
    frame_len = setup["frame_len"]
    layout = setup["layout"]
    data = [p for p, t in enumerate(layout) if t == waveform.TYPE_DATA]
    blocks = adc_clocks * lanes // FILTER_BLOCK
    end = FILTER_BLOCK * blocks - FILTER_REACH - GUARD_PRE
    reach = (K1 - WINDOW_LEAD - 4) // (2 * STEP)
    span = max((K1 - WINDOW_LEAD) // 2, STEP)
    wait = max(STEP * (reach + 1), span + 16)
    batch = COLS[lanes]
    before = (index - first_frame) * frame_len
    positions = {}
    for shift in (-STROBE_TOLERANCE, 0.0, STROBE_TOLERANCE):
        # Sent symbol s has its midpoint at (s + lead + timing_offset + 0.5) * period
        last = int(np.ceil((end - shift) / setup["period"] - setup["lead"]
                           - setup["timing_offset"] - 0.5)) - 1
        formed = max(last - first_frame * frame_len + 1, 0)
        ready = max((formed - wait) // STEP + 1, 0)
        kept = ready // batch * batch * STEP
        point = min(max(kept - before, 0), frame_len)
        if frame_model.layout_check_on(np.asarray(layout), lanes):
            unformed = min(max(formed - before, 0), frame_len)
            point = min(point, frame_model.unjudged_segment_start(np.asarray(layout), unformed))
        first = next((p for p in data if p >= point), frame_len)
        positions[first] = (formed, ready, kept)
    return end, positions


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
    print("IDLE_TIMEOUT %d: comparing the flushed frame with the exact flush rule" % (
        setup["idle_timeout"]), flush=True)
    tails, _ = toplib.frames_from_beats(trace["tails"], lanes)
    if len(tails) != 1 or len(trace["stops"]) != 1 or not frames or frames[-1]["index"] < 0:
        failures.append("%d flushed frames after %d stops, expected one after one placed frame" % (
            len(tails), len(trace["stops"])))
    else:
        tail = tails[0]
        index = frames[-1]["index"] + 1
        first_frame = toplib.episode_start(frames, dict(tail, index=index), trace["polls"])
        end, positions = rule_positions(setup, lanes, trace["stops"][0]["adc"], index, first_frame)
        kept = int(np.count_nonzero(~tail["erased"]))
        data = [p for p, t in enumerate(setup["layout"]) if t == waveform.TYPE_DATA]
        first = data[kept] if kept < len(data) else setup["frame_len"]
        for position, (formed, ready, computed) in sorted(positions.items()):
            print("check: rule from U = %d: %d symbols formed from sent frame %d, %d windows "
                  "ready, %d symbols computed, first erased data symbol at frame position %d" % (
                      end, formed, first_frame, ready, computed, position), flush=True)
        print("check: flushed frame %d leaves erased from frame position %d" % (index, first),
              flush=True)
        if first not in positions:
            failures.append("flushed frame erased from frame position %d, the flush rule gives "
                            "%s" % (first, " or ".join(str(p) for p in sorted(positions))))

    for failure in failures:
        print("check: ERROR %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
