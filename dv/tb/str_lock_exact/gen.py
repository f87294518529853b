#!/usr/bin/env python3
"""Item streams for the timing lock detector, with full-scale items, broken alternation, tags and skips."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import str as strm  # noqa: E402

IDLE = 64
# Each segment: LOCK_SPAN, LOCK_AVG, LOCK_ON, LOCK_OFF, open loop, then blocks of (kind, items)
SEGMENTS = [
    (6, 3, 23, 8, 0, [("timed", 6000), ("full", 4000), ("timed", 4000), ("noise", 4000),
                      ("swapped", 6000)]),
    (2, 1, 40, 20, 1, [("timed", 4000), ("full", 4000), ("swapped", 4000), ("timed", 4000)]),
    (8, 0, 64, 0, 0, [("timed", 8000), ("full", 6000), ("noise", 6000), ("timed", 8000)]),
]


def block_items(kind, count, rng):
    """T/2 items (i, q, tag, mid, slip) of one block, on-time item first."""
    items = []
    if kind in ("timed", "swapped"):
        symbols = rng.choice([-1.0, 1.0], size=(count // 2 + 1, 2))
        for k in range(count // 2):
            on = symbols[k] * 12000 + rng.normal(0, 300, 2)
            mid = 0.5 * (symbols[k] + symbols[k + 1]) * 12000 + rng.normal(0, 300, 2)
            first, second = (mid, on) if kind == "swapped" else (on, mid)
            items.append([int(first[0]), int(first[1]), 0, 0, 0])
            items.append([int(second[0]), int(second[1]), 0, 1, 0])
    else:
        for k in range(count):
            if kind == "full":
                # Rail values make the detector's saturating term reach its limit
                i, q = (int(v) for v in rng.choice([-32768, 32767], 2))
            else:
                amp = int(rng.choice([300, 8000, 32767]))
                i, q = (int(v) for v in rng.integers(-amp, amp, 2))
            items.append([i, q, 0, k & 1, 0])

    # Break the alternation, tag items and mark skips now and then
    for item in items:
        if rng.random() < 0.02:
            item[3] ^= 1
        item[2] = int(rng.random() < 0.02)
        if not item[3] and rng.random() < 0.02:
            item[4] = strm.SLIP_SKIP
    return items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 11 * args.lanes)
    lines = []
    expected = []

    for span, avg, lock_on, lock_off, open_loop, blocks in SEGMENTS:
        lines.append("C %d %d %d %d %d" % (span, avg, lock_on, lock_off, open_loop))
        lines.append("R")
        detector = strm.LockDetector(lock_span=span, lock_avg=avg, lock_on=lock_on,
                                     lock_off=lock_off)
        spreads = []
        decisions = []
        last = (0, 0)
        items = [item for kind, count in blocks for item in block_items(kind, count, rng)]

        # Pack the items into clocks, drain the detector and run the model clock by clock
        groups = []
        index = 0
        while index < len(items):
            take = int(rng.integers(0, args.lanes + 1))
            groups.append(items[index:index + take])
            index += len(groups[-1])
        groups += [[]] * IDLE
        for clock, group in enumerate(groups):
            lines.append("S %d" % len(group) + "".join(
                " %04x %04x %d %d %d" % (i & 0xFFFF, q & 0xFFFF, tag, mid, slip)
                for i, q, tag, mid, slip in group))
            before = detector.decisions
            detector.clock([strm.Item(i=i, q=q, tag=bool(tag), mid=bool(mid), slip=slip,
                                      clock=clock, known=True)
                            for i, q, tag, mid, slip in group])
            swapped = detector.swap
            if swapped:
                pair = (detector.average_mid, detector.average_on)
                if pair != last:
                    spreads.append(pair)
                    last = pair
            pair = (detector.average_on, detector.average_mid)
            if open_loop and swapped:
                # An open loop keeps the strobe labels, so the averages stay where they were
                detector.average_on, detector.average_mid = pair[1], pair[0]
                pair = (pair[1], pair[0])
            if pair != last:
                spreads.append(pair)
                last = pair
            if detector.decisions != before:
                decisions.append((detector.decisions, int(detector.lock),
                                  int(swapped and not open_loop)))
        expected.append(dict(spreads=spreads, decisions=decisions))
        print("gen: LOCK_SPAN %d, LOCK_AVG %d, LOCK_ON %d, LOCK_OFF %d, open loop %d: %d items, "
              "%d decisions, %d with lock, %d swaps" % (
                  span, avg, lock_on, lock_off, open_loop, len(items), len(decisions),
                  sum(d[1] for d in decisions), sum(d[2] for d in decisions)), flush=True)

    lines.append("E")
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(expected, handle)


if __name__ == "__main__":
    main()
