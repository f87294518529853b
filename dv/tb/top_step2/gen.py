#!/usr/bin/env python3
"""Vectors and script of the window-step test: STEP 2 at the top rate, where the engine falls behind.

The light case runs one layer and the heavy case three, so the engine falls further behind."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import BASE_SEQ, SEC_STAT, network, waveform  # noqa: E402

SPS = 1280.0 / 600.0
BETA = 0.25
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
FORMAT = dict(frame_len=1024, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=256,
              mode_table=MODE_TABLE)
MODES = (12, 13, 14, 15)
FRAMES = 30
CHANNEL = dict(esn0_db=30.0, freq=1.0e-4, phase=0.4)
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3

# Window geometry of 8 T/2 inputs and 2 output symbols, in one layer or through two hidden
# layers of 32
STEP = 2
K1 = 8
LEAD = 4
HIDDEN = 32

A_SEQ_STATUS = BASE_SEQ + SEC_STAT
A_IRQ_STATUS = 0x0014
POLL_CLOCKS = 128


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt,
                         seq_fields=dict(K1=K1, LEAD=LEAD, STEP=STEP))
    print("%.0f Mbaud, %.4f samples per symbol, %d frames of %d symbols, 32APSK, STEP %d, K1 %d, "
          "LEAD %d" % (toplib.symbol_rate(SPS, args.lanes), SPS, FRAMES, fmt.frame_len, STEP, K1,
                       LEAD), flush=True)

    # Keep the first layer of the pass-through network at this geometry
    print("measuring the on-time pilot amplitude on a clean run of the chain model", flush=True)
    probe = waveform.generate(fmt, [MODES[n % 4] for n in range(8)], SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(**CHANNEL), symbol_ppm=SYMBOL_PPM,
                              timing_offset=TIMING_OFFSET)
    probe["period"] = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    if args.case == "light":
        full = network.reference_network(amplitude, k1=K1, lead=LEAD, step=STEP, hidden=STEP)
        net = network.Network(layers=[full.layers[0]], table=full.table)
    else:
        net = network.reference_network(amplitude, k1=K1, lead=LEAD, step=STEP, hidden=HIDDEN)
    print("  pilot amplitude %.1f INT8 steps, %s network, layers %s" % (
        amplitude, args.case, ["%d x %d" % (layer.n, layer.k) for layer in net.layers]),
          flush=True)
    toplib.write_image(args.out, net)

    # Check the network on a window before it goes into the image
    window = np.zeros(K1, dtype=complex)
    window[LEAD] = 64 + 32j
    window[LEAD + 2] = -32 + 16j
    print("  model output of a test window: %s" % network.forward(net, window[None, :])[0],
          flush=True)

    modes = [MODES[n % len(MODES)] for n in range(FRAMES)]
    lead = 64
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed, channel=waveform.Channel(**CHANNEL),
                             lead_symbols=lead, symbol_ppm=SYMBOL_PPM,
                             timing_offset=TIMING_OFFSET)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                args.lanes)
    print("  %d ADC samples, %d clocks" % (len(wave["adc_i"]), clocks), flush=True)

    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup)
    script.expect(BASE_SEQ + 0x004, (STEP << 16) | (LEAD << 8) | K1, 0x3F3F7F,
                  "geometry")
    script.add("backpressure", 100, 128)
    for address in (A_SEQ_STATUS, A_IRQ_STATUS):
        script.add("watch", "%04x" % address)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    script.add("drain", 40000)
    script.read(A_IRQ_STATUS, "irq_end")
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    np.save(os.path.join(args.out, "sent.npy"), toplib.sent_labels(fmt, wave))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, case=args.case, frames=FRAMES, frame_len=fmt.frame_len,
                       step=STEP, k1=K1, lead=LEAD, modes=[int(m) for m in modes], bits=5,
                       layout=[int(t) for t in fmt.layout()], clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
