#!/usr/bin/env python3
"""Item streams that drive the timing loop's kick, increment and integrator to their clamps."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import str as timing_model  # noqa: E402

IDLE_CLOCKS = 12
# Phases as (KP_SHIFT, KI_SHIFT, ACQ_KP, ACQ_KI, STEP, clocks, error sign or 0 for random, amplitude)
PHASES = [
    (10, 20, 0, 0, 0x4000_0000, 300, 0, "moderate"),
    (0, 0, -1, 0, 0x6C00_0000, 150, 1, "large"),
    (0, 0, 0, 0, 0x1000_0000, 150, -1, "large"),
    (10, 14, 0, 0, 0x4000_0000, 160, 1, "moderate"),
    (4, 10, 0, -2, 0x4000_0000, 300, 0, "large"),
    (10, 14, 0, 0, 0x4000_0000, 300, -1, "moderate"),
    (10, 20, 0, 1, 0x4000_0000, 300, 0, "moderate"),
]
AMPLITUDE = {"moderate": (1000, 8000), "large": (16000, 32767)}


def symbols(rng, count, sign, amplitude, last):
    """On-time and midpoint items whose Gardner errors all have the given sign."""
    lo, hi = AMPLITUDE[amplitude]
    items = []
    for _ in range(count):
        want = sign if sign else int(rng.choice([-1, 1]))
        on = []
        mid = []
        for part in range(2):
            value = -int(np.sign(last[part]) or 1) * int(rng.integers(lo, hi + 1))
            mid.append(want * int(np.sign(value - last[part])) * int(rng.integers(lo, hi + 1)))
            on.append(value)
        items.append((mid[0], mid[1], 0, 1, 0))
        items.append((on[0], on[1], 0, 0, 0))
        last = on
    return items, last


def error_sums(clocks, history):
    """Error sum of every clock with a usable symbol, by the rule of the design section.

    history holds the last two items before the clocks and is updated in place.
    """
    sums = []
    for line, items in clocks:
        total = None
        for item in items:
            i, q, tag, mid, slip = item
            if not mid and len(history) >= 2:
                prev, middle = history[-2], history[-1]
                if middle[3] and not prev[3] and not (tag or middle[2] or prev[2] or slip):
                    value = middle[0] * (i - prev[0]) + middle[1] * (q - prev[1])
                    total = value if total is None else total + value
            history[:] = (history + [item])[-2:]
        if total is not None:
            sums.append((line, total))
    return sums


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lanes = args.lanes
    lines = []
    clocks = []
    steps = []
    expected = []
    integrator = 0
    last = [1, 1]
    history = []
    line = 0
    for kp, ki, acq_kp, acq_ki, step, count, sign, amplitude in PHASES:
        lines.append("G %d %d %d %d %08x" % (kp, ki, acq_kp & 15, acq_ki & 15, step))
        kp_use, ki_use = max(0, kp + acq_kp), max(0, ki + acq_ki)
        phase = []
        items, last = symbols(rng, count * lanes // 2 + 1, sign, amplitude, last)
        pos = 0
        while pos < len(items):
            take = int(rng.integers(0, lanes + 1)) if rng.random() < 0.3 else lanes
            phase.append((line, items[pos:pos + take]))
            pos += take
            line += 1

        # Let the errors in flight leave before the shifts change
        for _ in range(IDLE_CLOCKS):
            phase.append((line, []))
            line += 1
        for index, chunk in phase:
            lines.append("S %d" % len(chunk) + "".join(
                " %04x %04x %d %d %d" % (i & 0xFFFF, q & 0xFFFF, tag, mid, slip)
                for i, q, tag, mid, slip in chunk))
            steps.append(step)
        clocks += phase

        # Loop filter of the model on every error sum of the phase
        for at, total in error_sums(phase, history):
            inc = (total << 16) >> ki_use
            before = integrator
            kick, integrator, _ = timing_model.loop_update(total, integrator, step, kp_use, ki_use)
            expected.append(dict(line=at, total=total, kick=kick, integrator=integrator,
                                 before=before, inc=inc))
        print("gen: shifts %d and %d in use, STEP %08x, %d clocks, integrator ends at %d" % (
            kp_use, ki_use, step, len(phase), integrator), flush=True)
    lines.append("E")
    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "expected.json"), "w") as handle:
        json.dump(dict(sums=expected, steps=steps), handle)
    print("gen: %d clocks, %d error sums" % (len(steps), len(expected)))


if __name__ == "__main__":
    main()
