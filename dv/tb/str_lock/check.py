#!/usr/bin/env python3
"""Lock gained and held with twice the margin on both thresholds, never gained on noise alone."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_common"))
import strlib  # noqa: E402

LOCK_SYMBOLS_MAX = 4096
MARGIN = 2.0
HELD_MIN = 10
NOISE_SPANS_MIN = 500


def spans_of(res, start, end):
    """Lock decisions in [start, end) as (clock, lock, metric in 1/256)."""
    out = []
    for row in res.stats:
        clock, why, spans, lock, s_on, s_mid = row[:6]
        if why != "span" or not start <= clock < end or s_mid == 0:
            continue
        out.append((clock, lock, 256.0 * (s_mid - s_on) / s_mid))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    res = strlib.Result(os.path.join(args.out, "out.txt"))
    meta = strlib.load_json(os.path.join(args.out, "meta.json"))
    names = [m["name"] for m in meta] + ["end"]
    failures = []
    for index, m in enumerate(meta):
        start = res.mark_clock(m["name"])
        end = res.mark_clock(names[index + 1])
        decisions = spans_of(res, start, end)
        rises = [c for c, v in res.locks if start <= c < end and v == 1]
        falls = [c for c, v in res.locks if start <= c < end and v == 0 and rises and c > rises[0]]
        if m["kind"] == "noise":
            peak = max((d[2] for d in decisions), default=0.0)
            print("check: %s, %d decisions, lock rises %d, largest metric %.1f, LOCK_ON %d is "
                  "%.2f times it" % (m["name"], len(decisions), len(rises), peak, m["lock_on"],
                                     m["lock_on"] / max(peak, 1e-9)), flush=True)
            if rises:
                failures.append("%s: lock gained on noise alone" % m["name"])
            if len(decisions) < NOISE_SPANS_MIN:
                failures.append("%s: only %d decisions" % (m["name"], len(decisions)))
            continue
        got = res.between(start, end)
        on = got[got[:, 5] == 0]
        if not rises:
            failures.append("%s: never locked" % m["name"])
            continue
        lock_symbols = int((on[:, 0] < rises[0]).sum())
        # The average still carries spans from before the loop settled for 2^LOCK_AVG decisions
        held = [d for d in decisions if d[0] > rises[0]]
        settled = held[1 << m["lock_avg"]:]
        low = min((d[2] for d in held), default=0.0)
        low_settled = min((d[2] for d in settled), default=0.0)
        print("check: %s, lock after %d symbols, %d decisions held, lowest metric %.1f is %.2f "
              "times LOCK_OFF %d, lowest settled metric %.1f is %.2f times LOCK_ON %d, %d losses" % (
                  m["name"], lock_symbols, len(held), low, low / m["lock_off"], m["lock_off"],
                  low_settled, low_settled / m["lock_on"], m["lock_on"], len(falls)), flush=True)
        slips = int((on[on[:, 0] > rises[0], 6] != 0).sum())
        after = on[on[:, 0] > rises[0]]
        print("check: %s, %d of %d on-time items after lock (%.4f) carry the timing erasure" % (
            m["name"], int(after[:, 4].sum()), len(after), after[:, 4].mean()), flush=True)
        if m.get("slips_checked"):
            print("check: %s, %d slip marks after lock" % (m["name"], slips), flush=True)
            if slips:
                failures.append("%s: %d slip marks after lock" % (m["name"], slips))
        if lock_symbols > LOCK_SYMBOLS_MAX:
            failures.append("%s: lock after %d symbols" % (m["name"], lock_symbols))
        if falls:
            failures.append("%s: lock lost %d times" % (m["name"], len(falls)))
        if len(settled) < HELD_MIN:
            failures.append("%s: only %d settled decisions after lock" % (m["name"], len(settled)))
        if low < MARGIN * m["lock_off"]:
            failures.append("%s: lowest metric %.1f is under %.0f times LOCK_OFF" % (
                m["name"], low, MARGIN))
        if low_settled < MARGIN * m["lock_on"]:
            failures.append("%s: lowest settled metric %.1f is under %.0f times LOCK_ON" % (
                m["name"], low_settled, MARGIN))
    strlib.finish(failures)


if __name__ == "__main__":
    main()
