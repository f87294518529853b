#!/usr/bin/env python3
"""Injected timing steps, loop hold over a tagged burst, lock thresholds and reset under traffic."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import strlib  # noqa: E402
from pkd_model import waveform  # noqa: E402

# name, samples per symbol, clock offset in ppm, symbols, input pattern
STEP_RUNS = [
    ("step", 4.0, 50, 9000, "random"),
    ("step_fast", 2.13, -100, 9000, "full"),
    ("step_slow", 8.0, 100, 9000, "sparse"),
]
# The same steps on 32APSK at the top rate, whose decisions fail at small timing errors
APSK_RUN = ("step_apsk", 2.13, 100, 9000, "full")


def apsk32(n, rng):
    points = waveform.default_constellation(waveform.MOD_32APSK)
    points = points / np.sqrt(np.mean(np.abs(points) ** 2))
    return points[rng.integers(0, len(points), n)]


def signal(rng, sps, ppm, count, esn0=30.0, draw=strlib.qpsk):
    period = sps / (1.0 + ppm * 1e-6)
    offset = float(rng.uniform(0, sps)) + 16 * sps
    symbols = draw(count, rng)
    n = int((count - 24) * period)
    i, q = strlib.matched_signal(symbols, n, period, offset, esn0_db=esn0, rng=rng)
    return symbols, i, q, period


def start(stim, rng, name, sps, **fields):
    step, recip = strlib.step_for(sps)
    kp, ki = strlib.gains_for(sps)
    values = dict(step=step, recip=recip, kp_shift=kp, ki_shift=ki,
                  phase_init=int(rng.integers(0, 1 << 16)))
    values.update(fields)
    values = strlib.cfg_values(**values)
    stim.idle(48)
    stim.mark(name)
    stim.cfg(strlib.cfg_words(**values))
    stim.idle(4)
    stim.ctl(strlib.CTL_RESTART)
    stim.idle(4)
    return values


def send(stim, pattern_rng, lanes, i, q, t, mode):
    stim.samples(i, q, t, strlib.counts_for(len(i), lanes, pattern_rng, mode))


def step_run(stim, rng, pattern_rng, lanes, out, meta, name, sps, ppm, count, pattern, draw):
    print("gen: injected steps at %g samples per symbol (%s)" % (sps, name))
    symbols, i, q, period = signal(rng, sps, ppm, count, draw=draw)
    values = start(stim, rng, name, sps)
    t = np.zeros(len(i), dtype=int)
    cut1, cut2 = int(count * 0.45 * period), int(count * 0.72 * period)
    send(stim, pattern_rng, lanes, i[:cut1], q[:cut1], t[:cut1], pattern)
    stim.mark(name + "_skip")
    stim.ctl(strlib.CTL_STEP_SKIP)
    send(stim, pattern_rng, lanes, i[cut1:cut2], q[cut1:cut2], t[cut1:cut2], pattern)
    stim.mark(name + "_insert")
    stim.ctl(strlib.CTL_STEP_INSERT)
    send(stim, pattern_rng, lanes, i[cut2:], q[cut2:], t[cut2:], pattern)
    np.save(os.path.join(out, name + ".npy"), symbols)
    meta.append(dict(name=name, kind="step", data="32apsk" if draw is apsk32 else "qpsk",
                     **values))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    # Draw the clock pattern apart from the waveform, so both builds see one waveform
    pattern_rng = np.random.default_rng(args.seed + 2000)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), lanes)
    meta = []
    stim.idle(8)

    # Inject one-symbol steps, first a skip then an insert, at the lowest, a middle and the highest
    # rate per sample
    for name, sps, ppm, count, pattern in STEP_RUNS:
        step_run(stim, rng, pattern_rng, lanes, args.out, meta, name, sps, ppm, count, pattern,
                 strlib.qpsk)

    # Replace 2000 samples by a tagged burst of large noise
    print("gen: tagged burst at 3 samples per symbol")
    symbols, i, q, period = signal(rng, 3.0, 100, 8000)
    values = start(stim, rng, "hold", 3.0)
    t = np.zeros(len(i), dtype=int)
    b0, b1 = int(4000 * period), int(4000 * period) + 2000
    i[b0:b1] = rng.integers(-24000, 24000, b1 - b0)
    q[b0:b1] = rng.integers(-24000, 24000, b1 - b0)
    t[b0:b1] = 1
    send(stim, pattern_rng, lanes, i[:b0 + 256], q[:b0 + 256], t[:b0 + 256], "full")
    stim.mark("burst_in")
    send(stim, pattern_rng, lanes, i[b0 + 256:b1], q[b0 + 256:b1], t[b0 + 256:b1], "full")
    stim.mark("burst_out")
    send(stim, pattern_rng, lanes, i[b1:], q[b1:], t[b1:], "full")
    np.save(os.path.join(args.out, "hold.npy"), symbols)
    meta.append(dict(name="hold", kind="hold", **values))

    # Lock threshold that a clean signal cannot reach
    print("gen: unreachable lock threshold")
    symbols, i, q, period = signal(rng, 4.0, -100, 4000)
    values = start(stim, rng, "nolock", 4.0, lock_on=255, lock_off=254)
    send(stim, pattern_rng, lanes, i, q, np.zeros(len(i), dtype=int), "full")
    meta.append(dict(name="nolock", kind="nolock", **values))

    # Lock on a signal, then lose it on noise alone
    print("gen: signal then noise")
    symbols, i, q, period = signal(rng, 2.5, 0, 4000)
    values = start(stim, rng, "unlock", 2.5, lock_span=7, lock_avg=3, lock_on=32, lock_off=16)
    send(stim, pattern_rng, lanes, i, q, np.zeros(len(i), dtype=int), "full")
    stim.mark("noise")
    n = 8000
    noise_i = np.round(rng.standard_normal(n) * 5800).astype(np.int64)
    noise_q = np.round(rng.standard_normal(n) * 5800).astype(np.int64)
    send(stim, pattern_rng, lanes, noise_i, noise_q, np.zeros(n, dtype=int), "full")
    meta.append(dict(name="unlock", kind="unlock", **values))

    # Reset in the middle of traffic
    print("gen: reset under traffic at 4 samples per symbol")
    symbols, i, q, period = signal(rng, 4.0, 100, 9000)
    values = start(stim, rng, "reset", 4.0)
    t = np.zeros(len(i), dtype=int)
    cut = int(3000 * period)
    send(stim, pattern_rng, lanes, i[:cut], q[:cut], t[:cut], "random")
    stim.mark("reset_now")
    stim.reset(10)
    send(stim, pattern_rng, lanes, i[cut:], q[cut:], t[cut:], "random")
    np.save(os.path.join(args.out, "reset.npy"), symbols)
    meta.append(dict(name="reset", kind="reset", **values))

    # Draw the 32APSK run from a generator of its own, so the runs above keep their draws
    apsk_rng = np.random.default_rng(args.seed + 1000)
    step_run(stim, apsk_rng, pattern_rng, lanes, args.out, meta, *APSK_RUN, apsk32)

    stim.idle(48)
    stim.mark("end")
    stim.close()
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    main()
