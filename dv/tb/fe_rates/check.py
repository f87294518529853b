#!/usr/bin/env python3
"""Front-end loop scaling against the model, and loop wander on APSK at low rates"""

import argparse
import json
import os
import sys

import numpy as np

# Step responses: state trajectories against the model, as a share of the step
TRACK_TOL = 0.08
# The model applies every update to the next group, while the block's loops act on input groups
# 12 clocks and GUARD_PRE samples later, so a state is compared with the model's range over a window
# of that many groups either side
LAG_CLOCKS = 16
# DC time constant against 2^(DC_SHIFT + stages) samples
TAU_TOL = 0.15
# Wander limits on APSK at the reset settings (rms over the second half of each run)
DC_WANDER = 0.04
IQ_WANDER = 0.006
AGC_WANDER = 0.015
# Mean states against their settled values, over a window shorter than the IQ time constants
DC_MEAN_TOL = 0.06
IQ_MEAN_TOL = 0.02
# Model against the block, wander ratio
WANDER_RATIO = (0.9, 1.1)


def signed(values):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 1 << 31, values - (1 << 32), values)


def read_dump(path):
    clocks, rst, cnt, evt, state_clock, states = [], [], [], [], [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            clocks.append(int(fields[0]))
            rst.append(int(fields[1]))
            cnt.append(int(fields[2]))
            evt.append(int(fields[3]))
            if len(fields) > 4:
                state_clock.append(int(fields[0]))
                states.append([int(v, 16) for v in fields[4:10]])
    return (np.array(clocks), np.array(rst), np.array(cnt), np.array(evt), np.array(state_clock),
            np.array(states, dtype=np.int64))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "info.json")) as handle:
        info = json.load(handle)
    lanes = info["lanes"]
    clock, rst, cnt, evt, state_clock, states = read_dump(os.path.join(args.out, "dump.txt"))
    failures = []

    # Scale the states to DC codes, IQ factors and AGC gain
    def scaled(raw):
        out = np.zeros(raw.shape, np.float64)
        out[:, 0] = signed(raw[:, 0]) / 65536.0 / 16.0
        out[:, 1] = signed(raw[:, 1]) / 65536.0 / 16.0
        out[:, 2] = signed(raw[:, 2]) / float(1 << 30)
        out[:, 3] = signed(raw[:, 3]) / float(1 << 30)
        out[:, 4] = raw[:, 4] / float(1 << 24)
        out[:, 5] = raw[:, 5]
        return out

    names = ("DC_I", "DC_Q", "IQ_GAIN", "IQ_PHASE", "AGC_GAIN")
    for number, meta in enumerate(info["sections"]):
        model = scaled(np.load(os.path.join(args.out, "model_%d.npy" % number)))
        first, last = meta["first_clock"], meta["last_clock"]
        inside = (clock >= first) & (clock < last) & (rst == 1)
        out_clock = clock[inside & (cnt > 0)]

        # Output groups taken before each dumped state, which is the model index it follows
        rows = np.nonzero((state_clock >= first) & (state_clock < last))[0]
        done = np.searchsorted(out_clock, state_clock[rows], side="left")
        keep = done > 0
        rows = rows[keep]
        index = np.minimum(done[keep] - 1, len(model) - 1)
        block = scaled(states[rows])
        follows = model[index]
        samples = index * lanes
        scale = meta["scale"]
        label = "section %d (%s, DEC_STAGES %d" % (number, meta["kind"], meta["stages"])
        if meta["kind"] == "apsk":
            label += ", %.0f samples per symbol" % meta["sps"]
        label += ")"
        print(label, flush=True)
        settled = meta["settled"]
        target = (settled["dc_i"] / 65536.0 / 16.0, settled["dc_q"] / 65536.0 / 16.0,
                  settled["iq_gain"] / float(1 << 30), settled["iq_phase"] / float(1 << 30))

        if meta["kind"] == "step":
            # Trajectories against the model's range over the lag window, over the loop part
            loop = samples < meta["loop"]
            lag = LAG_CLOCKS + meta["cfg"]["GUARD_PRE"] // lanes
            for column, name in enumerate(names):
                final = follows[loop][-1, column]
                start = follows[loop][0, column]
                span = max(abs(final - start), 1e-9)
                low = np.array([model[max(k - lag, 0):k + lag + 1, column].min() for k in index[loop]])
                high = np.array([model[max(k - lag, 0):k + lag + 1, column].max() for k in index[loop]])
                error = float(np.max(np.maximum(low - block[loop, column],
                                                block[loop, column] - high)))
                print("  %-8s block against model: largest difference %.4f of the step" % (
                    name, error / span), flush=True)
                if error > TRACK_TOL * span:
                    failures.append("%s %s leaves the model by %.4f of its step" % (label, name,
                                                                                   error / span))

            # DC time constant from the first crossing of 1 - 1/e of the settled value
            tau = float(1 << (meta["cfg"]["DC_SHIFT"] + scale))
            guard = meta["cfg"]["GUARD_PRE"]
            crossed = np.nonzero(block[loop, 0] >= (1 - np.exp(-1)) * target[0])[0]
            measured = float(samples[loop][crossed[0]] - guard) if len(crossed) else float("inf")
            print("  DC_I time constant %.0f samples, expected %.0f" % (measured, tau), flush=True)
            if abs(measured / tau - 1) > TAU_TOL:
                failures.append("%s DC time constant %.0f is not within %.0f%% of %.0f" % (
                    label, measured, 100 * TAU_TOL, tau))

            # First relearn event at the model's output group
            events = np.nonzero(inside & (evt > 0))[0]
            if len(events) == 0:
                failures.append("%s gave no relearn event" % label)
            else:
                group = int(np.count_nonzero(out_clock < clock[events[0]])) - 1
                burst = meta["burst"]
                length = group * lanes - guard - burst[0]
                print("  relearn at output group %d (%d samples into the burst), model %d" % (
                    group, length, meta["relearn_group"]), flush=True)
                if abs(group - meta["relearn_group"]) > 1:
                    failures.append("%s relearns at output group %d, the model at %d" % (
                        label, group, meta["relearn_group"]))
                if meta["relearn_group"] < 0:
                    failures.append("%s: the model never relearns" % label)
            continue

        # Modulated runs: wander over the second half against the limits and the model
        half = samples >= samples[-1] // 2
        rms = meta["rms"]
        wander = {}
        for source, values in (("block", block[half]), ("model", follows[half])):
            wander[source] = (
                float(np.sqrt(np.var(values[:, 0]) + np.var(values[:, 1])) / rms),
                float(np.std(values[:, 2]) / np.mean(values[:, 2])),
                float(np.std(values[:, 3])),
                float(np.std(values[:, 4]) / np.mean(values[:, 4])),
            )
        limits = (DC_WANDER, IQ_WANDER, IQ_WANDER, AGC_WANDER)
        for column, name in enumerate(("DC", "IQ_GAIN", "IQ_PHASE", "AGC_GAIN")):
            got = wander["block"][column]
            modelled = wander["model"][column]
            print("  %-8s wander %.5f (model %.5f, limit %.5f)" % (name, got, modelled,
                                                                   limits[column]), flush=True)
            if meta["unscaled"]:
                # The DC and IQ limits must tell unscaled loops apart. Over this short window the
                # AGC wander does not, and the fast loops' lag parts block and model, so neither
                # is checked here.
                if name != "AGC_GAIN" and got <= limits[column]:
                    failures.append("%s %s wander %.5f of unscaled loops is within the limit" % (
                        label, name, got))
                continue
            if got > limits[column]:
                failures.append("%s %s wanders by %.5f, over %.5f" % (label, name, got,
                                                                      limits[column]))
            if not WANDER_RATIO[0] * modelled <= got <= WANDER_RATIO[1] * modelled:
                failures.append("%s %s wander %.5f is not near the model's %.5f" % (
                    label, name, got, modelled))
        if meta["unscaled"]:
            continue
        means = block[half].mean(axis=0)
        print("  means: DC %.2f %.2f (set %.2f %.2f), IQ gain %.4f (%.4f), phase %.4f (%.4f)" % (
            means[0], means[1], target[0], target[1], means[2], target[2], means[3], target[3]),
            flush=True)
        if max(abs(means[0] - target[0]), abs(means[1] - target[1])) > DC_MEAN_TOL * rms:
            failures.append("%s DC settles at %.2f %.2f, not near %.2f %.2f" % (
                label, means[0], means[1], target[0], target[1]))
        if abs(means[2] / target[2] - 1) > IQ_MEAN_TOL or abs(means[3] - target[3]) > IQ_MEAN_TOL / 2:
            failures.append("%s IQ settles at %.4f %.4f, not near %.4f %.4f" % (
                label, means[2], means[3], target[2], target[3]))

    if failures:
        for failure in failures:
            print("FAIL: " + failure)
        print("TEST FAILED: %d checks" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
