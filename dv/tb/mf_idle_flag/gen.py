#!/usr/bin/env python3
"""Stimulus of the filter's input-idle flag test: sample runs at several rates, stops with the flag
rising before, at and after the drain of the filter, stops resumed before the drain, a flag that
falls and rises again within one stop, and stops too short to raise it."""

import argparse
import os
import sys

import numpy as np

# Shortest wait from the last sample to the flag, as the front end's timeout of 64 clocks gives it
IDLE_UNIT = 64


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(7000 + args.seed)
    lanes = args.lanes
    lines = []

    def run(clocks, rate):
        """Samples at a mean rate of rate * LANES per clock, as decimation would give them."""
        for _ in range(clocks):
            if rate >= 1.0:
                count = lanes
            else:
                count = int(rng.binomial(lanes, rate))
            lines.append((count, 0))

    def stop(length, idle):
        """A stop of length clocks, with the flag high in the clocks of the list idle."""
        high = set(idle)
        for clock in range(length):
            lines.append((0, 1 if clock in high else 0))

    def held(rise, fall):
        return range(rise, fall)

    # Directed stops at the full rate: rise long before, around and after the drain
    print("gen: directed stops", flush=True)
    run(3000, 1.0)
    stop(3000, held(1500, 2990))
    for rise in (IDLE_UNIT, 150, 250, 400, 500, 560, 600, 650, 700, 900):
        run(1500 + int(rng.integers(0, 300)), 1.0)
        stop(rise + 1200, held(rise, rise + 1195))

    # Resumed just after the rise, before the filter has drained, with a one-clock flag
    print("gen: stops resumed before the drain", flush=True)
    for length in (IDLE_UNIT + 1, IDLE_UNIT + 20, 120, 300):
        run(1500 + int(rng.integers(0, 300)), 1.0)
        stop(length, held(IDLE_UNIT, min(length, IDLE_UNIT + 1) if length == IDLE_UNIT + 1
                          else length - 5))

    # The same at a reduced rate, where the block after the resume can take the very next slot
    for length in range(66, 90):
        run(1000 + int(rng.integers(0, 300)), 0.9)
        stop(length, held(IDLE_UNIT, length - 1))

    # A flag that falls and rises again within one stop, as a FRONT commit can make it
    print("gen: flag cleared and raised again within a stop", flush=True)
    for second in (70, 300, 900):
        run(1500, 1.0)
        stop(second + 1500, list(held(IDLE_UNIT, 68)) + list(held(second, second + 1400)))

    # Stops too short for the flag
    print("gen: stops without the flag", flush=True)
    for length in (1, 10, 63):
        run(700, 1.0)
        stop(length, ())

    # Random rates, stop lengths and flag times
    print("gen: random stops", flush=True)
    for _ in range(40):
        rate = float(rng.choice([1.0, 0.5, 0.25, 0.125, 0.8]))
        run(int(rng.integers(200, 4000)), rate)
        rise = int(rng.integers(IDLE_UNIT, 1500))
        length = rise + int(rng.integers(1, 1500))
        stop(length, held(rise, length - int(rng.integers(0, 8))))
    run(3000, 1.0)
    stop(3000, held(IDLE_UNIT, 2990))

    with open(os.path.join(args.out, "stim.txt"), "w") as handle:
        for count, idle in lines:
            handle.write("%d %d\n" % (count, idle))
    print("gen: %d clocks" % len(lines), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
