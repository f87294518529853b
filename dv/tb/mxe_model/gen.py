#!/usr/bin/env python3
"""Matrix engine jobs, operands and expected accumulators from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import mxe  # noqa: E402

ROWS = 32
WORDS = 256


def complex_ints(rng, shape, low, high, extreme):
    """Random complex integers with a share of values at the range ends."""
    def part():
        values = rng.integers(low, high + 1, shape)
        ends = rng.random(shape) < extreme
        return np.where(ends, np.where(rng.random(shape) < 0.5, low, high), values)
    return part() + 1j * part()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 77 * args.lanes)
    cols = 4 * args.lanes

    # Weight banks, symmetric INT8
    weights = complex_ints(rng, (2, WORDS, ROWS), -127, 127, 0.2)
    weights[1, 0:64] = -127 + 127j

    jobs = []

    def add(k, n, hid=0, gap=0, reset=False, bank=None, base=None, acts=None):
        bank = int(rng.integers(0, 2)) if bank is None else bank
        base = int(rng.integers(0, WORDS - k + 1)) if base is None else base
        wcnt = int(rng.integers(1, cols + 1))
        word = mxe.pack_job(
            SLOT=int(rng.integers(0, 2)), LAYER=int(rng.integers(0, 4)), BANK=bank, K=k, N=n,
            SRC_HID=hid, SRC_BUF=int(rng.integers(0, 2)), DST_BUF=int(rng.integers(0, 2)),
            LAST=int(rng.integers(0, 2)), CLOSE=int(rng.integers(0, 2)), WCNT=wcnt,
            WMASK=int(rng.integers(0, 1 << cols)), WBASE=base)
        if acts is None:
            acts = complex_ints(rng, (k, cols), -128, 127, 0.2)
        real, imag = mxe.dot(weights[bank, base:base + k], acts)
        jobs.append({"word": word, "gap": gap, "reset": reset, "acts": acts,
                     "real": real[:n], "imag": imag[:n], "k": k, "n": n})

    # Reference schedule back to back, twice
    print("jobs: reference schedule")
    for _ in range(2):
        for k, n, hid in ((48, 32, 0), (48, 32, 0), (32, 32, 1), (32, 32, 1), (32, 16, 1),
                          (32, 16, 1)):
            add(k, n, hid)

    # Largest dot product, both signs
    print("jobs: full-scale dot products")
    add(64, 32, bank=1, base=0, acts=np.full((64, cols), -128 - 128j))
    add(64, 32, bank=1, base=0, acts=np.full((64, cols), 127 + 127j), gap=3)

    # Short jobs after long ones force the engine to wait
    print("jobs: waits, extremes of K and N")
    for k, n in ((64, 32), (1, 32), (1, 1), (2, 32), (64, 1), (1, 1), (5, 30), (3, 3)):
        add(k, n, hid=int(k <= ROWS and rng.random() < 0.5))

    # Random jobs with random gaps
    print("jobs: random")
    for index in range(60):
        hid = int(rng.random() < 0.4)
        k = int(rng.integers(1, (ROWS if hid else 64) + 1))
        n = int(rng.integers(1, ROWS + 1))
        gap = 0 if rng.random() < 0.6 else int(rng.integers(1, 40))
        add(k, n, hid, gap, reset=(index == 40))

    for n_job, job in enumerate(jobs):
        if job["reset"]:
            print("reset under traffic before job %d" % n_job)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "wt.hex"), "w") as handle:
        for bank in range(2):
            for word in range(WORDS):
                handle.write("%0128x\n" % mxe.pack_complex(weights[bank, word]))
    with open(os.path.join(args.out, "jobs.hex"), "w") as handle:
        for job in jobs:
            handle.write("%020x\n" % (job["word"] | (job["gap"] << 56) | (int(job["reset"]) << 64)
                                      | (job["k"] << 66) | (job["n"] << 74)))
    act_lines = 0
    exp_lines = 0
    with open(os.path.join(args.out, "act.hex"), "w") as handle:
        for job in jobs:
            for k in range(job["k"]):
                handle.write("%064x\n" % mxe.pack_complex(job["acts"][k]))
                act_lines += 1
    mask = (1 << 32) - 1
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for job in jobs:
            for r in range(job["n"]):
                word = 0
                for c in range(cols):
                    word |= (int(job["real"][r, c]) & mask) << (32 * c)
                    word |= (int(job["imag"][r, c]) & mask) << (32 * (cols + c))
                handle.write("%0256x\n" % word)
                exp_lines += 1
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(jobs), act_lines, exp_lines))
    peak = max(int(np.max(np.abs(j["real"]))) for j in jobs)
    print("wrote %d jobs, %d activation rows, %d drained rows, largest |acc| %d"
          % (len(jobs), act_lines, exp_lines, peak))
    return 0


if __name__ == "__main__":
    sys.exit(main())
