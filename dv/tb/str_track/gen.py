#!/usr/bin/env python3
"""Closed-loop acquisition and tracking runs, and runs at exactly two samples per symbol."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_common"))
import strlib  # noqa: E402

# kind, samples per symbol, clock offset in ppm, Es/N0 in dB, symbols, input pattern
RUNS = [
    ("track", 2.13, -100, 30.0, 5000, "full"),
    ("track", 2.13, 100, 30.0, 5000, "full"),
    ("track", 3.0, -100, 30.0, 5000, "random"),
    ("track", 3.0, 100, 30.0, 5000, "random"),
    ("track", 4.0, -100, 30.0, 5000, "full"),
    ("track", 4.0, 100, 30.0, 5000, "full"),
    ("track", 8.0, -100, 30.0, 5000, "sparse"),
    ("track", 8.0, 100, 30.0, 5000, "sparse"),
    ("sps2", 2.0, 500, 15.0, 16000, "full"),
    ("sps2", 2.0, 100, 15.0, 16000, "full"),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    # Draw the clock pattern apart from the waveform, so both builds see one waveform
    pattern_rng = np.random.default_rng(args.seed + 2000)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), args.lanes)
    meta = []
    stim.idle(8)
    for kind, sps, ppm, esn0, count, mode in RUNS:
        name = "%s_%gsps_%+dppm" % (kind, sps, ppm)
        period = sps / (1.0 + ppm * 1e-6)
        offset = float(rng.uniform(0, sps)) + 16 * sps
        symbols = strlib.qpsk(count, rng)
        n = int((count - 24) * period)
        i, q = strlib.matched_signal(symbols, n, period, offset, esn0_db=esn0, rng=rng)
        step, recip = strlib.step_for(sps)
        kp, ki = strlib.gains_for(sps)
        phase = int(rng.integers(0, 1 << 16))
        print("gen: %s, timing offset %.3f samples, %d samples, kp %d ki %d" %
              (name, offset, n, kp, ki))
        stim.idle(48)
        stim.mark(name)
        stim.cfg(strlib.cfg_words(step=step, recip=recip, kp_shift=kp, ki_shift=ki,
                                  phase_init=phase))
        stim.idle(4)
        stim.ctl(strlib.CTL_RESTART)
        stim.idle(4)
        stim.samples(i, q, np.zeros(n, dtype=int),
                     strlib.counts_for(n, args.lanes, pattern_rng, mode))
        np.save(os.path.join(args.out, name + ".npy"), symbols)
        meta.append(dict(name=name, kind=kind, sps=sps, ppm=ppm))
    stim.idle(48)
    stim.mark("end")
    stim.close()
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    main()
