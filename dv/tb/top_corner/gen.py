#!/usr/bin/env python3
"""Timing corners: exactly 2 samples per symbol at the top rate, and slips swept across windows."""

import argparse
import fractions
import itertools
import json
import math
import os
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import scenario  # noqa: E402
from pkd_model import chain, dmap, waveform  # noqa: E402

BETA = 0.25
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
CYCLE = [0, 4, 8, 12]
SLIP_ERASE = 2

# Exactly 2 samples per symbol with the symbol clock a little fast, so the strobe limit is reached
EDGE_SPS = 2.0
EDGE_PPM = 300.0
EDGE_FRAMES = 34
# Isolated errors from timing jitter without strobe headroom, in ppm of checked bits
EDGE_BER = 1000

# Skips and inserts alternate, one a frame, from a frame well after lock
SLIP_BAUD = {1: 80e6, 4: 300e6}
PER_KIND = 36
SLIP_FIRST_FRAME = 14
SLIP_FRAMES = SLIP_FIRST_FRAME + 2 * PER_KIND + 4
STEP_SKIP = 2
STEP_INSERT = 4
# Frame position at the timing unit from which the marks of each kind cover two windows, inside the
# data block from 364 to 491
SLIP_TARGET = 372
WINDOW = 16
KINDS = ("skip", "insert")
# Frame positions at which an aimed injection may be planned and land, inside the same data block
AIM_LOW = SLIP_TARGET
AIM_HIGH = 472
# Symbols the timing erasure may add to the repair of one slip, at the rates of the window sweep
TIMING_ERASED_MAX = 8

# Slips at the top rate, 2.13 samples per symbol, whose insert ramps last about 30 symbols
FAST_BAUD = {1: 150e6, 4: 600e6}
FAST_PER_KIND = 8
FAST_FIRST_FRAME = 14
FAST_FRAMES = FAST_FIRST_FRAME + 2 * FAST_PER_KIND + 4
# Frame position at the timing unit of every slip, inside the data block from 220 to 347, so that
# the ramps and their erased windows stay clear of the header and the pilots
FAST_TARGET = 270
# Erased symbols per slip at the reset erasure reach, which erases whole windows around every tag
FAST_ERASED_MAX = 96


def edge_part(script, out, lanes, seed, fmt):
    modes = [CYCLE[n % 4] for n in range(EDGE_FRAMES)]
    print("edge: %.0f Mbaud, exactly %.1f samples per symbol, symbol clock %+.0f ppm" % (
        scenario.ADC_RATE[lanes] / EDGE_SPS / 1e6, EDGE_SPS, EDGE_PPM), flush=True)
    scenario.write_network(out, EDGE_SPS, BETA, lanes, seed + 100)
    wave = scenario.make_wave(out, "edge", fmt, modes, EDGE_SPS, lanes, seed, beta=BETA,
                              symbol_ppm=EDGE_PPM)
    script.add("section", "edge")
    script.phase("edge configure", 300000)
    scenario.configure(script, lanes, EDGE_SPS, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET),
                       erase_reach=0, slip_erase=SLIP_ERASE)
    script.phase("edge frames", 3 * wave["clocks"])
    script.add("fec", "expected_edge.txt", 0)
    script.add("dump", "frames_edge.txt")
    script.add("play", "adc_edge.hex")
    script.add("lock", wave["clocks"])
    script.add("frames", 1, wave["clocks"])
    script.add("mark")
    script.add("locked")
    script.add("drain", 6000)
    script.add("report", fmt.frame_len)
    script.add("check", EDGE_BER, EDGE_FRAMES * fmt.frame_len)
    script.counter("TIMING_SKIP", "ge", 0)
    script.counter("TIMING_INSERT", "ge", 0)
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")


def slip_part(script, out, lanes, seed, fmt, aim=None):
    """Slip section of the script. aim gives, for a kind, the landing offsets of an earlier run,
    and its injections are then planned onto window starts from them."""
    sps = scenario.ADC_RATE[lanes] / SLIP_BAUD[lanes]
    modes = [CYCLE[n % 4] for n in range(SLIP_FRAMES)]
    print("slips: %.0f Mbaud, %d skips and %d inserts" % (SLIP_BAUD[lanes] / 1e6, PER_KIND,
                                                         PER_KIND), flush=True)
    base = scenario.IMAGE_BASE + 0x10000
    scenario.write_network(out, sps, BETA, lanes, seed + 101, base=base, fresh=False)
    wave = scenario.make_wave(out, "slip", fmt, modes, sps, lanes, seed + 1, beta=BETA)
    script.add("section", "slip")
    script.phase("slip configure", 300000)
    scenario.configure(script, lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET),
                       erase_reach=0, slip_erase=SLIP_ERASE, image=base)
    script.phase("slip acquisition", 2 * wave["clocks"])
    script.add("fec", "expected_slip.txt", 0)
    script.add("dump", "frames_slip.txt")
    script.add("bp", 100, 512, 1)
    script.add("adcbase")
    script.add("play", "adc_slip.hex")
    script.add("lock", wave["clocks"])
    script.add("frames", 1, wave["clocks"])

    # Inject at ADC clocks counted from the start of the file
    script.phase("slips", 2 * wave["clocks"])
    script.add("clear", scenario.CNT["TIMING_SKIP"])
    script.add("clear", scenario.CNT["TIMING_INSERT"])
    latency = chain.hold_lead(lanes, sps, scenario.decimation_for(sps), fmt.frame_len)
    plan = slip_plan(fmt, sps, lanes, latency, aim or {})
    with open(os.path.join(out, "slip_plan.json"), "w") as handle:
        json.dump(plan, handle)
    for k, injection in enumerate(plan):
        script.add("adcat", injection["clock"])
        script.wr(scenario.A_STR_CTL, STEP_SKIP if k % 2 == 0 else STEP_INSERT)
    script.add("locked")
    script.add("drain", 6000)
    # Decisions near the repairs are judged by the post check, which knows where they are
    script.add("check", 1000000, 2 * PER_KIND * (2 * SLIP_ERASE + 1 + TIMING_ERASED_MAX))
    script.counter("TIMING_SKIP", "eq", PER_KIND)
    script.counter("TIMING_INSERT", "eq", PER_KIND)
    for name in ("OVERFLOW_SEG", "FRAME_LOST", "FRAME_DROP", "NO_BANK"):
        script.counter(name, "eq", 0)
    script.counter("ERASED_SYM", "erased")
    script.counter("FRAME_OUT", "frames")


def longest_run(values):
    run = sorted(values)
    return max(sum(1 for _ in group) for _, group in itertools.groupby(
        enumerate(run), key=lambda item: item[1] - item[0]))


def slip_plan(fmt, sps, lanes, latency, aim):
    """ADC clocks and planned frame positions of the injections, skips in even frames and inserts
    in odd ones.

    A write acts on the symbol that the timing unit holds when it lands, and which symbol that is
    depends on where the symbol's samples fall within an ADC clock. Every injection is therefore
    timed on a symbol of one phase, whose index from the start of the file is a fixed value modulo
    the period after which symbol * sps / LANES repeats its fraction (15 symbols at 300 Mbaud in
    the large build, 1 at 80 Mbaud in the small one). Each kind then lands on its planned frame
    positions plus one latency, and the planned positions of a kind fill two windows in a row.
    The timing unit moves a repair by a symbol or two from injection to injection, so a kind
    given in aim is planned instead so that every injection lands on a window start at one of
    the offsets seen in an earlier run, taken in turn from the most frequent one.
    """
    ratio = fractions.Fraction(sps / lanes).limit_denominator(1000)
    period = ratio.denominator
    phase = period // 2
    bases = [scenario.LEAD_SYMBOLS + (SLIP_FIRST_FRAME + k) * fmt.frame_len + latency
             + SLIP_TARGET for k in range(2 * PER_KIND)]

    # Give each injection the lowest free position of the phase from a start that makes the
    # longest run, for each kind
    offsets = [None] * len(bases)
    for kind in (0, 1):
        best = None
        for start in range(period):
            taken = []
            for k in range(kind, len(bases), 2):
                offset = start + (phase - bases[k] - start) % period
                while offset in taken:
                    offset += period
                taken.append(offset)
            if best is None or longest_run(taken) > longest_run(best):
                best = taken
        offsets[kind::2] = best
        print("  %s: planned positions %d to %d, %d in a row" % (
            KINDS[kind], SLIP_TARGET + min(best), SLIP_TARGET + max(best),
            longest_run(best)), flush=True)
        assert longest_run(best) >= 2 * WINDOW

    # Aim the kinds of an earlier run without a window-start hit
    for kind, seen in aim.items():
        order = sorted(set(seen), key=lambda d: (-seen.count(d), abs(d)))
        aimed = 0
        for n, k in enumerate(range(KINDS.index(kind), len(bases), 2)):
            landing = order[n % len(order)]
            fits = [offset for offset in range(max(AIM_LOW - landing, AIM_LOW) - SLIP_TARGET,
                                               min(AIM_HIGH - landing, AIM_HIGH) - SLIP_TARGET + 1)
                    if (offset - phase + bases[k]) % period == 0
                    and (SLIP_TARGET + offset + landing) % WINDOW == 0]

            # Take the window starts of the block in turn
            if fits:
                offsets[k] = fits[(n // len(order)) % len(fits)]
                aimed += 1
        print("  %s: %d of %d injections aimed at window starts from landing offsets %s" % (
            kind, aimed, PER_KIND, order), flush=True)
    return [dict(kind=KINDS[k % 2], frame=SLIP_FIRST_FRAME + k, position=SLIP_TARGET + offset,
                 clock=math.ceil((base + offset) * ratio))
            for k, (base, offset) in enumerate(zip(bases, offsets))]


def fast_part(script, out, lanes, seed, fmt):
    sps = scenario.ADC_RATE[lanes] / FAST_BAUD[lanes]
    modes = [CYCLE[n % 4] for n in range(FAST_FRAMES)]
    print("fast slips: %.0f Mbaud, %.4f samples per symbol, %d skips and %d inserts" % (
        FAST_BAUD[lanes] / 1e6, sps, FAST_PER_KIND, FAST_PER_KIND), flush=True)
    base = scenario.IMAGE_BASE + 0x20000
    scenario.write_network(out, sps, BETA, lanes, seed + 102, base=base, fresh=False)
    wave = scenario.make_wave(out, "fast", fmt, modes, sps, lanes, seed + 2, beta=BETA)
    script.add("section", "fast")
    script.phase("fast configure", 300000)
    scenario.configure(script, lanes, sps, BETA, fmt, dmap.page_from_words(dmap.CFG_RESET),
                       slip_erase=SLIP_ERASE, image=base)
    script.phase("fast acquisition", 2 * wave["clocks"])
    script.add("fec", "expected_fast.txt", 0)
    script.add("dump", "frames_fast.txt")
    script.add("bp", 100, 512, 1)
    script.add("adcbase")
    script.add("play", "adc_fast.hex")
    script.add("lock", wave["clocks"])
    script.add("frames", 1, wave["clocks"])

    # Inject one slip a frame, skips and inserts in turn, at ADC clocks from the start of the file
    script.phase("fast slips", 2 * wave["clocks"])
    script.add("clear", scenario.CNT["TIMING_SKIP"])
    script.add("clear", scenario.CNT["TIMING_INSERT"])
    latency = chain.hold_lead(lanes, sps, scenario.decimation_for(sps), fmt.frame_len)
    for k in range(2 * FAST_PER_KIND):
        symbol = (scenario.LEAD_SYMBOLS + (FAST_FIRST_FRAME + k) * fmt.frame_len + latency
                  + FAST_TARGET)
        script.add("adcat", math.ceil(symbol * sps / lanes))
        script.wr(scenario.A_STR_CTL, STEP_SKIP if k % 2 == 0 else STEP_INSERT)
    script.add("locked")
    script.add("drain", 6000)
    # Decisions near the slips are judged by the post check
    script.add("check", 1000000, 2 * FAST_PER_KIND * FAST_ERASED_MAX)
    script.counter("TIMING_SKIP", "eq", FAST_PER_KIND)
    script.counter("TIMING_INSERT", "eq", FAST_PER_KIND)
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
    fmt = waveform.FrameFormat(**FORMAT)
    script = scenario.Script()
    script.add("mem", "mem.hex")
    edge_part(script, args.out, args.lanes, args.seed, fmt)
    slip_part(script, args.out, args.lanes, args.seed, fmt)
    fast_part(script, args.out, args.lanes, args.seed, fmt)
    script.save(os.path.join(args.out, "script.txt"))
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
