#!/usr/bin/env python3
"""Front-end loop convergence, residuals and hold across tagged bursts"""

import argparse
import json
import os
import sys

import numpy as np

TARGET_TOL = 0.02
STATE_TOL = 0.01
HOLD_MARGIN = 8
SMOOTH = 256


def signed(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << 31, values - (1 << 32), values)


def unpack(words, lanes):
    out = np.zeros((len(words), lanes), np.int64)
    for row, word in enumerate(words):
        for lane in range(lanes):
            part = (word >> (16 * lane)) & 0xFFFF
            out[row, lane] = part - (1 << 16) if part >= 1 << 15 else part
    return out


def settle_time(trace, samples, settled, band):
    """First sample after which the smoothed trace stays inside the band."""
    # average over the previous SMOOTH points only, so the end of the trace is not padded
    total = np.concatenate([[0.0], np.cumsum(np.asarray(trace, dtype=np.float64))])
    index = np.arange(len(trace))
    first = np.maximum(index + 1 - SMOOTH, 0)
    smooth = (total[index + 1] - total[first]) / (index + 1 - first)
    outside = np.nonzero(np.abs(smooth - settled) > band)[0]
    if len(outside) == 0:
        return int(samples[0])
    last = outside[-1]
    return int(samples[min(last + 1, len(samples) - 1)])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "info.json")) as handle:
        info = json.load(handle)
    lanes = info["lanes"]
    cfg = info["cfg"]
    failures = []

    # Read the per-clock dump
    rows = []
    with open(os.path.join(args.out, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            rows.append([int(fields[0]), int(fields[1]), int(fields[2]), int(fields[3], 16),
                         int(fields[4], 16), int(fields[5], 16)] + [int(v, 16) for v in fields[6:14]])
    clock = np.array([row[0] for row in rows])
    rst_n = np.array([row[1] for row in rows])
    cnt = np.array([row[2] for row in rows])
    tags = np.array([row[3] for row in rows])
    out_i = unpack([row[4] for row in rows], lanes)
    out_q = unpack([row[5] for row in rows], lanes)
    states = np.array([row[6:14] for row in rows], dtype=np.int64)
    dc_i = signed(states[:, 0]) / 65536.0
    dc_q = signed(states[:, 1]) / 65536.0
    iq_gain = signed(states[:, 2]) / float(1 << 30)
    iq_phase = signed(states[:, 3]) / float(1 << 30)
    agc_pwr = states[:, 5]

    # Map clocks to input samples taken so far
    group_clock = np.array(info["group_clock"])
    taken = np.searchsorted(group_clock, clock, side="right") * lanes
    live = rst_n == 1

    # Output samples in order, before the final reset
    out_rows = np.nonzero((cnt > 0) & live)[0]
    z_i = out_i[out_rows].reshape(-1)
    z_q = out_q[out_rows].reshape(-1)
    z_tag = np.array([[tags[row] >> lane & 1 for lane in range(lanes)] for row in out_rows]).reshape(-1)
    pre = min(cfg["GUARD_PRE"], 64)
    sample_of_output = np.arange(len(z_i)) - pre

    marks = info["marks"]
    start, end = marks["converge"]
    window = (taken >= start + 3 * (end - start) // 4) & (taken < end) & live
    expected = info["expected"]
    model = info["model_settled"]

    # Settled states against the analytic values and the model
    results = {}
    checks = (
        ("DC_I", dc_i, expected["dc_i"] / 65536.0, model[0] / 65536.0, STATE_TOL * abs(expected["dc_i"] / 65536.0)),
        ("DC_Q", dc_q, expected["dc_q"] / 65536.0, model[1] / 65536.0, STATE_TOL * abs(expected["dc_q"] / 65536.0)),
        ("IQ_GAIN", iq_gain, expected["iq_gain"] / (1 << 30), model[2] / (1 << 30),
         STATE_TOL * expected["iq_gain"] / (1 << 30)),
        ("IQ_PHASE", iq_phase, expected["iq_phase"] / (1 << 30), model[3] / (1 << 30), STATE_TOL),
    )
    converge = (taken >= start) & (taken < end) & live
    for name, trace, analytic, modelled, band in checks:
        settled = float(trace[window].mean())
        time = settle_time(trace[converge], taken[converge], settled, band)
        results[name] = (settled, time)
        print("%-8s settled %.5f, analytic %.5f, model %.5f, band %.5f, within band after %d samples" % (
            name, settled, analytic, modelled, band, time), flush=True)
        if abs(settled - analytic) > band:
            failures.append("%s settled %.5f is outside %.5f of the analytic %.5f" % (name, settled, band, analytic))
        if abs(settled - modelled) > band:
            failures.append("%s settled %.5f is outside %.5f of the model %.5f" % (name, settled, band, modelled))
        if time > start + 3 * (end - start) // 4:
            failures.append("%s did not settle in the first three quarters of the run" % name)

    # Output power and IQ residuals at the end of the convergence segment
    def output_window(first, last):
        chosen = (sample_of_output >= first) & (sample_of_output < last) & (z_tag == 0)
        return z_i[chosen].astype(np.float64), z_q[chosen].astype(np.float64)

    values_i, values_q = output_window(end - (end - start) // 4, end)
    power = float(np.mean(values_i ** 2 + values_q ** 2) / 65536.0)
    ratio = float(np.mean(values_q ** 2) / np.mean(values_i ** 2))
    corr = float(np.mean(values_i * values_q) / np.sqrt(np.mean(values_i ** 2) * np.mean(values_q ** 2)))
    mean_i = float(np.mean(values_i) / np.sqrt(np.mean(values_i ** 2)))
    mean_q = float(np.mean(values_q) / np.sqrt(np.mean(values_q ** 2)))
    target = cfg["AGC_TARGET"]
    print("output power %.1f (target %d), Q/I power ratio %.4f, IQ correlation %.4f, DC %.4f %.4f of RMS" % (
        power, target, ratio, corr, mean_i, mean_q), flush=True)
    if abs(power / target - 1) > TARGET_TOL:
        failures.append("output power %.1f is not within 2%% of %d" % (power, target))
    if abs(ratio - 1) > STATE_TOL or abs(corr) > STATE_TOL:
        failures.append("IQ residual: power ratio %.4f, correlation %.4f" % (ratio, corr))
    if abs(mean_i) > STATE_TOL or abs(mean_q) > STATE_TOL:
        failures.append("DC residual %.4f %.4f of RMS" % (mean_i, mean_q))

    # AGC convergence time from the smoothed output power
    chosen = (sample_of_output >= start) & (sample_of_output < end)
    inst = (z_i[chosen].astype(np.float64) ** 2 + z_q[chosen].astype(np.float64) ** 2) / 65536.0
    agc_time = settle_time(inst, sample_of_output[chosen], target, TARGET_TOL * target)
    print("AGC output power within 2%% after %d samples" % agc_time, flush=True)

    # Loop states hold while the delay-line output is tagged
    group_tagged = np.array([tags[row] != 0 for row in out_rows])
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
        moved = np.any(states[span, :6] != states[first_row + HOLD_MARGIN, :6], axis=0)
        if moved.any():
            failures.append("states %s moved during the tagged run at clocks %d to %d" % (
                np.nonzero(moved)[0].tolist(), clock[first_row], clock[last_row]))
        held += 1
        print("tagged run of %d groups at clocks %d to %d: states held" % (length, clock[first_row], clock[last_row]),
              flush=True)
    if held < 2:
        failures.append("expected the dropout and the clip burst to give long tagged runs, found %d" % held)

    # Recovery after the bursts
    tail_start, tail_end = marks["tail"]
    values_i, values_q = output_window(tail_end - 4096, tail_end)
    power_tail = float(np.mean(values_i ** 2 + values_q ** 2) / 65536.0)
    print("output power after the bursts %.1f" % power_tail, flush=True)
    if abs(power_tail / target - 1) > TARGET_TOL:
        failures.append("output power after the bursts %.1f is not within 2%% of %d" % (power_tail, target))
    tail = (taken >= tail_end - 4096) & (taken < tail_end) & live
    for name, trace, analytic, modelled, band in checks:
        value = float(trace[tail].mean())
        if abs(value - results[name][0]) > band:
            failures.append("%s after the bursts %.5f left the band around %.5f" % (name, value, results[name][0]))

    if failures:
        for failure in failures:
            print("FAIL: " + failure)
        print("TEST FAILED: %d checks" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
