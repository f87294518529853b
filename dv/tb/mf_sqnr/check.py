#!/usr/bin/env python3
"""SQNR of the filter output against NumPy and SciPy float64 filtering."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mf_common"))
import mfsim  # noqa: E402
from gen import CASES  # noqa: E402

TARGET_DB = 45.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    inputs = np.load(os.path.join(args.out, "inputs.npy"))
    segments = mfsim.parse_log(os.path.join(args.out, "mf_log.txt"))[1:]
    if len(segments) != len(CASES):
        print("TEST FAILED: %d segments logged, %d expected" % (len(segments), len(CASES)))
        sys.exit(1)
    rows = []
    failed = []
    for (alpha, sps), x, seg in zip(CASES, inputs, segments):
        got = np.array([o[1] + 1j * o[2] for o in seg["out"]])
        if len(got) != len(x):
            failed.append("alpha %.2f sps %d: %d outputs for %d inputs" % (alpha, sps, len(got), len(x)))
            continue
        ref = mfsim.reference(x, [mfsim.rrc_taps(alpha, sps)], [0])
        db = mfsim.sqnr_db(ref, got)
        rows.append((alpha, sps, db))
        print("check: paths %d, roll-off %.2f, %d samples per symbol: SQNR %.1f dB" % (2 * args.lanes, alpha, sps, db))
        if db < TARGET_DB:
            failed.append("alpha %.2f sps %d: %.1f dB" % (alpha, sps, db))
    with open(os.path.join(args.out, "mf_sqnr_results.txt"), "w") as handle:
        handle.write("paths roll_off samples_per_symbol sqnr_db\n")
        for alpha, sps, db in rows:
            handle.write("%d %.2f %d %.1f\n" % (2 * args.lanes, alpha, sps, db))
    if failed:
        print("TEST FAILED: " + "; ".join(failed))
        sys.exit(1)
    print("check: minimum SQNR %.1f dB over %d cases" % (min(r[2] for r in rows), len(rows)))
    print("TEST PASSED")


if __name__ == "__main__":
    main()
