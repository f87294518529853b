#!/usr/bin/env python3
"""Check the input-idle test's LLR stream, counters, interrupt and lock levels."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

RECOVERY_FRAMES = 4
BER_LIMIT = 1e-3
# Matched-filter reach in ADC samples on each side, half of its 129 taps
FILTER_REACH = 64
# Clocks after the timeout by which the lock levels must have fallen
LEVEL_MARGIN = 100
IRQ_FRAME_LOST = 2
IRQ_INPUT_IDLE = 17
# Poll fields after clock, ADC clock and STATUS
POLL_OVERFLOW, POLL_IRQ, POLL_IDLE, POLL_LOST = 3, 4, 5, 6


def named(trace, name):
    values = toplib.caplib.reads_named(trace, name)
    return values[0] if values else None


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    frame_len = setup["frame_len"]
    layout = np.array(setup["layout"])
    data_positions = np.flatnonzero(layout == waveform.TYPE_DATA)
    count = sent.shape[1]
    timeout = setup["idle_timeout"] * setup["idle_unit"]
    build = "small" if lanes == 1 else "large"
    failures = []

    # Check the timeout field at reset and after the write
    print("checking IDLE_TIMEOUT at reset and after the FRONT commit", flush=True)
    word = named(trace, "fe_word1_reset")
    if word is None or (word >> 24) & 0xFF != setup["idle_reset"]:
        failures.append("IDLE_TIMEOUT reads %s at reset, expected %d" % (
            None if word is None else (word >> 24) & 0xFF, setup["idle_reset"]))
    word = named(trace, "fe_word1_set")
    if word is None or (word >> 24) & 0xFF != setup["idle_timeout"]:
        failures.append("IDLE_TIMEOUT reads %s after the write, expected %d" % (
            None if word is None else (word >> 24) & 0xFF, setup["idle_timeout"]))
    if named(trace, "irq_reset") != 0:
        failures.append("IRQ_STATUS 0x%08x after reset" % named(trace, "irq_reset"))

    # Check that no idle event comes before the first ADC sample
    idle, irq = named(trace, "idle_before_play"), named(trace, "irq_before_play")
    print("before the first ADC sample: INPUT_IDLE %s, IRQ_STATUS 0x%08x" % (idle, irq or 0),
          flush=True)
    if idle != 0 or irq is None or (irq >> IRQ_INPUT_IDLE) & 1:
        failures.append("INPUT_IDLE %s and IRQ_STATUS %s before the first ADC sample, no idle "
                        "event expected" % (idle, None if irq is None else "0x%08x" % irq))

    # Take the end of the file, whose frame and events the trace reader has set apart
    if len(trace["stops"]) != 1:
        return toplib.fail("%d input stops at the end of the file in the trace" %
                           len(trace["stops"]))
    end_stop = trace["stops"][0]

    # Take the stops as the bench made them
    pauses = [mark for mark in trace["marks"] if mark[1].startswith("pause")]
    stops = setup["stops"]
    if len(pauses) != len(stops):
        return toplib.fail("%d pauses in the trace, %d planned" % (len(pauses), len(stops)))
    for stop, (clock, text) in zip(stops, pauses):
        stop["bench_clock"] = clock
        stop["adc"] = int(text.split()[1])
        stop["sample"] = stop["adc"] * lanes
        print("%s stop: %d clocks from clock %d at ADC clock %d (planned %d), %s" % (
            stop["name"], stop["length"], clock, stop["adc"], stop["clock"],
            "declared" if stop["declared"] else "not declared"), flush=True)

    # Assemble and identify the frames
    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.identify(frames, sent, setup["bits"])
    toplib.fill_indices(frames, trace["polls"])
    toplib.print_frames(frames)
    if not frames:
        return toplib.fail("no frame received")
    received = {frame["index"]: frame for frame in frames if frame["index"] >= 0}

    # Check count, beats and mode of every frame
    errors = checked = 0
    for number, frame in enumerate(frames):
        if len(frame["labels"]) != count:
            failures.append("frame %d carried %d data symbols, expected %d" % (
                number, len(frame["labels"]), count))
            continue
        if frame["beats"] != -(-count // lanes):
            failures.append("frame %d took %d beats" % (number, frame["beats"]))
        if frame["index"] < 0:
            failures.append("frame %d at clock %d matches no sent frame" % (number,
                                                                             frame["clock"]))
            continue
        if frame["mode"] != setup["modes"][frame["index"]]:
            failures.append("frame %d carried mode %d, sent frame %d has mode %d" % (
                number, frame["mode"], frame["index"], setup["modes"][frame["index"]]))
        errors += frame["errors"]
        checked += frame["checked"]
    toplib.check_order(frames, trace["polls"], failures)

    # Check the frame of each stop and the frames after it
    allowed_erased = set()
    allowed_missing = set()
    for stop in stops:
        index = stop["frame"]
        frame = received.get(index)
        if frame is None:
            failures.append("%s stop: sent frame %d not delivered" % (stop["name"], index))
            continue
        erased = frame["erased"]
        if not stop["declared"]:
            print("%s stop [%s]: frame %d delivered, %d erased, %d of %d bits wrong" % (
                stop["name"], build, index, int(np.count_nonzero(erased)), frame["errors"],
                frame["checked"]), flush=True)
            if np.any(erased) or frame["errors"]:
                failures.append("%s stop: frame %d has %d erased symbols and %d wrong bits" % (
                    stop["name"], index, int(np.count_nonzero(erased)), frame["errors"]))
            continue

        # Every data symbol whose filter span reaches past the stop must be erased
        symbols = setup["lead"] + index * frame_len + data_positions
        centre = (symbols + setup["timing_offset"]) * setup["period"]
        missing = centre + FILTER_REACH >= stop["sample"]
        unflagged = int(np.count_nonzero(missing & ~erased))
        first_erased = int(data_positions[np.argmax(erased)]) if np.any(erased) else None
        print("%s stop [%s]: frame %d completed with %d symbols, %d erased from position %s, "
              "%d missing, %d missing and not erased, %d of %d bits wrong, tlast at clock %d "
              "ADC clock %d" % (stop["name"], build, index, len(frame["labels"]),
                                int(np.count_nonzero(erased)), first_erased,
                                int(np.count_nonzero(missing)), unflagged, frame["errors"],
                                frame["checked"], frame["end"], frame["end_adc"]), flush=True)
        if unflagged:
            failures.append("%s stop: %d missing symbols of frame %d not erased" % (
                stop["name"], unflagged, index))
        allowed_erased.add(index)

        # The long stop completes its frame while the input is still stopped
        if stop["length"] > timeout + 1000 and frame["end_adc"] != stop["adc"]:
            failures.append("%s stop: frame %d ended at ADC clock %d, after the input resumed "
                            "at %d" % (stop["name"], index, frame["end_adc"], stop["adc"]))

        # Lock and valid LLRs return within the limit
        clean = toplib.first_clean(received, index + 1, setup["frames"], BER_LIMIT)
        if clean is None:
            failures.append("%s stop: no clean frame after it" % stop["name"])
            continue
        lost = [i for i in range(index + 1, clean) if i not in received]
        print("%s stop [%s]: first clean frame %d, %d frames after the resume in frame %d "
              "(limit %d), frames not delivered %s" % (stop["name"], build, clean, clean - index,
                                                       index, RECOVERY_FRAMES, lost), flush=True)
        if clean - index > RECOVERY_FRAMES:
            failures.append("%s stop: first clean frame %d frames after the resume, limit %d" % (
                stop["name"], clean - index, RECOVERY_FRAMES))
        allowed_missing.update(range(index + 1, clean))
        allowed_erased.update(range(index + 1, clean))

    # Check erasures and gaps away from the declared stops
    for frame in frames:
        if frame["index"] >= 0 and np.any(frame["erased"]) and \
                frame["index"] not in allowed_erased:
            failures.append("sent frame %d has %d erased symbols away from a declared stop" % (
                frame["index"], int(np.count_nonzero(frame["erased"]))))
    indices = [f["index"] for f in frames if f["index"] >= 0]
    for index in range(min(indices), setup["frames"] - 1):
        if index not in received and index not in allowed_missing:
            failures.append("sent frame %d was not delivered" % index)

    # Check the lock levels, the counter and the interrupt bit in the polls
    polls = trace["polls"]
    declared = [s for s in stops if s["declared"]]
    for stop in stops:
        begin = stop["bench_clock"]
        end = begin + stop["length"]
        during = [p for p in polls if begin < p[0] < end]
        if not stop["declared"]:
            bad = [p for p in during if p[2] & 0x3 != 0x3]
            if bad:
                failures.append("%s stop: lock low at clock %d" % (stop["name"], bad[0][0]))
            continue
        late = [p for p in during if p[0] > begin + timeout + LEVEL_MARGIN]
        bad = [p for p in late if p[2] & 0x3]
        print("%s stop [%s]: %d polls after the timeout inside the stop, %d with a lock level "
              "high" % (stop["name"], build, len(late), len(bad)), flush=True)
        if bad:
            failures.append("%s stop: STATUS 0x%08x at clock %d, %d clocks into the stop" % (
                stop["name"], bad[0][2], bad[0][0], bad[0][0] - begin))
    rises = [(b[0], b[POLL_IDLE] - a[POLL_IDLE]) for a, b in zip(polls, polls[1:])
             if b[POLL_IDLE] != a[POLL_IDLE]]
    for clock, step in rises:
        near = [s for s in declared
                if s["bench_clock"] + timeout <= clock <= s["bench_clock"] + s["length"] + 1000]
        if step == 1 and clock >= end_stop["clock"] + timeout:
            continue
        if step != 1 or not near:
            failures.append("INPUT_IDLE changed by %d at clock %d, away from a declared stop" % (
                step, clock))
    print("INPUT_IDLE rises at clocks %s" % [c for c, _ in rises], flush=True)
    first_declared = declared[0]["bench_clock"] if declared else None
    early = [p for p in polls if first_declared is not None and p[0] < first_declared]
    if any(p[POLL_IRQ] >> IRQ_INPUT_IDLE & 1 for p in early):
        failures.append("INPUT_IDLE interrupt set before the first declared stop")
    for stop in stops:
        value = named(trace, "irq_%s" % stop["name"])
        cleared = named(trace, "irq_%s_cleared" % stop["name"])
        want = 1 if stop["declared"] else 0
        print("%s stop [%s]: IRQ_STATUS 0x%s after it, 0x%s after the clear" % (
            stop["name"], build, "%08x" % value if value is not None else "none",
            "%08x" % cleared if cleared is not None else "none"), flush=True)
        if value is None or (value >> IRQ_INPUT_IDLE) & 1 != want or \
                (value >> IRQ_FRAME_LOST) & 1 != want:
            failures.append("%s stop: IRQ_STATUS %s, INPUT_IDLE and FRAME_LOST bits expected %d" %
                            (stop["name"], value, want))
        if cleared is None or (cleared >> IRQ_INPUT_IDLE) & 1:
            failures.append("%s stop: INPUT_IDLE interrupt bit not cleared" % stop["name"])

    # Compare the counters with the stream and the stops
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    ("INPUT_IDLE", "FRAME_DROP", "OVERFLOW_SEG")):
        wanted = dict(INPUT_IDLE=len(declared), FRAME_LOST=len(declared),
                      FRAME_LOCK=len(declared) + 1, FRAME_DROP=0)
        for name, value in wanted.items():
            if counters[name] != value:
                failures.append("%s %d, expected %d" % (name, counters[name], value))
        notes = []
        toplib.check_overflow(polls, counters["OVERFLOW_SEG"], failures, notes)
        for note in notes:
            print("note: %s" % note)

    ber = errors / max(checked, 1)
    print("unerased symbols: %d of %d bits wrong (BER %.1e, limit %.0e)" % (errors, checked, ber,
                                                                          BER_LIMIT), flush=True)
    if ber > BER_LIMIT:
        failures.append("BER %.1e on unerased symbols" % ber)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%d checks failed" % len(failures))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
