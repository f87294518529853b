#!/usr/bin/env python3
"""Long LLR stall at 600 Mbaud: held frames keep their modes, overflowed data is erased or dropped."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import dmap, waveform  # noqa: E402

BAUD = 600e6
BETA = 0.25
FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256)
CYCLE = [0, 4, 8, 12]
FRAMES = 76
STALL = 20000
# Frames that can go missing while tready is low, at 1.875 symbols a clock
MAX_SKIP = 48
CLEAN_TAIL = 3


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    sps = scenario.ADC_RATE[args.lanes] / BAUD
    modes = [CYCLE[n % 4] for n in range(FRAMES)]
    scenario.write_network(args.out, sps, BETA, args.lanes, args.seed + 100)
    wave = scenario.make_wave(args.out, "stall", fmt, modes, sps, args.lanes, args.seed,
                              beta=BETA)

    script = scenario.Script()
    script.phase("configure", 300000)
    script.add("mem", "mem.hex")
    scenario.configure(script, args.lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET))
    script.phase("acquisition", 2 * wave["clocks"])
    script.add("fec", "expected_stall.txt", MAX_SKIP)
    script.add("bp", 100, 512, 1)
    script.add("play", "adc_stall.hex")
    script.add("lock", wave["clocks"])
    script.add("frames", 3, wave["clocks"])
    script.phase("stall", 2 * wave["clocks"] + STALL)
    script.add("hold", STALL)
    script.add("wait", STALL)
    script.add("locked")
    script.add("drain", 6000)
    script.add("check", 0, FRAMES * fmt.frame_len)
    script.add("cleantail", CLEAN_TAIL)
    script.counter("OVERFLOW_SEG", "ge", 1)
    script.counter("FRAME_DROP", "skipped")
    for name in ("FRAME_LOST", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")
    script.save(os.path.join(args.out, "script.txt"))
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
