#!/usr/bin/env python3
"""Vectors, bank image and expected frames for the gate-level top-level test."""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from pkd_model import chain, network, waveform  # noqa: E402
from pkd_model import str as timing_model  # noqa: E402

SPS = 4.0
BETA = 0.25
# Eight outputs per window, so that the layer fits the 8-row array of the gate-level top
STEP = 8
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
MODE = 0
IMAGE_BASE = 0x0001_0000
# The first LLR frame comes about 7 frames after reset, and the test checks 3 frames from there
FRAMES = 11


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    os.makedirs(args.out, exist_ok=True)
    fmt = waveform.FrameFormat(**FORMAT)
    cfg = chain.ChainConfig(lanes=1, sps=SPS, beta=BETA, fmt=fmt, step=STEP)

    # Fit the one-layer network on a training waveform of its own seed
    print("gen: training the one-layer network, STEP %d" % STEP, flush=True)
    train = waveform.generate(fmt, [MODE] * 6, SPS, BETA, args.seed + 100,
                              channel=waveform.Channel(esn0_db=20.0, freq=1.0e-4, phase=0.4),
                              symbol_ppm=40.0, timing_offset=0.2)
    train["period"] = SPS / (1.0 + 40.0e-6)
    train["timing_offset"] = 0.2
    model = chain.run(train, cfg)
    inputs = model["windows"][len(fmt.layout()) // cfg.step:]
    targets = chain.training_targets(train, cfg)[len(fmt.layout()) // cfg.step:]
    net = network.linear_network(inputs, targets, ridge=1e-2)
    layer = net.layers[0]
    print("gen: layer K %d N %d shift %d" % (layer.k, layer.n, layer.shift), flush=True)
    memfile = os.path.join(args.out, "mem.hex")
    if os.path.exists(memfile):
        os.remove(memfile)
    network.write_memfile(memfile, network.image(net), IMAGE_BASE)

    # Clean QPSK frames and one more that flushes the chain
    modes = [MODE] * (FRAMES + 1)
    wave = waveform.generate(fmt, modes, SPS, BETA, args.seed,
                             channel=waveform.Channel(esn0_db=30.0, phase=0.4),
                             symbol_ppm=0.0, timing_offset=0.0)
    wave["period"] = SPS
    wave["timing_offset"] = 0.0
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"], 1)
    print("gen: %d frames, %d ADC clocks" % (len(modes), clocks), flush=True)

    # Per frame its mode, data symbol count, bits per symbol and data labels
    layout = fmt.layout()
    count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        for frame in range(len(modes)):
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (MODE, count, waveform.MOD_BITS[fmt.mode_table[MODE]]))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)

    # The model's hard decisions must be clean before the design is held to them
    result = chain.run(wave, cfg, net)
    llrs = chain.llr_frames(result, wave, cfg)
    errors = bits = 0
    for frame in range(1, len(modes) - 1):
        sent = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
        sent = sent[layout == waveform.TYPE_DATA]
        errors += chain.bit_errors(chain.beat_labels(llrs[frame], 1), sent, 2)
        bits += 2 * len(sent)
    print("gen: model %d of %d bits wrong" % (errors, bits), flush=True)
    if errors:
        print("TEST FAILED: the model itself makes errors on the clean channel")
        return 1

    # Timing step, filter coefficients and the layer's geometry for the bench
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write("%x %x %x\n" % (IMAGE_BASE, timing_model.step_for(SPS), timing_model.recip_for(SPS)))
        handle.write("%x %x %x\n" % (layer.k, cfg.lead, STEP))
        for ci, cq in chain.rrc_coefficients(BETA, SPS)[1]:
            handle.write("%08x\n" % (((cq & 0xFFFF) << 16) | (ci & 0xFFFF)))
    print("gen: done in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
