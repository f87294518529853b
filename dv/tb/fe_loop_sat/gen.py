#!/usr/bin/env python3
"""AGC gain driven to both limits of its range and back, with the model beside it."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, fe  # noqa: E402

RESET_CLOCKS = 4
# Groups at the end of a phase over which the settled gain and power are taken
SETTLED = 2000
# Detection is off, so that no tag holds the loops while the levels jump
QUIET = dict(CLIP_EN=0, IMP_EN=0, DROP_EN=0)
CTL_AGC_LOAD = 1 << fe.CTL_AGC_LOAD
# Full-scale amplitude of a complex tone and its frequency in cycles per sample
FULL_SCALE = 2047
TONE_FREQ = 1.0 / 64
# Phases as (name, configuration, length, unit of the length, input, input level in ADC codes, AGC
# gain to load or None). Noise is Gaussian with the level as rms per component, a tone has the level
# as amplitude per component.
PHASES = [
    ("rise", fe.config(AGC_TARGET=32767, AGC_SHIFT=4, **QUIET), 2000, "clocks", "noise", 0.7, None),
    ("return", fe.config(AGC_SHIFT=4, **QUIET), 6000, "clocks", "noise", 100.0, None),
    ("fall", fe.config(AGC_TARGET=0, AGC_SHIFT=0, **QUIET), 2000, "clocks", "noise", 1500.0, None),
    ("lift", fe.config(AGC_SHIFT=0, **QUIET), 8192, "samples", "tone", 100.0, None),
    ("load", fe.config(AGC_SHIFT=4, **QUIET), 6000, "clocks", "noise", 100.0, fe.AGC_GAIN_RESET),
    ("burst0", fe.config(AGC_SHIFT=0, **QUIET), 2048, "samples", "tone", FULL_SCALE, None),
    ("recover0", fe.config(AGC_SHIFT=0, **QUIET), 8192, "samples", "tone", 100.0, None),
    ("burst7", fe.config(**QUIET), 32768, "samples", "tone", FULL_SCALE, None),
    ("recover7", fe.config(**QUIET), 49152, "samples", "tone", 100.0, None),
]


def input_codes(rng, kind, level, clocks, lanes, start):
    """ADC codes of a phase, arrays of shape (clocks, lanes)."""
    if kind == "tone":
        index = start + np.arange(clocks * lanes).reshape(clocks, lanes)
        phase = 2 * np.pi * TONE_FREQ * index
        adc_i = np.round(level * np.cos(phase))
        adc_q = np.round(level * np.sin(phase))
    else:
        adc_i = np.round(rng.normal(0, level, (clocks, lanes)))
        adc_q = np.round(rng.normal(0, level, (clocks, lanes)))
    return (np.clip(adc_i, -2048, 2047).astype(np.int64),
            np.clip(adc_q, -2048, 2047).astype(np.int64))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    model = fe.FrontEnd(lanes, PHASES[0][1])
    stimulus = []
    cfg_lines = []
    ctl_lines = []
    meta = []
    for _ in range(RESET_CLOCKS):
        stimulus.append((0, 0, 0, 0, 0, 0))
    samples = 0
    for number, (name, cfg, length, unit, kind, level, load) in enumerate(PHASES):
        clocks = length // lanes if unit == "samples" else length
        cfg_lines.append("".join(common.to_hex(word, 32) for word in reversed(fe.pack_config(cfg))))
        ctl = [0] * fe.CTL_WORDS
        first = len(stimulus)
        model.cfg = dict(cfg)
        if load is not None:
            ctl = [CTL_AGC_LOAD, 0, 0, 0, 0, load, fe.AGC_PWR_RESET]
            model.load(agc_gain=load, agc_pwr=fe.AGC_PWR_RESET)

            # Write the control words in a clock without samples
            stimulus.append((1, 0, (1 << fe.CTL_WORDS) - 1, number, 0, 0))
        ctl_lines.append("".join(common.to_hex(word, 32) for word in reversed(ctl)))
        adc_i, adc_q = input_codes(rng, kind, level, clocks, lanes, samples)
        samples += clocks * lanes
        gains = []
        powers = []
        for group in range(clocks):
            out_i, out_q, _, _ = model.step(adc_i[group], adc_q[group])
            gains.append(model.agc_gain)
            powers.append(sum(a * a + b * b for a, b in zip(out_i, out_q)) / len(out_i) / 65536.0)
            stimulus.append((1, 1, 0, number, common.pack_lanes(adc_i[group], 12),
                             common.pack_lanes(adc_q[group], 12)))
        print("gen: %s, %d clocks of %s at %.1f codes, model gain %08x at the end, %d groups at "
              "the top and %d at the minimum" % (name, clocks, kind, level, gains[-1],
                                                 sum(g == 0xFFFFFFFF for g in gains),
                                                 sum(g == fe.AGC_GAIN_MIN for g in gains)),
              flush=True)
        meta.append(dict(name=name, first=first, last=len(stimulus), target=cfg["AGC_TARGET"],
                         gains=gains, power=float(np.mean(powers[-SETTLED:]))))

    os.makedirs(args.out, exist_ok=True)
    hex_i = common.hex_digits(12 * lanes)
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for rst_n, valid, ctl_wr, number, data_i, data_q in stimulus:
            handle.write("%x %x %02x %x %0*x %0*x\n" % (rst_n, valid, ctl_wr, number, hex_i,
                                                       data_i, hex_i, data_q))
    for name, lines in (("cfg.hex", cfg_lines), ("ctl.hex", ctl_lines)):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "meta.json"), "w") as handle:
        json.dump(meta, handle)
    print("gen: %d clocks of stimulus" % len(stimulus), flush=True)


if __name__ == "__main__":
    main()
