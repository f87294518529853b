#!/usr/bin/env python3
"""Injected skips and inserts in frame lock, aimed at the ends of the unique word, the header and
the pilot blocks."""

import argparse
import fractions
import json
import math
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import numpy as np  # noqa: E402

import scenario  # noqa: E402
from pkd_model import dmap, waveform  # noqa: E402

SPS = 2.72
BETA = 0.25
ESN0_DB = 40.0
# 512-symbol frames with 8 pilots every 100 data symbols, 436 data symbols each
FORMAT = dict(frame_len=512, uw_len=32, hdr_rep=3, pilot_len=8, pilot_spacing=100)
# QPSK, 8PSK and 16APSK entries of the reset mode table
MODES = (0, 4, 8)
SLIP_ERASE = 2
STEP_SKIP = 2
STEP_INSERT = 4
KINDS = ("skip", "insert")

# Frames of the waveform: frame lock comes at about frame 6, the slips start at FIRST_FRAME and
# take SLIP_FRAMES, and a few frames follow them
FIRST_FRAME = 10
SLIP_FRAMES = 45
FRAMES = FIRST_FRAME + SLIP_FRAMES + 3

# Three injections a frame, one in each third. The first run places them inside data blocks to
# measure where a write lands, and the aimed run places them on the block ends.
CALIBRATION = (92, 204, 412)
# Block ends by third of the frame, each the last position of its block
THIRDS = (("uw", "header"), ("pilot 1", "pilot 2"), ("pilot 3", "pilot 4"))
# Write clocks of the first run step through the sample phases with this stride
PHASE_STRIDE = 5


def frame_mode(frame):
    """Modes in threes of frames, so that a header left undecided by the timing erasure of a slip
    gives the frame the mode it was sent with (the sink stops at a mode it does not expect)."""
    return MODES[(frame // 3) % len(MODES)]


def block_choices(frame, third):
    """Block ends that an aimed injection may take. The timing erasure of a slip at the end of
    the unique word or the header can leave the header undecided, so these are aimed only in the
    frames that repeat the mode of the frame before. A slip at the end of the unique word also
    fails that word in the carrier check of the data segments, and two failed words in a row
    would erase every segment of the frame between them, so the unique word is aimed only in the
    second frame of each three and the header in the third."""
    if third:
        return THIRDS[third]
    return ((), ("uw",), ("header",))[frame % 3]


def phase_period(lanes):
    """ADC clocks and symbols after which the position of a symbol within a clock repeats."""
    ratio = fractions.Fraction(SPS / lanes).limit_denominator(1000)
    return ratio.numerator, ratio.denominator


def block_ends(fmt):
    """Last frame position of the unique word, the header and each pilot block."""
    layout = fmt.layout()
    ends = {"uw": fmt.uw_len - 1, "header": fmt.uw_len + 4 * fmt.hdr_rep - 1}
    pilot = np.flatnonzero(layout == waveform.TYPE_PILOT)
    last = [int(p) for p in pilot if p + 1 == fmt.frame_len or layout[p + 1] != waveform.TYPE_PILOT]
    for n, position in enumerate(last):
        ends["pilot %d" % (n + 1)] = position
    return ends


def marked_position(kind, end):
    """Frame position of a mark on the on-time item that follows the item at position end: an
    insert repeats the position, a skip steps over one."""
    return end if kind == "insert" else end + 2


def symbol_clock(symbol, lanes):
    """ADC clock, from the start of the file, whose group holds the centre of a symbol that is
    counted from the first frame."""
    return (scenario.LEAD_SYMBOLS + symbol) * SPS / lanes


def calibration_plan(fmt, lanes, latency):
    """Injections inside data blocks, skips and inserts in turn, planned from an estimate of the
    chain latency in symbols. The write clocks of each kind step through the sample phases, so
    that the aimed run finds every phase measured."""
    period, symbols = phase_period(lanes)
    plan = []
    for frame in range(FIRST_FRAME, FIRST_FRAME + SLIP_FRAMES):
        for third, position in enumerate(CALIBRATION):
            kind = KINDS[len(plan) % 2]
            phase = (len(plan) // 2 * PHASE_STRIDE) % period
            nominal = math.ceil(symbol_clock(frame * fmt.frame_len + position + latency, lanes))
            clock = nominal + (phase - nominal + period // 2) % period - period // 2
            shift = (clock - nominal) * symbols / period
            plan.append(dict(kind=kind, frame=frame, position=position + int(round(shift)),
                             target=None, clock=clock))
    return plan


def make_script(out, lanes, plan, fmt):
    """Chain script of one run of the slip section, from the files that main wrote."""
    script = scenario.Script()
    script.add("mem", "mem.hex")
    script.add("section", "slips")
    script.phase("configure", 300000)
    scenario.configure(script, lanes, SPS, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET),
                       slip_erase=SLIP_ERASE, banks=1)
    with open(os.path.join(out, "wave.json")) as handle:
        clocks = json.load(handle)["clocks"]
    script.phase("acquisition", 2 * clocks)
    script.add("fec", "expected_slip.txt", 0)
    script.add("dump", "frames_slip.txt")
    script.add("bp", 100, 512, 1)
    script.add("adcbase")
    script.add("play", "adc_slip.hex")
    script.add("lock", clocks)
    script.add("frames", 1, clocks)

    # Inject at ADC clocks counted from the start of the file
    script.phase("slips", 2 * clocks)
    script.add("clear", scenario.CNT["TIMING_SKIP"])
    script.add("clear", scenario.CNT["TIMING_INSERT"])
    for injection in plan:
        script.add("adcat", injection["clock"])
        script.wr(scenario.A_STR_CTL, STEP_SKIP if injection["kind"] == "skip" else STEP_INSERT)
    script.add("locked")
    script.add("drain", 6000)

    # Decisions and erasures are judged by the post check against the item probe
    script.add("check", 1000000, 1000000)
    for kind, name in (("skip", "TIMING_SKIP"), ("insert", "TIMING_INSERT")):
        script.counter(name, "eq", sum(1 for i in plan if i["kind"] == kind))
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")
    script.save(os.path.join(out, "script.txt"))
    with open(os.path.join(out, "plan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**FORMAT)
    print("gen: %.1f Mbaud, %.2f samples per symbol, %d frames of %d symbols (%d data), "
          "modes %s at %.0f dB" % (scenario.ADC_RATE[lanes] / SPS / 1e6, SPS, FRAMES,
                                   fmt.frame_len, fmt.data_count(), list(MODES), ESN0_DB),
          flush=True)
    print("gen: block ends %s" % block_ends(fmt), flush=True)
    scenario.write_network(args.out, SPS, BETA, lanes, args.seed + 100)
    modes = [frame_mode(n) for n in range(FRAMES)]
    wave = scenario.make_wave(args.out, "slip", fmt, modes, SPS, lanes, args.seed, beta=BETA,
                              esn0_db=ESN0_DB)
    with open(os.path.join(args.out, "wave.json"), "w") as handle:
        json.dump(dict(clocks=wave["clocks"], modes=modes), handle)

    # Plan the first run from the latency estimate that places events in a frame
    latency = scenario.chain.hold_lead(lanes, SPS, 0, fmt.frame_len)
    plan = calibration_plan(fmt, lanes, latency)
    print("gen: first run, %d injections inside data blocks from frame %d, latency estimate %d "
          "symbols" % (len(plan), FIRST_FRAME, latency), flush=True)
    make_script(args.out, lanes, plan, fmt)
    print("gen: done in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
