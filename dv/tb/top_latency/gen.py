#!/usr/bin/env python3
"""Latencies at the top rate: frame start, window assignment, injected steps, swap and idle flush."""

import argparse
import json
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import dmap, waveform  # noqa: E402

BAUD = {1: 150e6, 4: 600e6}
# One halfband stage: 8.53 ADC samples per symbol in both builds
BAUD_DEC = {1: 37.5e6, 4: 150e6}
BETA = 0.25
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
MODE = 0
FRAMES = 24

# Events, by frame of the waveform: a skip, an insert and a swap to bank 0, each placed at a
# fraction of a frame so that they fall at different window phases
SKIP_AT = 10.30
INSERT_AT = 12.55
SWAP_AT = 14.80

# Output stalls: tready held low from a quarter into frame STALL_AT, with tready high after it
# (clean) or 10% backpressure going on (backpressure)
STALL_FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256)
# The large build needs about 50 frames after the stall before its drops end
STALL_FRAMES = {1: 40, 4: 100}
STALL_AT = 8.25
STALL = 5000


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=("flow", "flow_dec", "stall_clean", "stall_backpressure"),
                        required=True)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    stall = args.case.startswith("stall")
    fmt = waveform.FrameFormat(**(STALL_FORMAT if stall else FORMAT))
    frames = STALL_FRAMES[lanes] if stall else FRAMES
    sps = scenario.ADC_RATE[lanes] / (BAUD_DEC if args.case == "flow_dec" else BAUD)[lanes]
    print("gen: %s, QPSK at %.0f Mbaud, %.4f samples per symbol, %d frames" % (
        args.case, scenario.ADC_RATE[lanes] / sps / 1e6, sps, frames), flush=True)
    scenario.write_network(args.out, sps, BETA, lanes, args.seed + 100)
    wave = scenario.make_wave(args.out, "lat", fmt, [MODE] * frames, sps, lanes, args.seed,
                              beta=BETA)

    # Place each event at an ADC clock of the file
    def clock_of(frame):
        return int((scenario.LEAD_SYMBOLS + frame * fmt.frame_len) * sps / lanes)

    script = scenario.Script()
    script.phase("configure", 300000)
    script.add("mem", "mem.hex")
    scenario.configure(script, lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET))
    script.phase("frames", 3 * wave["clocks"])
    script.add("fec", "expected_lat.txt", frames)
    script.add("bp", 100 if stall else 0, 512 if stall else 1, 1)
    script.add("adcbase")
    script.add("play", "adc_lat.hex")
    script.add("lock", wave["clocks"])
    events = {}
    if stall:
        events["stall"] = clock_of(STALL_AT)
        script.add("adcat", events["stall"])
        script.add("hold", STALL)
        if args.case == "stall_clean":
            script.add("bp", 0, 1)
        else:
            script.add("bp", 100, 512, 0)
        script.say("tready held low for %d clocks from ADC clock %d" % (STALL, events["stall"]))
    steps = () if stall else (("skip", SKIP_AT, scenario.A_STR_CTL, 2),
                              ("insert", INSERT_AT, scenario.A_STR_CTL, 4),
                              ("swap", SWAP_AT, scenario.A_SEQ_CTL, 0))
    for name, frame, address, value in steps:
        events[name] = clock_of(frame)
        script.add("adcat", events[name])
        script.say("%s at ADC clock %d" % (name, events[name]))
        script.wr(address, value)
    script.add("drain", 6000)
    script.save(os.path.join(args.out, "script.txt"))
    setup = dict(case=args.case, lanes=lanes, sps=sps, stages=scenario.decimation_for(sps),
                 frame_len=fmt.frame_len, lead=scenario.LEAD_SYMBOLS, stall=STALL if stall else 0,
                 layout=[int(t) for t in fmt.layout()], frames=frames, events=events,
                 clocks=wave["clocks"], samples=int(wave["clocks"]) * lanes)
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(setup, handle)
    print("gen: script of %d lines in %.1f s" % (len(script.lines), time.time() - started),
          flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
