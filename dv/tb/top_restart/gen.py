#!/usr/bin/env python3
"""Vectors and script of the restart test, a RESTART of timing recovery in frame lock."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

# Samples per symbol of the small build, and the range the large build draws from
SPS_SMALL = 2.6
SPS_LARGE = (2.5, 3.2)
BETA = 0.2
ESN0_DB = 40.0
# Symbol-clock offset against STEP, drawn in this range
SYMBOL_PPM = (200.0, 450.0)
# 512-symbol frames with 8 pilots every 100 data symbols, 436 data symbols each
FORMAT = dict(frame_len=512, uw_len=32, hdr_rep=3, pilot_len=8, pilot_spacing=100)
# QPSK and 32APSK entries of the reset mode table, with the carrier check threshold that the frame
# unit's section gives for 32APSK
MODES = (0, 3)
SEG_THRESH = 0x0600
FRAMES = 26
A_RESTART = toplib.caplib.BASE_STR + toplib.SEC_CTL
POLL_CLOCKS = 256
BACKPRESSURE_RUN = {1: 128, 4: 512}
# Budget for frame lock after the file starts, in clocks
LOCK_BUDGET = 200000


def draw_run(seed, lanes):
    """Rate, symbol-clock offset, timing phase and restart point that a seed gives."""
    draw = np.random.default_rng(1000 + seed)
    sps = SPS_SMALL if lanes == 1 else float(draw.uniform(*SPS_LARGE))
    ppm = float(draw.uniform(*SYMBOL_PPM))
    timing_offset = float(draw.uniform(0.0, 1.0))
    # Restart from one to two frames after lock, so that the seeds place it anywhere in a frame
    restart_frames = 1.0 + float(draw.uniform(0.0, 1.0))
    return dict(sps=sps, ppm=ppm, timing_offset=timing_offset, restart_frames=restart_frames,
                seed=seed)


def main(runs=None):
    """Write the run's files from the seed's own draw, or from a fixed run per lane count."""
    args = toplib.parse_args(__doc__)
    started = time.time()
    run = runs[args.lanes] if runs else draw_run(args.seed, args.lanes)
    sps, ppm = run["sps"], run["ppm"]
    timing_offset, restart_frames = run["timing_offset"], run["restart_frames"]
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=BETA, fmt=fmt,
                         fsc_fields=dict(SEG_THRESH=SEG_THRESH))
    period = sps / (1.0 + ppm * 1e-6)
    print("%.1f Mbaud, %.4f samples per symbol, %+.0f ppm symbol clock, %d frames of %d symbols "
          "(%d data), QPSK and 32APSK at %.0f dB" % (
              toplib.symbol_rate(sps, args.lanes), sps, ppm, FRAMES, fmt.frame_len,
              fmt.data_count(), ESN0_DB), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    channel = waveform.Channel(esn0_db=ESN0_DB, freq=1.0e-4, phase=0.4)
    probe = waveform.generate(fmt, [MODES[n % 2] for n in range(8)], sps, BETA, run["seed"] + 50,
                              channel=channel, symbol_ppm=ppm, timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Build the waveform
    lead = 64
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    wave = waveform.generate(fmt, modes, sps, BETA, run["seed"], channel=channel, lead_symbols=lead,
                             symbol_ppm=ppm, timing_offset=timing_offset)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)

    # Restart timing recovery after frame lock, with the input running on
    wait_clocks = int(round(restart_frames * fmt.frame_len * period / args.lanes))
    print("  RESTART %.2f frames after frame lock" % restart_frames, flush=True)
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    script.add("wait_bit", "%04x" % toplib.A_STATUS, 1, 1, LOCK_BUDGET, "frame_lock")
    script.add("wait", wait_clocks)
    script.read(toplib.A_STATUS, "restart")
    script.write(A_RESTART, 1)
    script.read(toplib.A_STATUS, "after_restart")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=FRAMES, frame_len=fmt.frame_len, sps=sps, ppm=ppm,
                       modes=[int(m) for m in modes], bits=5, lead=lead, period=period,
                       timing_offset=timing_offset, restart_frames=restart_frames,
                       layout=[int(t) for t in fmt.layout()],
                       clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
