"""Cases of the burst hold test, shared by its generator and checker."""

import argparse
import os

FRAMES = 8
# Frames of the smooth cases, which take longer in clocks to measure the rate
FRAMES_SMOOTH = 16
LEAD = 300
# Bursts of a decimated rate, 16 symbols every 512 clocks (10 Mbaud with 4 halfband stages large)
BURST_SYMBOLS = 16
BURST_PERIOD = 512
CASES = {
    "cover": dict(pilot_len=16, pilot_spacing=224, ref_guard=4, burst=True),
    "budget": dict(pilot_len=16, pilot_spacing=224, ref_guard=60, burst=False),
    "commit": dict(pilot_len=16, pilot_spacing=224, ref_guard=8, burst=False, latency=60,
                   new_spacing=200, new_frame_len=768),
}


def samples_per_symbol(case, lanes):
    """Front-end samples per symbol, so that a burst period carries BURST_SYMBOLS symbols."""
    return BURST_PERIOD * lanes // BURST_SYMBOLS if CASES[case]["burst"] else 8


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    return args
