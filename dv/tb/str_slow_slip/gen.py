#!/usr/bin/env python3
"""Slow timing slips and excursions from symbol-clock steps, at 2.13 samples per symbol."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
sys.path.insert(0, os.path.join(HERE, "..", "str_events"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import strlib  # noqa: E402

# name, data, roll-off, Es/N0 in dB, samples per symbol, clock offset before and after the step in
# ppm. At roll-off 0.05 a step of 400 ppm exceeds the hold range of the tracking loop, so the timing
# slides slowly through the half-symbol point before the integrator catches up. The step from -500 to
# +500 ppm stays within the supported offsets.
RUNS = [
    ("slip_20", "qpsk", 0.05, 20.0, 2.13, 0, 400),
    ("slip_10", "qpsk", 0.05, 10.0, 2.13, 0, 400),
    ("range_30", "32apsk", 0.35, 30.0, 2.13, -500, 500),
]
SYMBOLS = 16000
STEP_AT = 5000


def apsk32(n, rng):
    from pkd_model import waveform
    points = waveform.default_constellation(waveform.MOD_32APSK)
    points = points / np.sqrt(np.mean(np.abs(points) ** 2))
    return points[rng.integers(0, len(points), n)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    pattern_rng = np.random.default_rng(args.seed + 2000)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), args.lanes)
    meta = []
    stim.idle(8)
    for name, data, beta, esn0, sps, before, after in RUNS:
        print("gen: %s, %s at roll-off %.2f, %.0f dB, %.2f samples per symbol, symbol clock "
              "%+d ppm, then %+d ppm" % (name, data, beta, esn0, sps, before, after), flush=True)
        draw = apsk32 if data == "32apsk" else strlib.qpsk
        symbols = draw(SYMBOLS, rng)
        offset = float(rng.uniform(0, sps)) + 16 * sps
        period = sps / (1.0 + before * 1e-6)
        start = offset + STEP_AT * period
        rate = 1.0 - (1.0 + before * 1e-6) / (1.0 + after * 1e-6)

        def delay(t):
            return np.where(t > start, (t - start) * rate, 0.0)

        n = int((SYMBOLS - 24) * period * (1 - 2 * abs(rate)))
        i, q = strlib.matched_signal(symbols, n, period, offset, beta=beta, esn0_db=esn0, rng=rng,
                                     delay=delay)
        step, recip = strlib.step_for(sps)
        kp, ki = strlib.gains_for(sps)
        values = strlib.cfg_values(step=step, recip=recip, kp_shift=kp, ki_shift=ki,
                                   phase_init=int(rng.integers(0, 1 << 16)))
        stim.idle(48)
        stim.mark(name)
        stim.cfg(strlib.cfg_words(**values))
        stim.idle(4)
        stim.ctl(strlib.CTL_RESTART)
        stim.idle(4)
        stim.samples(i, q, np.zeros(len(i), dtype=int), strlib.counts_for(len(i), args.lanes,
                                                                          pattern_rng, "full"))
        np.save(os.path.join(args.out, name + ".npy"), symbols)
        meta.append(dict(name=name, data=data, beta=beta, esn0=esn0, sps=sps, before=before,
                         after=after, **values))
    stim.idle(48)
    stim.mark("end")
    stim.close()
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    main()
