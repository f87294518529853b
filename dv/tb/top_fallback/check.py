#!/usr/bin/env python3
"""Check every window's bank, the counters and the LLRs of the top-level fallback test."""

import argparse
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import bank, waveform  # noqa: E402

FALLBACK_BIT = 1
PRIMARY_NOW_BIT = 4
DIST_LAG = 48


def fb_config(run):
    return bank.FallbackConfig(pwr_lo=run["pwr_lo"], pwr_hi=run["pwr_hi"],
                               hyst_enter=run["hyst_enter"], hyst_exit=run["hyst_exit"],
                               dist_lo=(run["dist_lo0"], run["dist_lo1"]),
                               dist_hi=(run["dist_hi0"], run["dist_hi1"]), dist_lag=DIST_LAG)


def power_class(record, sent_of, run, step, frame_len, margin=24):
    """Power in range (True), out (False) or unknown (None) from where the level step lies.

    Output records do not hold a window's inputs, so with them the power is judged from the
    sent waveform: a window wholly inside the level step is out of range, one well clear of it
    in range, and the windows at its edges and those of run B, at the range edge, are unknown.
    """
    if run == 1 or record.frame not in sent_of:
        return None
    first = sent_of[record.frame] * frame_len + 16 * record.window - 4
    last = first + 24
    if step[0] + margin <= first and last <= step[1] - margin:
        return False
    if last + margin <= step[0] or first >= step[1] + margin:
        return True
    return None


def swap_marks(trace, start, stop):
    """Clock and target bank of every swap written in a run, from the script's marks."""
    out = []
    for clock, text in trace["marks"]:
        if start <= clock < (stop if stop is not None else 1 << 62) and text.startswith("swap to"):
            out.append((clock, int(text.split()[-1])))
    return out


def check_run(chk, exp, trace, ring, number, stop, lanes, before, after):
    what = "run %s" % "AB"[number]
    run = exp["runs"][number]
    cfg = fb_config(run)
    cols = 4 * lanes
    setup = caplib.Setup(lanes, exp["sps"], waveform.FrameFormat(**exp["fmt"]))
    mode = exp["capture_mode"]
    model = caplib.LiveModel(setup, exp["nets"], lanes=lanes, mode=mode)
    records = caplib.parse_records(ring["raw"], 48 if mode == caplib.capture.MODE_INPUT else 16)
    print("check: %s, %d input records" % (what, len(records)), flush=True)
    if not records:
        chk.error("%s: no record read" % what)
        return
    gaps = caplib.check_sequence(chk, records, what, first=0)
    frames, faults = caplib.llr_frames(trace, lanes, first_clock=ring["start"], last_clock=stop)
    for fault in faults[:10]:
        chk.error("%s LLR stream: %s" % (what, fault))

    # Distance report of every captured window, from its output symbols
    reports = caplib.distance_reports(model, records, frames)
    by_sequence = {r.sequence: r for r in records}

    # Windows offered to capture, and those after the last read of run A (its flush) unknown
    offered = caplib.one(trace, "cap_seq_%s" % "ab"[number])
    if offered <= records[-1].sequence:
        chk.error("%s: CAP_SEQ %d, but record %d was read" % (what, offered,
                                                             records[-1].sequence))
    last = max(offered, records[-1].sequence + 1) - 1
    if number == 0:
        last += 2 * cols + exp["fmt"]["frame_len"] // 16

    # Sent frame of every record, through the frames of the LLR port
    matches = caplib.frame_errors(frames, exp["sent"], 2)
    sent_of = {}
    for position, (frame_number, _) in enumerate(caplib.group_frames(records)):
        if position < len(matches) and matches[position][0] is not None:
            sent_of[frame_number] = matches[position][0]
    frame_len = exp["fmt"]["frame_len"]
    step = (int(exp["level_step"][0] * frame_len), int(exp["level_step"][1] * frame_len))

    # Swaps: the first window that may take the new bank is the one after the last record read
    tracker = caplib.BankTracker(cfg, 48, primary=0)
    swaps = []
    for clock, target in swap_marks(trace, ring["start"], stop):
        seen = [r.sequence for r in records if r.clock < clock]
        first = (max(seen) + 1) if seen else 0
        swaps.append((first, first + 8 * cols + 200, target))
    swap_at = {s[0]: s for s in swaps}

    # Follow every window through the hysteresis
    seen_banks = []
    classes_count = {bank.HELD: 0, bank.IN: 0, bank.OUT: 0, None: 0}
    for index in range(last + 1):
        if index in swap_at:
            first, end, target = swap_at[index]
            tracker.pending_swap(target, first, end)
        record = by_sequence.get(index)
        if record is None:
            klasses = caplib.classes_of(None, None, None)
            seen = None
            classes_count[None] += 1
        else:
            if mode == caplib.capture.MODE_INPUT:
                power = bank.window_power(record.values)
                power_in = bank.power_in_range(power, 48, cfg)
            else:
                power_in = power_class(record, sent_of, number, step, frame_len)
            source = index - DIST_LAG
            if source < 0:
                distance_in = True
            elif source in reports:
                total, count, tag = reports[source]
                verdict = bank.distance_in_range(bank.Report(total, count, tag), cfg)
                distance_in = True if verdict is None else verdict
            else:
                distance_in = None
            # The first window's lead lies before the episode, so it may count as held
            held = None if index == 0 else record.erased
            klasses = caplib.classes_of(power_in, held, distance_in)
            placeholder = record.erased and not any(record.values)
            seen = None if placeholder else record.bank
            if len(klasses) == 1:
                classes_count[klasses[0]] += 1
            else:
                classes_count[None] += 1
        tracker.window(index, klasses, seen)
        seen_banks.append(seen)
        if len(seen_banks) == cols or index == last:
            if not tracker.close_batch(seen_banks, len(seen_banks)):
                chk.error("%s: no hysteresis state explains the banks of windows %d to %d: %s"
                          % (what, index + 1 - len(seen_banks), index,
                             ["-" if b is None else b for b in seen_banks]))
            seen_banks = []
    banks = [r.bank for r in records]
    print("check: %s, %d windows, %d captured (%d gaps), %d on bank 1, classes in %d out %d "
          "held %d unknown %d, %d windows with one state" % (
              what, last + 1, len(records), gaps, banks.count(1), classes_count[bank.IN],
              classes_count[bank.OUT], classes_count[bank.HELD], classes_count[None],
              tracker.exact), flush=True)

    # Counters within the ranges of the surviving paths
    counts = {name: trace["counters"][after][name] - trace["counters"][before][name]
              for name in caplib.COUNTERS}
    for name in ("FB_ENTRY", "FB_WINDOW", "MIXED_FB"):
        low, high = tracker.count_range(name)
        print("check: %s, %s %d, model %d to %d" % (what, name, counts[name], low, high))
        if not low <= counts[name] <= high:
            chk.error("%s: %s counted %d, the model allows %d to %d" % (what, name, counts[name],
                                                                       low, high))
    chk.expect(counts["OVERFLOW_SEG"], 0, what + " OVERFLOW_SEG")
    chk.expect(counts["NO_BANK"], 0, what + " NO_BANK")
    chk.expect(counts["FB_REDIRECT"], 0, what + " FB_REDIRECT")
    chk.expect(counts["SWAP_REFUSED"], 0, what + " SWAP_REFUSED")
    if counts["FB_ENTRY"] == 0:
        chk.error("%s: no entry into fallback" % what)
    if number == 1 and counts["MIXED_FB"] == 0:
        chk.error("%s: chatter at full rate forced no mixed batch onto the fallback bank" % what)

    # Hard decisions of the frames away from the two steps
    impaired = set()
    for first, last in (exp["level_step"][:2], exp["distortion"][:2]):
        impaired.update(range(int(first), int(np.ceil(last)) + 1))
    errors = bits = 0
    for position, (index, wrong, checked) in enumerate(caplib.frame_errors(frames, exp["sent"], 2)):
        # The first frame after lock still carries the acquisition of the carrier loop
        if index is None or index in impaired or position == 0:
            continue
        errors += wrong
        bits += checked
    print("check: %s, %d frames on the LLR port, %d of %d bits wrong away from the steps and "
          "after the first frame"
          % (what, len(frames), errors, bits))
    if bits == 0 or errors > 2e-3 * bits:
        chk.error("%s: %d of %d hard-decision bits wrong" % (what, errors, bits))

    # LLRs of every fully captured frame
    compared = caplib.compare_live(chk, model, records, frames, what)
    if compared == 0:
        chk.error("%s: no LLR compared" % what)


def main():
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
    rings = []
    for n, (clock, base, size, length) in enumerate(trace["rings"]):
        stop = trace["rings"][n + 1][0] if n + 1 < len(trace["rings"]) else None
        raw = [r for r in trace["records"] if r[0] >= clock and (stop is None or r[0] < stop)]
        rings.append({"start": clock, "stop": stop, "raw": raw, "size": size, "length": length})
    if len(rings) != 2:
        chk.error("%d capture segments, expected 2" % len(rings))
        return chk.finish("fallback")
    status_a = caplib.reads_named(trace, "status_a")[0]
    irq_a = caplib.reads_named(trace, "irq_a")[0]
    if not (irq_a >> caplib.IRQ["FALLBACK"]) & 1:
        chk.error("run A: FALLBACK interrupt not raised")
    print("check: run A ends with FALLBACK %d PRIMARY_NOW %d"
          % ((status_a >> FALLBACK_BIT) & 1, (status_a >> PRIMARY_NOW_BIT) & 1))
    check_run(chk, exp, trace, rings[0], 0, rings[1]["start"], args.lanes, "start", "run_a")
    check_run(chk, exp, trace, rings[1], 1, None, args.lanes, "run_a", "run_b")
    return chk.finish("fallback")


if __name__ == "__main__":
    sys.exit(main())
