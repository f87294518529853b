#!/usr/bin/env python3
"""Script, vectors and settings of the input-window capture test on the whole chain."""

import argparse
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import capture, waveform  # noqa: E402

SPS = 4.0
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
FRAMES = 12
IMAGE = (0x0001_0000, 0x0002_0000)
K1 = 48
RING = (0x0008_0F80, capture.record_length(K1) * 48)


def main(sps=SPS, frames=FRAMES, backpressure=True):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    fmt = waveform.FrameFormat(**FORMAT)
    setup = caplib.Setup(lanes, sps, fmt)

    # Fit a composite network for bank 0 and a linear one for bank 1
    print("gen: fitting the networks", flush=True)
    linear, train = caplib.fit_linear(setup, args.seed + 100)
    other, _ = caplib.fit_linear(setup, args.seed + 200)
    nets = {0: caplib.composite(linear), 1: other}
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])])

    # Generate frames of the four modulations
    modes = [n % 4 for n in range(frames)]
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, sps, 0.25, args.seed, channel=channel, symbol_ppm=40.0,
                             timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    power = caplib.window_power(setup, train)
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    print("gen: %d frames at %.2f samples per symbol, %d ADC clocks, INT8 power %.0f per sample"
          % (frames, sps, clocks, power),
          flush=True)

    # Configure input capture and load both banks
    s = caplib.Script()
    s.add("memory", "mem.hex")
    caplib.configure_chain(s, setup)
    s.say("SEQ group: quantization, power range, capture of input windows")
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    s.spad("CAP_BASE", RING[0])
    s.spad("CAP_SIZE", RING[1])
    s.spad("CAP_MODE", capture.MODE_INPUT)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)

    # Run the live chain with a software reader on the ring
    s.say("live run with capture of every input window")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(K1))
    s.add("poll", 200)
    if backpressure:
        s.add("backpressure", 100, 512)
    s.add("memtiming", 12, 85, 85)
    s.add("play", "adc.hex")
    s.add("drain", 20000)
    s.add("serve")
    s.read(caplib.A_CAP_SEQ, "cap_seq")
    s.counters("live")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"lanes": lanes, "fmt": FORMAT, "sps": sps, "nets": nets, "ring": RING,
                "modes": modes, "sent": caplib.sent_labels(fmt, wave)}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: script of %d lines, generated in %.1f s" % (len(s.lines), time.time() - started))
    return 0


if __name__ == "__main__":
    sys.exit(main())
