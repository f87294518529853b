#!/usr/bin/env python3
"""Hold of every clock against the model of the interface rule, coverage of the reference symbols at
the loop stage on a burst stream, the clock budget and the hold across a FRAME commit."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fsclib  # noqa: E402
from common import CASES, parse_args  # noqa: E402
from pkd_model import fsc as model  # noqa: E402

STATE_LOCK = 2
LATENCY = model.REF_LATENCY
# Clocks after a lock or a commit in which the pilot block tracker may still be catching up
CATCH_UP = 16
BURST_GAP = model.REF_BURST_GAP


def load(out):
    rows = np.loadtxt(os.path.join(out, "hold.txt"), dtype=np.int64, ndmin=2)
    dump = dict(state=rows[:, 0], pos=rows[:, 1], hold=rows[:, 2].astype(bool),
                timing=rows[:, 3].astype(bool))
    dump["layouts"] = [(int(r[4]), int(r[5]), int(r[6]), int(r[7]), int(r[8]), int(r[9]),
                        int(r[10])) for r in rows]
    dump["locked"] = (dump["state"] == STATE_LOCK) & dump["timing"]
    return dump


def windows(dump):
    """Clocks after each lock and each change of the registered layout."""
    late = np.zeros(len(dump["pos"]), bool)
    locked = dump["locked"]
    rises = np.nonzero(locked & ~np.concatenate([[False], locked[:-1]]))[0]
    changes = [c for c in range(1, len(dump["layouts"]))
               if dump["layouts"][c] != dump["layouts"][c - 1]]
    for start in list(rises) + changes:
        late[start:start + LATENCY + CATCH_UP] = True
    return late, changes


def check_model(dump, late):
    want = model.ref_hold(dump["pos"], dump["locked"], dump["layouts"])
    hold = dump["hold"]
    bad = np.nonzero((want != hold) & ~late)[0]
    print("%d clocks, %d locked, %d held, %d differ from the model outside the catch-up windows" % (
        len(hold), int(dump["locked"].sum()), int(hold.sum()), len(bad)), flush=True)
    if len(bad):
        fsclib.fail("hold differs from the model at clocks %s" % bad[:5].tolist())
    if not hold.any():
        fsclib.fail("nothing held")


def ranges(layout):
    """Reference ranges with their guard, as (start, end) in frame positions."""
    frame_len, head, first, period, pilot_len, lead, guard = layout
    spans = [(0, head + guard), (frame_len - guard, frame_len)]
    if pilot_len:
        for start in range(first, frame_len, period):
            spans.append((start - guard, start + pilot_len + guard))
    return spans


def check_cover(dump):
    """The samples at the loop stage follow a ramp through the burst starts. Every clock at which
    the ramp's led position lies inside a range, one symbol in from each edge, must be held."""
    pos = dump["pos"]
    layout = dump["layouts"][-1]
    frame_len, lead = layout[0], layout[5]
    advance = np.concatenate([[False], pos[1:] != pos[:-1]])
    quiet = np.zeros(len(pos), np.int64)
    for c in range(1, len(pos)):
        quiet[c] = 0 if advance[c - 1] else quiet[c - 1] + 1
    starts = np.nonzero(advance & (quiet >= BURST_GAP))[0]
    unwrapped = np.concatenate([[0], np.cumsum((np.diff(pos) + frame_len // 2) % frame_len
                                               - frame_len // 2)]) + pos[0]
    ramp = np.full(len(pos), np.nan)
    for a, b in zip(starts[:-1], starts[1:]):
        ramp[a:b] = unwrapped[a] + (unwrapped[b] - unwrapped[a]) * np.arange(b - a) / (b - a)
    print("%d bursts, %.1f clocks and %.1f symbols apart" % (
        len(starts), np.mean(np.diff(starts)), np.mean(np.diff(unwrapped[starts]))), flush=True)

    # Judge only where the budget can hold, two frames into the lock
    locked = dump["locked"]
    fe_pos = (ramp + lead) % frame_len
    need = np.zeros(len(pos), bool)
    for lo, hi in ranges(layout):
        need |= (fe_pos >= lo + 1) & (fe_pos < hi - 1)
    stair = (pos + lead) % frame_len
    stair_in = np.zeros(len(pos), bool)
    for lo, hi in ranges(layout):
        stair_in |= (stair >= lo) & (stair < hi)
    first_lock = np.nonzero(locked)[0][0]
    judge = np.zeros(len(pos), bool)
    judge[first_lock + 2 * frame_len * 40:] = True
    judge &= locked & ~np.isnan(ramp)
    held = np.zeros(len(pos), bool)
    held[:-LATENCY] = dump["hold"][LATENCY:]
    missed = judge & need & ~held
    stair_missed = judge & need & ~stair_in
    print("%d clocks judged, %d need the hold, %d not held (the led position alone misses %d)" % (
        int(judge.sum()), int((judge & need).sum()), int(missed.sum()), int(stair_missed.sum())),
        flush=True)
    if (judge & need).sum() == 0:
        fsclib.fail("no clock judged")
    if missed.any():
        fsclib.fail("reference symbols at the loop stage not held at clocks %s"
                    % np.nonzero(missed)[0][:5].tolist())
    if not stair_missed.any():
        fsclib.fail("the burst stream does not separate the ramp from the led position")


def frame_clocks(dump):
    """Clocks of each locked frame and the held clocks in it, between wraps of the led position."""
    pos = dump["pos"]
    layout = dump["layouts"]
    q = np.array([(int(p) + lay[5]) % lay[0] for p, lay in zip(pos, layout)])
    half = np.array([lay[0] // 2 for lay in layout])
    wraps = np.nonzero((q[1:] < q[:-1]) & (q[:-1] - q[1:] > half[1:]))[0] + 1
    held = np.zeros(len(pos), bool)
    held[:-LATENCY] = dump["hold"][LATENCY:]
    frames = []
    for a, b in zip(wraps[:-1], wraps[1:]):
        if dump["locked"][a:b].all():
            frames.append((a, b, int(held[a:b].sum())))
    return frames


def check_budget(dump, binding):
    frames = frame_clocks(dump)
    if len(frames) < 3:
        fsclib.fail("fewer than three whole frames in lock")
    fractions = [f2[2] / (f1[1] - f1[0]) for f1, f2 in zip(frames[:-1], frames[1:])
                 if f1[1] == f2[0]]
    print("held clocks per frame against the clocks of the frame before: %s" % ", ".join(
        "%.3f" % f for f in fractions), flush=True)
    if max(fractions) > 0.5 + 2.0 / min(b - a for a, b, _ in frames):
        fsclib.fail("a frame held more than half of the clocks of the frame before")
    if binding and min(fractions[1:]) < 0.45:
        fsclib.fail("the dense layout did not reach the budget")


def main():
    args = parse_args()
    case = CASES[args.case]
    dump = load(args.out)
    late, changes = windows(dump)
    print("case %s, layout changes at clocks %s" % (args.case, changes[:8]), flush=True)
    check_model(dump, late)
    if args.case == "cover":
        check_cover(dump)
        check_budget(dump, binding=False)
    elif args.case == "dense":
        check_budget(dump, binding=True)
    else:
        # The commit must apply in lock at a frame start, with the new spacing and the lower lead
        after = dump["layouts"][-1]
        if after[5] != case["new_lead"] or after[3] != case["new_spacing"] + case["pilot_len"]:
            fsclib.fail("the commit did not apply: %s" % (after,))
        first_lock = int(np.nonzero(dump["locked"])[0][0])
        applied = [c for c in changes if c > first_lock]
        if not applied or not dump["locked"][applied[0]]:
            fsclib.fail("the commit did not apply in lock")
        print("commit applied in lock at clock %d" % applied[0], flush=True)
        check_budget(dump, binding=False)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
