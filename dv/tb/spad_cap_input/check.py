#!/usr/bin/env python3
"""Check the input records, ring placement, counters and LLRs of the input-window capture test."""

import argparse
import os
import pickle
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import capture, waveform  # noqa: E402

K1 = 48


def check_input(chk, exp, trace, ring, lanes, min_pairs=100, want_drops=False, compare_llr=True):
    what = "input ring"
    records = caplib.parse_records(ring["raw"], K1)
    print("check: %d input records read from the ring" % len(records))
    if not records:
        chk.error("%s: no record read" % what)
        return
    gaps = caplib.check_sequence(chk, records, what, first=0)
    caplib.check_offsets(chk, ring, records, what)
    for record in records:
        if record.mode != capture.MODE_INPUT:
            chk.error("%s: record %d has mode %d" % (what, record.sequence, record.mode))
        if record.bank != 0:
            chk.error("%s: record %d ran on bank %d" % (what, record.sequence, record.bank))

    # Window numbering inside frames
    per_frame = exp["fmt"]["frame_len"] // 16
    for a, b in zip(records, records[1:]):
        step = b.sequence - a.sequence
        windows = (b.frame * per_frame + b.window) - (a.frame * per_frame + a.window)
        if windows != step:
            chk.error("%s: records %d and %d are %d windows apart by frame and index"
                      % (what, a.sequence, b.sequence, windows))

    # Consecutive windows share K1 - 2 * STEP samples
    overlap = K1 - 32
    shared = 0
    for a, b in zip(records, records[1:]):
        if b.sequence == a.sequence + 1 and b.window == a.window + 1 and not (a.erased or b.erased):
            shared += 1
            if a.values[32:] != b.values[:overlap]:
                chk.error("%s: records %d and %d disagree on their shared samples"
                          % (what, a.sequence, b.sequence))
    print("check: %d pairs of neighbouring windows agree on their shared samples" % shared)
    if shared < min_pairs:
        chk.error("%s: only %d neighbouring pairs compared" % (what, shared))

    # LLRs of every fully captured frame from the captured inputs through the bank's network
    frames, faults = caplib.llr_frames(trace, lanes)
    for fault in faults[:10]:
        chk.error("LLR stream: " + fault)
    if compare_llr:
        setup = caplib.Setup(lanes, exp["sps"], waveform.FrameFormat(**exp["fmt"]))
        model = caplib.LiveModel(setup, exp["nets"], lanes=lanes, mode=capture.MODE_INPUT)
        compared = caplib.compare_live(chk, model, records, frames, "input capture")
        if compared < 1000:
            chk.error("%s: only %d LLR slots compared" % (what, compared))
    else:
        # The model's noise estimate follows the pilots of captured windows only, so gaps detune it
        print("check: LLRs not compared, because dropped records leave the noise model without pilots")

    counts = trace["counters"]["live"]
    sequence = caplib.one(trace, "cap_seq")
    chk.expect(counts["CAP_WRITTEN"], len(records), "CAP_WRITTEN")
    chk.expect(counts["CAP_WRITTEN"] + counts["CAP_DROP"], sequence, "CAP_WRITTEN + CAP_DROP")
    chk.expect(counts["CAP_ERR"], 0, "CAP_ERR")
    if want_drops and counts["CAP_DROP"] == 0:
        chk.error("%s: no record dropped at the top rate" % what)
    chk.expect(counts["OVERFLOW_SEG"], 0, "OVERFLOW_SEG")
    print("check: CAP_SEQ %d, %d gaps in the sequence, CAP_DROP %d, CAP_WRITTEN %d"
          % (sequence, gaps, counts["CAP_DROP"], counts["CAP_WRITTEN"]))

    # Every write burst is a record, or one of its two parts at a 4 KB boundary
    for clock, ident, address, length in trace["bursts"]:
        beats = length + 1
        start = capture.record_bursts(address, ring["length"])[0]
        rest = capture.record_bursts(address - (ring["length"] - 16 * beats), ring["length"])
        inside = 0 <= address - ring["base"] < ring["size"]
        if not inside or ((address, beats) != start and (address, beats) not in rest[1:]):
            chk.error("%s: write burst at 0x%08x of %d beats is no record or record part"
                      % (what, address, beats))


def main(**limits):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.pkl"), "rb") as handle:
        exp = pickle.load(handle)
    trace = caplib.read_trace(os.path.join(args.out, "trace.txt"))
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    rings = caplib.split_rings(trace)
    if len(rings) != 1:
        chk.error("%d rings read, expected 1" % len(rings))
        return chk.finish("input capture")
    check_input(chk, exp, trace, rings[0], args.lanes, **limits)
    print("check: %d write bursts" % len(trace["bursts"]))
    return chk.finish("input capture")


if __name__ == "__main__":
    sys.exit(main())
