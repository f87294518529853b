#!/usr/bin/env python3
"""Vectors and script of the recovery test: a dropout and a clipping burst in 32APSK traffic."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import dmap, network, waveform  # noqa: E402

# Top symbol rate of each build, 1280 / 600 = 320 / 150 samples per symbol
SPS = 1280.0 / 600.0
BETA = 0.25
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128,
              mode_table=MODE_TABLE)
MODES = (12, 13, 14, 15)
FRAMES = 34
EVENT_SYMBOLS = 2000
# Events start inside a frame, so the frame that holds the end of each is known exactly
EVENTS = (("dropout", 9, 200), ("clipping", 21, 300))
CLIP_GAIN = 16.0
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3
# 32APSK rings of unit mean energy with the pilot at 64, away from the reset radii
RADII = dict(RAD1=34, RAD2=92, RAD3=160)
# Matched-filter reach in ADC samples on each side, half of its 129 taps
FILTER_REACH = 64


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
    print("%.0f Mbaud, %.4f samples per symbol, %d frames of %d symbols, 32APSK" % (
        toplib.symbol_rate(SPS, args.lanes), SPS, FRAMES, fmt.frame_len), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP of 64
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, [MODES[n % 4] for n in range(8)], SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), constellations=points,
                              symbol_ppm=SYMBOL_PPM, timing_offset=TIMING_OFFSET)
    probe["period"] = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    net = network.reference_network(amplitude)
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)
    toplib.write_image(args.out, net)

    # Place both events in ADC samples
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    lead = 64
    events = []
    for name, frame, position in EVENTS:
        start = int(round((lead + frame * fmt.frame_len + position + TIMING_OFFSET) * period))
        events.append(dict(name=name, start=start, length=int(round(EVENT_SYMBOLS * period))))
    channel = waveform.Channel(
        **CHANNEL,
        dropouts=tuple((e["start"], e["length"]) for e in events if e["name"] == "dropout"),
        clip_bursts=tuple((e["start"], e["length"], CLIP_GAIN) for e in events
                          if e["name"] == "clipping"))
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed, channel=channel,
                             constellations=points, lead_symbols=lead, symbol_ppm=SYMBOL_PPM,
                             timing_offset=TIMING_OFFSET)
    wave["period"] = period
    wave["timing_offset"] = TIMING_OFFSET
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    clipped = int(np.count_nonzero(np.abs(wave["adc_i"]) >= 2047))
    print("  %d ADC samples, %d clocks, %d samples at full scale" % (len(wave["adc_i"]), clocks,
                                                                       clipped), flush=True)

    # Map the events to frame symbols for the check
    for event in events:
        hit = toplib.affected_symbols(wave, fmt, event["start"], event["length"], FILTER_REACH)
        event["first"] = [int(v) for v in hit[0]]
        event["last"] = [int(v) for v in hit[-1]]
        event["affected"] = [[int(f), int(p)] for f, p in hit]
        print("  %s: ADC samples %d to %d, frame symbols %d.%d to %d.%d" % (
            event["name"], event["start"], event["start"] + event["length"] - 1,
            hit[0][0], hit[0][1], hit[-1][0], hit[-1][1]), flush=True)

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup)
    script.add("backpressure", 100, 512)
    script.add("poll", 256)
    script.add("play", "adc.hex")
    for event in events:
        script.add("at", event["start"] // args.lanes, "%s_start" % event["name"])
        script.add("at", (event["start"] + event["length"]) // args.lanes, "%s_end" % event["name"])
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=FRAMES, frame_len=fmt.frame_len,
                       modes=[int(m) for m in modes], bits=5, events=events,
                       layout=[int(t) for t in fmt.layout()], clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
