#!/usr/bin/env python3
"""Check the window-step test: frames whole and in order, erasures by whole windows, overflow counted."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

BER_LIMIT = 1e-3
IRQ_OVERFLOW = 5
# Poll fields after clock, ADC clock and STATUS
POLL_OVERFLOW, POLL_SEQ, POLL_IRQ = 3, 4, 5


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    step = setup["step"]
    layout = np.array(setup["layout"])
    data_positions = np.flatnonzero(layout == waveform.TYPE_DATA)
    count = sent.shape[1]
    build = "small" if lanes == 1 else "large"
    failures = []

    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.identify(frames, sent, setup["bits"])
    toplib.fill_indices(frames, trace["polls"])
    toplib.print_frames(frames)
    if not frames:
        return toplib.fail("no frame received")

    # Check count, beats, mode and order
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

    # Erasures come in whole windows of STEP symbols
    erased_windows = 0
    split_windows = 0
    for frame in frames:
        if len(frame["labels"]) != count:
            continue
        window_of = data_positions // step
        for window in np.unique(window_of):
            flags = frame["erased"][window_of == window]
            if flags.any():
                erased_windows += 1
                if not flags.all():
                    split_windows += 1
    erased_total = sum(int(np.count_nonzero(f["erased"])) for f in frames)
    print("%d frames, %d data symbols erased in %d windows, %d windows partly erased" % (
        len(frames), erased_total, erased_windows, split_windows), flush=True)
    if split_windows:
        failures.append("%d windows only partly erased" % split_windows)

    # Missing frames need a loss of lock
    indices = [f["index"] for f in frames if f["index"] >= 0]
    received = set(indices)
    missing = [i for i in range(min(indices), setup["frames"] - 1) if i not in received]
    print("sent frames %d to %d delivered, missing %s" % (min(indices), max(indices), missing),
          flush=True)

    # Compare the counters with the stream and the overflow rule
    polls = trace["polls"]
    fill = max((p[POLL_SEQ] >> 16) & 0xFFFF for p in polls) if polls else 0
    lock_low = [p[0] for p in polls[1:] if not p[2] & toplib.STATUS_FRAME_LOCK]
    counters = trace["counters"]
    if toplib.check_stream_counters(counters, frames, failures,
                                    ("OVERFLOW_SEG", "FRAME_DROP", "NO_BANK")):
        overflow = counters["OVERFLOW_SEG"]
        print("[%s, %s] OVERFLOW_SEG %d, peak FILL %d T/2 samples, %d polls with frame lock low"
              % (build, setup["case"], overflow, fill, len(lock_low)), flush=True)
        if erased_windows > 2 * overflow:
            failures.append("%d erased windows, at most 2 per dropped segment (%d) expected" % (
                erased_windows, overflow))
        if overflow and not erased_windows:
            failures.append("OVERFLOW_SEG %d and no erased window" % overflow)
        irq = toplib.caplib.reads_named(trace, "irq_end")
        if overflow and (not irq or not (irq[0] >> IRQ_OVERFLOW) & 1):
            failures.append("OVERFLOW_SEG %d without the OVERFLOW interrupt" % overflow)
        for name in ("FRAME_LOST", "NO_BANK", "FRAME_DROP"):
            if counters[name]:
                failures.append("%s %d" % (name, counters[name]))
    if missing:
        failures.append("sent frames %s not delivered" % missing)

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
