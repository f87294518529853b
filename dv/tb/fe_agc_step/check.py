#!/usr/bin/env python3
"""AGC recovery after lasting level steps, no relearning on short bursts, loops held while tagged"""

import argparse
import json
import os
import sys

import numpy as np

POWER_TOL = 0.10
WINDOW = 4096
HOLD_MARGIN = 8
EVENT_SLACK = 64
DROP_DETECT = 1024


def unpack(words, lanes):
    out = np.zeros((len(words), lanes), np.int64)
    for row, word in enumerate(words):
        for lane in range(lanes):
            part = (word >> (16 * lane)) & 0xFFFF
            out[row, lane] = part - (1 << 16) if part >= 1 << 15 else part
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "info.json")) as handle:
        info = json.load(handle)
    lanes = info["lanes"]
    marks = info["marks"]
    target = info["target"]
    relearn = info["relearn"]
    bound = info["bound"]
    failures = []

    # Read the per-clock dump
    rows = []
    with open(os.path.join(args.out, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            rows.append([int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                         int(fields[4], 16), int(fields[5])] + [int(v, 16) for v in fields[6:14]])
    print("check: %d clocks read" % len(rows), flush=True)
    cnt = np.array([row[1] for row in rows])
    tags = np.array([row[2] for row in rows])
    events = np.array([row[5] for row in rows])
    states = np.array([row[6:14] for row in rows], dtype=np.int64)
    out_rows = np.nonzero(cnt > 0)[0]
    z_i = unpack([rows[r][3] for r in out_rows], lanes).reshape(-1).astype(np.float64)
    z_q = unpack([rows[r][4] for r in out_rows], lanes).reshape(-1).astype(np.float64)
    z_tag = np.array([[tags[r] >> lane & 1 for lane in range(lanes)] for r in out_rows]).reshape(-1)
    sample = np.arange(len(z_i)) - info["guard_pre"]

    # Input sample of the latest output sample at every clock
    taken = np.full(len(rows), -1 - info["guard_pre"], dtype=np.int64)
    taken[out_rows] = sample[lanes - 1::lanes]
    taken = np.maximum.accumulate(taken)

    def power(first, last):
        chosen = (sample >= first) & (sample < last)
        untagged = chosen & (z_tag == 0)
        if untagged.sum() < (last - first) // 2:
            return None, int(chosen.sum() - untagged.sum())
        value = np.mean(z_i[untagged] ** 2 + z_q[untagged] ** 2) / 65536.0
        return float(value), int(chosen.sum() - untagged.sum())

    def expect_power(what, first, last):
        value, tagged = power(first, last)
        if value is None:
            failures.append("%s: samples %d to %d are mostly tagged" % (what, first, last))
            return
        print("check: %s, output power %.1f over samples %d to %d (%d tagged), target %d" % (
            what, value, first, last, tagged, target), flush=True)
        if abs(value / target - 1) > POWER_TOL:
            failures.append("%s: output power %.1f is not within 10%% of %d" % (what, value, target))

    def state_at(index, sample_index):
        row = int(np.searchsorted(taken, sample_index))
        return states[min(row, len(states) - 1), index]

    # Settled level and the short bursts
    settle = marks["settle"]
    expect_power("settled", settle[1] - WINDOW, settle[1])
    for burst, after in (("clip", "after_clip"), ("impulse", "after_impulse")):
        first, last = marks[burst]
        gain_before = state_at(4, first - 64)
        gain_after = state_at(4, last + 64)
        print("check: %s burst of %d samples, AGC_GAIN %08x before and %08x after" % (
            burst, last - first, gain_before, gain_after), flush=True)
        expect_power("after the %s burst" % burst, last + 64, last + 64 + WINDOW)

    # Relearn events, exactly one, in the lasting rise
    up = marks["step_up"]
    event_rows = np.nonzero(events > 0)[0]
    event_samples = [int(taken[r]) for r in event_rows]
    print("check: relearn events at input samples %s" % event_samples, flush=True)
    expected_at = up[0] + relearn
    if len(event_rows) != 1:
        failures.append("%d relearn events, expected exactly one" % len(event_rows))
    elif abs(event_samples[0] - expected_at) > EVENT_SLACK:
        failures.append("relearn event at sample %d, expected near %d" % (event_samples[0],
                                                                          expected_at))
    active = np.nonzero((states[:, 7] >> 2) & 1)[0]
    if len(active):
        first_active = int(taken[active[0]])
        last_active = int(taken[active[-1]])
        print("check: RELEARN_ACT from sample %d to %d" % (first_active, last_active), flush=True)
        if first_active < up[0] or last_active > up[0] + relearn + bound:
            failures.append("RELEARN_ACT outside the lasting rise")
    else:
        failures.append("RELEARN_ACT never set")

    # Recovery within the bound after each lasting step
    def settle_time(first, last):
        start = first
        while start + WINDOW <= last:
            value, _ = power(start, start + WINDOW)
            if value is not None and abs(value / target - 1) <= POWER_TOL:
                return start + WINDOW - first
            start += WINDOW // 4
        return None

    for name in ("step_up", "step_down"):
        first, last = marks[name]
        print("check: %s, 4,096-sample output power within 10%% of the target %s samples after "
              "the step" % (name, settle_time(first, last)), flush=True)
    expect_power("lasting rise of 20 dB", up[0] + relearn + bound - WINDOW, up[0] + relearn + bound)
    expect_power("lasting rise, hold", up[1] - WINDOW, up[1])
    down = marks["step_down"]
    expect_power("lasting drop of 20 dB", down[0] + bound - WINDOW, down[0] + bound)
    expect_power("lasting drop, hold", down[1] - WINDOW, down[1])
    _, tagged = power(down[0] + 64, down[1])
    if tagged:
        failures.append("lasting drop above DROP_LEVEL: %d samples tagged" % tagged)

    # A lasting dropout stays tagged and held once the short-term power has fallen
    drop = marks["dropout"]
    detect = drop[0] + DROP_DETECT
    chosen = (sample >= detect) & (sample < drop[1])
    untagged = int(chosen.sum() - z_tag[chosen].sum())
    print("check: lasting dropout of %d samples, %d untagged" % (drop[1] - drop[0], untagged),
          flush=True)
    if untagged:
        failures.append("lasting dropout: %d samples left untagged" % untagged)
    for index, name in ((4, "AGC_GAIN"), (5, "AGC_PWR")):
        if state_at(index, detect) != state_at(index, drop[1] - 64):
            failures.append("lasting dropout: %s moved" % name)

    # Loop states hold on tagged groups, AGC_PWR too unless relearning
    group_tagged = tags[out_rows] != 0
    runs = []
    index = 0
    while index < len(out_rows):
        if group_tagged[index]:
            first = index
            while index < len(out_rows) and group_tagged[index]:
                index += 1
            runs.append((out_rows[first], out_rows[index - 1], index - first))
        index += 1
    held = 0
    for first_row, last_row, length in runs:
        if length < 4 * HOLD_MARGIN:
            continue
        span = slice(first_row + HOLD_MARGIN, last_row + 1)
        moved = np.any(states[span, :5] != states[first_row + HOLD_MARGIN, :5], axis=0)
        relearning = bool(((states[span, 7] >> 2) & 1).any())
        pwr_moved = bool(np.any(states[span, 5] != states[first_row + HOLD_MARGIN, 5]))
        print("check: tagged run of %d groups at clocks %d to %d, relearning %d" % (
            length, first_row, last_row, relearning), flush=True)
        if moved.any():
            failures.append("states %s moved during the tagged run at clocks %d to %d" % (
                np.nonzero(moved)[0].tolist(), first_row, last_row))
        if pwr_moved and not relearning:
            failures.append("AGC_PWR moved during the tagged run at clocks %d to %d" % (
                first_row, last_row))
        held += 1
    if held < 4:
        failures.append("expected four long tagged runs, found %d" % held)

    for failure in failures:
        print("FAIL: " + failure)
    if failures:
        print("TEST FAILED: %d checks" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
