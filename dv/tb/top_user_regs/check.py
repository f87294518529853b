#!/usr/bin/env python3
"""Check the LLR beats, page change, capture records and counters of the register test."""

import argparse
import json
import os
import sys

import numpy as np

SLOT_BITS = 36
LLR_BITS = 6
LLR_LIMIT = 31
BER_LIMIT = 0.01
NONZERO_SHARE = 0.9


def read_trace(path):
    trace = dict(beats=[], reads={}, marks=[], records=[], fails=[], timed=[], pairs=[], end=None)
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "B":
                trace["beats"].append((int(parts[1]), int(parts[2], 16), int(parts[3], 16),
                                       int(parts[4])))
            elif kind == "R":
                trace["reads"][parts[4]] = (int(parts[1]), int(parts[3], 16))
            elif kind == "M":
                trace["marks"].append((int(parts[1]), " ".join(parts[2:])))
            elif kind == "C":
                trace["records"].append((int(parts[1]), int(parts[2]), int(parts[3], 16)))
            elif kind == "F":
                trace["fails"].append(" ".join(parts[2:]))
            elif kind == "T":
                trace["timed"].append((int(parts[1]), int(parts[2]), parts[3]))
            elif kind == "W":
                trace["pairs"].append(tuple(int(p) for p in parts[1:5]) + (parts[5],))
            elif kind == "E":
                trace["end"] = (int(parts[1]), int(parts[2]))
            else:
                raise ValueError("unparsed trace line: %s" % line.strip())
    return trace


def llr(word, k):
    value = (word >> (LLR_BITS * k)) & 0x3F
    return value - 64 if value & 0x20 else value


def frames_of(beats, lanes, mode, bits, failures):
    """Frames of the stream with each slot's LLRs and erasure flag, checking the beat format."""
    frames = []
    current = None
    data_width = 144 if lanes == 4 else 40
    for clock, user, data, last in beats:
        valid = user & ((1 << lanes) - 1)
        erased = (user >> lanes) & ((1 << lanes) - 1)
        start = (user >> (2 * lanes)) & 1
        beat_mode = (user >> (2 * lanes + 1)) & 0xF
        where = "beat at clock %d" % clock
        if data >> (SLOT_BITS * lanes) and data_width > SLOT_BITS * lanes:
            failures.append("%s: padding bits of tdata set" % where)
        if valid & (valid + 1):
            failures.append("%s: slots do not fill from slot 0 (valid %x)" % (where, valid))
        if start:
            if current is not None:
                failures.append("%s: frame start inside a frame" % where)
            current = dict(clock=clock, symbols=[], beats=0, clocks=[], short=[])
        if current is None:
            failures.append("%s: beat outside a frame" % where)
            continue
        if beat_mode != mode:
            failures.append("%s: mode %d in tuser, expected %d" % (where, beat_mode, mode))
        current["beats"] += 1
        if not last and valid != (1 << lanes) - 1:
            current["short"].append(clock)
        for slot in range(lanes):
            word = (data >> (SLOT_BITS * slot)) & ((1 << SLOT_BITS) - 1)
            values = [llr(word, k) for k in range(6)]
            if not (valid >> slot) & 1:
                if word or (erased >> slot) & 1:
                    failures.append("%s: empty slot %d carries LLRs or a flag" % (where, slot))
                continue
            if (erased >> slot) & 1 and word:
                failures.append("%s: erased slot %d has nonzero LLRs" % (where, slot))
            if any(abs(v) > LLR_LIMIT for v in values):
                failures.append("%s: slot %d LLR outside -31 to 31 (%s)" % (where, slot, values))
            if any(values[bits:]):
                failures.append("%s: slot %d LLRs above bit %d are not zero" % (where, slot, bits))
            current["symbols"].append((values, bool((erased >> slot) & 1)))
            current["clocks"].append(clock)
        if last:
            current["end"] = clock
            frames.append(current)
            current = None
    return frames


def mark(trace, name):
    for clock, text in trace["marks"]:
        if text == name:
            return clock
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "setup.json")) as handle:
        setup = json.load(handle)
    trace = read_trace(os.path.join(args.out, "trace.txt"))
    sent = np.load(os.path.join(args.out, "sent.npy"))
    lanes, bits, data = setup["lanes"], setup["bits"], setup["data"]
    failures = []
    if trace["end"] is None:
        print("TEST FAILED: the trace has no end line")
        return 1
    print("check: %d LLR beats, %d register checks failed in the bench" % (
        len(trace["beats"]), len(trace["fails"])), flush=True)

    # Beat format and frame structure
    frames = frames_of(trace["beats"], lanes, setup["mode"], bits, failures)
    beats_per_frame = -(-data // lanes)
    for frame in frames:
        where = "frame at clock %d" % frame["clock"]
        if len(frame["symbols"]) != data:
            failures.append("%s: %d data symbols, expected %d" % (where, len(frame["symbols"]),
                                                                 data))
        if frame["beats"] != beats_per_frame:
            failures.append("%s: %d beats, expected %d" % (where, frame["beats"], beats_per_frame))
        if frame["short"]:
            failures.append("%s: partly filled beat before tlast at clock %d" % (
                where, frame["short"][0]))
    erased_slots = sum(e for f in frames for _, e in f["symbols"])
    erased_frames = sum(1 for f in frames if any(e for _, e in f["symbols"]))
    print("check: %d frames, %d beats each, %d erased symbols in %d frames" % (
        len(frames), beats_per_frame, erased_slots, erased_frames), flush=True)
    if len(frames) < 8:
        failures.append("only %d frames on the stream" % len(frames))

    # Hard decisions of frames with LLRs, against the sent frames
    checked = 0
    wrong = 0
    last_index = -1
    for frame in frames:
        keep = [(v, i) for i, (v, e) in enumerate(frame["symbols"]) if not e]
        frame["nonzero"] = (sum(1 for v, _ in keep if any(v)) / len(keep)) if keep else None
        if len(keep) < 16 or frame["nonzero"] < NONZERO_SHARE:
            continue
        labels = np.array([sum((1 << k) for k in range(bits) if v[k] < 0) for v, _ in keep])
        columns = np.array([i for _, i in keep])
        diff = np.bitwise_xor(sent[:, columns], labels)
        counts = sum(np.count_nonzero((diff >> k) & 1, axis=1) for k in range(bits))
        best = int(np.argmin(counts))
        if best <= last_index:
            failures.append("frame at clock %d matches sent frame %d after sent frame %d" % (
                frame["clock"], best, last_index))
        last_index = best
        checked += bits * len(keep)
        wrong += int(counts[best])
    print("check: %d of %d bits wrong on frames with LLRs" % (wrong, checked), flush=True)
    if checked == 0 or wrong > BER_LIMIT * checked:
        failures.append("%d of %d bits wrong" % (wrong, checked))

    # Page change during a frame: the frame in flight keeps its page and no frame is split
    commit = mark(trace, "page_commit")
    applied = mark(trace, "page_applied")
    restored = mark(trace, "scale_restored")
    if commit is None or applied is None or restored is None:
        failures.append("page change marks missing from the trace")
    else:
        straddle = [f for f in frames if f["clock"] < commit <= f["end"]]
        zero = [f for f in frames if f["nonzero"] == 0.0]
        print("check: page commit at clock %d, applied by %d, %d frames with zero LLRs" % (
            commit, applied, len(zero)), flush=True)
        if not straddle:
            failures.append("no frame was on the port when the page commit was written")
        for frame in straddle:
            after = [v for (v, e), c in zip(frame["symbols"], frame["clocks"])
                     if c >= commit and not e]
            share = sum(1 for v in after if any(v)) / max(len(after), 1)
            print("check: frame at clock %d in flight at the commit, %.3f of its later symbols "
                  "with LLRs" % (frame["clock"], share), flush=True)
            if share < NONZERO_SHARE:
                failures.append("frame in flight at the page commit lost its LLR scale")
        for frame in frames:
            if frame["nonzero"] is not None and 0.0 < frame["nonzero"] < NONZERO_SHARE:
                failures.append("frame at clock %d mixes two pages (%.3f with LLRs)" % (
                    frame["clock"], frame["nonzero"]))
            if frame["end"] < commit and frame["nonzero"] == 0.0:
                failures.append("frame at clock %d before the commit has zero LLRs"
                                % frame["clock"])
        if not zero:
            failures.append("no frame took the page with LLR_SCALE 0")
        elif any(f["clock"] < commit for f in zero):
            failures.append("a frame that started before the commit took the new page")
        if not any(f["clock"] > restored and f["nonzero"] for f in frames):
            failures.append("no frame with LLRs after the scale was restored")

    # FRAME_PAGE flips at every accepted FRAME commit
    for before, after in (("status_before_setup_page", "status_after_setup_page"),
                          ("status_before_page", "status_after_page"),
                          ("status_after_page", "status_after_restore")):
        if before not in trace["reads"] or after not in trace["reads"]:
            failures.append("reads %s and %s missing" % (before, after))
            continue
        old = (trace["reads"][before][1] >> 6) & 1
        new = (trace["reads"][after][1] >> 6) & 1
        print("check: FRAME_PAGE %d before and %d after (%s)" % (old, new, after), flush=True)
        if old == new:
            failures.append("FRAME_PAGE did not flip (%s)" % after)

    # Capture records while the bank load ran
    records = trace["records"]
    load_start = mark(trace, "load_start")
    load_end = mark(trace, "load_end")
    sequence = [word & 0xFFFFFFFF for _, _, word in records]
    flags = [(word >> 56) & 0xFF for _, _, word in records]
    gaps = sum(b - a - 1 for a, b in zip(sequence, sequence[1:]))
    dropped = trace["reads"].get("cap_drop_before_commit", (0, None))[1]
    during = [r for r in records if load_start is not None and load_end is not None
              and load_start <= r[0] <= load_end]
    print("check: %d capture records read, %d while the load ran, %d sequence numbers missing, "
          "CAP_DROP %s" % (len(records), len(during), gaps, dropped), flush=True)
    if not records or sequence[0] != 0:
        failures.append("capture records missing or not starting at sequence number 0")
    if dropped is None or gaps < 0 or gaps > dropped:
        failures.append("%d capture sequence numbers missing, CAP_DROP %s" % (gaps, dropped))
    if any(f & 0x3 != 2 or f & 0xF0 for f in flags):
        failures.append("record flags do not show output mode")
    if not during:
        failures.append("no capture record written while the bank load ran")
    before = trace["reads"].get("cap_written_before_load")
    after = trace["reads"].get("cap_written_after_load")
    if before is None or after is None or after[1] <= before[1]:
        failures.append("CAP_WRITTEN did not rise during the load")

    # Stream counters
    counters = {name[6:]: value for name, (_, value) in trace["reads"].items()
                if name.startswith("final_")}
    if len(counters) != 29:
        failures.append("%d final counters in the trace" % len(counters))
    else:
        print("check: FRAME_OUT %d, ERASED_SYM %d, FRAME_LOCK %d, FRAME_LOST %d, CAP_WRITTEN %d"
              % (counters["FRAME_OUT"], counters["ERASED_SYM"], counters["FRAME_LOCK"],
                 counters["FRAME_LOST"], counters["CAP_WRITTEN"]), flush=True)
        if counters["FRAME_OUT"] != len(frames):
            failures.append("FRAME_OUT %d, %d frames on the stream" % (counters["FRAME_OUT"],
                                                                       len(frames)))
        if counters["ERASED_SYM"] != erased_slots:
            failures.append("ERASED_SYM %d, %d erased symbols on the stream" % (
                counters["ERASED_SYM"], erased_slots))
    if erased_frames == 0:
        failures.append("no erased symbols after RELOCK")

    # One input-idle event, at the end of the file
    at_play = trace["reads"].get("input_idle_at_play", (0, None))[1]
    final = counters.get("INPUT_IDLE")
    print("check: INPUT_IDLE %s as the file starts, %s after the drain" % (at_play, final),
          flush=True)
    if at_play is None or final is None or final - at_play != 1:
        failures.append("INPUT_IDLE %s as the file starts and %s after the drain, one rise "
                        "expected" % (at_play, final))

    for text in failures[:40]:
        print("check: ERROR " + text, flush=True)
    if failures:
        print("TEST FAILED: %d stream checks failed" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
