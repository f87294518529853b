#!/usr/bin/env python3
"""Stimulus for the SQNR sweep: nine roll-off and oversampling cases at full rate."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mf_common"))
import mfsim  # noqa: E402

CASES = [(a, s) for a in (0.05, 0.2, 0.35) for s in (2, 4, 8)]
BLOCKS = 20
RMS = 4096


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    stim = mfsim.Stim(args.lanes)
    inputs = []
    for alpha, sps in CASES:
        print("gen: case alpha %.2f, %d samples per symbol" % (alpha, sps))
        x = mfsim.shaped_qpsk(rng, alpha, sps, BLOCKS * mfsim.HOP, RMS)
        stim.reset()
        stim.load(mfsim.rrc_taps(alpha, sps))
        stim.commit()
        stim.wait(300)
        stim.beats(x, np.zeros(len(x), int), mfsim.counts_for_rate(args.lanes, args.lanes, 1, len(x)))
        stim.wait(200 + 256 // args.lanes * 3)
        inputs.append(x)
    stim.end(500)
    stim.write(os.path.join(args.out, "stim.txt"))
    np.save(os.path.join(args.out, "inputs.npy"), np.array(inputs))
    print("gen: wrote %d cases" % len(CASES))


if __name__ == "__main__":
    main()
