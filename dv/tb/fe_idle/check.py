#!/usr/bin/env python3
"""fe_input_idle of every clock against the model."""

import argparse
import os

import numpy as np


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", default=None)
    args = parser.parse_args()
    expected = np.load(os.path.join(args.out, "expected.npy")).astype(bool)
    got = np.loadtxt(os.path.join(args.out, "idle.txt"), dtype=np.int64, ndmin=1).astype(bool)
    print("comparing %d clocks, %d idle in the model, %d in the RTL" % (
        len(expected), int(expected.sum()), int(got.sum())), flush=True)
    if len(got) != len(expected):
        print("TEST FAILED: %d clocks recorded, %d driven" % (len(got), len(expected)))
        raise SystemExit(1)
    bad = np.nonzero(got != expected)[0]
    if len(bad):
        print("TEST FAILED: %d clocks differ, first at clock %d (RTL %d, model %d)" % (
            len(bad), bad[0], got[bad[0]], expected[bad[0]]))
        raise SystemExit(1)
    rises = int(np.sum(expected[1:] & ~expected[:-1]) + expected[0])
    print("%d idle episodes match the model clock for clock" % rises)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
