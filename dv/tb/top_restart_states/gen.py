#!/usr/bin/env python3
"""Vectors and script of RESTART of timing recovery in acquisition, twice, in a hold and a stop."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import network, waveform  # noqa: E402

BETA = 0.2
ESN0_DB = 40.0
# Carrier check threshold that the frame unit's section gives for 32APSK
SEG_THRESH = 0x0600
A_RESTART = toplib.caplib.BASE_STR + toplib.SEC_CTL
A_FSC_STATE = toplib.BASE_FSC + toplib.SEC_STAT
POLL_CLOCKS = 256
BACKPRESSURE_RUN = {1: 128, 4: 512}
LOCK_BUDGET = 400000
# Pattern bits 127 to 64 of a unique word longer than 64 symbols, above the reset bits 63 to 0
UW_PAT2 = 0xB5B66456
UW_PAT3 = 0xA8BFF983
LAYOUT = dict(frame_len=512, uw_len=32, hdr_rep=3, pilot_len=8, pilot_spacing=100)

# Each case gives the samples per symbol of the small and the large build, the symbol-clock offset,
# the modes it cycles through, the layout, CONFIRM_N and where the restart goes. A wait is in
# symbols (counted from the event it follows) or in frames after frame lock.
CASES = {
    # Before timing lock, 1,000 symbols into the file
    "timing": dict(sps=(2.6, 3.0), ppm=300, place=("symbols", 1000)),
    # In the tentative frame of a CONFIRM_N 1 acquisition, before its 128-symbol word is judged. The
    # large build's STATE poll is later in symbols, so it waits less.
    "tentative": dict(sps=(2.6, 3.2), ppm=-150, confirm_n=1, place=("confirm", (448, 320)),
                      layout=dict(LAYOUT, uw_len=128)),
    # Twice in lock, about 10 clocks apart
    "twice": dict(sps=(2.6, 2.8), ppm=400, place=("lock", 1.3), second=("now", 0)),
    # In lock at the small build's top rate, then again 1,000 symbols into the reacquisition
    "reacquire": dict(sps=(2.13, 3.0), ppm=-400, modes=(0, 1, 2, 3), place=("lock", 1.6),
                      second=("symbols", 1000)),
    # While the LLR port is held from before the restart to after it
    "hold": dict(sps=(2.13, 2.5), ppm=350, place=("lock", 1.4), hold=(3000, 2000),
                 hold_lead=(1500, 1000)),
    # During an input stop past IDLE_TIMEOUT
    "idle": dict(sps=(2.4, 2.6), ppm=-330, place=("lock", 1.5), pause=(2048, 1500)),
    # Frames of 1,024 symbols with HDR_REP 1 and 16 pilots every 200 data symbols
    "layout": dict(sps=(4.0, 3.2), ppm=-380, modes=(0, 1, 2, 3), place=("lock", 1.5),
                   layout=dict(frame_len=1024, uw_len=64, hdr_rep=1, pilot_len=16,
                               pilot_spacing=200)),
}


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    build = 0 if args.lanes == 1 else 1
    draw = np.random.default_rng(2000 + args.seed)
    sps = case["sps"][build]
    timing_offset = float(draw.uniform(0.0, 1.0))
    ppm = float(case["ppm"]) * float(draw.uniform(0.7, 1.0))
    confirm_n = case.get("confirm_n", 2)
    cycle = case.get("modes", (0, 3))

    # Build the layout, with a full 128-bit pattern for a long unique word
    layout = dict(case.get("layout", LAYOUT))
    fsc_fields = dict(SEG_THRESH=SEG_THRESH, CONFIRM_N=confirm_n)
    if layout["uw_len"] > 64:
        layout["uw_pattern"] = (waveform.FrameFormat().uw_pattern | (UW_PAT2 << 64) |
                                (UW_PAT3 << 96))
        fsc_fields.update(UW_PAT2=UW_PAT2, UW_PAT3=UW_PAT3)
    fmt = waveform.FrameFormat(**layout)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=BETA, fmt=fmt, fsc_fields=fsc_fields)
    period = sps / (1.0 + ppm * 1e-6)

    # Size the file for the first lock, the restarts and three clean frames after them
    lock_frames = int(np.ceil(4096.0 / fmt.frame_len)) + confirm_n + 3
    frames = 2 * lock_frames + 8
    print("case %s: %.1f Mbaud, %.4f samples per symbol, %+.0f ppm symbol clock, %d frames of %d "
          "symbols (%d data, unique word %d, HDR_REP %d, %d pilots every %d), modes %s, "
          "CONFIRM_N %d" % (args.case, toplib.symbol_rate(sps, args.lanes), sps, ppm, frames,
                            fmt.frame_len, fmt.data_count(), fmt.uw_len, fmt.hdr_rep,
                            fmt.pilot_len, fmt.pilot_spacing, cycle, confirm_n), flush=True)

    # Scale the pass-through network so that the pilot lands on the demapper's PILOT_AMP
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    channel = waveform.Channel(esn0_db=ESN0_DB, freq=1.0e-4, phase=0.4)
    probe = waveform.generate(fmt, [cycle[n % len(cycle)] for n in range(8)], sps, BETA,
                              args.seed + 50, channel=channel, symbol_ppm=ppm,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Build the waveform
    lead = 64
    modes = [cycle[n % len(cycle)] for n in range(frames)]
    wave = waveform.generate(fmt, modes, sps, BETA, args.seed, channel=channel, lead_symbols=lead,
                             symbol_ppm=ppm, timing_offset=timing_offset)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)

    def symbol_clocks(count):
        return int(round(count * period / args.lanes))

    # Configure, then play the file under backpressure with STATUS and STATE polled
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % A_FSC_STATE)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")

    def restart(number):
        script.read(A_FSC_STATE, "fsc_state%d" % number)
        script.read(toplib.A_STATUS, "restart%d" % number)
        script.write(A_RESTART, 1)

    # Wait for the place of the first restart
    kind, amount = case["place"]
    if kind == "lock":
        script.add("wait_bit", "%04x" % toplib.A_STATUS, 1, 1, LOCK_BUDGET, "frame_lock")
        wait_frames = amount + 0.2 * float(draw.uniform(-1.0, 1.0))
        script.add("wait", int(round(wait_frames * fmt.frame_len * period / args.lanes)))
    elif kind == "symbols":
        script.add("wait", symbol_clocks(amount))
    elif kind == "confirm":
        script.add("wait_bit", "%04x" % A_FSC_STATE, 0, 1, LOCK_BUDGET, "confirm")
        script.add("wait", symbol_clocks(amount[build]))
    script.read(toplib.A_STATUS, "placed")

    # Hold the LLR port or stop the input around the restart
    hold = case.get("hold")
    hold_lead = 0
    if hold:
        hold = hold[build]
        hold_lead = case["hold_lead"][build]
        script.add("hold", hold)
        script.add("wait", hold_lead)
    pause = case.get("pause")
    if pause:
        script.add("pause", pause[0])
        script.add("wait", pause[1])
    restart(0)

    # Restart again when the case asks for it
    second = case.get("second")
    if second:
        if second[0] == "symbols":
            script.add("wait", symbol_clocks(second[1]))
        restart(1)
    script.read(toplib.A_STATUS, "after_restart")
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=frames, frame_len=fmt.frame_len, sps=sps, ppm=ppm,
                       modes=[int(m) for m in modes], bits=5, lead=lead, period=period,
                       timing_offset=timing_offset, case=args.case, place=kind,
                       hold=hold or 0, hold_lead=hold_lead, pause=list(pause) if pause else None,
                       confirm_n=confirm_n, layout=[int(t) for t in fmt.layout()],
                       clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
