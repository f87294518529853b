#!/usr/bin/env python3
"""Open-loop NCO and forced-interval runs for the bit-exact interpolator test."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_common"))
import strlib  # noqa: E402

SCENARIOS = [
    # name, step, mu_force, mu_value, count mode, sample range
    ("sps213", 2.0 / 2.13, 0, 0, "random", 32767),
    ("sps3", 2.0 / 3.0, 0, 0, "full", 12000),
    ("sps8", 0.25, 0, 0, "sparse", 32767),
    ("overrun", 1.07, 0, 0, "full", 12000),
    ("force0", 1.0, 1, 0, "random", 32767),
    ("forcemax", 1.0, 1, 0x7FFF, "full", 32767),
    ("forcemid", 1.0, 1, 0x4D2B, "random", 20000),
    ("sps4", 0.5, 0, 0, "random", 8000),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), args.lanes)
    all_i, all_q, all_t = [], [], []
    meta = []
    stim.idle(8)
    prime = np.zeros(8, dtype=np.int64)
    stim.samples(prime, prime, prime, [1] * 8)
    all_i.append(prime)
    all_q.append(prime)
    all_t.append(prime)
    for name, step_real, force, mu_value, mode, amp in SCENARIOS:
        n = 1200 if args.lanes == 1 else 2400
        step = int(round(step_real * strlib.ONE))
        recip = int(round(1.0 / step_real * (1 << 13)))
        phase = int(rng.integers(0, 1 << 16))
        print("gen: %s step 0x%08x recip 0x%04x phase 0x%04x, %d samples" %
              (name, step, recip, phase, n))
        stim.idle(40)
        stim.mark(name)
        stim.cfg(strlib.cfg_words(step=step, recip=recip, open_loop=1, mu_force=force,
                                  mu_value=mu_value, phase_init=phase))
        stim.idle(4)
        stim.ctl(strlib.CTL_RESTART)
        stim.idle(6)
        i = rng.integers(-amp - 1, amp + 1, n)
        q = rng.integers(-amp - 1, amp + 1, n)
        t = (rng.random(n) < 0.01).astype(int)
        counts = strlib.counts_for(n, args.lanes, rng, mode)
        meta.append(dict(name=name, step=step, recip=recip, phase=phase, force=force,
                         mu_value=mu_value, start=len(np.concatenate(all_i)) if all_i else 0,
                         n=n, counts=counts))
        stim.samples(i, q, t, counts)
        all_i.append(i)
        all_q.append(q)
        all_t.append(t)
    stim.idle(40)
    stim.mark("end")
    stim.close()
    np.save(os.path.join(args.out, "smp_i.npy"), np.concatenate(all_i))
    np.save(os.path.join(args.out, "smp_q.npy"), np.concatenate(all_q))
    np.save(os.path.join(args.out, "smp_t.npy"), np.concatenate(all_t))
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    main()
