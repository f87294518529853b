#!/usr/bin/env python3
"""Vectors and script of the input-idle test: ADC stops shorter than, at and beyond the timeout."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import BASE_FE, network, waveform  # noqa: E402

SPS = 1280.0 / 600.0
BETA = 0.25
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256,
              mode_table=MODE_TABLE)
MODES = (12, 13, 14, 15)
FRAMES = 40
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3

# Timeout field and the stops, each placed in the data of a frame
IDLE_RESET = 16
IDLE_TIMEOUT = 12
IDLE_UNIT = 64
LONG_STOP = 6000
STOPS = (("short", 8, 500, IDLE_TIMEOUT * IDLE_UNIT - 1),
         ("boundary", 13, 600, IDLE_TIMEOUT * IDLE_UNIT),
         ("long", 20, 540, LONG_STOP))

# Watched registers, after OVERFLOW_SEG from the plusargs
A_IRQ_STATUS = 0x0014
A_IRQ_ENABLE = 0x0018
A_FE_WORD1 = BASE_FE + 0x004
IRQ_FRAME_LOST = 2
IRQ_INPUT_IDLE = 17
CNT_FRAME_LOST = 0x1204
CNT_INPUT_IDLE = 0x126C
POLL_CLOCKS = 128
BACKPRESSURE_RUN = {1: 128, 4: 512}


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt)
    print("%.0f Mbaud, %.4f samples per symbol, %d frames of %d symbols, 32APSK" % (
        toplib.symbol_rate(SPS, args.lanes), SPS, FRAMES, fmt.frame_len), flush=True)

    # Scale the pass-through network so that the pilot lands on PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, [MODES[n % 4] for n in range(8)], SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), symbol_ppm=SYMBOL_PPM,
                              timing_offset=TIMING_OFFSET)
    probe["period"] = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Build the waveform, which the stops only delay
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    lead = 64
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed, channel=waveform.Channel(**CHANNEL),
                             lead_symbols=lead, symbol_ppm=SYMBOL_PPM,
                             timing_offset=TIMING_OFFSET)
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    wave["period"] = period
    wave["timing_offset"] = TIMING_OFFSET
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)

    # Place the stops in ADC clocks
    stops = []
    for name, frame, position, length in STOPS:
        sample = (lead + frame * fmt.frame_len + position + TIMING_OFFSET) * period
        clock = int(sample) // args.lanes
        stops.append(dict(name=name, frame=frame, position=position, length=length, clock=clock,
                          declared=length >= IDLE_TIMEOUT * IDLE_UNIT))
        print("  %s stop of %d clocks at ADC clock %d, frame %d position %d" % (
            name, length, clock, frame, position), flush=True)

    # Configure, with the timeout read at reset and then set
    script = toplib.Script()
    script.add("memory", "mem.hex")
    script.read(A_FE_WORD1, "fe_word1_reset")
    script.read(A_IRQ_STATUS, "irq_reset")
    toplib.configure(script, setup)
    script.say("IDLE_TIMEOUT %d (%d clocks)" % (IDLE_TIMEOUT, IDLE_TIMEOUT * IDLE_UNIT))
    script.field(A_FE_WORD1, 24, 8, IDLE_TIMEOUT)
    script.commit(toplib.GROUP_FRONT)
    script.read(A_FE_WORD1, "fe_word1_set")
    script.write(A_IRQ_ENABLE, 1 << IRQ_INPUT_IDLE)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    for address in (A_IRQ_STATUS, CNT_INPUT_IDLE, CNT_FRAME_LOST):
        script.add("watch", "%04x" % address)
    script.add("poll", POLL_CLOCKS)
    script.read(CNT_INPUT_IDLE, "idle_before_play")
    script.read(A_IRQ_STATUS, "irq_before_play")
    script.add("play", "adc.hex")

    # Stop the input, then clear the interrupt bits once lock is back
    for stop in stops:
        script.at(stop["clock"], "%s_stop" % stop["name"])
        script.add("pause", stop["length"])
        script.add("wait", stop["length"] + 200)
        script.read(A_IRQ_STATUS, "irq_%s" % stop["name"])
        script.add("wait_bit", "%04x" % toplib.A_STATUS, 1, 1, 80000, "%s_relock" % stop["name"])
        script.write(A_IRQ_STATUS, (1 << IRQ_INPUT_IDLE) | (1 << IRQ_FRAME_LOST))
        script.read(A_IRQ_STATUS, "irq_%s_cleared" % stop["name"])
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=FRAMES, frame_len=fmt.frame_len,
                       modes=[int(m) for m in modes], bits=5, stops=stops, lead=lead,
                       period=period, timing_offset=TIMING_OFFSET,
                       layout=[int(t) for t in fmt.layout()], clocks=clocks,
                       idle_reset=IDLE_RESET, idle_timeout=IDLE_TIMEOUT, idle_unit=IDLE_UNIT),
                  handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
