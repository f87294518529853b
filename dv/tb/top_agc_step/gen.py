#!/usr/bin/env python3
"""Vectors and script of the AGC test: a lasting +20 dB level step and a later -20 dB step."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import dmap, fe, network, waveform  # noqa: E402

SPS = 1280.0 / 600.0
BETA = 0.25
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128,
              mode_table=MODE_TABLE)
MODES = (12, 13, 14, 15)
# Each level lasts past the front end's settling bound for its step and the 4,096-sample window
# over which the bound is judged: 4 * RELEARN + 40,960 samples after the rise, 40,960 after the fall,
# which at 2.13 samples per symbol is 64 and 42 frames, and a few more frames let lock return
FRAMES = 118
STEP_UP = (8, 200)
STEP_DOWN = (72, 300)
STEP_GAIN = 10.0
# Low level, so that the high level stays below the ADC clip level of 2047
RMS = 80.0
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3
RADII = dict(RAD1=34, RAD2=92, RAD3=160)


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
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    print("%.0f Mbaud, %d frames of %d symbols, 32APSK, rms %.0f ADC codes, steps of %+.0f dB" % (
        toplib.symbol_rate(SPS, args.lanes), FRAMES, fmt.frame_len, RMS,
        20 * np.log10(STEP_GAIN)), flush=True)

    # Scale the pass-through network at the level where the model's AGC starts settled, since
    # the AGC output level does not depend on the input level
    probe = waveform.generate(fmt, [MODES[n % 4] for n in range(8)], SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), constellations=points,
                              symbol_ppm=SYMBOL_PPM, timing_offset=TIMING_OFFSET)
    probe["period"] = period
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Place the level steps in ADC samples
    lead = 64
    marks = {}
    for name, (frame, position) in (("up", STEP_UP), ("down", STEP_DOWN)):
        symbol = frame * fmt.frame_len + position
        marks[name] = dict(name=name, frame=frame, position=position, symbol=symbol,
                           sample=int(round((lead + symbol + TIMING_OFFSET) * period)))
    length = marks["down"]["sample"] - marks["up"]["sample"]
    channel = waveform.Channel(rms=RMS, clip_bursts=((marks["up"]["sample"], length, STEP_GAIN),),
                               **CHANNEL)
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed, channel=channel,
                             constellations=points, lead_symbols=lead, symbol_ppm=SYMBOL_PPM,
                             timing_offset=TIMING_OFFSET)
    clipped = int(np.count_nonzero((np.abs(wave["adc_i"]) >= 2047) | (np.abs(wave["adc_q"]) >= 2047)))
    peak = int(max(np.max(np.abs(wave["adc_i"])), np.max(np.abs(wave["adc_q"]))))
    print("  %d ADC samples, peak code %d, %d samples at the clip level" % (
        len(wave["adc_i"]), peak, clipped), flush=True)
    if clipped:
        return toplib.fail("the high level reaches the clip level")
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)

    # Start the AGC settled on the low level, because from its reset gain it needs about 15,000
    # samples to rise by the factor of 6 that the level asks for
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup)
    low = slice(0, marks["up"]["sample"])
    power = 256.0 * float(np.mean(wave["adc_i"][low] ** 2 + wave["adc_q"][low] ** 2))
    agc_gain = int(round(np.sqrt(fe.CFG_RESET["AGC_TARGET"] * 65536.0 / power) * (1 << 24)))
    script.say("AGC loaded with gain %.2f and power %d" % (agc_gain / 2.0 ** 24, power))
    script.write(toplib.BASE_FE + toplib.SEC_CTL + 0x014, agc_gain)
    script.write(toplib.BASE_FE + toplib.SEC_CTL + 0x018, int(power))
    script.write(toplib.BASE_FE + toplib.SEC_CTL, 1 << fe.CTL_AGC_LOAD)
    script.add("backpressure", 100, 512)
    script.add("watch", "%04x" % (toplib.BASE_FE + toplib.SEC_STAT + 0x010))
    script.add("poll", 256)
    script.add("play", "adc.hex")
    for name in ("up", "down"):
        script.add("at", marks[name]["sample"] // args.lanes, "step_%s" % name)
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    # Measure the input power of each level in AGC units (16 x ADC code)
    levels = []
    for first, last in ((0, marks["up"]["sample"]), (marks["up"]["sample"], marks["down"]["sample"]),
                        (marks["down"]["sample"], len(wave["adc_i"]))):
        levels.append(256.0 * float(np.mean(wave["adc_i"][first:last] ** 2
                                            + wave["adc_q"][first:last] ** 2)))
    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=FRAMES, frame_len=fmt.frame_len,
                       modes=[int(m) for m in modes], bits=5, steps=[marks["up"], marks["down"]],
                       layout=[int(t) for t in fmt.layout()], clocks=clocks, period=period,
                       levels=levels, target=fe.CFG_RESET["AGC_TARGET"],
                       relearn=4 * fe.CFG_RESET["RELEARN"],
                       rate=toplib.symbol_rate(SPS, args.lanes)), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
