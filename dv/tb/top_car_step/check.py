#!/usr/bin/env python3
"""Check that no wrong hard decision of the carrier step test leaves the LLR port unerased."""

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
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    failures = []
    notes = []

    frames, faults = toplib.frames_from_beats(trace["beats"], setup["lanes"])
    failures += faults
    toplib.identify(frames, sent, setup["bits"], max_ber=0.45)
    toplib.fill_indices(frames, trace["polls"])
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)

    # Compare every unerased hard decision with the sent symbol
    first_event = setup["first_event"]
    seen = set()
    clean_symbols = clean_erased = event_symbols = event_erased = unerased_wrong = 0
    for frame in frames:
        index = frame["index"]
        if index < 0:
            if np.any(~frame["erased"]):
                failures.append("frame at clock %d has unerased symbols and matches no sent "
                                "frame" % frame["clock"])
            continue
        seen.add(index)
        keep = ~frame["erased"]
        if index >= len(sent):
            if np.any(keep):
                failures.append("frame at clock %d with unerased symbols lies past the last sent "
                                "frame" % frame["clock"])
            continue
        wrong = int(np.count_nonzero((frame["labels"] != sent[index]) & keep))
        unerased_wrong += wrong
        erased = int(np.count_nonzero(frame["erased"]))
        if index >= first_event:
            event_symbols += len(keep)
            event_erased += erased
        else:
            clean_symbols += len(keep)
            clean_erased += erased
        print("  sent frame %2d: %4d of %d symbols erased, %d unerased and wrong"
              % (index, erased, len(keep), wrong), flush=True)
        if wrong:
            failures.append("sent frame %d: %d unerased wrong hard decisions" % (index, wrong))
    missing = [k for k in range(first_event, setup["frames"] - 1) if k not in seen]
    if missing:
        failures.append("sent frames %s with events not received" % missing)
    if event_erased == 0:
        failures.append("no symbol erased in the frames with events")
    print("before the events: %d of %d data symbols erased, with events: %d of %d erased, "
          "%d unerased wrong in all" % (clean_erased, clean_symbols, event_erased, event_symbols,
                                        unerased_wrong), flush=True)
    if toplib.check_stream_counters(trace["counters"], frames, failures,
                                    ("CYCLE_SLIP", "OVERFLOW_SEG", "SEG_ERASE")):
        toplib.check_overflow(trace["polls"], trace["counters"]["OVERFLOW_SEG"], failures, notes)
        if trace["counters"]["SEG_ERASE"] == 0:
            failures.append("SEG_ERASE counted no failed bound")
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
