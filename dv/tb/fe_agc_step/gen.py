#!/usr/bin/env python3
"""AGC level-step stimulus: bursts that must not relearn, lasting steps up and down, a lasting dropout"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common  # noqa: E402

# Reset configuration of the front end, with DROP_LEVEL raised so that the last step is a dropout
GUARD_PRE = 8
RELEARN = 6144
RELEARN_SAMPLES = 4 * RELEARN
AGC_TARGET = 1024
DROP_LEVEL = 400
CFG_WORDS = [0x0008080F, 0x00A007FF, 0x04000000 | DROP_LEVEL, 0x0A070400, RELEARN << 16 | 0x0B0C]

# Recovery bound after a lasting step, ten AGC time constants of 4,096 samples
BOUND = 40960
HOLD_AFTER = 8192

# Segments as (name, samples, complex amplitude in ADC codes or "clip")
SEGMENTS = [
    ("settle", 65536, 100.0),
    ("clip", 16000, "clip"),
    ("after_clip", 16384, 100.0),
    ("impulse", 256, 1000.0),
    ("after_impulse", 16384, 100.0),
    ("step_up", RELEARN_SAMPLES + BOUND + HOLD_AFTER, 1000.0),
    ("step_down", BOUND + HOLD_AFTER, 100.0),
    ("dropout", 40000, 10.0),
]
NOISE = 1.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)

    # Build the constant-envelope stream in segments
    parts_i = []
    parts_q = []
    marks = {}
    position = 0
    for name, count, level in SEGMENTS:
        assert count % lanes == 0
        if level == "clip":
            a_i = rng.choice([-2047.0, 2047.0], count)
            a_q = rng.choice([-2047.0, 2047.0], count)
        else:
            phase = rng.uniform(0, 2 * np.pi, count)
            a_i = level * np.cos(phase) + rng.normal(0, NOISE, count)
            a_q = level * np.sin(phase) + rng.normal(0, NOISE, count)
        marks[name] = [position, position + count]
        parts_i.append(a_i)
        parts_q.append(a_q)
        position += count
        print("gen: segment %s, samples %d to %d, level %s" % (name, marks[name][0],
                                                             marks[name][1], level), flush=True)
    data_i = np.clip(np.round(np.concatenate(parts_i)), -2048, 2047).astype(np.int64)
    data_q = np.clip(np.round(np.concatenate(parts_q)), -2048, 2047).astype(np.int64)
    data_i = data_i.reshape(-1, lanes)
    data_q = data_q.reshape(-1, lanes)
    groups = data_i.shape[0]

    # Clock schedule with random gaps
    os.makedirs(args.out, exist_ok=True)
    clock = 0
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        digits = common.hex_digits(12 * lanes)
        for _ in range(6):
            handle.write("0 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            clock += 1
        group = 0
        while group < groups:
            if rng.random() < 0.1:
                handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            else:
                handle.write("1 1 %0*x %0*x\n" % (digits, common.pack_lanes(data_i[group], 12),
                                                  digits, common.pack_lanes(data_q[group], 12)))
                group += 1
            clock += 1
        for _ in range(32):
            handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
            clock += 1
    with open(os.path.join(args.out, "cfg.hex"), "w") as handle:
        handle.write("".join(common.to_hex(word, 32) for word in reversed(CFG_WORDS)))
        handle.write("\n")
    info = {"lanes": lanes, "marks": marks, "guard_pre": GUARD_PRE, "relearn": RELEARN_SAMPLES,
            "target": AGC_TARGET, "bound": BOUND, "clocks": clock}
    with open(os.path.join(args.out, "info.json"), "w") as handle:
        json.dump(info, handle)
    print("gen: wrote %d clocks, %d groups" % (clock, groups), flush=True)


if __name__ == "__main__":
    main()
