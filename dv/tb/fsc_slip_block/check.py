#!/usr/bin/env python3
"""Checks of the block-end slip test: every block closes once with the sums of its own symbols,
inserted items stay out of every block, and no data symbol of a locked frame is erased."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from pkd_model import fsc as model  # noqa: E402
from common import (CHECK_FRAMES, CONFIRM_N, FRAME_LEN, HALF, HDR_REP, PILOT_LEN,  # noqa: E402
                    PILOT_SPACING, UW_LEN, event_frames)

TYPE_UW = 0
TYPE_HDR = 1
TYPE_PILOT = 2
TYPE_DATA = 3
SUM_W = 24
SEG_ALL = 8191
# A snapshot belongs to the nearest block of its kind within this many clocks
NEAR_CLOCKS = 100


def wrap(value):
    """A block sum as the 24-bit accumulator holds it."""
    value = int(value) & ((1 << SUM_W) - 1)
    return value - (1 << SUM_W) if value >> (SUM_W - 1) else value


def segment_bounds(events):
    """Cycle bounds of the reset-separated segments, as fsclib.segments takes them."""
    bounds = [-1]
    for cycle in [c for c, name, _ in events if name == "reset"]:
        if cycle != bounds[-1] + 1:
            bounds.append(cycle)
        else:
            bounds[-1] = cycle
    bounds.append(1 << 62)
    return bounds


def load_blocks(out):
    blocks = []
    with open(os.path.join(out, "blocks.txt")) as handle:
        for line in handle:
            parts = line.split()
            blocks.append((int(parts[0]), parts[1], int(parts[2]), [int(v) for v in parts[3:]]))
    return blocks


def load_inputs(out):
    """On-time flag, I and Q of every input item, in stream order."""
    values = []
    with open(os.path.join(out, "stim.txt")) as handle:
        for line in handle:
            parts = [int(v, 16) for v in line.split()]
            for lane in range(parts[1]):
                i, q, flag = parts[2 + 3 * lane:5 + 3 * lane]
                values.append((i - 65536 if i >> 15 else i, q - 65536 if q >> 15 else q, flag))
    data = np.array(values, dtype=np.int64)
    return {"i": data[:, 0], "q": data[:, 1], "mid": (data[:, 2] >> 1) & 1}


def uw_verdicts(inputs, truth, fmt):
    """Correlator verdict on the window that decides each frame's unique word.

    The window is the last UW_LEN on-time input items up to the first on-time item of the frame at
    or past position UW_LEN - 1, so a slip inside the word shifts the symbols against the pattern.
    """
    cfg = model.Config(uw_pattern=fmt.uw_pattern, uw_len=UW_LEN, hdr_rep=HDR_REP,
                       frame_len=FRAME_LEN)
    on = np.nonzero(inputs["mid"] == 0)[0]
    verdicts = {}
    for frame in range(CHECK_FRAMES[0], CHECK_FRAMES[-1] + 2):
        at = np.nonzero((truth["frame"][on] == frame) & (truth["pos"][on] >= UW_LEN - 1))[0]
        if len(at) == 0 or at[0] < UW_LEN - 1:
            fsclib.fail("no unique-word window for frame %d" % frame)
        window = on[at[0] - UW_LEN + 1:at[0] + 1]
        verdicts[frame] = model.uw_accepted(cfg, inputs["i"][window], inputs["q"][window])
    return verdicts


def angle_failed(values):
    """Phase error of a block sum beyond the reset SEG_THRESH, in 1/65536 turn."""
    turns = np.angle(complex(values[0], values[1])) / (2 * np.pi)
    return abs(turns * 65536) > model.Config.seg_thresh


def load_tap(out):
    data = np.loadtxt(os.path.join(out, "tap.txt"), dtype=np.int64, ndmin=2)
    if data.size == 0:
        fsclib.fail("no tap items logged")
    return data


def expected_blocks(res, truth, fmt):
    """Sums of every block of every frame from the derotated items the rule admits."""
    on = (res["mid"] == 0) & (truth["tag"] == 0) & (truth["slip"] != fsclib.SLIP_INSERT)
    y = res["i"].astype(np.int64), res["q"].astype(np.int64)
    pattern = np.array([1 - 2 * ((fmt.uw_pattern >> k) & 1) for k in range(UW_LEN)])
    layout = fmt.layout()
    pilot_pos = np.nonzero(layout == TYPE_PILOT)[0]
    starts = [p for p in pilot_pos if p == 0 or layout[p - 1] != TYPE_PILOT]
    want = {}
    for frame in CHECK_FRAMES:
        member = on & (truth["frame"] == frame)
        pos = truth["pos"]

        def total(select, sign=None):
            k = np.nonzero(select)[0]
            s = sign[pos[k]] if sign is not None else 1
            return (wrap(np.sum(s * y[0][k])), wrap(np.sum(s * y[1][k])))

        uw = member & (truth["kind"] == TYPE_UW)
        want[("uw", frame)] = [total(uw, pattern) + total(uw & (pos < HALF), pattern)
                               + total(uw & (pos >= HALF) & (pos < 2 * HALF), pattern)]
        header = []
        for bit in range(4):
            low = UW_LEN + bit * HDR_REP
            header += total(member & (truth["kind"] == TYPE_HDR) & (pos >= low) & (pos < low + HDR_REP))
        want[("header", frame)] = [tuple(header)]
        pilots = []
        for start in starts:
            end = start
            while end < FRAME_LEN and layout[end] == TYPE_PILOT:
                end += 1
            pilots.append(total(member & (truth["kind"] == TYPE_PILOT) & (pos >= start) & (pos < end)))
        want[("pilot", frame)] = pilots
    return want


def attribute(blocks, res, truth, offset):
    """Group the logged snapshots by kind and the frame of their descriptor index.

    A snapshot far from every block of its kind and index is returned apart, for example the one
    of the items in flight when the flywheel is placed.
    """
    kind_of = {"uw": TYPE_UW, "header": TYPE_HDR, "pilot": TYPE_PILOT}
    seen = {}
    apart = []
    for cycle, kind, desc, values in blocks:
        residue = (desc - offset) % 16
        frames = np.unique(truth["frame"][(truth["frame"] >= 0) & (truth["frame"] % 16 == residue)
                                          & (truth["kind"] == kind_of[kind])])
        if len(frames) == 0:
            continue
        near = []
        for frame in frames:
            cycles = res["cycle"][(truth["frame"] == frame) & (truth["kind"] == kind_of[kind])]
            near.append(np.min(np.abs(cycles - cycle)) if len(cycles) else 1 << 40)
        if min(near) > NEAR_CLOCKS:
            apart.append((cycle, kind, desc))
            continue
        frame = int(frames[int(np.argmin(near))])
        seen.setdefault((kind, frame), []).append(tuple(values))
    return seen, apart


def check_segment(label, res, truth, events, blocks, tap, fmt, inputs):
    locked = np.nonzero(res["lock"] == 1)[0]
    if len(locked) == 0:
        fsclib.fail("%s: never locked" % label)
    first = locked[0]
    if truth["frame"][first] >= CHECK_FRAMES[0] or truth["frame"][first] < CONFIRM_N:
        fsclib.fail("%s: lock began in frame %d, expected frame %d or %d"
                    % (label, truth["frame"][first], CONFIRM_N, CHECK_FRAMES[0] - 1))
    print("%s: lock began in frame %d at position %d, %d candidates rejected before"
          % (label, truth["frame"][first], truth["pos"][first],
             sum(1 for _, name, _ in events if name == "unconfirmed")), flush=True)
    if np.any(res["lock"][first:] == 0) or any(name == "unlock" for _, name, _ in events):
        fsclib.fail("%s: lock dropped after it began" % label)
    lo, hi = fsclib.frame_range(truth, CHECK_FRAMES[0], CHECK_FRAMES[-1])
    fsclib.check_layout(res, truth, lo, hi, label)

    # Map descriptor indices and unit frame numbers to sent frames
    locked = np.nonzero(res["lock"] == 1)[0]
    offsets = set(((res["desc"][locked] - truth["frame"][locked]) % 16).tolist())
    data = locked[truth["kind"][locked] == TYPE_DATA]
    numbers = set((((res["dtab"][data] & 0xFFFF) - truth["frame"][data]) % 65536).tolist())
    if len(offsets) != 1 or len(numbers) != 1:
        fsclib.fail("%s: locked items carry descriptor offsets %s and frame offsets %s"
                    % (label, sorted(offsets), sorted(numbers)))
    offset = offsets.pop()
    number_offset = numbers.pop()

    # Every block closes once, with the sums of its own symbols and no inserted item
    want = expected_blocks(res, truth, fmt)
    seen, apart = attribute(blocks, res, truth, offset)
    for cycle, kind, desc in apart:
        if cycle > res["cycle"][lo]:
            fsclib.fail("%s: %s snapshot in clock %d with index %d belongs to no block"
                        % (label, kind, cycle, desc))
    if apart:
        print("%s: %d snapshots before the checked frames left out, of frames with another index"
              % (label, len(apart)), flush=True)
    slips_of = {frame: name for frame, (name, _) in event_frames()}
    closes = 0
    for (kind, frame), sums in sorted(want.items(), key=lambda item: (item[0][1], item[0][0])):
        got = seen.get((kind, frame), [])
        event = slips_of.get(frame, "no slip")
        if len(got) != len(sums):
            fsclib.fail("%s: frame %d (%s): %d %s blocks closed, expected %d"
                        % (label, frame, event, len(got), kind, len(sums)))
        for number, (values, expect) in enumerate(zip(got, sums)):
            if tuple(values) != tuple(expect):
                fsclib.fail("%s: frame %d (%s): %s block %d sums %s, expected %s from its own symbols"
                            % (label, frame, event, kind, number, values, expect))
        closes += len(got)
    print("%s: %d blocks of frames %d to %d closed once each with the sums of their own symbols"
          % (label, closes, CHECK_FRAMES[0], CHECK_FRAMES[-1]), flush=True)

    # The pilot estimate takes no inserted item, and an inserted item breaks no pilot run
    on_out = np.nonzero(res["mid"] == 0)[0]
    count = min(len(on_out), len(tap))
    k = on_out[:count]
    sync = res["lock"][k] == 1
    pilot = (truth["kind"][k] == TYPE_PILOT) & (truth["tag"][k] == 0) & (truth["slip"][k] != fsclib.SLIP_INSERT)
    brk = ~pilot & (truth["slip"][k] != fsclib.SLIP_INSERT)
    bad = np.nonzero(sync & ((tap[:count, 1] != pilot) | (tap[:count, 2] != brk)))[0]
    if len(bad):
        j = k[bad[0]]
        fsclib.fail("%s: item %d (type %d, position %d, slip %d) has pilot flag %d and break flag %d, "
                    "expected %d and %d" % (label, j, truth["kind"][j], truth["pos"][j],
                                            truth["slip"][j], tap[bad[0], 1], tap[bad[0], 2],
                                            pilot[bad[0]], brk[bad[0]]))
    print("%s: %d locked on-time items, %d pilots taken by the SNR estimate, inserted items left out"
          % (label, int(np.count_nonzero(sync)), int(np.count_nonzero(sync & pilot))), flush=True)

    # No data symbol of a checked frame is erased, and every one reads its own mode
    checked = np.isin(truth["frame"], list(CHECK_FRAMES))
    items = np.nonzero(checked & (truth["kind"] == TYPE_DATA))[0]
    items = items[items < len(res["tag"])]
    tagged = int(np.count_nonzero(res["tag"][items]))
    if tagged:
        j = items[np.nonzero(res["tag"][items])[0][0]]
        fsclib.fail("%s: %d data items erased, first item %d of frame %d at position %d"
                    % (label, tagged, j, truth["frame"][j], truth["pos"][j]))
    modes = np.array([fsclib.desc_fields(int(w))["mode"] for w in res["dtab"][items]])
    wrong = np.nonzero(modes != truth["mode"][items])[0]
    if len(wrong):
        j = items[wrong[0]]
        fsclib.fail("%s: data item %d of frame %d reads mode %d, sent mode %d"
                    % (label, j, truth["frame"][j], modes[wrong[0]], truth["mode"][j]))
    print("%s: %d data items of the checked frames unerased, each with its frame's mode"
          % (label, len(items)), flush=True)

    # Every checked frame's segment entry closes with the verdicts of its bounds. A unique word
    # fails when the correlator misses it, which a slip inside the word can cause.
    accepted = uw_verdicts(inputs, truth, fmt)
    bounds = 1 + len(want[("pilot", CHECK_FRAMES[0])]) + 1
    closed = {}
    for _, name, value in events:
        if name == "segclose":
            frame = (value[1] - number_offset) % 65536
            closed.setdefault(frame, []).append(value)
    missed = 0
    for frame in CHECK_FRAMES:
        entries = closed.get(frame, [])
        if len(entries) != 1:
            fsclib.fail("%s: segment entry of frame %d closed %d times" % (label, frame, len(entries)))
        failed = [not accepted[frame] or angle_failed(want[("uw", frame)][0])]
        failed += [angle_failed(v) for v in want[("pilot", frame)]]
        if frame + 1 in CHECK_FRAMES:
            failed.append(not accepted[frame + 1] or angle_failed(want[("uw", frame + 1)][0]))
        else:
            failed.append(not accepted[frame + 1])
        index = [k for k, bad in enumerate(failed) if bad]
        expect = (bounds, index[0], SEG_ALL if failed[-1] else index[-1], 1) if index else (bounds, 0, 0, 0)
        got = tuple(entries[0][2:])
        if got != expect:
            fsclib.fail("%s: segment entry of frame %d (%s) closed with count, first and last failed "
                        "bound and failure %s, expected %s" % (label, frame, slips_of.get(frame, "no slip"),
                                                               got, expect))
        missed += int(not accepted[frame])
    print("%s: segment entries of %d frames closed on %d bounds each as their verdicts give, "
          "%d unique words missed by the correlator" % (label, len(CHECK_FRAMES), bounds, missed),
          flush=True)


def main():
    args = fsclib.parse_args()
    fmt = fsclib.default_format(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                                pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)
    parts = fsclib.segments(args.out)
    if len(parts) != 2:
        fsclib.fail("expected 2 segments, saw %d" % len(parts))
    events = fsclib.load_events(args.out)
    bounds = segment_bounds(events)
    blocks = load_blocks(args.out)
    tap = load_tap(args.out)
    inputs = load_inputs(args.out)
    starts = fsclib.load_truth(args.out)["segment_start"]
    for number, (res, truth, ev) in enumerate(parts):
        low, high = bounds[number], bounds[number + 1]
        seg_blocks = [b for b in blocks if low < b[0] < high]
        seg_tap = tap[(tap[:, 0] > low) & (tap[:, 0] < high)]
        label = ("full rate", "random counts")[number]
        part = {name: v[starts[number]:starts[number] + len(truth["pos"])] for name, v in inputs.items()}
        check_segment(label, res, truth, ev, seg_blocks, seg_tap, fmt, part)
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
