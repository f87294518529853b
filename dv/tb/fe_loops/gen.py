#!/usr/bin/env python3
"""Front-end loop stimulus: DC, IQ imbalance and level, then a dropout, a clip burst and impulses"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, fe  # noqa: E402

CONVERGE_SAMPLES = 32768
DROPOUT_SAMPLES = 2000
CLEAN_SAMPLES = 6144
CLIP_SAMPLES = 400
TAIL_SAMPLES = 8192
RESET_AT = 600

# Impairments in ADC codes and loop settings
DC_I = 60
DC_Q = -45
IQ_GAIN = 1.08
IQ_PHASE_DEG = 4.0
AMPLITUDE = 400
NOISE = 4
TONE = 0.1309
# Keep the guard short, because every hold of the fast DC loop on the pure tone leaves a partial-cycle
# step in the DC state that the band after the bursts would see
CFG = fe.config(DC_SHIFT=9, IQ_SHIFT=7, AGC_SHIFT=4, PWR_SHIFT=8, RELEARN=0, GUARD_PRE=8,
                DROP_LEVEL=512)


def impaired(rng, count, start):
    index = np.arange(start, start + count)
    phase = 2 * np.pi * TONE * index
    s_i = AMPLITUDE * np.cos(phase) + rng.normal(0, NOISE, count)
    s_q = AMPLITUDE * np.sin(phase) + rng.normal(0, NOISE, count)
    angle = np.radians(IQ_PHASE_DEG)
    a_i = s_i + DC_I
    a_q = IQ_GAIN * (np.cos(angle) * s_q + np.sin(angle) * s_i) + DC_Q
    return a_i, a_q


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)

    # Build the sample stream in segments
    parts = []
    marks = {}
    position = 0
    for name, count in (("converge", CONVERGE_SAMPLES), ("dropout", DROPOUT_SAMPLES),
                        ("clean", CLEAN_SAMPLES), ("clip", CLIP_SAMPLES), ("tail", TAIL_SAMPLES)):
        a_i, a_q = impaired(rng, count, position)
        if name == "dropout":
            a_i = DC_I + rng.normal(0, 0.5, count)
            a_q = DC_Q + rng.normal(0, 0.5, count)
        elif name == "clip":
            a_i = rng.choice([-2048.0, 2047.0], count)
            a_q = rng.choice([-2048.0, 2047.0], count)
        elif name == "tail":
            for spike in range(6):
                at = 1000 + 1000 * spike
                a_i[at] = 1500 * np.sign(a_i[at] or 1)
                a_q[at] = 1500 * np.sign(a_q[at] or 1)
        marks[name] = [position, position + count]
        parts.append((a_i, a_q))
        position += count
    data_i = np.clip(np.round(np.concatenate([part[0] for part in parts])), -2048, 2047)
    data_q = np.clip(np.round(np.concatenate([part[1] for part in parts])), -2048, 2047)
    data_i = data_i.astype(np.int64).reshape(-1, lanes)
    data_q = data_q.astype(np.int64).reshape(-1, lanes)
    groups = data_i.shape[0]

    # Behavioural model over the convergence segment
    model = fe.FrontEnd(lanes, CFG)
    converge_groups = CONVERGE_SAMPLES // lanes
    trace = []
    for group in range(converge_groups):
        model.step(data_i[group], data_q[group])
        if group % 16 == 15:
            trace.append([model.dc_i, model.dc_q, model.iq_gain, model.iq_phase, model.agc_gain])
    trace = np.array(trace, dtype=np.float64)
    settled = trace[3 * len(trace) // 4:].mean(axis=0)
    angle = np.radians(IQ_PHASE_DEG)
    expected = {
        "dc_i": 16 * DC_I * 65536, "dc_q": 16 * DC_Q * 65536,
        "iq_gain": (1 << 30) / (IQ_GAIN * np.cos(angle)), "iq_phase": -(1 << 30) * np.tan(angle),
    }
    print("model settled: dc %.1f %.1f, iq gain %.4f phase %.4f, agc gain %.3f" % (
        settled[0] / 65536, settled[1] / 65536, settled[2] / (1 << 30), settled[3] / (1 << 30),
        settled[4] / (1 << 24)), flush=True)
    print("analytic: dc %.1f %.1f, iq gain %.4f phase %.4f" % (
        expected["dc_i"] / 65536, expected["dc_q"] / 65536, expected["iq_gain"] / (1 << 30),
        expected["iq_phase"] / (1 << 30)), flush=True)

    # Clock schedule with gaps and a reset in the tail
    os.makedirs(args.out, exist_ok=True)
    clock = 0
    group = 0
    group_clock = []
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        digits = common.hex_digits(12 * lanes)
        for _ in range(6):
            handle.write("0 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            clock += 1
        while group < groups:
            if rng.random() < 0.1:
                handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            else:
                handle.write("1 1 %0*x %0*x\n" % (digits, common.pack_lanes(data_i[group], 12),
                                                  digits, common.pack_lanes(data_q[group], 12)))
                group_clock.append(clock)
                group += 1
            clock += 1
        for _ in range(32):
            handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            clock += 1
        # reset under traffic, then idle so the reset states can be read
        for _ in range(8):
            handle.write("0 1 %0*x %0*x\n" % (digits, int(rng.integers(0, 1 << (12 * lanes))),
                                              digits, int(rng.integers(0, 1 << (12 * lanes)))))
            clock += 1
        for _ in range(8):
            handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            clock += 1
    with open(os.path.join(args.out, "cfg.hex"), "w") as handle:
        handle.write("".join(common.to_hex(word, 32) for word in reversed(fe.pack_config(CFG))))
        handle.write("\n")
    info = {"lanes": lanes, "marks": marks, "group_clock": group_clock, "cfg": CFG,
            "model_settled": settled.tolist(), "expected": expected, "clocks": clock}
    with open(os.path.join(args.out, "info.json"), "w") as handle:
        json.dump(info, handle)
    print("wrote %d clocks, %d groups" % (clock, groups), flush=True)


if __name__ == "__main__":
    main()
