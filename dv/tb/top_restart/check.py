#!/usr/bin/env python3
"""Check the restart test's frames, symbol placement and erasures against the sent frames."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

# Clocks from an ADC sample to its items at the output of timing recovery (chain latency section,
# large and small build at DEC_STAGES 0), with a margin for the rate
TIMING_LATENCY = {4: 227, 1: 636}
LATENCY_MARGIN = 200
# Frames that must follow the return of timing lock before the file ends
FRAMES_AFTER_RELOCK = 3
# Wrong decisions allowed on unerased symbols outside the reacquisition, over the run and in any
# one frame
SER_LIMIT = 1e-3
FRAME_SER_LIMIT = 1e-2


def named(trace, name):
    reads = [r for r in trace["reads"] if r[3] == name]
    return reads[0] if reads else None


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
    build = "small" if lanes == 1 else "large"
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    print("%s build, %.4f samples per symbol, %+.0f ppm, %d data symbols per frame" % (
        build, setup["sps"], setup["ppm"], count), flush=True)

    def symbol_at(adc_clock):
        """Sent symbol, counted from the first frame, centred at an ADC clock."""
        return adc_clock * lanes / period - setup["timing_offset"] - setup["lead"]

    # Place the restart and the return of timing lock
    restart = named(trace, "restart")
    if restart is None:
        return toplib.fail("the trace holds no read named restart")
    restart_clock, restart_adc = restart[0], trace["read_adc"]["restart"]
    if not restart[2] & toplib.STATUS_FRAME_LOCK:
        failures.append("frame lock low at the restart, STATUS 0x%08x" % restart[2])
    first_affected = symbol_at(restart_adc - TIMING_LATENCY[lanes] - LATENCY_MARGIN)
    after = [p for p in polls if p[0] > restart_clock]
    fell = next((p for p in after if not p[2] & toplib.STATUS_TIMING_LOCK), None)
    back = next((p for p in after if fell and p[0] > fell[0] and p[2] & toplib.STATUS_TIMING_LOCK),
                None)
    lost = [p for p in after if not p[2] & toplib.STATUS_FRAME_LOCK]
    if lost:
        print("frame lock low from clock %d" % lost[0][0], flush=True)
    print("restart at clock %d, ADC clock %d, sent symbol %.0f (frame %.2f)" % (
        restart_clock, restart_adc, symbol_at(restart_adc), symbol_at(restart_adc) / frame_len),
        flush=True)
    print("timing lock low from clock %s, back at clock %s (ADC clock %s, sent symbol %s), frame "
          "lock low in %d of %d polls from the restart to the end of the file" % (
              fell[0] if fell else None, back[0] if back else None, back[1] if back else None,
              "%.0f" % symbol_at(back[1]) if back else None, len(lost), len(after)), flush=True)
    if fell is None:
        failures.append("timing lock never fell after the restart")
    if back is None:
        return toplib.fail("timing lock did not return after the restart")
    last_affected = symbol_at(back[1])

    # Assemble, place and judge every frame
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.place_frames(frames, sent, bits)
    toplib.infer_indices(frames, polls, frame_len * period / lanes)
    toplib.judge_symbols(frames, sent, bits)
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)
    for number, frame in enumerate(frames):
        print(toplib.describe_frame(number, frame, count, lanes), flush=True)
    if not frames:
        return toplib.fail("no frame received")
    toplib.check_shape(frames, count, lanes, failures)
    toplib.check_placement(frames, failures)
    toplib.check_order(frames, polls, failures)
    data = np.flatnonzero(np.array(setup["layout"]) == toplib.waveform.TYPE_DATA)

    # Judge the reacquisition apart, because frame sync leaves lock at the fall of timing lock and
    # every decision made while timing recovery reacquires must leave erased. The first frame of a
    # lock episode still carries the carrier loop's acquisition and is left out of the rates, as in
    # the other tests, but its decisions inside the reacquisition are judged too.
    tolerated = wrong_total = counted = 0
    for number, frame in enumerate(frames):
        if frame["index"] < 0:
            if np.any(~frame["erased"]):
                failures.append("frame %d at clock %d matches no sent frame" % (number,
                                                                                 frame["clock"]))
            continue
        symbols = frame["index"] * frame_len + data[np.minimum(frame["wrong"], len(data) - 1)]
        inside = (symbols >= first_affected) & (symbols <= last_affected)
        if number == 0 or toplib.lock_lost_between(polls, frames[number - 1]["end"],
                                                   frame["clock"]):
            tolerated += int(np.count_nonzero(inside))
            print("  frame %d (sent frame %d) starts a lock episode, %d wrong decisions not "
                  "counted in the rates, %d of them inside the reacquisition" % (
                      number, frame["index"], len(frame["wrong"]),
                      int(np.count_nonzero(inside))), flush=True)
            continue
        positions = frame["index"] * frame_len + data[np.minimum(
            np.flatnonzero(~frame["erased"]), len(data) - 1)]
        outside = int(np.count_nonzero((positions < first_affected) | (positions > last_affected)))
        wrong = int(np.count_nonzero(~inside))
        tolerated += len(symbols) - wrong
        wrong_total += wrong
        counted += outside
        if len(symbols) > wrong:
            print("  frame %d (sent frame %d) overlaps the reacquisition: %d wrong decisions "
                  "inside it and %d of %d outside" % (number, frame["index"], len(symbols) - wrong,
                                                      wrong, outside), flush=True)
        if wrong > FRAME_SER_LIMIT * max(outside, 1):
            failures.append("frame %d (sent frame %d): %d of %d unerased data symbols outside the "
                            "reacquisition differ from their sent symbols, the first at data "
                            "symbol %d" % (number, frame["index"], wrong, outside,
                                           int(frame["wrong"][~inside][0])))
    print("wrong unerased decisions while timing recovery reacquired (sent symbols %.0f to %.0f): "
          "%d, none allowed" % (first_affected, last_affected, tolerated), flush=True)
    if tolerated:
        failures.append("%d wrong decisions left unerased while timing recovery reacquired" %
                        tolerated)
    rate = wrong_total / max(counted, 1)
    print("unerased symbols outside the reacquisition: %d of %d wrong (%.1e, limit %.0e)" % (
        wrong_total, counted, rate, SER_LIMIT), flush=True)
    if rate > SER_LIMIT:
        failures.append("%.1e of the unerased symbols outside the reacquisition wrong" % rate)

    # Erasures and missing frames only from the restart to the first clean frame after it
    first_frame = int(np.floor(first_affected / frame_len))
    clean = None
    for frame in frames:
        if frame["index"] > first_frame and frame["index"] * frame_len > last_affected and \
                not np.any(frame["erased"]) and \
                len(frame["wrong"]) <= FRAME_SER_LIMIT * len(frame["labels"]):
            clean = frame["index"]
            break
    print("first clean frame after the restart: sent frame %s, %s frames after the frame of the "
          "restart" % (clean, None if clean is None else clean - first_frame), flush=True)
    if clean is None:
        failures.append("no clean frame after the return of timing lock")
    for number, frame in enumerate(frames):
        index = frame["index"]
        if index < 0 or not np.any(frame["erased"]):
            continue
        if index < first_frame or (clean is not None and index > clean):
            failures.append("frame %d (sent frame %d) has %d erased symbols away from the "
                            "restart" % (number, index, int(np.count_nonzero(frame["erased"]))))
    indices = [f["index"] for f in frames if f["index"] >= 0]
    received = set(indices)
    for index in range(min(indices), max(indices)):
        if index not in received and (index < first_frame or clean is None or index > clean):
            failures.append("sent frame %d was not delivered" % index)
    later = [f for f in frames if f["index"] * frame_len > last_affected]
    if len(later) < FRAMES_AFTER_RELOCK:
        failures.append("%d frames after the return of timing lock, %d needed" % (
            len(later), FRAMES_AFTER_RELOCK))

    # Compare the counters with the stream, then check the frame that the idle flush completed
    toplib.check_stream_counters(trace["counters"], frames, failures,
                                 ("TIMING_SKIP", "TIMING_INSERT", "FRAME_DROP", "OVERFLOW_SEG"))
    for fault in toplib.check_flush_tails(trace, folder, trace["counters"].get("OVERFLOW_SEG", 0)):
        failures.append("frame completed by the idle flush: " + fault)

    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
