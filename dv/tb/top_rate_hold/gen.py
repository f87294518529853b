#!/usr/bin/env python3
"""Sustained rate in the small build with tready held low on top of 10% backpressure."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import dmap, waveform  # noqa: E402

BAUD = {1: 150e6, 4: 600e6}
BETA = 0.25

# Waveform and measurement of the sustained-rate test: 40 checked frames give 40,960 symbols
RATE_FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256)
MODE_32APSK = 12
RATE_FRAMES = 48
MEASURED = 40

# Random tready-low runs of up to the hold length on 10% of clocks, and one hold of that length
# every HOLD_EVERY checked frames
BACKPRESSURE = 100
HOLD = {"hold128": 128, "hold256": 256, "hold512": 512}
HOLD_EVERY = 4


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=sorted(HOLD), required=True)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    hold = HOLD[args.case]
    fmt = waveform.FrameFormat(**RATE_FORMAT)
    sps = scenario.ADC_RATE[lanes] / BAUD[lanes]
    print("gen: 32APSK at %.0f Mbaud, %.4f samples per symbol, holds of %d clocks"
          % (BAUD[lanes] / 1e6, sps, hold), flush=True)

    # Build the network, the vectors and the expected frames
    script = scenario.Script()
    script.add("mem", "mem.hex")
    scenario.write_network(args.out, sps, BETA, lanes, args.seed + 100)
    wave = scenario.make_wave(args.out, "rate", fmt, [MODE_32APSK] * RATE_FRAMES, sps, lanes,
                              args.seed, beta=BETA)

    # Configure and lock at 10% backpressure
    script.add("section", "rate")
    script.phase("configure", 300000)
    scenario.configure(script, lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET))
    script.phase("acquisition", 400000)
    script.add("fec", "expected_rate.txt", 0)
    script.add("bp", BACKPRESSURE, hold, 0)
    script.add("play", "adc_rate.hex")
    script.add("lock", 300000)
    script.add("frames", 1, 100000)

    # Hold tready low every few frames through the measurement
    script.phase("sustained rate with holds", 2 * wave["clocks"] + 100000)
    script.add("mark")
    for frame in range(1 + HOLD_EVERY, 1 + MEASURED + 1, HOLD_EVERY):
        script.add("frames", frame, wave["clocks"])
        script.add("hold", hold)
    script.add("report", fmt.frame_len)
    script.add("locked")
    script.add("drain", 6000)
    script.add("check", 0, 0)
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")
    script.save(os.path.join(args.out, "script.txt"))
    print("gen: script of %d lines, generated in %.1f s" % (len(script.lines),
                                                           time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
