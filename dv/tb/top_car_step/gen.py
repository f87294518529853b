#!/usr/bin/env python3
"""Vectors and script of the carrier step test: phase steps, cycle slips and frequency steps
inside frames under lock at 20 dB Es/N0."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

SPS = 1280.0 / 600.0
BETA = 0.25
# The frame format of the false-frequency test
FORMAT = dict(frame_len=1312, uw_len=32, hdr_rep=5, pilot_len=16, pilot_spacing=400)
MODE = 0
ESN0_DB = 20.0
OFFSET = 0.004
FRAMES = 20
# Carrier events from this frame on, one per frame: (data position in the frame, kind, value)
FIRST_EVENT = 8
EVENTS = [
    (120, "phase", 50.0), (700, "slip", 90.0), (1000, "freq", 0.0002),
    (300, "phase", -60.0), (1290, "slip", -90.0), (80, "freq", -0.0002),
    (880, "phase", 35.0), (460, "slip", 90.0), (1310, "phase", -45.0),
]
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt)
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    rng = np.random.default_rng(args.seed + 7)
    print("%.0f Mbaud, %d frames of %d symbols, QPSK at %.0f dB Es/N0, %d carrier events" % (
        toplib.symbol_rate(SPS, args.lanes), FRAMES, fmt.frame_len, ESN0_DB, len(EVENTS)),
        flush=True)

    # Scale the pass-through network on a clean probe
    probe = waveform.generate(fmt, [MODE] * 6, SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(esn0_db=30.0), symbol_ppm=SYMBOL_PPM,
                              timing_offset=TIMING_OFFSET)
    probe["period"] = period
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))

    # Shape the frames, then turn the carrier with the events in place
    lead = 64
    build = waveform.build_frames(fmt, [MODE] * FRAMES, np.random.default_rng(args.seed))
    lead_symbols = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead))
    symbols = np.concatenate([lead_symbols, build["symbols"]])
    samples = int(np.ceil(len(symbols) * SPS))
    clean = waveform.shape(symbols, SPS, BETA, samples, symbol_ppm=SYMBOL_PPM,
                           timing_offset=TIMING_OFFSET)
    per_sample = np.full(samples, OFFSET / SPS)
    steps = np.zeros(samples)
    events = []
    for number, (where, kind, value) in enumerate(EVENTS):
        frame = FIRST_EVENT + number
        start = int(round((lead + frame * fmt.frame_len + where + TIMING_OFFSET) * period))
        if kind == "freq":
            per_sample[start:] += value / SPS
        else:
            steps[start:] += np.radians(value)
        events.append(dict(frame=frame, position=where, kind=kind, value=value, sample=start))
        print("  frame %2d position %4d: %s %+g" % (frame, where, kind, value), flush=True)
    phase = 2 * np.pi * np.cumsum(per_sample) + steps + 0.4
    turned = clean * np.exp(1j * phase)
    noise_rng = np.random.default_rng(args.seed + 1)
    adc_i, adc_q, _ = waveform.apply_channel(turned, SPS, waveform.Channel(esn0_db=ESN0_DB),
                                             noise_rng)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), adc_i, adc_q, args.lanes)

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup)
    script.add("backpressure", 100, 512)
    script.add("watch", "%04x" % (toplib.BASE_FSC + toplib.SEC_STAT))
    script.add("poll", 512)
    script.add("play", "adc.hex")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    layout = fmt.layout()
    labels = build["labels"].reshape(FRAMES, fmt.frame_len)[:, layout == waveform.TYPE_DATA]
    np.save(os.path.join(args.out, "sent.npy"), labels.astype(np.int64))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=FRAMES, frame_len=fmt.frame_len, bits=2,
                       first_event=FIRST_EVENT, events=events,
                       layout=[int(t) for t in layout], clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
