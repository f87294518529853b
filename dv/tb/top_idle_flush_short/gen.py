#!/usr/bin/env python3
"""Vectors and script of the short idle timeout test: clean frames, then the input stops with a
short IDLE_TIMEOUT and the open frame is flushed."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

# Samples per symbol near the top rate of each build
SPS = {1: 2.14, 4: 2.5}
BETA = 0.25
ESN0_DB = 35.0
CHANNEL = dict(esn0_db=ESN0_DB, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=8, pilot_spacing=100)
MODES = (0, 1, 2, 3)
FRAMES = 14
# IDLE_TIMEOUT of each case, the shortest and one inside the chain's drain time in the small build
CASES = {"t1": 1, "t4": 4}
LEAD = 64
POLL_CLOCKS = 64


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    if args.case not in CASES:
        return toplib.fail("unknown case %s, expected one of %s" % (args.case, sorted(CASES)))
    idle_timeout = CASES[args.case]
    sps = SPS[args.lanes]
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=BETA, fmt=fmt,
                         fe_fields=dict(IDLE_TIMEOUT=idle_timeout))
    period = sps / (1.0 + SYMBOL_PPM * 1e-6)
    timing_offset = float(np.random.default_rng(4000 + args.seed).uniform(0.0, 1.0))
    print("%.1f Mbaud, %.4f samples per symbol, %d frames of %d symbols (%d data), IDLE_TIMEOUT "
          "%d" % (toplib.symbol_rate(sps, args.lanes), sps, FRAMES, fmt.frame_len,
                  fmt.data_count(), idle_timeout), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, [MODES[n % len(MODES)] for n in range(8)], sps, BETA,
                              args.seed + 50, channel=waveform.Channel(**CHANNEL),
                              symbol_ppm=SYMBOL_PPM, timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Build the waveform, whose end is the input stop
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    wave = waveform.generate(fmt, modes, sps, BETA, args.seed, channel=waveform.Channel(**CHANNEL),
                             lead_symbols=LEAD, symbol_ppm=SYMBOL_PPM, timing_offset=timing_offset)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, 64)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, sps=sps, frames=FRAMES, frame_len=fmt.frame_len,
                       modes=modes, bits=5, lead=LEAD, period=period, timing_offset=timing_offset,
                       layout=[int(t) for t in fmt.layout()], clocks=clocks,
                       idle_timeout=idle_timeout), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
