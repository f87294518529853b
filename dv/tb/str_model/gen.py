#!/usr/bin/env python3
"""Timing-recovery samples and expected T/2 items with the loop open."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import str as strm  # noqa: E402

CFG_RESET = (0x40000000, 0xA14E2000, 0x00608000, 0x00001020)
OPEN_LOOP_BIT = 32 + 26
MU_FORCE_BIT = 32 + 27


def config(step, recip, mu_value=None):
    words = list(CFG_RESET)
    words[0] = step
    words[1] = (words[1] & ~0xFFFF) | recip | (1 << 26)
    if mu_value is not None:
        words[1] |= 1 << 27
        words[2] = (words[2] & ~0x7FFF) | mu_value
    return sum(w << (32 * k) for k, w in enumerate(words))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed + 13 * lanes)

    segments = [
        ("forced mu, one item per sample", 0x40000000, 0x2000, 0),
        ("forced mu at the top", 0x40000000, 0x2000, strm.MU_MAX),
        ("forced mu random", 0x40000000, 0x2000, int(rng.integers(0, strm.MU_MAX + 1))),
        ("2.37 samples per symbol", strm.step_for(2.37), strm.recip_for(2.37), None),
        ("3 samples per symbol", strm.step_for(3.0), strm.recip_for(3.0), None),
        ("8 samples per symbol", strm.step_for(8.0), strm.recip_for(8.0), None),
        ("overrun near 2 samples per symbol", 0x41000000, strm.recip_for(1.97), None),
        ("more overruns than skips can wait", 0x58000000, strm.recip_for(1.45), None),
    ]
    inputs = []
    expected = []
    items = 0
    skips = 0
    for name, step, recip, mu in segments:
        model = strm.OpenLoop(step, recip, mu)
        inputs.append((1 << 143) | (config(step, recip, mu) << 4))
        expected.append(1 << 63)
        clocks = 700 if lanes == 4 else 1500
        full = rng.random() < 0.5
        for clock in range(clocks):
            count = lanes if (full or rng.random() < 0.5) else int(rng.integers(0, lanes + 1))
            if rng.random() < 0.1:
                amp = 32767
                values = rng.choice([-32768, 32767], (2, count))
            else:
                amp = int(rng.choice([200, 4000, 20000]))
                values = rng.integers(-amp, amp + 1, (2, count))
            tags = rng.random(count) < 0.03
            samples = [(int(values[0, k]), int(values[1, k]), bool(tags[k])) for k in range(count)]
            word = count
            for k, (i, q, tag) in enumerate(samples):
                word |= (i & 0xFFFF) << (4 + 16 * k)
                word |= (q & 0xFFFF) << (68 + 16 * k)
                word |= int(tag) << (132 + k)
            inputs.append(word)
            for it in model.clock(samples):
                expected.append((it.i & 0xFFFF) | ((it.q & 0xFFFF) << 16) | (int(it.tag) << 32)
                                | (int(it.mid) << 33) | (it.slip << 34) | (int(it.known) << 36)
                                | (it.clock << 40))
                items += 1
                skips += it.slip == strm.SLIP_SKIP
        print("segment: %s, %d clocks" % (name, clocks))
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "in.hex"), "w") as handle:
        for word in inputs:
            handle.write("%036x\n" % word)
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for word in expected:
            handle.write("%016x\n" % word)
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d\n" % (len(inputs), len(expected)))
    print("wrote %d input clocks, %d items, %d skip codes" % (len(inputs), items, skips))
    return 0


if __name__ == "__main__":
    sys.exit(main())
