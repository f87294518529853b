#!/usr/bin/env python3
"""Compare interpolator output with the bit-exact model and count strobe patterns."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_common"))
import strlib  # noqa: E402

LATENCY = 15
LEAD_CLOCKS = 10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res = strlib.Result(os.path.join(args.out, "out.txt"))
    meta = strlib.load_json(os.path.join(args.out, "meta.json"))
    x_i = np.load(os.path.join(args.out, "smp_i.npy"))
    x_q = np.load(os.path.join(args.out, "smp_q.npy"))
    x_t = np.load(os.path.join(args.out, "smp_t.npy"))
    failures = []
    per_clock = set()
    boundary_both = boundary_none = 0
    latencies = set()
    names = [m["name"] for m in meta] + ["end"]
    for index, m in enumerate(meta):
        start = res.mark_clock(m["name"])
        end = res.mark_clock(names[index + 1])
        got = res.between(start, end)
        strobes = strlib.nco_open_loop(m["n"], m["step"], m["recip"], m["phase"], m["force"],
                                       m["mu_value"])
        s = np.array([st[0] for st in strobes], dtype=np.int64) + m["start"]
        mu = np.array([st[1] for st in strobes], dtype=np.int64)
        mid = np.array([st[2] for st in strobes], dtype=np.int64)
        slip = np.array([st[3] for st in strobes], dtype=np.int64)
        taps = [s - 3, s - 2, s - 1, s]
        exp_i = strlib.farrow(*(x_i[t] for t in taps), mu)
        exp_q = strlib.farrow(*(x_q[t] for t in taps), mu)
        exp_t = np.zeros(len(s), dtype=np.int64)
        for t in taps:
            exp_t |= x_t[t]
        if len(got) != len(s):
            failures.append("%s: %d items, model %d" % (m["name"], len(got), len(s)))
            continue
        bad = ((got[:, 2] != exp_i) | (got[:, 3] != exp_q) | (got[:, 4] != exp_t) |
               (got[:, 5] != mid) | (got[:, 6] != slip))
        if bad.any():
            first = int(np.argmax(bad))
            failures.append("%s: %d of %d items differ, first at item %d: got %s, model %s" % (
                m["name"], int(bad.sum()), len(s), first, got[first, 2:].tolist(),
                [int(exp_i[first]), int(exp_q[first]), int(exp_t[first]), int(mid[first]),
                 int(slip[first])]))
        print("check: %s, %d items, %d skips, %d mismatches" % (
            m["name"], len(s), int((slip == strlib.SLIP_SKIP).sum()), int(bad.sum())))

        # Check the latency from sample to item
        clock_of = []
        port = start + LEAD_CLOCKS
        for count in m["counts"]:
            clock_of += [port] * count
            port += 1
        clock_of = np.array(clock_of, dtype=np.int64)
        latency = set((got[:, 0] - clock_of[s - m["start"]]).tolist())
        latencies |= latency

        # Count strobes per clock and across clock boundaries
        strobe_set = set((s - m["start"]).tolist())
        pos = 0
        last_strobe = None
        for count in m["counts"]:
            if count == 0:
                continue
            in_clock = [p in strobe_set for p in range(pos, pos + count)]
            per_clock.add(sum(in_clock))
            if last_strobe is not None:
                if last_strobe and in_clock[0]:
                    boundary_both += 1
                if not last_strobe and not in_clock[0]:
                    boundary_none += 1
            last_strobe = in_clock[-1]
            pos += count

    print("check: strobes per clock seen %s, boundary with two %d, with none %d" % (
        sorted(per_clock), boundary_both, boundary_none))
    print("check: latency from sample to item %s clocks" % sorted(latencies))
    if latencies != {LATENCY}:
        failures.append("latency %s, specified %d clocks" % (sorted(latencies), LATENCY))
    for need in (0, 1, args.lanes):
        if need not in per_clock:
            failures.append("no clock with %d strobes" % need)
    if boundary_both == 0 or boundary_none == 0:
        failures.append("clock boundary cases not both covered")
    strlib.finish(failures)


if __name__ == "__main__":
    main()
