#!/usr/bin/env python3
"""Dropout stimulus at the reset settings: dropouts after traffic at the highest and a middle level, a
dropout of the shortest detected length, traffic at the lowest level, and a dropout at a DC offset."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, waveform  # noqa: E402

# Reset configuration words of the front-end interface section
CFG_WORDS = [0x0008200F, 0x10A007FF, 0x04000200, 0x0A070400, 0x18000B0C]
GUARD_PRE = 32
GUARD_POST = 8
BLOCK = 16
DROP_LEVEL = 512

# Traffic and levels in ADC codes (complex rms)
SPS = 1280.0 / 600.0
BETA = 0.25
LEVEL_HIGH = 800.0
LEVEL_MID = 400.0
LEVEL_LOW = 128.0
DC_OFFSET = (60.0, -40.0)
ADC_NOISE = 1.0
DROPOUT = 4268

# Phases of segments (name, samples, level, dropout, checked), with a reset before each phase. The
# shortest dropout starts one sample into a block, which gives the longest detection delay.
PHASES = [
    ("no offset", (0.0, 0.0), [
        ("settle", 60000, LEVEL_HIGH, False, False),
        ("dropout after the highest level", DROPOUT, LEVEL_HIGH, True, True),
        ("highest level", 20000, LEVEL_HIGH, False, True),
        ("middle level", 20001, LEVEL_MID, False, True),
        ("dropout after the middle level", DROPOUT, LEVEL_MID, True, True),
        ("middle level", 7992, LEVEL_MID, False, True),
        ("shortest dropout", 2 * BLOCK - 1, LEVEL_MID, True, True),
        ("middle level", 8000, LEVEL_MID, False, True),
        ("lowest level", 120000, LEVEL_LOW, False, True),
    ]),
    ("DC offset", DC_OFFSET, [
        ("settle", 100000, LEVEL_MID, False, False),
        ("dropout at the offset", DROPOUT, LEVEL_MID, True, True),
        ("middle level", 20000, LEVEL_MID, False, True),
    ]),
]


def traffic(rng, samples):
    """Unit-power 32APSK at the top symbol rate, on the demapper's reset rings."""
    points = waveform.constellation(waveform.MOD_32APSK)
    points = points / np.sqrt(np.mean(np.abs(points) ** 2))
    symbols = points[rng.integers(0, len(points), int(samples / SPS) + 64)]
    return waveform.shape(symbols, SPS, BETA, samples)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    digits = common.hex_digits(12 * lanes)

    # Build each phase and its clock schedule with random gaps
    info = {"lanes": lanes, "guard_pre": GUARD_PRE, "guard_post": GUARD_POST, "block": BLOCK,
            "drop_level": DROP_LEVEL, "phases": []}
    clock = 0
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for phase_name, offset, segments in PHASES:
            total = sum(seg[1] for seg in segments)
            total += -total % lanes
            base = traffic(rng, total)
            samples = np.zeros(total, complex)
            marks = []
            position = 0
            for name, count, level, dropout, checked in segments:
                part = slice(position, position + count)
                samples[part] = 0.0 if dropout else level * base[part]
                marks.append(dict(name=name, first=position, last=position + count,
                                  dropout=dropout, checked=checked))
                position += count
            samples[position:] = LEVEL_LOW * base[position:]
            noise = ADC_NOISE * (rng.normal(size=total) + 1j * rng.normal(size=total))
            samples = samples + noise + complex(*offset)
            data_i = np.clip(np.round(samples.real), -2048, 2047).astype(np.int64)
            data_q = np.clip(np.round(samples.imag), -2048, 2047).astype(np.int64)
            data_i = data_i.reshape(-1, lanes)
            data_q = data_q.reshape(-1, lanes)
            info["phases"].append(dict(name=phase_name, segments=marks, first_clock=clock))
            print("gen: phase %s, %d samples, offset %s" % (phase_name, total, offset), flush=True)
            for mark in marks:
                print("gen:   %s, samples %d to %d" % (mark["name"], mark["first"], mark["last"]),
                      flush=True)

            # Reset, then the groups with gaps
            for _ in range(6):
                handle.write("0 0 %0*x %0*x\n" % (digits, 0, digits, 0))
                clock += 1
            group = 0
            while group < data_i.shape[0]:
                if rng.random() < 0.1:
                    handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
                else:
                    handle.write("1 1 %0*x %0*x\n" % (
                        digits, common.pack_lanes(data_i[group], 12),
                        digits, common.pack_lanes(data_q[group], 12)))
                    group += 1
                clock += 1
            for _ in range(32):
                handle.write("1 0 %0*x %0*x\n" % (digits, 0, digits, 0))
                clock += 1
    with open(os.path.join(args.out, "cfg.hex"), "w") as handle:
        handle.write("".join(common.to_hex(word, 32) for word in reversed(CFG_WORDS)) + "\n")
    info["clocks"] = clock
    with open(os.path.join(args.out, "info.json"), "w") as handle:
        json.dump(info, handle)
    print("gen: wrote %d clocks" % clock, flush=True)


if __name__ == "__main__":
    main()
