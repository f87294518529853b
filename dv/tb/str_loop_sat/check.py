#!/usr/bin/env python3
"""Kick, integrator, frequency and step of the timing loop against the model, through the clamps."""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import str as timing_model  # noqa: E402

LATENCIES = range(1, 13)
LIMIT = timing_model.INTEGRATOR_LIMIT
KICK = timing_model.KICK_LIMIT


def read_rows(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            if not parts:
                continue
            if parts[0] != "O" or len(parts) != 6:
                raise SystemExit("TEST FAILED: unparsed line: " + text.strip())
            rows.append(tuple(int(v) for v in parts[1:]))
    return rows


def held(rows, sums, latency, key, column):
    """Rows on which a held value differs from the model, with the value set at line + latency."""
    value = 0
    at = {s["line"] + latency: key(s) for s in sums}
    bad = []
    for row in rows:
        value = at.get(row[0], value)
        if row[column] != value:
            bad.append(row[0])
    return bad


def pulsed(rows, sums, latency):
    """Rows on which the kick differs from the model, zero in clocks without an error sum."""
    at = {s["line"] + latency: s["kick"] for s in sums}
    return [row[0] for row in rows if row[1] != at.get(row[0], 0)]


def fit(name, candidates, failures):
    good = [latency for latency, bad in candidates if not bad]
    if len(good) != 1:
        first = min(candidates, key=lambda item: len(item[1]))
        failures.append("%s: %d latencies fit, best leaves %d clocks wrong from line %s" % (
            name, len(good), len(first[1]), first[1][:1]))
        return None
    print("check: %s matches the model on every clock at a latency of %d clocks" % (name, good[0]))
    return good[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "expected.json")) as handle:
        expected = json.load(handle)
    sums, steps = expected["sums"], expected["steps"]
    rows = read_rows(os.path.join(args.out, "out.txt"))
    failures = []
    if len(rows) != len(steps):
        failures.append("%d clocks recorded, %d played" % (len(rows), len(steps)))

    # Count the clamp cases the stream reached
    cases = {
        "kick at the top": sum(s["kick"] == KICK - 1 for s in sums),
        "kick at the bottom": sum(s["kick"] == -KICK for s in sums),
        "increment beyond twice the range, up": sum(s["inc"] >= 2 * LIMIT for s in sums),
        "increment beyond twice the range, down": sum(s["inc"] < -2 * LIMIT for s in sums),
        "integrator at the top": sum(s["integrator"] == LIMIT - 1 for s in sums),
        "integrator at the bottom": sum(s["integrator"] == -LIMIT for s in sums),
        "rail to rail in one update": sum(
            abs(s["integrator"] - s["before"]) == 2 * LIMIT - 1 for s in sums),
        "off the top rail": sum(s["before"] == LIMIT - 1 and s["integrator"] < LIMIT - 1
                                for s in sums),
        "off the bottom rail": sum(s["before"] == -LIMIT and s["integrator"] > -LIMIT
                                   for s in sums),
    }
    for name, count in cases.items():
        print("check: %d error sums with the %s" % (count, name))
        if count == 0:
            failures.append("the stream never reached the " + name)

    # Outputs against the model, each at one fixed latency
    fit("kick", [(d, pulsed(rows, sums, d)) for d in LATENCIES], failures)
    fit("ERROR", [(d, held(rows, sums, d, lambda s: s["total"] >> 4, 4)) for d in LATENCIES],
        failures)
    freq = fit("FREQ", [(d, held(rows, sums, d, lambda s: s["integrator"] >> 8, 2))
                        for d in LATENCIES], failures)
    if freq is not None:
        value = 0
        at = {s["line"] + freq: s["integrator"] >> 8 for s in sums}
        frequency = []
        for row in rows:
            value = at.get(row[0], value)
            frequency.append(value)
        candidates = []
        for d in range(0, 5):
            bad = []
            for n, row in enumerate(rows):
                if n < 16 or len(set(steps[n - 16:n + 1])) != 1:
                    continue
                want = max(timing_model.STEP_MIN, min(timing_model.STEP_MAX,
                                                      steps[n] + frequency[n - d]))
                if row[3] != want:
                    bad.append(row[0])
            candidates.append((d, bad))
        fit("STEP_NOW", candidates, failures)
        clamped = sum(row[3] in (timing_model.STEP_MIN, timing_model.STEP_MAX) for row in rows)
        print("check: STEP_NOW at a clamp on %d clocks" % clamped)
    for text in failures:
        print("TEST FAILED: " + text)
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
