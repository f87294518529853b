#!/usr/bin/env python3
"""Front-end reference hold: impaired noise with bursts of a real-valued pattern, held by the input"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, fe  # noqa: E402

SAMPLES = 98304
# A burst of the real-valued pattern every period, about a quarter of the samples
PERIOD = 1024
BURST = 256
PATTERN_LEVEL = 160
# Groups held on either side of a burst
HOLD_GUARD = 2

# Impairments in ADC codes, as in the smoke test
NOISE = 100
DC_I = 50
DC_Q = -30
IQ_GAIN = 1.1
IQ_PHASE_DEG = 5.0
CFG = fe.config(IQ_SHIFT=7)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)

    # Proper noise with bursts of a real-valued, nonzero-mean pattern
    print("building %d samples, pattern bursts of %d every %d" % (SAMPLES, BURST, PERIOD), flush=True)
    s_i = rng.normal(0, NOISE / np.sqrt(2), SAMPLES)
    s_q = rng.normal(0, NOISE / np.sqrt(2), SAMPLES)
    burst = (np.arange(SAMPLES) % PERIOD) < BURST
    pattern = PATTERN_LEVEL * rng.choice([1.0, 1.0, 1.0, -1.0], SAMPLES)
    s_i = np.where(burst, pattern, s_i)
    s_q = np.where(burst, 0.0, s_q)
    angle = np.radians(IQ_PHASE_DEG)
    a_i = s_i + DC_I
    a_q = IQ_GAIN * (np.cos(angle) * s_q + np.sin(angle) * s_i) + DC_Q
    data_i = np.clip(np.round(a_i), -2048, 2047).astype(np.int64).reshape(-1, lanes)
    data_q = np.clip(np.round(a_q), -2048, 2047).astype(np.int64).reshape(-1, lanes)
    groups = data_i.shape[0]

    # Hold every output group of a burst and the guard groups around it. The loops see the output side
    # of the guard delay line, so an output group carries the samples of GUARD_PRE samples before.
    group_burst = burst.reshape(-1, lanes).any(axis=1)
    delay = CFG["GUARD_PRE"] // lanes
    group_burst = np.concatenate([np.zeros(delay, bool), group_burst[:-delay]])
    held = group_burst.copy()
    for shift in range(1, HOLD_GUARD + 1):
        held[shift:] |= group_burst[:-shift]
        held[:-shift] |= group_burst[shift:]

    # Behavioural model with and without the hold
    settled = {}
    for name, hold in (("held", held), ("blind", None)):
        model = fe.FrontEnd(lanes, CFG)
        model.run_groups(data_i, data_q, hold)
        settled[name] = [model.dc_i, model.dc_q, model.iq_gain, model.iq_phase]
        print("model %s: dc %.1f %.1f, iq gain %.4f phase %.4f" % (
            name, model.dc_i / 65536, model.dc_q / 65536, model.iq_gain / (1 << 30),
            model.iq_phase / (1 << 30)), flush=True)

    # One group per clock, and the hold decision of every group by its number after reset
    os.makedirs(args.out, exist_ok=True)
    lead_clocks = 6
    clocks = lead_clocks + groups + 32
    digits = common.hex_digits(12 * lanes)
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for clock in range(clocks):
            group = clock - lead_clocks
            if 0 <= group < groups:
                handle.write("1 1 %0*x %0*x\n" % (
                    digits, common.pack_lanes(data_i[group], 12), digits,
                    common.pack_lanes(data_q[group], 12)))
            else:
                handle.write("%d 0 %0*x %0*x\n" % (int(clock >= 2), digits, 0, digits, 0))
    with open(os.path.join(args.out, "held.txt"), "w") as handle:
        handle.write("".join("%d\n" % int(h) for h in held))
    with open(os.path.join(args.out, "cfg.hex"), "w") as handle:
        handle.write("".join(common.to_hex(word, 32) for word in reversed(fe.pack_config(CFG))))
        handle.write("\n")
    info = {"lanes": lanes, "first_clock": lead_clocks, "groups": groups, "held": held.tolist(),
            "settled": settled, "expected": {
                "dc_i": 16 * DC_I * 65536, "dc_q": 16 * DC_Q * 65536,
                "iq_gain": (1 << 30) / (IQ_GAIN * np.cos(angle)),
                "iq_phase": -(1 << 30) * np.tan(angle)}}
    with open(os.path.join(args.out, "info.json"), "w") as handle:
        json.dump(info, handle)
    print("wrote %d clocks, %d groups, %d held" % (clocks, groups, int(held.sum())), flush=True)


if __name__ == "__main__":
    main()
