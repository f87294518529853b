#!/usr/bin/env python3
"""Item streams for the Gardner detector, with broken alternation, tags and skips."""

import argparse
import json
import os

import numpy as np

CLOCKS = 6000
SLIP_SKIP = 1


def error_sums(clocks):
    """Error sum of every clock with a usable symbol, by the rule of the design section."""
    history = []
    sums = []
    broken = 0
    for items in clocks:
        total = None
        for item in items:
            i, q, tag, mid, slip = item
            if not mid and len(history) >= 2:
                prev, middle = history[-2], history[-1]
                if not (middle[3] and not prev[3]):
                    broken += 1
                elif not (tag or middle[2] or prev[2] or slip == SLIP_SKIP):
                    value = middle[0] * (i - prev[0]) + middle[1] * (q - prev[1])
                    total = value if total is None else total + value
            history = (history + [item])[-2:]
        if total is not None:
            sums.append(total)
    return sums, broken


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 7 * args.lanes)
    clocks = []
    mid = 0
    for _ in range(CLOCKS):
        items = []
        for _ in range(int(rng.integers(0, args.lanes + 1))):
            # Repeat the kind of the last item now and then, as a broken stream would
            if rng.random() < 0.08:
                mid ^= 1
            amp = int(rng.choice([300, 8000, 32767]))
            i, q = (int(v) for v in rng.integers(-amp, amp, 2))
            tag = int(rng.random() < 0.04)
            slip = SLIP_SKIP if not mid and rng.random() < 0.04 else 0
            items.append((i, q, tag, mid, slip))
            mid ^= 1
        clocks.append(items)
    sums, broken = error_sums(clocks)
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        for items in clocks:
            parts = ["S %d" % len(items)]
            for i, q, tag, item_mid, slip in items:
                parts.append("%04x %04x %d %d %d" % (i & 0xFFFF, q & 0xFFFF, tag, item_mid, slip))
            handle.write(" ".join(parts) + "\n")
        handle.write("E\n")
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(dict(sums=sums, broken=broken), handle)
    print("gen: %d clocks, %d error sums expected, %d on-time items after a broken alternation" % (
        CLOCKS, len(sums), broken))


if __name__ == "__main__":
    main()
