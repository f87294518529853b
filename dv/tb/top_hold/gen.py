#!/usr/bin/env python3
"""Loop hold through the whole chain at one halfband stage count, a reset and a locked run."""

import json
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, HERE)

import scenario  # noqa: E402
from common import CASES, CHECKED, FORMAT, FRAMES, FRAMES_FAST, GUARD, parse_args  # noqa: E402
from pkd_model import chain, dmap, waveform  # noqa: E402


def main():
    args = parse_args(__doc__)
    started = time.time()
    baud, stages = CASES[args.lanes][args.case]
    sps = scenario.ADC_RATE[args.lanes] / baud
    fmt = waveform.FrameFormat(**FORMAT)
    frames = FRAMES_FAST if sps < 4 else FRAMES
    assert chain.REF_GUARD == GUARD
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d halfband stages, %.4f at the filter" % (
        args.case, baud / 1e6, sps, stages, sps / (1 << stages)), flush=True)
    scenario.write_network(args.out, sps, 0.25, args.lanes, args.seed + 100)
    wave = scenario.make_wave(args.out, args.case, fmt, [0] * frames, sps, args.lanes, args.seed)

    script = scenario.Script()
    script.add("mem", "mem.hex")
    script.add("section", args.case)
    script.phase("%s configure" % args.case, 300000)
    scenario.configure(script, args.lanes, sps, 0.25, fmt, dmap.page_from_words(dmap.CFG_RESET),
                       stages=stages)
    script.phase("%s frames" % args.case, 2 * wave["clocks"] + 200000)
    script.add("fec", "expected_%s.txt" % args.case, 0)
    script.add("bp", 100, 512, 1)
    script.add("play", "adc_%s.hex" % args.case)
    script.add("lock", 2 * wave["clocks"])
    script.add("frames", CHECKED, 2 * wave["clocks"])
    script.add("locked")
    script.add("drain", 4000)
    script.add("check", 0, 0)
    for counter in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(counter, "eq", 0)
    script.save(os.path.join(args.out, "script.txt"))

    with open(os.path.join(args.out, "hold_run.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, stages=stages,
                       lead_symbols=scenario.LEAD_SYMBOLS, frames=frames, format=FORMAT,
                       guard=GUARD), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
