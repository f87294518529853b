#!/usr/bin/env python3
"""AGC gain at both limits and its return, against the model."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import fe  # noqa: E402

TOP = 0xFFFFFFFF
LOADED = 0x01000000
SETTLED = 2000
GAIN_TOLERANCE = 0.02
POWER_TOLERANCE = 0.01
# Clocks from a sample at the port to the AGC update that it drives, with margin
LATENCY = 24
# Output power window and its bound, in samples from the end of the fall to the minimum gain or of a
# full-scale burst
WINDOW = 4096
RECOVERY = {"lift": 5120, "recover0": 5120, "recover7": 40960}
POWER_WITHIN = 0.1


def read_dump(path, lanes):
    gains, power = [], []
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            if len(parts) != 13:
                raise SystemExit("TEST FAILED: unparsed line: " + text.strip())
            count = int(parts[1])
            total = 0
            for part in (parts[3], parts[4]):
                word = int(part, 16)
                for lane in range(count):
                    value = (word >> (16 * lane)) & 0xFFFF
                    value -= (value & 0x8000) << 1
                    total += value * value
            gains.append(int(parts[9], 16))
            power.append((total, count))
    return np.array(gains, dtype=np.int64), power


def mean_power(power, first, last):
    total = sum(p[0] for p in power[first:last])
    count = sum(p[1] for p in power[first:last])
    return total / max(count, 1) / 65536.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    with open(os.path.join(args.out, "meta.json")) as handle:
        phases = {p["name"]: p for p in json.load(handle)}
    gains, power = read_dump(os.path.join(args.out, "dump.txt"), args.lanes)
    failures = []

    def span(name):
        p = phases[name]
        return p["first"], min(p["last"] + LATENCY, len(gains)), np.array(p["gains"], np.int64)

    # Rise to the top of the format and stay there
    first, last, model = span("rise")
    rtl = gains[first:phases["rise"]["last"]]
    at_top = np.flatnonzero(rtl == TOP)
    model_top = np.flatnonzero(model == TOP)
    print("check: rise, gain at 0xFFFFFFFF from clock %s of the phase (model %s)" % (
        at_top[0] if len(at_top) else None, model_top[0] if len(model_top) else None))
    if not len(at_top) or not len(model_top):
        failures.append("rise: the gain never reached the top of its format")
    elif not (rtl[at_top[0]:] == TOP).all():
        failures.append("rise: the gain left the top while the input stayed low")
    elif abs(int(at_top[0]) - int(model_top[0])) > 0.1 * model_top[0] + LATENCY:
        failures.append("rise: reached the top at clock %d, model at %d" % (at_top[0],
                                                                            model_top[0]))
    if len(at_top) and (np.diff(rtl[:at_top[0] + 1]) < 0).any():
        failures.append("rise: the gain fell on its way up")

    # Return from the top and the settled gain after a load
    for name in ("return", "load"):
        first, last, model = span(name)
        end = phases[name]["last"]
        rtl = gains[first:end]
        left = np.flatnonzero(rtl < TOP)
        settled = rtl[-SETTLED:].mean()
        expected = model[-SETTLED:].mean()
        got_power = mean_power(power, end - SETTLED + fe.LATENCY, end + fe.LATENCY)
        want_power = phases[name]["power"]
        print("check: %s, first below the top at clock %s, settled gain %.0f (model %.0f), "
              "output power %.1f (model %.1f, target %d)" % (
                  name, left[0] if len(left) else None, settled, expected, got_power,
                  want_power, phases[name]["target"]))
        if not len(left):
            failures.append("%s: the gain never left the top" % name)
        if abs(settled / expected - 1) > GAIN_TOLERANCE:
            failures.append("%s: settled gain %.0f, model %.0f" % (name, settled, expected))
        if abs(got_power / want_power - 1) > POWER_TOLERANCE:
            failures.append("%s: output power %.1f, model %.1f" % (name, got_power, want_power))
        if name == "load" and LOADED not in gains[first:first + 4]:
            failures.append("load: the loaded gain never appeared")

    # Fall with a zero target, to the minimum gain in the large build, and no wrap on the way. The
    # pipeline still holds errors of the last phase at first.
    first, _, model = span("fall")
    end = phases["fall"]["last"]
    rtl = gains[first:end]
    rises = int((np.diff(rtl[LATENCY:]) > 0).sum())
    bottom = np.flatnonzero(rtl == fe.AGC_GAIN_MIN)
    model_bottom = np.flatnonzero(model == fe.AGC_GAIN_MIN)
    print("check: fall, %d rises, gain %08x at the end, at the minimum from clock %s (model %s)" % (
        rises, rtl[-1], bottom[0] if len(bottom) else None,
        model_bottom[0] if len(model_bottom) else None))
    if rises:
        failures.append("fall: the gain rose %d times with a target of zero" % rises)
    if len(model_bottom) and not len(bottom):
        failures.append("fall: the model reached the minimum and the gain did not")
    elif len(bottom) and not (rtl[bottom[0]:] == fe.AGC_GAIN_MIN).all():
        failures.append("fall: the gain left the minimum")

    # A low input lifts the gain off the minimum at once
    first, _, _ = span("lift")
    rtl = gains[first:phases["lift"]["last"]]
    above = np.flatnonzero(rtl > fe.AGC_GAIN_MIN)
    print("check: lift, gain %08x at the start, above the minimum from clock %s of the phase" % (
        rtl[0], above[0] if len(above) else None))
    if rtl[0] != fe.AGC_GAIN_MIN:
        failures.append("lift: the gain did not start at the minimum")
    if not len(above) or above[0] > LATENCY:
        failures.append("lift: the gain did not leave the minimum within %d clocks" % LATENCY)

    # The gain never goes below the minimum
    low = np.flatnonzero(gains < fe.AGC_GAIN_MIN)
    print("check: lowest gain %08x, %d clocks below the minimum %08x" % (
        gains.min(), len(low), fe.AGC_GAIN_MIN))
    if len(low):
        failures.append("the gain was below the minimum from clock %d" % low[0])

    # Full-scale burst at a shift of 0, which drives the gain to the minimum
    first, _, model = span("burst0")
    rtl = gains[first:phases["burst0"]["last"]]
    bottom = np.flatnonzero(rtl == fe.AGC_GAIN_MIN)
    print("check: burst0, gain at the minimum from clock %s of the phase, %d clocks there, "
          "gain %08x at the end (model %08x)" % (bottom[0] if len(bottom) else None, len(bottom),
                                                 rtl[-1], model[-1]))
    if not len(bottom):
        failures.append("burst0: the gain never reached the minimum")

    # Return from the minimum and after each burst, the output power within 10% by the bound, then
    # settled on the model
    for name, bound in RECOVERY.items():
        p = phases[name]
        first, end = p["first"], p["last"]
        model = np.array(p["gains"], np.int64)
        start = first + fe.LATENCY + (bound - WINDOW) // args.lanes
        got_bound = mean_power(power, start, start + WINDOW // args.lanes)
        rtl = gains[first:end]
        settled = rtl[-SETTLED:].mean()
        expected = model[-SETTLED:].mean()
        got_power = mean_power(power, end - SETTLED + fe.LATENCY, end + fe.LATENCY)
        want_power = p["power"]
        # Samples from the end of the burst to the end of the first window within 10% that stays so
        step = WINDOW // 4 // args.lanes
        settle = None
        for clock in range(first + fe.LATENCY, end + fe.LATENCY - WINDOW // args.lanes, step):
            value = mean_power(power, clock, clock + WINDOW // args.lanes)
            if abs(value / p["target"] - 1) <= POWER_WITHIN:
                if settle is None:
                    settle = (clock - first - fe.LATENCY) * args.lanes + WINDOW
            else:
                settle = None
        print("check: %s, output power %.1f over the %d samples before %d samples into the "
              "phase (target %d), within 10%% from %s samples, settled gain %.0f (model %.0f), "
              "output power %.1f (model %.1f)" % (name, got_bound, WINDOW, bound, p["target"],
                                                  settle, settled, expected, got_power,
                                                  want_power))
        if abs(got_bound / p["target"] - 1) > POWER_WITHIN:
            failures.append("%s: output power %.1f at %d samples is not within 10%% of %d" % (
                name, got_bound, bound, p["target"]))
        if abs(settled / expected - 1) > GAIN_TOLERANCE:
            failures.append("%s: settled gain %.0f, model %.0f" % (name, settled, expected))
        if abs(got_power / want_power - 1) > POWER_TOLERANCE:
            failures.append("%s: output power %.1f, model %.1f" % (name, got_power, want_power))
    for text in failures:
        print("TEST FAILED: " + text)
    if failures:
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
