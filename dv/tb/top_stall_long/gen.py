#!/usr/bin/env python3
"""Vectors and script of the long-stall test: tready held low past the window record queue."""

import json
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import dmap, network, waveform  # noqa: E402

# Top symbol rate of each build, 600 Mbaud large and 150 Mbaud small
SPS = 1280.0 / 600.0
BETA = 0.25
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
# The reset frame length, longer than the record queue's reach in both builds
FORMAT = dict(frame_len=2048, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256,
              mode_table=MODE_TABLE)
MODES = (12, 13, 14, 15)
STEP = 16
# Window records of the sequencer and the stall as a multiple of the time they take to fill
RECORDS = {1: 256, 4: 1024}
STALL_FACTOR = 2.25
# Frames ahead of the stall, for lock and clean frames, and after it, for the recovery
FRAMES_BEFORE = 6
FRAMES_AFTER = 10
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3
LEAD_SYMBOLS = 64
# Random backpressure around the stall, at a run length each build tolerates
BACKPRESSURE = 100
LONGEST_RUN = {1: 128, 4: 512}
RADII = dict(RAD1=34, RAD2=92, RAD3=160)
IDLE_BUDGET = 200000


def demap_page(fmt):
    page = dmap.page_from_words(dmap.CFG_RESET)
    page = dmap.set_field(page, "MODE_MOD", toplib.mode_word(fmt))
    for name, value in RADII.items():
        page = dmap.set_field(page, "32APSK_" + name, value)
    return page


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    page = demap_page(fmt)
    setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt, page=page)
    points = {waveform.MOD_32APSK: waveform.constellation(waveform.MOD_32APSK, page)}
    baud = toplib.symbol_rate(SPS, args.lanes)

    # Size the stall from the record queue: one window per STEP symbols at the symbol rate
    symbols_per_clock = baud / 320.0
    fill_clocks = RECORDS[args.lanes] * STEP / symbols_per_clock
    stall = int(math.ceil(STALL_FACTOR * fill_clocks))
    stall_frames = int(math.ceil(stall * symbols_per_clock / fmt.frame_len))
    frames = FRAMES_BEFORE + stall_frames + FRAMES_AFTER
    print("%.0f Mbaud, %.4f samples per symbol, %d frames of %d symbols, 32APSK" % (
        baud, SPS, frames, fmt.frame_len), flush=True)
    print("record queue of %d windows fills in %.0f clocks, stall of %d clocks (%.2f times), "
          "%d frames of input during it" % (RECORDS[args.lanes], fill_clocks, stall,
                                            stall / fill_clocks, stall_frames), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP of 64
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe_fmt = waveform.FrameFormat(**dict(FORMAT, frame_len=512, pilot_spacing=128))
    probe_setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=probe_fmt, page=page)
    probe = waveform.generate(probe_fmt, [MODES[n % 4] for n in range(8)], SPS, BETA,
                              args.seed + 50, channel=waveform.Channel(**CHANNEL),
                              constellations=points, symbol_ppm=SYMBOL_PPM,
                              timing_offset=TIMING_OFFSET)
    probe["period"] = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, probe_setup)
    net = network.reference_network(amplitude)
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)
    toplib.write_image(args.out, net)

    # Write the vectors
    modes = [MODES[n % len(MODES)] for n in range(frames)]
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed, channel=waveform.Channel(**CHANNEL),
                             constellations=points, lead_symbols=LEAD_SYMBOLS,
                             symbol_ppm=SYMBOL_PPM, timing_offset=TIMING_OFFSET)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    stall_at = int(round((LEAD_SYMBOLS + FRAMES_BEFORE * fmt.frame_len) * period / args.lanes))
    print("  %d ADC samples, %d clocks, stall from ADC clock %d" % (len(wave["adc_i"]), clocks,
                                                                  stall_at), flush=True)

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup)
    script.add("backpressure", BACKPRESSURE, LONGEST_RUN[args.lanes])
    script.add("poll", 256)
    script.add("play", "adc.hex")
    script.add("at", stall_at, "stall_start")
    script.add("hold", stall)
    script.add("wait", stall)
    script.say("tready released")
    script.add("drain", 60000)
    script.add("wait_bit", "%04x" % toplib.caplib.A_SEQ_STATUS, 0, 1, IDLE_BUDGET,
               "sequencer_idle")
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=frames, frame_len=fmt.frame_len,
                       modes=[int(m) for m in modes], bits=5, lead=LEAD_SYMBOLS, period=period,
                       timing_offset=TIMING_OFFSET, layout=[int(t) for t in fmt.layout()],
                       clocks=clocks, stall_at=stall_at, stall=stall,
                       fill_clocks=fill_clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
