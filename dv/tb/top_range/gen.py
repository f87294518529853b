#!/usr/bin/env python3
"""Symbol-rate range: every halfband stage count and the top rates, a few clean frames each."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import waveform  # noqa: E402

FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
CYCLE = [0, 4, 8, 12]
FRAMES = 12
CHECKED = 3

# The lowest rate uses short frames to keep the run short, and its mode changes every frame
# between QPSK and 32APSK
SLOW = 10e6
SLOW_FORMAT = dict(frame_len=256, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
SLOW_CYCLE = [0, 12]
SLOW_FRAMES = 18
SLOW_CHECKED = 4

# Baud rates after the lowest: three, two and one halfband stages and no decimation (large), one
# stage and no decimation (small), split into cases that run in parallel
RATES = {4: {"mid": [30e6, 60e6], "fast": [150e6, 600e6]}, 1: {"mid": [20e6], "fast": [150e6]}}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=("slow", "mid", "fast"), required=True)
    args = parser.parse_args()
    started = time.time()
    if args.case == "slow":
        slow_fmt = waveform.FrameFormat(**SLOW_FORMAT)
        runs = [("10M", SLOW, slow_fmt, [SLOW_CYCLE[n % 2] for n in range(SLOW_FRAMES)],
                 SLOW_CHECKED)]
    else:
        fmt = waveform.FrameFormat(**FORMAT)
        modes = [CYCLE[n % 4] for n in range(FRAMES)]
        runs = [("%dM" % int(baud / 1e6), baud, fmt, modes, CHECKED)
                for baud in RATES[args.lanes][args.case]]
    # Each case keeps the seeds its rates had in one run of all of them
    offset = {"slow": 0, "mid": 1, "fast": 1 + len(RATES[args.lanes]["mid"])}[args.case]
    scenario.rate_runs(args.out, args.lanes, args.seed + offset, runs)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
