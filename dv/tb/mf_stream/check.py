#!/usr/bin/env python3
"""Checks of the streaming test against NumPy and SciPy float64 filtering."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mf_common"))
import mfsim  # noqa: E402
from gen import FILTERS, SEGMENT_TAGS  # noqa: E402

TARGET_DB = 45.0
PEAK_LIMIT = 80


def check_segment(name, x, tags, seg, filters, complete, failures):
    got = np.array([o[1] + 1j * o[2] for o in seg["out"]])
    got_tags = np.array([o[3] for o in seg["out"]], bool)
    commits = [n // mfsim.HOP * mfsim.HOP for _, n in seg["commits"]]
    if len(commits) != len(filters):
        failures.append("%s: %d commits applied, %d expected" % (name, len(commits), len(filters)))
        return
    print("check: %s page swaps take effect at samples %s" % (name, commits))
    if complete and len(got) != len(x):
        failures.append("%s: %d outputs for %d inputs" % (name, len(got), len(x)))
        return
    if len(got) > len(x) or len(got) < mfsim.HOP:
        failures.append("%s: %d outputs for %d inputs" % (name, len(got), len(x)))
        return
    ref = mfsim.reference(x, filters, commits)[:len(got)]
    db = mfsim.sqnr_db(ref, got)
    worst = min(mfsim.sqnr_db(ref[b:b + mfsim.HOP], got[b:b + mfsim.HOP])
                for b in range(0, len(got) - mfsim.HOP + 1, mfsim.HOP))
    print("check: %s %d outputs, SQNR %.1f dB, worst block %.1f dB" % (name, len(got), db, worst))
    if worst < TARGET_DB:
        failures.append("%s: worst block SQNR %.1f dB" % (name, worst))
    expect = mfsim.widened_tags(tags, *seg["tag_cfg"])[:len(got)]
    bad = np.nonzero(expect != got_tags)[0]
    print("check: %s %d tagged outputs, %d tag mismatches" % (name, int(expect.sum()), len(bad)))
    if len(bad):
        failures.append("%s: tag mismatch at outputs %s" % (name, bad[:8].tolist()))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    data = np.load(os.path.join(args.out, "stream.npz"))
    segments = mfsim.parse_log(os.path.join(args.out, "mf_log.txt"))[1:]
    failures = []
    if len(segments) != 2:
        print("TEST FAILED: %d segments logged" % len(segments))
        sys.exit(1)
    taps = [mfsim.rrc_taps(a, s) for a, s in FILTERS]
    segments[0]["tag_cfg"] = SEGMENT_TAGS[0]
    segments[1]["tag_cfg"] = SEGMENT_TAGS[1]
    check_segment("before reset", data["x1"], data["t1"], segments[0], taps[:3], False, failures)
    check_segment("after reset", data["x2"], data["t2"], segments[1], taps[3:], True, failures)

    # Full-rate part: no gap and a constant latency
    seg = segments[0]
    in_cycles = np.concatenate([[c] * n for c, n in seg["inputs"]])
    out_cycles = np.array([o[0] for o in seg["out"]])
    full = int(data["full"])
    span = full - 2 * mfsim.HOP
    steps = np.diff(out_cycles[0:span:lanes])
    gaps = int(np.sum(steps != 1))
    print("check: full rate, %d output beats, %d gaps" % (len(steps) + 1, gaps))
    if gaps:
        failures.append("full rate output has %d gaps" % gaps)
    latency = out_cycles[:span] - in_cycles[:span]
    if latency.min() != latency.max():
        failures.append("full-rate latency varies from %d to %d clocks" % (latency.min(), latency.max()))
    print("check: full-rate latency %d clocks, %d samples" % (latency[0], latency[0] * lanes))
    with open(os.path.join(args.out, "mf_stream_results.txt"), "w") as handle:
        handle.write("paths %d latency_clocks %d latency_samples %d peak %s\n" %
                     (2 * lanes, latency[0], latency[0] * lanes, segments[1]["peak"]))

    # Output buffer occupancy
    peak = segments[1]["peak"]
    print("check: output buffer peak %s samples, overflow flag %s" % (peak, segments[1]["ovf"]))
    if peak is None or peak > PEAK_LIMIT or segments[1]["ovf"] != 0:
        failures.append("output buffer peak %s, overflow %s" % (peak, segments[1]["ovf"]))
    if failures:
        print("TEST FAILED: " + "; ".join(failures))
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
