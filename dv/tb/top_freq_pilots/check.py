#!/usr/bin/env python3
"""Check of the pilot layout frequency test: FREQ of every acquisition from the poll that first
reads lock until the next offset reaches the ADC."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402

# Largest loop frequency error from the lock frame on, in turns per pilot period (Fine frequency in
# the frame sync interface)
FREQ_LIMIT = 1.0 / 16
STATE_LOCK = 2
FSC_FINE = 1 << 2
# ADC clocks from a symbol at the ADC to the frame unit, only to name the sent frame of a lock
FSC_LATENCY = {1: 655, 4: 246}


def signed(word):
    return word - (1 << 32) if word >> 31 else word


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    folder = os.path.abspath(args.out)
    stop_faults = []
    trace = toplib.caplib.read_trace(os.path.join(folder, "trace.txt"), stop_faults)
    trace["counters"] = trace["counters"].get("", {})
    lanes = setup["lanes"]
    build = "small" if lanes == 1 else "large"
    period = setup["pilot_period"]
    frame_len = setup["frame_len"]
    end = trace["stops"][0]["clock"] if trace["stops"] else None
    polls = [p for p in trace["polls"] if end is None or p[0] < end]
    failures = ["input stop at the end of the file: " + fault for fault in stop_faults]
    print("%s [%s]: %.4f samples per symbol, pilot blocks %s, %d acquisitions at %.0f dB Es/N0" % (
        setup["case"], build, setup["sps"],
        ", ".join("%d (%d)" % tuple(b) for b in setup["blocks"]),
        len(setup["acquisitions"]), setup["esn0_db"]), flush=True)
    if not polls or len(polls[0]) < 6:
        return toplib.fail("%s: the polls hold no FREQ word" % setup["case"])

    def sent_frame(poll):
        """Sent frame that the frame unit handles at a poll, from the nominal chain latency."""
        symbol = (poll[1] - FSC_LATENCY[lanes]) * lanes / setup["period"] - setup["lead"] - \
            setup["timing_offset"]
        return int(np.floor(symbol / frame_len))

    # Judge each acquisition from its lock until the next offset
    acquisitions = setup["acquisitions"]
    errors = []
    off = 0
    for number, item in enumerate(acquisitions):
        last = acquisitions[number + 1]["change"] if number + 1 < len(acquisitions) else None
        mine = [p for p in polls if p[1] * lanes >= item["relock"]
                and (last is None or p[1] * lanes < last)]
        if number:
            searching = next((n for n, p in enumerate(mine) if p[4] & 0x3 != STATE_LOCK), None)
            mine = mine[searching:] if searching is not None else []
        start = next((n for n, p in enumerate(mine) if p[4] & 0x3 == STATE_LOCK), None)
        if start is None:
            failures.append("acquisition %d: no lock after it" % number)
            print("acquisition %d [%s]: offset %+.5f turn per symbol, no lock" % (
                number, build, item["offset"]), flush=True)
            errors.append(None)
            continue
        episode = mine[start:]
        lost = [p for p in episode if p[4] & 0x3 != STATE_LOCK]
        if lost:
            failures.append("acquisition %d: frame sync left lock at the poll of clock %d" % (
                number, lost[0][0]))
        frame_error = np.array([(signed(p[5]) / 2.0 ** 32 - item["offset"]) * period
                                for p in episode])
        worst = int(np.argmax(np.abs(frame_error)))
        lock_number = episode[0][4] >> 16
        fine = [p for p in episode if p[4] & FSC_FINE]
        fine_frames = ((fine[-1][4] >> 16) - lock_number) % 65536 if fine else None
        errors.append(float(frame_error[worst]))
        beyond = abs(frame_error[worst]) > FREQ_LIMIT
        off += beyond
        print("acquisition %d [%s]: offset %+.5f turn per symbol, lock declared in sent frame %d, "
              "FREQ over %d polls to sent frame %d off by %+.4f to %+.4f turn per pilot period, "
              "worst %+.4f in sent frame %d (limit %.4f), %+.4f at the last poll, FINE %s%s" % (
                  number, build, item["offset"], sent_frame(episode[0]), len(episode),
                  sent_frame(episode[-1]), frame_error.min(), frame_error.max(),
                  frame_error[worst], sent_frame(episode[worst]), FREQ_LIMIT, frame_error[-1],
                  "seen until %d frames after the lock" % fine_frames if fine else
                  "not seen in lock", ", BEYOND THE BOUND" if beyond else ""), flush=True)
        if beyond:
            failures.append("acquisition %d: FREQ %+.4f turn per pilot period off in sent frame "
                            "%d, lock declared in sent frame %d" % (
                                number, frame_error[worst], sent_frame(episode[worst]),
                                sent_frame(episode[0])))

    # Report the spread of the worst errors
    judged = [e for e in errors if e is not None]
    print("RESULT %s [%s]: %d of %d acquisitions within %.4f turn per pilot period from the lock "
          "on; worst errors %s" % (setup["case"], build, len(judged) - off, len(acquisitions),
                                   FREQ_LIMIT, " ".join("%+.3f" % e for e in judged)), flush=True)
    if toplib.check_stream_counters(trace["counters"], toplib.frames_from_beats(
            trace["beats"], lanes)[0], failures, ("UW_UNCONFIRMED", "CYCLE_SLIP", "OVERFLOW_SEG")):
        toplib.check_overflow(trace["polls"], trace["counters"]["OVERFLOW_SEG"], failures, [])
    for fault in toplib.check_flush_tails(trace, folder, trace["counters"].get("OVERFLOW_SEG", 0)):
        failures.append("frame completed by the idle flush: " + fault)
    for failure in failures:
        print("  %s" % failure)
    if failures:
        return toplib.fail("%s: %d checks failed, %d of %d acquisitions off the frequency bound" % (
            setup["case"], len(failures), off, len(acquisitions)))
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
