#!/usr/bin/env python3
"""Unique-word phase and frequency updates of the carrier loop while the frame sync confirms."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from gen import CONFIRM_N, FRAMES  # noqa: E402

STATE_CONFIRM = 1
TYPE_UW = 0
HALF = 32
FLL_SHIFT = 1
# The vectoring CORDIC is compared with the float angle of the same integer sums
ANGLE_TOL = 3
# Output items leave 6 clocks after the tap, and a step follows its unique word by about 20
MATCH_CLOCKS = 64


def unique_words(res, first, last):
    """Half-word sums of every whole unique word in the output between two clocks."""
    uw = fsclib.default_format(pilot_len=0).uw_symbols()
    keep = ((res["cycle"] >= first) & (res["cycle"] < last) & (res["type"] == TYPE_UW)
            & (res["mid"] == 0) & (res["tag"] == 0))
    words = []
    current = None
    for cycle, i, q, pos in zip(res["cycle"][keep], res["i"][keep], res["q"][keep],
                                res["pos"][keep]):
        if current is None or pos <= current["pos"]:
            current = dict(pos=-1, seen=set(), a1=0j, a2=0j, end=0)
            words.append(current)
        value = uw[pos] * complex(int(i), int(q))
        if pos < HALF:
            current["a1"] += value
        elif pos < 2 * HALF:
            current["a2"] += value
        current["seen"].add(int(pos))
        current["pos"] = pos
        current["end"] = int(cycle)
    return [w for w in words if w["seen"] >= set(range(2 * HALF))]


def turn16(value):
    return np.angle(value) / (2 * np.pi) * 65536.0


def main():
    args = fsclib.parse_args()
    events = fsclib.load_events(args.out)
    res = fsclib.load_out(args.out)

    # Find the confirm state and the lock
    confirm = [c for c, name, v in events if name == "state" and v[0] == STATE_CONFIRM]
    locks = [c for c, name, _ in events if name == "lock"]
    if not confirm:
        fsclib.fail("the frame sync never entered the confirm state")
    if not locks:
        fsclib.fail("never locked")
    start, lock = confirm[0], locks[0]
    print("check: confirm from clock %d, lock at clock %d" % (start, lock), flush=True)

    # Count the phase updates in confirm and in lock
    updates = [(c, v[0]) for c, name, v in events if name == "loop"]
    confirming = [(c, error) for c, error in updates if start <= c < lock]
    locked = [(c, error) for c, error in updates if c >= lock]
    for cycle, error in confirming:
        print("  clock %d: phase update in confirm, error %d" % (cycle, error), flush=True)
    print("check: %d phase updates in confirm, %d in lock" % (len(confirming), len(locked)),
          flush=True)
    if len(confirming) < CONFIRM_N - 1:
        fsclib.fail("%d phase updates in the confirm state, at least %d expected" % (
            len(confirming), CONFIRM_N - 1))
    if len(locked) < FRAMES - CONFIRM_N - 2:
        fsclib.fail("%d phase updates in lock, at least %d expected" % (
            len(locked), FRAMES - CONFIRM_N - 2))

    # Compare every pull-in step with the half-word angles of its unique word
    steps = np.loadtxt(os.path.join(args.out, "fll.txt"), dtype=np.int64, ndmin=2)
    steps = [(int(c), int(d)) for c, d in steps if start <= c < lock + MATCH_CLOCKS]
    words = unique_words(res, start - MATCH_CLOCKS, lock + 2 * MATCH_CLOCKS)
    print("check: %d pull-in steps, %d whole unique words" % (len(steps), len(words)), flush=True)
    if len(steps) < CONFIRM_N - 1:
        fsclib.fail("%d pull-in steps in the confirm state, at least %d expected" % (
            len(steps), CONFIRM_N - 1))
    scale = 1 << (16 - int(np.log2(HALF)) - FLL_SHIFT)
    for cycle, step in steps:
        near = [w for w in words if abs(w["end"] - cycle) <= MATCH_CLOCKS]
        if len(near) != 1:
            fsclib.fail("pull-in step at clock %d matches %d unique words" % (cycle, len(near)))
        word = near[0]
        want = (turn16(word["a2"]) - turn16(word["a1"]) + 32768.0) % 65536.0 - 32768.0
        if step % scale:
            fsclib.fail("pull-in step %d at clock %d is not a multiple of %d" % (step, cycle, scale))
        seen = step // scale
        print("  clock %d: pull-in error %d, half-word angles give %.1f" % (cycle, seen, want),
              flush=True)
        if abs(seen - want) > ANGLE_TOL:
            fsclib.fail("pull-in error %d at clock %d, the half-word sums give %.1f" % (
                seen, cycle, want))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
