#!/usr/bin/env python3
"""Vectors and script of the pilot layout recovery test: a dropout that ends just before a unique
word, with frames that hold one or two complete pilot blocks, at the reset frame-sync settings."""

import importlib.util
import json
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402


def load_lock_generator():
    """The lock frame test's generator, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "recovery_lock_gen", os.path.join(HERE, "..", "top_recovery_lock", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


lock = load_lock_generator()

ESN0_DB = 40.0
CHANNEL = dict(esn0_db=ESN0_DB, phase=0.4)
# QPSK entries of the reset mode table, so the header still numbers the frames
MODES = (0, 4, 8, 12)
UW_LEN = 32
FRAME_LEN = 512
HDR_REP = 3
# The dropout ends 10 ADC samples before the start of frame DROP_FRAME, so its tags reach that
# frame's unique word and the first word received clean is the next one
DROP_FRAME = 16
DROP_GAP_SAMPLES = 10
FRAMES = DROP_FRAME + 12
A_FSC_FREQ = toplib.BASE_FSC + toplib.SEC_STAT + 0x004

# Each case: samples per symbol, PILOT_LEN and PILOT_SPACING, and the complete pilot blocks that
# the layout gives a 512-symbol frame with a 32-symbol unique word and HDR_REP 3
CASES = {
    "two8": dict(sps=2.26, pilot_len=8, pilot_spacing=200, complete=2),
    "one8": dict(sps=2.42, pilot_len=8, pilot_spacing=300, complete=1),
    "two2": dict(sps=2.14, pilot_len=2, pilot_spacing=200, complete=2),
    "one16": dict(sps=2.62, pilot_len=16, pilot_spacing=300, complete=1),
    "cut16": dict(sps=2.34, pilot_len=16, pilot_spacing=220, complete=1),
    "cut8": dict(sps=2.78, pilot_len=8, pilot_spacing=150, complete=2),
}


def pilot_blocks(fmt):
    """First position and length of every pilot block of a frame."""
    pilot = (fmt.layout() == waveform.TYPE_PILOT).astype(int)
    edges = np.diff(np.concatenate([[0], pilot, [0]]))
    starts = np.flatnonzero(edges == 1)
    ends = np.flatnonzero(edges == -1)
    return [(int(s), int(e - s)) for s, e in zip(starts, ends)]


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"]
    draw = np.random.default_rng(5000 + args.seed)
    timing_offset = float(draw.uniform(0.0, 1.0))
    fmt = waveform.FrameFormat(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                               pilot_len=case["pilot_len"], pilot_spacing=case["pilot_spacing"],
                               uw_pattern=lock.RESET_PATTERN,
                               mode_table=waveform.FrameFormat().mode_table)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=lock.BETA, fmt=fmt)
    period = sps / (1.0 + lock.SYMBOL_PPM * 1e-6)
    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    blocks = pilot_blocks(fmt)
    complete = [b for b in blocks if b[1] == fmt.pilot_len]
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d frames of %d symbols (%d data), unique word "
          "%d, PILOT_LEN %d, PILOT_SPACING %d, pilot blocks at %s, %d complete, QPSK at %.0f dB" % (
              args.case, toplib.symbol_rate(sps, args.lanes), sps, FRAMES, fmt.frame_len,
              fmt.data_count(), fmt.uw_len, fmt.pilot_len, fmt.pilot_spacing,
              ", ".join("%d (%d)" % b for b in blocks), len(complete), ESN0_DB), flush=True)
    if len(complete) != case["complete"]:
        return toplib.fail("the layout gives %d complete pilot blocks, the case needs %d" % (
            len(complete), case["complete"]))

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, modes[:8], sps, lock.BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), symbol_ppm=lock.SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Place the dropout against the start of frame DROP_FRAME
    frame_start = (lock.LEAD + DROP_FRAME * fmt.frame_len + timing_offset) * period
    clean = int(round(frame_start)) - DROP_GAP_SAMPLES
    length = int(round(lock.EVENT_SYMBOLS * period))
    event = dict(name="dropout1", kind="dropout", frame=DROP_FRAME,
                 offset=(clean - frame_start) / period, start=clean - length, clean=clean,
                 length=length)
    channel = waveform.Channel(**CHANNEL, dropouts=((clean - length, length),))

    # Build the waveform
    wave = waveform.generate(fmt, modes, sps, lock.BETA, args.seed, channel=channel,
                             lead_symbols=lock.LEAD, symbol_ppm=lock.SYMBOL_PPM,
                             timing_offset=timing_offset)
    wave["period"] = period
    wave["timing_offset"] = timing_offset
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    hit = toplib.affected_symbols(wave, fmt, event["start"], event["length"], toplib.FILTER_REACH)
    event["affected"] = [[int(f), int(p)] for f, p in hit]
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)
    print("  dropout: ADC samples %d to %d, frame symbols %d.%d to %d.%d, first clean sample %d, "
          "%+d ADC samples from the start of frame %d" % (
              event["start"], clean - 1, hit[0][0], hit[0][1], hit[-1][0], hit[-1][1], clean,
              clean - int(round(frame_start)), DROP_FRAME), flush=True)

    # Write the script, polling the frame unit's STAT and FREQ words
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, lock.BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % lock.A_FSC_STAT)
    script.add("watch", "%04x" % A_FSC_FREQ)
    script.add("poll", lock.POLL_CLOCKS)
    script.add("play", "adc.hex")
    script.at(event["start"] // args.lanes, "dropout1_start")
    script.at(clean // args.lanes, "dropout1_end")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, stages=0, dec_stages=0,
                       uw_len=fmt.uw_len, confirm=2, idle=16, frames=FRAMES,
                       frame_len=fmt.frame_len, modes=[int(m) for m in modes], bits=5,
                       lead=lock.LEAD, period=period, timing_offset=timing_offset, events=[event],
                       latency=lock.FSC_LATENCY[args.lanes], layout=[int(t) for t in fmt.layout()],
                       clocks=clocks, pilot_len=fmt.pilot_len, pilot_spacing=fmt.pilot_spacing,
                       blocks=blocks, offset=0.0), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
