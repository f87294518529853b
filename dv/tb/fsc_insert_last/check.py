#!/usr/bin/env python3
"""Each unique word and pilot block closes once across the slips, every position and slip mark
is right, and no data symbol of a slipped frame is erased by the unit or by the segment check."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from common import (CONFIRM_N, FIRST_SLIP_FRAME, FRAMES, SEGMENTS, SLIPS, fsclib,  # noqa: E402
                    frame_format, frame_modes, pilot_blocks, slip_position)

DATA = 3


def slip_label(fmt, frame):
    if not FIRST_SLIP_FRAME <= frame < FIRST_SLIP_FRAME + len(SLIPS):
        return "no slip"
    kind, target, block = SLIPS[frame - FIRST_SLIP_FRAME]
    return "%s at position %d (last of the %s)" % (kind, slip_position(fmt, target, block),
                                                   "pilot block" if target == "pilot" else
                                                   "unique word" if target == "uw" else "header")


def check_lock(label, fmt, res, truth):
    """Lock in frame CONFIRM_N, held to the end."""
    first = fsclib.check_lock_start(label, res, truth, CONFIRM_N, fmt.uw_len)
    if np.any(res["lock"][first:] == 0):
        k = first + int(np.nonzero(res["lock"][first:] == 0)[0][0])
        fsclib.fail("%s: lock dropped in frame %d at position %d"
                    % (label, truth["frame"][k], truth["pos"][k]))
    return first


def check_data(label, fmt, res, truth, first):
    """Every data item of a frame started in lock leaves untagged, with its frame's decided mode."""
    modes = frame_modes()
    for frame in range(CONFIRM_N, FRAMES):
        data = np.nonzero((truth["frame"] == frame) & (truth["kind"] == DATA))[0]
        data = data[data >= first]
        tagged = int(np.count_nonzero(res["tag"][data]))
        if tagged:
            fsclib.fail("%s: %d of %d data items of frame %d (%s) left erased by the unit"
                        % (label, tagged, len(data), frame, slip_label(fmt, frame)))
        read = {fsclib.desc_fields(int(word))["mode"] for word in res["dtab"][data]}
        if read != {modes[frame]}:
            fsclib.fail("%s: data items of frame %d (%s) read modes %s, sent mode %d"
                        % (label, frame, slip_label(fmt, frame), sorted(read), modes[frame]))
    print("%s: no data item erased in frames %d to %d, each reads its own mode"
          % (label, CONFIRM_N, FRAMES - 1), flush=True)


def check_items(label, fmt, res, truth):
    """Positions, types and slip codes exact from the frame after the lock frame on. An inserted
    item repeats the previous position and takes the type of that position."""
    lo, hi = fsclib.frame_range(truth, CONFIRM_N + 1)
    bad = np.nonzero((res["pos"][lo:hi] != truth["pos"][lo:hi])
                     | (res["type"][lo:hi] != truth["kind"][lo:hi])
                     | (res["slip"][lo:hi] != truth["slip"][lo:hi]))[0]
    if len(bad):
        k = lo + bad[0]
        on_time = k - int(truth["mid"][k])
        what = "inserted item" if truth["slip"][on_time] == fsclib.SLIP_INSERT else "item"
        if truth["mid"][k]:
            what = "midpoint of the " + what
        fsclib.fail("%s: %s of frame %d (%s) left with type %d position %d slip code %d, sent as "
                    "type %d position %d slip code %d"
                    % (label, what, truth["frame"][k], slip_label(fmt, truth["frame"][k]),
                       res["type"][k], res["pos"][k], res["slip"][k], truth["kind"][k],
                       truth["pos"][k], truth["slip"][k]))
    print("%s: %d items with exact type, position and slip code, %d slip marks"
          % (label, hi - lo, np.count_nonzero(truth["slip"][lo:hi])), flush=True)


def frame_numbers(res, truth, first):
    """Frame number the unit gave each sent frame in lock, from the descriptors of its items."""
    numbers = {}
    for frame in range(CONFIRM_N, FRAMES):
        items = np.nonzero((truth["frame"] == frame) & (truth["kind"] == DATA))[0]
        items = items[items >= first]
        numbers[frame] = fsclib.desc_fields(int(res["dtab"][items[0]]))["frame"]
    return numbers


def check_blocks(label, fmt, events, numbers):
    """One verdict per unique word and pilot block, in frame order, none failed, and one closed
    segment entry per frame with every bound passed."""
    blocks = len(pilot_blocks(fmt))
    verdicts = [(c, v) for c, name, v in events if name == "seg"]
    start_desc = numbers[CONFIRM_N + 1] % 16
    start = [n for n, (_, v) in enumerate(verdicts) if v[1] == 1 and v[0] == start_desc]
    if not start:
        fsclib.fail("%s: no unique-word verdict of frame %d" % (label, CONFIRM_N + 1))
    verdicts = verdicts[start[0]:]
    expected = []
    for frame in range(CONFIRM_N + 1, FRAMES):
        desc = numbers[frame] % 16
        expected += [(desc, 1)] + [(desc, 0)] * blocks
    for n, (desc, uw) in enumerate(expected):
        frame = CONFIRM_N + 1 + n // (blocks + 1)
        if n >= len(verdicts):
            fsclib.fail("%s: %d block verdicts from frame %d on, expected %d"
                        % (label, len(verdicts), CONFIRM_N + 1, len(expected)))
        cycle, value = verdicts[n]
        if (value[0], value[1]) != (desc, uw):
            fsclib.fail("%s: block verdict %d at clock %d is a %s of entry %d, expected the %s of "
                        "frame %d (%s, entry %d): a block closed twice or not at all"
                        % (label, n, cycle, "unique word" if value[1] else "pilot block",
                           value[0], "unique word" if uw else "pilot block %d" % (n % (blocks + 1) - 1),
                           frame, slip_label(fmt, frame), desc))
        if value[2]:
            fsclib.fail("%s: the %s verdict of frame %d (%s) failed at clock %d"
                        % (label, "unique-word" if uw else "pilot block", frame,
                           slip_label(fmt, frame), cycle))
    print("%s: %d block verdicts in frame order from frame %d on, one per block, none failed"
          % (label, len(expected), CONFIRM_N + 1), flush=True)

    closed = {}
    for cycle, name, value in events:
        if name == "segclose":
            closed.setdefault(value[1], []).append(value[2:])
    for frame in range(CONFIRM_N, FRAMES - 1):
        entries = closed.get(numbers[frame], [])
        if len(entries) != 1:
            fsclib.fail("%s: frame %d (%s) closed its segment entry %d times"
                        % (label, frame, slip_label(fmt, frame), len(entries)))
        count, low, high, bad = entries[0]
        if bad or count != blocks + 2:
            fsclib.fail("%s: frame %d (%s) closed with %d bounds judged, first failed %d, last "
                        "failed %d, bad %d, expected %d bounds and none failed"
                        % (label, frame, slip_label(fmt, frame), count, low, high, bad, blocks + 2))
    print("%s: frames %d to %d each closed their segment entry once, %d bounds passed"
          % (label, CONFIRM_N, FRAMES - 2, blocks + 2), flush=True)


def main():
    args = fsclib.parse_args()
    parts = fsclib.segments(args.out)
    if len(parts) != len(SEGMENTS):
        fsclib.fail("%d segments for %d scenarios" % (len(parts), len(SEGMENTS)))
    for segment, (res, truth, events) in zip(SEGMENTS, parts):
        fmt = frame_format(segment)
        label = "UW_LEN %d at %.2f samples per symbol" % (segment.uw_len, segment.sps)
        first = check_lock(label, fmt, res, truth)
        for name in ("unlock", "unconfirmed", "slip", "drop"):
            seen = [c for c, kind, _ in events if kind == name]
            if seen:
                fsclib.fail("%s: %s event at clock %d" % (label, name, seen[0]))
        check_blocks(label, fmt, events, frame_numbers(res, truth, first))
        check_data(label, fmt, res, truth, first)
        check_items(label, fmt, res, truth)
    print("TEST PASSED", flush=True)


if __name__ == "__main__":
    main()
