#!/usr/bin/env python3
"""Check each acquisition of the false-frequency test for data that rotates between pilots."""

import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import waveform  # noqa: E402

# A loop a whole turn per pilot period off gives about a quarter of the bits wrong, the right
# one well under 1e-2 at 10 dB
BER_LIMIT = 2e-2
# Largest loop frequency error in turns per pilot period, the bound that the frame unit's
# specification sets for its fine frequency stage
FREQ_LIMIT = 1.0 / 16
BINS = 4
FSC_FINE = 1 << 2
# Mode of every sent frame and the reset value of MODE
MODE = 0


def main():
    args = toplib.parse_args(__doc__)
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    sent = np.load(os.path.join(args.out, "sent.npy"))
    trace = toplib.read_trace(os.path.join(args.out, "trace.txt"))
    lanes = setup["lanes"]
    build = "small" if lanes == 1 else "large"
    layout = np.array(setup["layout"])
    positions = np.flatnonzero(layout == waveform.TYPE_DATA)
    period = setup["pilot_period"]
    failures = []
    notes = []

    frames, faults = toplib.frames_from_beats(trace["beats"], lanes)
    failures += faults
    toplib.identify(frames, sent, setup["bits"], max_ber=0.45)
    print("%d frames received, %d LLR beats" % (len(frames), len(trace["beats"])), flush=True)

    # Check the decided mode before the first lock, where no header of another mode was sent
    print("checking MODE in the frame unit's status before the first frame lock", flush=True)
    early = [(name, value) for _, _, value, name in trace["reads"]
             if name in ("fsc_status_reset", "fsc_status_configured")]
    for poll in trace["polls"]:
        if poll[2] & toplib.STATUS_FRAME_LOCK:
            break
        early.append(("poll at clock %d" % poll[0], poll[4]))
    if len(early) < 3:
        failures.append("MODE read %d times before the first lock" % len(early))
    wrong = [(name, (value >> 4) & 0xF) for name, value in early if (value >> 4) & 0xF != MODE]
    print("  %d reads before the first lock, MODE other than %d in %d of them" % (
        len(early), MODE, len(wrong)), flush=True)
    for name, mode in wrong[:5]:
        failures.append("MODE %d before the first lock (%s)" % (mode, name))

    # Read back the loop frequency of each acquisition
    reads = [r for r in trace["reads"] if not r[3] and r[1] in (
        toplib.BASE_FSC + toplib.SEC_STAT, toplib.BASE_FSC + toplib.SEC_STAT + 4)]
    states = [r[2] for r in reads if r[1] == toplib.BASE_FSC + toplib.SEC_STAT]
    freqs = [r[2] for r in reads if r[1] == toplib.BASE_FSC + toplib.SEC_STAT + 4]
    acquisitions = setup["acquisitions"]
    if len(freqs) != len(acquisitions) or len(states) != len(acquisitions):
        return toplib.fail("%d frequency reads for %d acquisitions" % (len(freqs),
                                                                       len(acquisitions)))
    measured = [(f - (1 << 32) if f >> 31 else f) / 2.0 ** 32 for f in freqs]
    offsets = np.array([a["offset"] for a in acquisitions])
    sign = 1.0 if np.median(np.abs(np.array(measured) - offsets)) <= np.median(
        np.abs(np.array(measured) + offsets)) else -1.0

    # Check the frames of each acquisition after its RELOCK
    total_bad = 0
    for number, item in enumerate(acquisitions):
        first = item["first_frame"] + (setup["relock_delay"] + 1 if number else 0)
        last = item["first_frame"] + setup["per_acquisition"]
        mine = [f for f in frames if first <= f["index"] < last]
        until = (acquisitions[number + 1]["change"] // lanes if number + 1 < len(acquisitions)
                 else setup["clocks"] + 100000)
        unknown = [f for f in frames if f["index"] < 0 and item["relock"] // lanes <= f["adc"] < until]
        fine = sum(1 for poll in trace["polls"] if item["relock"] // lanes <= poll[1] < until
                   and poll[4] & FSC_FINE)
        error = sign * measured[number] - item["offset"]
        periods = error * period
        locked = states[number] & 3 == 2
        print("acquisition %d [%s]: offset %+.5f turn per symbol, FREQ %+.5f, error %+.2e "
              "(%+.3f turn per pilot period), STATE %d, FINE seen in %d polls, %d frames checked"
              % (number, build, item["offset"], measured[number], error, periods,
                 states[number] & 3, fine, len(mine)), flush=True)
        if not locked:
            failures.append("acquisition %d: frame sync not locked near its end" % number)
        elif abs(periods) > FREQ_LIMIT:
            failures.append("acquisition %d: loop frequency %.3f turn per pilot period off" % (
                number, periods))
        if not mine:
            failures.append("acquisition %d: no frame delivered after the RELOCK" % number)
        # Allow a frame erased whole, which the carrier trust test gives a frame it cannot trust
        for frame in unknown:
            if np.all(frame["erased"]):
                print("  frame at clock %d erased whole" % frame["clock"], flush=True)
                continue
            failures.append("acquisition %d: frame at clock %d matches no sent frame" % (
                number, frame["clock"]))
        for frame in mine:
            wrong = frame["labels"] != sent[frame["index"]]
            keep = ~frame["erased"]
            phase = (positions - positions[0]) % period
            bins = []
            for b in range(BINS):
                sel = keep & (phase >= b * period // BINS) & (phase < (b + 1) * period // BINS)
                bins.append(np.count_nonzero(wrong & sel) / max(np.count_nonzero(sel), 1))
            ber = frame["errors"] / max(frame["checked"], 1)
            print("  sent frame %2d: BER %.2e, symbol errors across the pilot period %s" % (
                frame["index"], ber, " ".join("%.3f" % v for v in bins)), flush=True)
            if ber > BER_LIMIT:
                total_bad += 1
                failures.append("acquisition %d: sent frame %d has BER %.2e" % (
                    number, frame["index"], ber))
    if toplib.check_stream_counters(trace["counters"], frames, failures,
                                    ("CYCLE_SLIP", "UW_UNCONFIRMED", "OVERFLOW_SEG")):
        toplib.check_overflow(trace["polls"], trace["counters"]["OVERFLOW_SEG"], failures, notes)
    print("%d of %d acquisitions with a frame over the BER limit" % (
        len({f.split(":")[0] for f in failures if "BER" in f}), len(acquisitions)), flush=True)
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
