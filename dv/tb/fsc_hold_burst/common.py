"""Cases of the burst hold test, shared by its generator and checker."""

import argparse
import os

FRAMES = 8
LEAD = 300
# Bursts of a decimated rate, 16 symbols every 512 clocks (10 Mbaud with 4 halfband stages large)
BURST_SYMBOLS = 16
BURST_PERIOD = 512
CASES = {
    "cover": dict(pilot_len=16, pilot_spacing=224, ref_lead=300, ref_guard=4, burst=True),
    "dense": dict(pilot_len=8, pilot_spacing=8, ref_lead=300, ref_guard=0, burst=True),
    "commit": dict(pilot_len=16, pilot_spacing=224, ref_lead=300, ref_guard=8, burst=False,
                   new_spacing=200, new_lead=250),
}
REF_HOLD_BIT = 30
REF_GUARD_LSB = 24
REF_LEAD_LSB = 20


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    return args
