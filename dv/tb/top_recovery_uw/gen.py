#!/usr/bin/env python3
"""Vectors and script of the unique-word recovery test, a dropout or input stops at the reset
frame-sync settings with unique words of 32 to 128 symbols."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

BETA = 0.25
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
# Pattern bits 127 to 64 of the 128-symbol word, above the reset bits 63 to 0
UW_PAT2 = 0xB5B66456
UW_PAT3 = 0xA8BFF983
RESET_PATTERN = waveform.FrameFormat().uw_pattern
# Samples per symbol of each case in the small and the large build, the unique word, the modes
# (entries of the reset mode table) and the event
CASES = {
    "drop32": dict(sps={1: 2.2, 4: 6.4}, uw_len=32, modes=(0, 1, 2, 3), event="dropout"),
    "drop64": dict(sps={1: 2.2, 4: 3.2}, uw_len=64, modes=(0, 1, 2, 3), event="dropout"),
    "drop128": dict(sps={1: 2.2, 4: 2.2}, uw_len=128, modes=(0, 1, 2, 3), event="dropout"),
    "idle222": dict(sps={1: 2.22, 4: 2.22}, uw_len=32, modes=(0, 1), event="stop"),
    "idle271": dict(sps={1: 2.71, 4: 2.71}, uw_len=32, modes=(0, 1), event="stop"),
}
LAYOUT = dict(frame_len=512, hdr_rep=3, pilot_len=8, pilot_spacing=100)

# Zero input for 2,000 symbols that ends 35 ADC samples before the start of frame DROP_FRAME, which
# is 16 symbols at the small build's 2.2 samples per symbol. The matched filter and the dropout tag
# then reach into the next unique word at every rate of the test.
DROP_SYMBOLS = 2000
DROP_GAP_SAMPLES = 35
DROP_FRAME = 14
DROP_FRAMES = 22
# Input stops longer than the reset IDLE_TIMEOUT of 16 x 64 clocks, the first in frame STOP_FIRST
# and then every STOP_EVERY frames, each at a position in its frame drawn from the seed
STOP_CLOCKS = 2048
STOP_COUNT = 4
STOP_FIRST = 9
STOP_EVERY = 8
STOP_FRAMES = STOP_FIRST + STOP_COUNT * STOP_EVERY + 1
POLL_CLOCKS = 128
BACKPRESSURE_RUN = {1: 128, 4: 512}


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"][args.lanes]
    draw = np.random.default_rng(2000 + args.seed)
    timing_offset = float(draw.uniform(0.0, 1.0))
    pattern = RESET_PATTERN | (UW_PAT2 << 64) | (UW_PAT3 << 96)
    fmt = waveform.FrameFormat(uw_len=case["uw_len"], uw_pattern=pattern,
                               mode_table=waveform.FrameFormat().mode_table, **LAYOUT)
    extra = dict(UW_PAT2=UW_PAT2, UW_PAT3=UW_PAT3) if case["uw_len"] > 64 else {}
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=BETA, fmt=fmt, fsc_fields=extra)
    period = sps / (1.0 + SYMBOL_PPM * 1e-6)
    frames = DROP_FRAMES if case["event"] == "dropout" else STOP_FRAMES
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d frames of %d symbols (%d data), unique word "
          "%d, modes %s" % (args.case, toplib.symbol_rate(sps, args.lanes), sps, frames,
                            fmt.frame_len, fmt.data_count(), fmt.uw_len, case["modes"]),
          flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    channel = waveform.Channel(**CHANNEL)
    probe = waveform.generate(fmt, [case["modes"][n % len(case["modes"])] for n in range(8)], sps,
                              BETA, args.seed + 50, channel=channel, symbol_ppm=SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Place the events in ADC samples
    lead = 64
    events = []
    if case["event"] == "dropout":
        end = int(round((lead + DROP_FRAME * fmt.frame_len + timing_offset) * period))
        end -= DROP_GAP_SAMPLES
        length = int(round(DROP_SYMBOLS * period))
        events.append(dict(name="dropout", start=end - length, length=length, clean=end))
        channel = waveform.Channel(**CHANNEL, dropouts=((end - length, length),))
    else:
        for number in range(STOP_COUNT):
            position = float(draw.uniform(0.0, fmt.frame_len))
            frame = STOP_FIRST + number * STOP_EVERY
            sample = (lead + frame * fmt.frame_len + position + timing_offset) * period
            events.append(dict(name="stop%d" % (number + 1), clock=int(sample) // args.lanes,
                               length=STOP_CLOCKS, frame=frame, position=position))

    # Build the waveform, which the input stops only delay
    modes = [case["modes"][n % len(case["modes"])] for n in range(frames)]
    wave = waveform.generate(fmt, modes, sps, BETA, args.seed, channel=channel, lead_symbols=lead,
                             symbol_ppm=SYMBOL_PPM, timing_offset=timing_offset)
    wave["period"] = period
    wave["timing_offset"] = timing_offset
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)
    for event in events:
        if event["name"] == "dropout":
            hit = toplib.affected_symbols(wave, fmt, event["start"], event["length"],
                                          toplib.FILTER_REACH)
            event["affected"] = [[int(f), int(p)] for f, p in hit]
            print("  dropout: ADC samples %d to %d, frame symbols %d.%d to %d.%d" % (
                event["start"], event["clean"] - 1, hit[0][0], hit[0][1], hit[-1][0], hit[-1][1]),
                flush=True)
        else:
            print("  %s: %d clocks at ADC clock %d, frame %d position %.0f" % (
                event["name"], event["length"], event["clock"], event["frame"],
                event["position"]), flush=True)

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    for event in events:
        if event["name"] == "dropout":
            script.at(event["start"] // args.lanes, "dropout_start")
            script.at(event["clean"] // args.lanes, "dropout_end")
        else:
            script.at(event["clock"], event["name"])
            script.add("pause", event["length"])
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, uw_len=fmt.uw_len,
                       frames=frames, frame_len=fmt.frame_len, modes=[int(m) for m in modes],
                       bits=5, lead=lead, period=period, timing_offset=timing_offset,
                       events=events, layout=[int(t) for t in fmt.layout()], clocks=clocks),
                  handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
