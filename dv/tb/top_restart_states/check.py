#!/usr/bin/env python3
"""Check every frame, erasure and counter of a restart case, and the return to clean frames."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

# Clocks from an ADC sample to its items at the output of timing recovery, and to the timing unit's
# input less the clocks of the script's reads and write (chain latency section, DEC_STAGES 0)
TIMING_LATENCY = {4: 227, 1: 636}
TIMING_INPUT = {4: 212, 1: 621}
# Symbols before the restart's place at timing recovery from which a decision must be right
PLACE_MARGIN = 64
# Timing recovery locks within this many symbols (timing recovery section), and a STATUS poll and
# a lock span can add up to a poll period and a span to the time seen
TIMING_LOCK_SYMBOLS = 4096
LOCK_SPAN_SYMBOLS = 256
POLL_CLOCKS = 256
FRAMES_AFTER_RELOCK = 3
STEP = 16
SER_LIMIT = 1e-3
FRAME_SER_LIMIT = 1e-2
# Entries into and losses of frame lock that each kind of place gives
LOCKS = {"lock": (2, 1), "symbols": (1, 0), "confirm": (1, 0)}


def named(trace, name):
    reads = [r for r in trace["reads"] if r[3] == name]
    return reads[0] if reads else None


def assign_indices(frames, open_frame, failures):
    """Sent frame of every frame that no placement identified.

    Frames up to the one open at the loss of lock belong to the old episode and follow the frame
    before them. The rest belong to the new episode and count back from the next identified frame.
    """
    known = [n for n, f in enumerate(frames) if f["index"] >= 0]
    previous = -1
    for number, frame in enumerate(frames):
        frame["inferred"] = False
        if frame["index"] >= 0:
            previous = frame["index"]
            continue
        frame["inferred"] = True
        if open_frame is not None and 0 <= previous < open_frame:
            frame["index"] = previous + 1
            previous += 1
            continue
        later = [n for n in known if n > number]
        if not later:
            failures.append("frame %d at clock %d has no identified frame after it" % (
                number, frame["clock"]))
            continue
        frame["index"] = frames[later[0]]["index"] - (later[0] - number)
        previous = frame["index"]


def segment_starts(layout):
    data = np.flatnonzero(layout == toplib.waveform.TYPE_DATA)
    return {int(p) for p in data if p == data[0] or layout[p - 1] != toplib.waveform.TYPE_DATA}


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
    data = np.flatnonzero(layout == toplib.waveform.TYPE_DATA)
    modes = setup["modes"]
    kind = setup["place"]
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    print("%s build, case %s, %.4f samples per symbol, %+.0f ppm, %d data symbols per frame" % (
        "small" if lanes == 1 else "large", setup["case"], setup["sps"], setup["ppm"], count),
        flush=True)

    def symbol_at(adc_clock):
        """Sent symbol, counted from the first frame, centred at an ADC clock."""
        return adc_clock * lanes / period - setup["timing_offset"] - setup["lead"]

    # Place every restart at timing recovery
    restarts = []
    for number in range(2):
        read = named(trace, "restart%d" % number)
        if read is None:
            continue
        state = named(trace, "fsc_state%d" % number)
        adc = trace["read_adc"]["restart%d" % number]
        place = symbol_at(adc - TIMING_INPUT[lanes])
        restarts.append(dict(clock=read[0], adc=adc, status=read[2], place=place,
                             state=state[2] & 3))
        print("restart %d at clock %d, ADC clock %d, STATUS 0x%08x, frame sync state %d, at "
              "timing recovery near sent symbol %.0f (frame %d, position %.0f)" % (
                  number, read[0], adc, read[2], state[2] & 3, place, int(place // frame_len),
                  place % frame_len), flush=True)
    placed = named(trace, "placed")
    if not restarts or placed is None:
        return toplib.fail("the trace lacks the reads of the restart")
    first, last = restarts[0], restarts[-1]

    # Check that the restart met the state that the case names
    if kind == "lock" and not placed[2] & toplib.STATUS_FRAME_LOCK:
        failures.append("frame lock low where the restart was placed, STATUS 0x%08x" % placed[2])
    if kind == "symbols" and first["status"] & toplib.STATUS_TIMING_LOCK:
        failures.append("timing lock high at a restart meant for acquisition")
    if kind == "confirm" and first["state"] != 1:
        failures.append("frame sync in state %d at a restart meant for confirm" % first["state"])

    # Find the return of timing lock after the last restart
    after = [p for p in polls if p[0] > last["clock"]]
    fell = next((p for p in after if not p[2] & toplib.STATUS_TIMING_LOCK), None)
    back = next((p for p in after if fell and p[0] > fell[0] and p[2] & toplib.STATUS_TIMING_LOCK),
                None)
    if back is None:
        return toplib.fail("timing lock did not fall and return after the last restart")
    locked_at = symbol_at(back[1] - TIMING_LATENCY[lanes])
    relock = locked_at - last["place"]
    slack = POLL_CLOCKS * lanes / period + LOCK_SPAN_SYMBOLS
    print("timing lock low from clock %d, back at clock %d, %.0f symbols after the last restart "
          "(%d allowed)" % (fell[0], back[0], relock, TIMING_LOCK_SYMBOLS), flush=True)
    if relock > TIMING_LOCK_SYMBOLS + slack:
        failures.append("timing lock returned %.0f symbols after the restart" % relock)

    # Check the beats and the shape of every frame
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    for beat in trace["beats"]:
        valid = beat[2] & ((1 << lanes) - 1)
        if valid & (valid + 1):
            failures.append("beat at clock %d fills slots 0x%x" % (beat[0], valid))
    if not frames:
        return toplib.fail("no frame received")
    toplib.check_shape(frames, count, lanes, failures)

    # Identify each frame, then give the others their place in the episodes
    toplib.place_frames(frames, sent, bits)
    open_frame = int(first["place"] // frame_len) if kind == "lock" else None
    assign_indices(frames, open_frame, failures)
    toplib.judge_symbols(frames, sent, bits)
    print("%d frames received, the frame open at the restart is sent frame %s" % (
        len(frames), open_frame), flush=True)
    for number, frame in enumerate(frames):
        print(toplib.describe_frame(number, frame, count, lanes) + ", mode %d" % frame["mode"],
              flush=True)
    toplib.check_placement(frames, failures)
    for number, frame in enumerate(frames):
        index = frame["index"]
        if 0 <= index < len(modes) and np.any(~frame["erased"]) and frame["mode"] != modes[index]:
            failures.append("frame %d (sent frame %d) carries mode %d, sent %d" % (
                number, index, frame["mode"], modes[index]))

    # Check the order, with one gap allowed across the restart
    indices = [f["index"] for f in frames]
    old = [n for n, f in enumerate(frames) if open_frame is not None and f["index"] <= open_frame]
    if open_frame is not None and open_frame not in indices:
        failures.append("the frame open at the restart (sent frame %d) was not delivered" %
                        open_frame)
    if kind != "lock" and min(indices) <= int(first["place"] // frame_len):
        failures.append("sent frame %d, which started before a restart out of lock, was "
                        "delivered" % min(indices))
    gaps = 0
    for before, following in zip(indices, indices[1:]):
        if following <= before:
            failures.append("sent frame %d received after sent frame %d" % (following, before))
        elif following > before + 1:
            gaps += 1
            if open_frame is not None and before != open_frame:
                failures.append("sent frames %d to %d missing away from the restart" % (
                    before + 1, following - 1))
    if gaps > 1:
        failures.append("%d gaps in the sent frames, one allowed" % gaps)

    # Decisions from the restart to the return of timing lock must all be right
    first_right = first["place"] - PLACE_MARGIN
    last_right = symbol_at(back[1])
    inside = episode_first = wrong_total = counted = 0
    for number, frame in enumerate(frames):
        symbols = frame["index"] * frame_len + data[frame["wrong"]]
        near = int(np.count_nonzero((symbols >= first_right) & (symbols <= last_right)))
        inside += near
        starts = number == 0 or frames[number - 1]["index"] != frame["index"] - 1
        if starts:
            episode_first += len(frame["wrong"])
            if len(frame["wrong"]) > FRAME_SER_LIMIT * len(frame["labels"]):
                failures.append("frame %d (sent frame %d), the first of an episode, has %d wrong "
                                "decisions" % (number, frame["index"], len(frame["wrong"])))
            continue
        unerased = int(np.count_nonzero(~frame["erased"]))
        wrong_total += len(frame["wrong"])
        counted += unerased
        if len(frame["wrong"]) > FRAME_SER_LIMIT * max(unerased, 1):
            failures.append("frame %d (sent frame %d): %d of %d unerased decisions wrong" % (
                number, frame["index"], len(frame["wrong"]), unerased))
    print("wrong unerased decisions: %d from sent symbol %.0f to %.0f (none allowed), %d in the "
          "first frames of episodes, %d of %d in the other frames" % (
              inside, first_right, last_right, episode_first, wrong_total, counted), flush=True)
    if inside:
        failures.append("%d wrong decisions left unerased around the restart" % inside)
    if wrong_total > SER_LIMIT * max(counted, 1):
        failures.append("%d of %d unerased decisions wrong" % (wrong_total, counted))

    # Erasures of the old episode form one tail that starts at a window or segment boundary
    boundaries = segment_starts(layout)
    tail = None
    for number in old:
        frame = frames[number]
        erased = np.flatnonzero(frame["erased"])
        if tail is None and len(erased):
            tail = (number, int(data[erased[0]]))
            if tail[1] % STEP and tail[1] not in boundaries:
                failures.append("erasures of sent frame %d start at frame position %d, on no "
                                "window or segment boundary" % (frame["index"], tail[1]))
            if not frame["erased"][erased[0]:].all():
                failures.append("sent frame %d has unerased symbols after its first erased one" %
                                frame["index"])
        elif tail is not None and not frame["erased"].all():
            failures.append("sent frame %d has unerased symbols after the erasures of the old "
                            "episode began" % frame["index"])
    if tail is not None:
        print("the old episode is erased from frame position %d of sent frame %d on" % (
            tail[1], frames[tail[0]]["index"]), flush=True)

    # The first clean frame comes within the timing lock bound and the frame acquisition
    clean = next((f["index"] for f in frames if f["index"] * frame_len > last_right
                  and not np.any(f["erased"])), None)
    acquired = int(np.ceil(locked_at / frame_len)) + setup["confirm_n"] + 1
    bound = int(np.ceil((last["place"] + TIMING_LOCK_SYMBOLS) / frame_len)) + setup["confirm_n"] + 1
    print("first clean frame after the restart: sent frame %s, at the latest frame %d from the "
          "timing lock seen and %d from the 4,096-symbol bound" % (clean, acquired, bound),
          flush=True)
    if clean is None:
        failures.append("no clean frame after the return of timing lock")
    elif clean > min(acquired, bound):
        failures.append("first clean frame is sent frame %d, later than frame %d" % (
            clean, min(acquired, bound)))
    for number, frame in enumerate(frames):
        if clean is not None and frame["index"] > clean and np.any(frame["erased"]):
            failures.append("frame %d (sent frame %d) after the first clean one has %d erased "
                            "symbols" % (number, frame["index"],
                                         int(np.count_nonzero(frame["erased"]))))
    later = [f for f in frames if f["index"] * frame_len > last_right]
    if len(later) < FRAMES_AFTER_RELOCK:
        failures.append("%d frames after the return of timing lock, %d needed" % (
            len(later), FRAMES_AFTER_RELOCK))

    # Compare the counters with the stream and the case, then check the flushed frame
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    ("TIMING_SKIP", "TIMING_INSERT", "FRAME_DROP",
                                     "OVERFLOW_SEG")):
        locks, losses = LOCKS[kind]
        if counters["FRAME_LOCK"] != locks or counters["FRAME_LOST"] != losses:
            failures.append("FRAME_LOCK %d and FRAME_LOST %d, the case gives %d and %d" % (
                counters["FRAME_LOCK"], counters["FRAME_LOST"], locks, losses))
        if counters["FRAME_DROP"]:
            failures.append("FRAME_DROP %d" % counters["FRAME_DROP"])
        if counters["OVERFLOW_SEG"] and not setup["hold"]:
            failures.append("OVERFLOW_SEG %d with no output hold" % counters["OVERFLOW_SEG"])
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
