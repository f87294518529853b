#!/usr/bin/env python3
"""Vectors and script of the lock frame recovery test: dropouts, clipping bursts and input stops
that end at chosen offsets from a frame start, across rates, unique words, CONFIRM_N values and
IDLE_TIMEOUT values, with tready holds around the lock frame."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

BETA = 0.25
ESN0_DB = 35.0
CHANNEL = dict(esn0_db=ESN0_DB, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
UW_PAT2 = 0xB5B66456
UW_PAT3 = 0xA8BFF983
RESET_PATTERN = waveform.FrameFormat().uw_pattern
LAYOUT = dict(frame_len=512, hdr_rep=3, pilot_len=8, pilot_spacing=100)
A_DEC = 0x0400
A_FSC_STAT = 0x0B80
EVENT_SYMBOLS = 2000
CLIP_GAIN = 16.0
LEAD = 64
POLL_CLOCKS = 64

# Each case: samples per symbol of the small and the large build, unique word, CONFIRM_N,
# IDLE_TIMEOUT, and events as (kind, sent frame, offset of the first clean sample from that frame's
# start in symbols, stop length in clocks). A case with holds holds tready low for a number of
# clocks, a given number of clocks after the STATUS poll that sees the lock after each event.
# Frames cycle through the first four entries of the reset mode table, QPSK to 32APSK.
ALL = (0, 1, 2, 3)
CASES = {
    "u32_hold": dict(sps={1: 2.14, 4: 2.5}, uw=32, hold={1: 300, 4: 400}, hold_after=(0, 200, 500),
                     events=[("dropout", 14, -16), ("clip", 24, 10), ("stop", 32, -12, 2048)]),
    "u96_t8": dict(sps={1: 3.4, 4: 3.0}, uw=96, idle=8, events=[
        ("clip", 14, -40), ("dropout", 24, 3), ("stop", 32, 240, 700)]),
    "u128_t64": dict(sps={1: 2.6, 4: 3.2}, uw=128, idle=64, hold={1: 400, 4: 500},
                     hold_after=(100, 0, 300), events=[
                         ("clip", 14, -30), ("dropout", 24, 5), ("stop", 32, 100, 4500)]),
    "confirm1": dict(sps={1: 2.5, 4: 2.7}, uw=48, confirm=1, events=[
        ("dropout", 14, -16), ("clip", 25, 4), ("stop", 32, -10, 2048)]),
    "confirm3": dict(sps={1: 2.2, 4: 2.6}, uw=64, confirm=3, events=[
        ("dropout", 14, -16), ("clip", 25, 4), ("stop", 33, 150, 2048)]),
    "dec1": dict(sps={1: 10.0, 4: 12.0}, uw=32, events=[
        ("clip", 14, -20), ("dropout", 24, 2), ("stop", 32, -5, 2048)]),
}
BACKPRESSURE_RUN = {1: 64, 4: 256}
# Clocks from an ADC sample to the frame unit's output at DEC_STAGES 0 (chain latency table), and
# about 150 ADC samples more for each halfband stage. The check measures the latency of its run and
# falls back on this figure only when it cannot.
FSC_LATENCY = {1: 655, 4: 246}


def decimation_for(sps):
    """Halfband stages that bring the ADC samples per symbol to at most 8."""
    stages = 0
    while sps / (1 << stages) > 8.0 + 1e-9 and stages < 4:
        stages += 1
    return stages


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"][args.lanes]
    stages = decimation_for(sps)
    post = sps / (1 << stages)
    confirm = case.get("confirm", 2)
    idle = case.get("idle", 16)
    draw = np.random.default_rng(3000 + args.seed)
    timing_offset = float(draw.uniform(0.0, 1.0))
    pattern = RESET_PATTERN | (UW_PAT2 << 64) | (UW_PAT3 << 96)
    fmt = waveform.FrameFormat(uw_len=case["uw"], uw_pattern=pattern,
                               mode_table=waveform.FrameFormat().mode_table, **LAYOUT)
    fields = dict(CONFIRM_N=confirm)
    if case["uw"] > 64:
        fields.update(UW_PAT2=UW_PAT2, UW_PAT3=UW_PAT3)
    fe_fields = dict(IDLE_TIMEOUT=idle) if idle != 16 else {}
    setup = toplib.Setup(lanes=args.lanes, sps=post, beta=BETA, fmt=fmt, fsc_fields=fields,
                         fe_fields=fe_fields)
    period = sps / (1.0 + SYMBOL_PPM * 1e-6)
    frames = max(e[1] for e in case["events"]) + 10
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d halfband stages, %d frames of %d symbols "
          "(%d data), unique word %d, CONFIRM_N %d, IDLE_TIMEOUT %d" % (
              args.case, toplib.symbol_rate(sps, args.lanes), sps, stages, frames, fmt.frame_len,
              fmt.data_count(), fmt.uw_len, confirm, idle), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, [ALL[n % len(ALL)] for n in range(8)],
                              post, BETA, args.seed + 50, channel=waveform.Channel(**CHANNEL),
                              symbol_ppm=SYMBOL_PPM, timing_offset=timing_offset)
    probe["period"] = post / (1.0 + SYMBOL_PPM * 1e-6)
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    noise = 10.0 ** (-ESN0_DB / 10.0)
    amplitude *= np.sqrt((1.0 + post * noise) / (1.0 + sps * noise))
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    def start_sample(index):
        return (LEAD + index * fmt.frame_len + timing_offset) * period

    # Place the events in ADC samples
    events = []
    dropouts, bursts = [], []
    for number, spec in enumerate(case["events"]):
        kind, frame, offset = spec[:3]
        clean = int(round(start_sample(frame) + offset * period))
        name = "%s%d" % (kind, number + 1)
        if kind == "stop":
            clean -= clean % args.lanes
            events.append(dict(name=name, kind=kind, frame=frame, offset=offset, start=clean,
                               clean=clean, length=spec[3], clock=clean // args.lanes))
            continue
        length = int(round(EVENT_SYMBOLS * period))
        events.append(dict(name=name, kind=kind, frame=frame, offset=offset, start=clean - length,
                           clean=clean, length=length))
        if kind == "dropout":
            dropouts.append((clean - length, length))
        else:
            bursts.append((clean - length, length, CLIP_GAIN))
    channel = waveform.Channel(**CHANNEL, dropouts=tuple(dropouts), clip_bursts=tuple(bursts))

    # Build the waveform, which the input stops only delay
    modes = [ALL[n % len(ALL)] for n in range(frames)]
    wave = waveform.generate(fmt, modes, sps, BETA, args.seed, channel=channel, lead_symbols=LEAD,
                             symbol_ppm=SYMBOL_PPM, timing_offset=timing_offset)
    wave["period"] = period
    wave["timing_offset"] = timing_offset
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)
    reach = toplib.FILTER_REACH << stages
    for event in events:
        if event["kind"] != "stop":
            hit = toplib.affected_symbols(wave, fmt, event["start"], event["length"], reach)
            event["affected"] = [[int(f), int(p)] for f, p in hit]
            print("  %s: ADC samples %d to %d, frame symbols %d.%d to %d.%d, first clean sample "
                  "%+d symbols from the start of sent frame %d" % (
                      event["name"], event["start"], event["clean"] - 1, hit[0][0], hit[0][1],
                      hit[-1][0], hit[-1][1], event["offset"], event["frame"]), flush=True)
        else:
            print("  %s: %d clocks at ADC clock %d, %+d symbols from the start of sent frame %d"
                  % (event["name"], event["length"], event["clock"], event["offset"],
                     event["frame"]), flush=True)

    # Time the events, and in a case with holds wait after every event for the loss of frame lock
    # and its return, then hold tready low
    latency = FSC_LATENCY[args.lanes] + 150 * stages // args.lanes
    budget = int(12 * fmt.frame_len * period / args.lanes)
    actions = []
    for number, event in enumerate(events):
        if event["kind"] == "stop":
            actions.append((event["clock"], event["name"], [("pause", event["length"])]))
        else:
            actions.append((event["start"] // args.lanes, event["name"] + "_start", []))
            actions.append((event["clean"] // args.lanes, event["name"] + "_end", []))
        if "hold" in case:
            actions[-1][2].extend([
                ("wait_bit", "%04x" % toplib.A_STATUS, 1, 0, budget, event["name"] + "_lost"),
                ("wait_bit", "%04x" % toplib.A_STATUS, 1, 1, budget, event["name"] + "_relock"),
                ("wait", max(case["hold_after"][number], 1)),
                ("hold", case["hold"][args.lanes])])

    # Write the script
    script = toplib.Script()
    script.add("memory", "mem.hex")
    if stages:
        script.say("FRONT group: %d halfband stages" % stages)
        script.write(A_DEC, stages)
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % A_FSC_STAT)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    for clock, name, steps in actions:
        script.at(clock, name)
        for step in steps:
            script.add(*step)
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, stages=stages, dec_stages=stages,
                       uw_len=fmt.uw_len, confirm=confirm, idle=idle, frames=frames,
                       frame_len=fmt.frame_len, modes=[int(m) for m in modes], bits=5, lead=LEAD,
                       period=period, timing_offset=timing_offset, events=events,
                       latency=latency, layout=[int(t) for t in fmt.layout()], clocks=clocks),
                  handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
