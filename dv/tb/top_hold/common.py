"""Rates, stage counts and frame format of the loop hold measurement."""

import argparse

# Rate and halfband stage count of each case, per build (ADC lanes)
CASES = {
    4: {"s0": (600e6, 0), "s1": (150e6, 1), "s2": (60e6, 2), "s3": (30e6, 3), "s4": (10e6, 4)},
    1: {"s0": (150e6, 0), "s1": (30e6, 1), "s2": (10e6, 2), "s3": (10e6, 3), "s4": (10e6, 4)},
}
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
FRAMES = 20
# Near 2 samples per symbol the rate measurement after lock takes about 10,000 symbols
FRAMES_FAST = 40
CHECKED = 3
GUARD = 8
# Front-end guard delay at its reset value, which the bench keeps
GUARD_PRE = 32
# Held ranges that must be measured whole in each case, at least two frames
MEASURED_MIN = 8
# Allowed shortfall of the hold against the guard at either end, in symbols
TOLERANCE = 0.25


def parse_args(doc):
    parser = argparse.ArgumentParser(description=doc)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True)
    return parser.parse_args()
