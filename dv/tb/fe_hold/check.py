#!/usr/bin/env python3
"""Reference hold: DC and IQ states still over held groups, AGC running, settled states unbiased"""

import argparse
import json
import os
import sys

import numpy as np

# Clocks from a group on the ADC bus to its DC and IQ state change, and the AGC gain change
DC_VISIBLE = 13
IQ_VISIBLE = 15
AGC_VISIBLE = 16
STATE_TOL = 0.08
PHASE_TOL = 0.01


def signed(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << 31, values - (1 << 32), values)


def runs(flags):
    """Start and end (exclusive) of every run of True."""
    edges = np.diff(np.concatenate([[0], flags.astype(np.int8), [0]]))
    return list(zip(np.nonzero(edges == 1)[0], np.nonzero(edges == -1)[0]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "info.json")) as handle:
        info = json.load(handle)
    states = []
    with open(os.path.join(args.out, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            states.append([int(value, 16) for value in fields[1:7]])
    states = np.array(states, dtype=np.int64)
    dc_i, dc_q, iq_gain, iq_phase = (signed(states[:, k]) for k in range(4))
    agc_gain = states[:, 4]
    held = np.array(info["held"], bool)
    first = info["first_clock"]
    failures = []

    # No DC or IQ change from a held group, and the AGC keeps changing
    print("checking %d held runs" % len(runs(held)), flush=True)
    still = 0
    edges_still = 0
    agc_moves = 0
    for start, end in runs(held):
        for name, values, visible in (("DC_I", dc_i, DC_VISIBLE), ("DC_Q", dc_q, DC_VISIBLE),
                                      ("IQ_GAIN", iq_gain, IQ_VISIBLE),
                                      ("IQ_PHASE", iq_phase, IQ_VISIBLE)):
            # The dump row of a clock is written before that clock's register updates
            low = first + start + visible
            high = first + end + visible
            if high > len(values):
                continue
            if np.any(values[low:high] != values[low - 1]):
                failures.append("%s changed in the held run of groups %d to %d" % (name, start,
                                                                                 end - 1))
            still += 1
            # The groups either side of the run update, so the hold is exactly as long as driven
            if high < len(values) and values[high] == values[high - 1]:
                edges_still += 1
            if values[low - 1] == values[low - 2]:
                edges_still += 1
        low = first + start + AGC_VISIBLE
        high = first + end + AGC_VISIBLE
        if high <= len(agc_gain) and np.any(agc_gain[low:high] != agc_gain[low - 1]):
            agc_moves += 1
    print("states still over %d run windows, AGC gain moved in %d of %d runs" % (
        still, agc_moves, len(runs(held))), flush=True)
    print("%d of %d run edges without an update" % (edges_still, 2 * still), flush=True)
    if edges_still > 0.02 * 2 * still:
        failures.append("the hold does not end on the driven groups")
    if agc_moves < len(runs(held)) - 1:
        failures.append("AGC gain held in %d runs" % (len(runs(held)) - agc_moves))

    # Settled states against the impairment
    tail = len(dc_i) * 3 // 4
    measured = [dc_i[tail:].mean(), dc_q[tail:].mean(), iq_gain[tail:].mean(),
                iq_phase[tail:].mean()]
    expected = info["expected"]
    blind = info["settled"]["blind"]
    print("DC %.1f %.1f (expected %.1f %.1f), IQ gain %.4f phase %.4f (expected %.4f %.4f)" % (
        measured[0] / 65536, measured[1] / 65536, expected["dc_i"] / 65536,
        expected["dc_q"] / 65536, measured[2] / (1 << 30), measured[3] / (1 << 30),
        expected["iq_gain"] / (1 << 30), expected["iq_phase"] / (1 << 30)), flush=True)
    for index, name in enumerate(("dc_i", "dc_q")):
        if abs(measured[index] - expected[name]) > STATE_TOL * abs(expected[name]):
            failures.append("%s %.0f not within %.0f%% of %.0f" % (name, measured[index],
                                                                  100 * STATE_TOL,
                                                                  expected[name]))
    if abs(measured[2] - expected["iq_gain"]) > STATE_TOL * abs(expected["iq_gain"]):
        failures.append("IQ gain %.4f not within %.0f%%" % (measured[2] / (1 << 30),
                                                           100 * STATE_TOL))
    if abs(measured[3] - expected["iq_phase"]) > PHASE_TOL * (1 << 30):
        failures.append("IQ phase %.4f off by more than %.3f" % (measured[3] / (1 << 30),
                                                                PHASE_TOL))
    # Without the hold the same input must leave the states outside the limits
    blind_off = (abs(blind[0] - expected["dc_i"]) > STATE_TOL * abs(expected["dc_i"]) or
                 abs(blind[2] - expected["iq_gain"]) > STATE_TOL * abs(expected["iq_gain"]))
    print("model without the hold: dc %.1f, iq gain %.4f, outside the limits: %s" % (
        blind[0] / 65536, blind[2] / (1 << 30), blind_off), flush=True)
    if not blind_off:
        failures.append("the stimulus does not bias the blind loops")

    for failure in failures:
        print("FAIL: " + failure)
    print("TEST FAILED" if failures else "TEST PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
