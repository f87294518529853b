#!/usr/bin/env python3
"""Clean signals at an unreachable LOCK_ON above a reachable LOCK_OFF, and at the reset thresholds."""

import argparse
import importlib.util
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
import strlib  # noqa: E402

# name, samples per symbol, clock offset in ppm, symbols, LOCK_ON, LOCK_OFF, lock expected
RUNS = [
    ("high_on", 4.0, 50, 6000, 255, 8, False),
    ("reset_on", 4.0, -50, 6000, 23, 8, True),
    ("high_on_fast", 2.13, 100, 6000, 255, 8, False),
]


def load_events_gen():
    """The signal and register helpers of the timing event test."""
    path = os.path.join(HERE, "..", "str_events", "gen.py")
    spec = importlib.util.spec_from_file_location("str_events_gen", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    events = load_events_gen()
    rng = np.random.default_rng(args.seed)
    pattern_rng = np.random.default_rng(args.seed + 2000)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), args.lanes)
    meta = []
    stim.idle(8)

    # Play each run after a restart with its own thresholds
    for name, sps, ppm, count, lock_on, lock_off, locks in RUNS:
        print("gen: %s, %g samples per symbol, LOCK_ON %d, LOCK_OFF %d" % (
            name, sps, lock_on, lock_off), flush=True)
        _, i, q, _ = events.signal(rng, sps, ppm, count)
        values = events.start(stim, rng, name, sps, lock_on=lock_on, lock_off=lock_off)
        events.send(stim, pattern_rng, args.lanes, i, q, np.zeros(len(i), dtype=int), "full")
        meta.append(dict(name=name, locks=locks, **values))

    stim.idle(48)
    stim.mark("end")
    stim.close()
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    main()
