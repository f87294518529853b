#!/usr/bin/env python3
"""Sustained rate with 32APSK, then every modulation and a page change under backpressure."""

import argparse
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import dmap, waveform  # noqa: E402

BAUD = {1: 150e6, 4: 600e6}
BETA = 0.25

# Sustained rate: the first checked frame starts the measurement, and 40 more give 40,960 symbols
RATE_FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256)
MODE_32APSK = 12
RATE_FRAMES = 48
MEASURED = 40

# Modulations: page A keeps the reset mode table, page B reverses it. Frame SWITCH - 1 is the only
# one with mode 15, so the bench can find it, and page B applies from frame SWITCH.
MODES_FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
CYCLE_A = [0, 4, 8, 12]
CYCLE_B = [1, 7, 9, 13]
MODE_B = 0x0055AAFF
SWITCH = 12
MODES_FRAMES = 22
MARK_MODE = 15
HOLD = 480


def rate_part(script, out, lanes, seed):
    fmt = waveform.FrameFormat(**RATE_FORMAT)
    sps = scenario.ADC_RATE[lanes] / BAUD[lanes]
    print("rate: 32APSK at %.0f Mbaud, %.4f samples per symbol" % (BAUD[lanes] / 1e6, sps),
          flush=True)
    scenario.write_network(out, sps, BETA, lanes, seed + 100)
    wave = scenario.make_wave(out, "rate", fmt, [MODE_32APSK] * RATE_FRAMES, sps, lanes, seed,
                              beta=BETA)
    script.add("section", "rate")
    script.phase("rate configure", 300000)
    scenario.configure(script, lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET))
    script.phase("rate acquisition", 400000)
    script.add("fec", "expected_rate.txt", 0)
    script.add("bp", 100, 512, 1)
    script.add("play", "adc_rate.hex")
    script.add("lock", 300000)
    script.add("frames", 1, 100000)
    script.phase("sustained rate", 2 * wave["clocks"] + 100000)
    script.add("mark")
    script.add("frames", 1 + MEASURED, 2 * wave["clocks"])
    script.add("report", fmt.frame_len)
    script.add("locked")
    script.add("drain", 6000)
    script.add("check", 0, 0)
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK", "FB_WINDOW"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")


def modes_part(script, out, lanes, seed):
    fmt = waveform.FrameFormat(**MODES_FORMAT)
    sps = scenario.ADC_RATE[lanes] / BAUD[lanes]
    page_a = scenario.custom_page(seed + 10)
    page_b = scenario.custom_page(seed + 11)
    page_b = dmap.set_field(page_b, "MODE_MOD", MODE_B)
    page_b = dmap.set_field(page_b, "32APSK_PHASE3", 0)
    page_b = dmap.set_field(page_b, "16APSK_RAD2", 140)
    page_c = dmap.set_field(page_b, "LLR_SCALE", 20)
    modes = [CYCLE_A[n % 4] for n in range(SWITCH)]
    modes += [CYCLE_B[n % 4] for n in range(MODES_FRAMES - SWITCH)]
    modes[SWITCH - 1] = MARK_MODE
    pages = [page_a] * SWITCH + [page_b] * (MODES_FRAMES - SWITCH)
    print("modes: %s, page B from frame %d" % (modes, SWITCH), flush=True)
    base = scenario.IMAGE_BASE + 0x10000
    scenario.write_network(out, sps, BETA, lanes, seed + 101, base=base, fresh=False)
    scenario.make_wave(out, "modes", fmt, modes, sps, lanes, seed + 1, beta=BETA, pages=pages)
    script.add("section", "modes")
    script.phase("modes configure", 300000)
    scenario.configure(script, lanes, sps, BETA, fmt, page_a, image=base)
    script.phase("modes acquisition", 400000)
    script.add("fec", "expected_modes.txt", 0)
    script.add("bp", 100, 512, 1)
    script.add("play", "adc_modes.hex")
    script.add("lock", 300000)
    script.add("frames", 1, 100000)

    # New page while the frames before it are held in the chain
    script.phase("page change", 100000)
    script.add("mode", MARK_MODE, 60000)
    script.add("hold", HOLD)
    script.say("page B: reversed mode table, new radii and labels")
    scenario.write_page(script, page_b)
    script.commit(scenario.FRAME, 20000)
    script.say("page C while frames of page A are still held: commit waits with BUSY")
    scenario.write_page(script, page_c)
    script.wr(scenario.A_COMMIT, scenario.FRAME)
    script.add("waitset", "%04x" % scenario.A_CST, "00000008", 200)
    script.add("waitclr", "%04x" % scenario.A_COMMIT, "00000002", 40000)
    script.expect(scenario.A_CST, 0, 0x000FFF08)

    script.phase("modes drain", 200000)
    script.add("drain", 6000)
    script.add("check", 0, 0)
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    script = scenario.Script()
    script.add("mem", "mem.hex")
    rate_part(script, args.out, args.lanes, args.seed)
    modes_part(script, args.out, args.lanes, args.seed)
    script.save(os.path.join(args.out, "script.txt"))
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
