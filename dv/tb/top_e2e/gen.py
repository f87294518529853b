#!/usr/bin/env python3
"""Vectors, bank images and expected frames for the end-to-end test."""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from pkd_model import chain, network, waveform  # noqa: E402
from pkd_model import str as timing_model  # noqa: E402

SPS = 4.0
BETA = 0.25
# Modes 0 to 3 are QPSK in the demapper's reset mode table
MODE_TABLE = tuple([waveform.MOD_QPSK] * 4 + [waveform.MOD_8PSK] * 4 + [waveform.MOD_16APSK] * 4
                   + [waveform.MOD_32APSK] * 4)
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128,
              mode_table=MODE_TABLE)
MODES = [0, 1, 2, 3]
IMAGE_BASE = 0x0001_0000
BAD_IMAGE_BASE = 0x0002_0000
BAD_RANGE = (0x0002_1000, 0x0002_10FF)
# Leave room for acquisition, because the first frame that starts in lock is frame 4 to 6 after
# reset and the test checks 4 or 5 frames from there
CHANNELS = {
    "clean": dict(frames=13, esn0_db=30.0, freq=0.0, symbol_ppm=0.0, timing_offset=0.0),
    "noisy": dict(frames=12, esn0_db=13.0, freq=2.0e-4, symbol_ppm=80.0, timing_offset=0.37),
}
BER_FLOOR = 2e-3


def make_wave(fmt, name, params, seed):
    """Frames of rotating QPSK modes through one channel, and one more that flushes the chain."""
    modes = [MODES[n % len(MODES)] for n in range(params["frames"] + 1)]
    channel = waveform.Channel(esn0_db=params["esn0_db"], freq=params["freq"], phase=0.4)
    wave = waveform.generate(fmt, modes, SPS, BETA, seed, channel=channel,
                             symbol_ppm=params["symbol_ppm"],
                             timing_offset=params["timing_offset"])
    wave["period"] = SPS / (1.0 + params["symbol_ppm"] * 1e-6)
    wave["timing_offset"] = params["timing_offset"]
    print("  %s: %d frames, %d ADC samples" % (name, len(modes), len(wave["adc_i"])), flush=True)
    return wave


def write_expected(path, fmt, wave):
    """Per frame its mode, data symbol count, bits per symbol and data labels."""
    layout = fmt.layout()
    count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
    with open(path, "w") as handle:
        for frame, mode in enumerate(wave["modes"]):
            modulation = fmt.mode_table[int(mode)]
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (mode, count, waveform.MOD_BITS[modulation]))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    cfg = chain.ChainConfig(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt)

    # Fit the linear network on a training waveform of its own seed
    print("training the one-layer network", flush=True)
    train = make_wave(fmt, "training", dict(frames=6, esn0_db=20.0, freq=1.0e-4, symbol_ppm=40.0,
                                            timing_offset=0.2), args.seed + 100)
    model = chain.run(train, cfg)
    inputs = model["windows"][len(fmt.layout()) // cfg.step:]
    targets = chain.training_targets(train, cfg)[len(fmt.layout()) // cfg.step:]
    net = network.linear_network(inputs, targets, ridge=1e-2)
    layer = net.layers[0]
    print("  K %d N %d shift %d scale %d, peak weight %d" % (
        layer.k, layer.n, layer.shift, int(layer.scale[0]),
        int(max(np.max(np.abs(layer.weights.real)), np.max(np.abs(layer.weights.imag))))),
        flush=True)

    # Export the bank image twice, the second copy under an error range
    beats = network.image(net)
    assert network.image(network.parse_image(beats)) == beats
    memfile = os.path.join(args.out, "mem.hex")
    if os.path.exists(memfile):
        os.remove(memfile)
    network.write_memfile(memfile, beats, IMAGE_BASE)
    network.write_memfile(memfile, beats, BAD_IMAGE_BASE)

    # Channels, expected frames and the model's hard decisions
    limits = {}
    for index, (name, params) in enumerate(CHANNELS.items()):
        print("channel %s" % name, flush=True)
        wave = make_wave(fmt, name, params, args.seed + index)
        waveform.write_adc(os.path.join(args.out, "adc_%s.hex" % name), wave["adc_i"],
                           wave["adc_q"], args.lanes)
        write_expected(os.path.join(args.out, "expected_%s.txt" % name), fmt, wave)
        result = chain.run(wave, cfg, net)
        llrs = chain.llr_frames(result, wave, cfg)
        layout = fmt.layout()
        errors = bits = 0
        for frame in range(1, len(wave["modes"]) - 1):
            sent = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            sent = sent[layout == waveform.TYPE_DATA]
            if len(llrs[frame]) != -(-len(sent) // args.lanes):
                print("TEST FAILED: the model gives %d beats for frame %d" % (len(llrs[frame]), frame))
                return 1
            errors += chain.bit_errors(chain.beat_labels(llrs[frame], args.lanes), sent, 2)
            bits += 2 * len(sent)
        ber = errors / bits
        print("  model: %d of %d bits wrong (BER %.2e)" % (errors, bits, ber), flush=True)
        if name == "clean" and errors:
            print("TEST FAILED: the model itself makes errors on the clean channel")
            return 1
        limits[name] = 0 if name == "clean" else int(1e6 * max(BER_FLOOR, 5 * ber))
    with open(os.path.join(args.out, "limits.txt"), "w") as handle:
        handle.write("%d %d\n" % (limits["clean"], limits["noisy"]))
    with open(os.path.join(args.out, "config.txt"), "w") as handle:
        handle.write("%x %x %x\n" % (IMAGE_BASE, BAD_IMAGE_BASE, timing_model.step_for(SPS)))
        handle.write("%x %x\n" % BAD_RANGE)
        handle.write("%x\n" % timing_model.recip_for(SPS))
        for ci, cq in chain.rrc_coefficients(BETA, SPS)[1]:
            handle.write("%08x\n" % (((cq & 0xFFFF) << 16) | (ci & 0xFFFF)))
    print("BER limits in ppm: clean %d, noisy %d" % (limits["clean"], limits["noisy"]))
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
