#!/usr/bin/env python3
"""AGC gain driven to both limits of its format and back, with the model beside it."""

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
# Phases as (name, configuration, clocks, complex input rms in ADC codes, AGC gain to load or None)
PHASES = [
    ("rise", fe.config(AGC_TARGET=32767, AGC_SHIFT=4, **QUIET), 2000, 0.7, None),
    ("return", fe.config(AGC_SHIFT=4, **QUIET), 6000, 100.0, None),
    ("fall", fe.config(AGC_TARGET=0, AGC_SHIFT=0, **QUIET), 2000, 1500.0, None),
    ("load", fe.config(AGC_SHIFT=4, **QUIET), 6000, 100.0, fe.AGC_GAIN_RESET),
]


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
    for number, (name, cfg, clocks, rms, load) in enumerate(PHASES):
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
        adc_i = np.clip(np.round(rng.normal(0, rms, (clocks, lanes))), -2048, 2047).astype(np.int64)
        adc_q = np.clip(np.round(rng.normal(0, rms, (clocks, lanes))), -2048, 2047).astype(np.int64)
        gains = []
        powers = []
        for group in range(clocks):
            out_i, out_q, _, _ = model.step(adc_i[group], adc_q[group])
            gains.append(model.agc_gain)
            powers.append(sum(a * a + b * b for a, b in zip(out_i, out_q)) / len(out_i) / 65536.0)
            stimulus.append((1, 1, 0, number, common.pack_lanes(adc_i[group], 12),
                             common.pack_lanes(adc_q[group], 12)))
        print("gen: %s, %d clocks at %.1f codes rms, model gain %08x at the end, %d groups at "
              "the top and %d at zero" % (name, clocks, rms, gains[-1],
                                          sum(g == 0xFFFFFFFF for g in gains),
                                          sum(g == 0 for g in gains)), flush=True)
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
