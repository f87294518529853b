#!/usr/bin/env python3
"""Vectors and script of the false-frequency test: repeated acquisitions at 10 dB Es/N0."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import frame_model, network, waveform  # noqa: E402

SPS = 1280.0 / 600.0
BETA = 0.25
# QPSK frames with a 32-symbol unique word and a pilot block after every 400 data symbols, three
# blocks to a frame so that the fine frequency stage can take its two block pairs in one frame
FORMAT = dict(frame_len=1312, uw_len=32, hdr_rep=5, pilot_len=16, pilot_spacing=400)
MODE = 0
ESN0_DB = 10.0
# Offsets in turns per symbol. The matched filter sits ahead of carrier recovery, so offsets
# near the frame unit's quarter-turn range would cost the 10 dB channel too much, and the test
# spreads them over +/-0.08 turn per symbol instead.
ACQUISITIONS = 8
OFFSET_MAX = 0.08
FRAMES_PER_ACQUISITION = 8
# A RELOCK one frame after each change of offset, so frame sync never acquires on the old one
RELOCK_DELAY_FRAMES = 1
SYMBOL_PPM = 20.0
TIMING_OFFSET = 0.3


def model_residual(fmt, rng, trials=200):
    """Frequency error after the fine stage, in turns per pilot period, on noisy symbols."""
    cfg = frame_model.Config(uw_pattern=fmt.uw_pattern, uw_len=fmt.uw_len, hdr_rep=fmt.hdr_rep,
                             frame_len=fmt.frame_len, pilot_len=fmt.pilot_len,
                             pilot_spacing=fmt.pilot_spacing)
    sigma = np.sqrt(10.0 ** (-ESN0_DB / 10.0) / 2.0)
    period = fmt.pilot_len + fmt.pilot_spacing
    out = []
    for _ in range(trials):
        offset = rng.uniform(-OFFSET_MAX, OFFSET_MAX)
        frames = waveform.build_frames(fmt, [MODE] * 4, rng)["symbols"]
        k = np.arange(len(frames))
        y = frames * np.exp(2j * np.pi * offset * k) + sigma * (rng.normal(size=len(k))
                                                                + 1j * rng.normal(size=len(k)))
        coarse = frame_model.coarse_frequency(cfg, y[:fmt.uw_len])
        y = y * np.exp(-2j * np.pi * coarse * k)
        items = [y[n * fmt.frame_len:(n + 1) * fmt.frame_len] for n in range(4)]
        first, second = frame_model.fine_frequency(cfg, items, [MODE] * 4)
        out.append((coarse + first + second - offset) * period)
    return np.array(out)


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    fmt = waveform.FrameFormat(**FORMAT)
    setup = toplib.Setup(lanes=args.lanes, sps=SPS, beta=BETA, fmt=fmt)
    period = SPS / (1.0 + SYMBOL_PPM * 1e-6)
    rng = np.random.default_rng(args.seed + 7)
    offsets = np.linspace(-OFFSET_MAX, OFFSET_MAX, ACQUISITIONS)
    offsets = offsets + rng.uniform(-0.3, 0.3, ACQUISITIONS) * (2 * OFFSET_MAX / ACQUISITIONS)
    offsets = rng.permutation(offsets)
    frames = ACQUISITIONS * FRAMES_PER_ACQUISITION + 1
    print("%.0f Mbaud, %d acquisitions of %d frames of %d symbols, QPSK at %.0f dB Es/N0" % (
        toplib.symbol_rate(SPS, args.lanes), ACQUISITIONS, FRAMES_PER_ACQUISITION, fmt.frame_len,
        ESN0_DB), flush=True)

    # Scale the pass-through network on a clean probe
    probe = waveform.generate(fmt, [MODE] * 6, SPS, BETA, args.seed + 50,
                              channel=waveform.Channel(esn0_db=30.0), symbol_ppm=SYMBOL_PPM,
                              timing_offset=TIMING_OFFSET)
    probe["period"] = period
    probe["timing_offset"] = TIMING_OFFSET
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Predict the fine-stage residual with the symbol-domain model
    residual = model_residual(fmt, np.random.default_rng(args.seed + 3))
    print("  model: fine-stage residual %.4f turn per pilot period rms, %.4f at most, over %d "
          "trials" % (np.sqrt(np.mean(residual ** 2)), np.max(np.abs(residual)), len(residual)),
          flush=True)

    # Shape the frames, then turn the carrier at a piecewise constant, phase-continuous offset
    lead = 64
    build = waveform.build_frames(fmt, [MODE] * frames, np.random.default_rng(args.seed))
    lead_symbols = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, lead))
    symbols = np.concatenate([lead_symbols, build["symbols"]])
    samples = int(np.ceil(len(symbols) * SPS))
    clean = waveform.shape(symbols, SPS, BETA, samples, symbol_ppm=SYMBOL_PPM,
                           timing_offset=TIMING_OFFSET)
    acquisitions = []
    per_sample = np.zeros(samples)
    for index, offset in enumerate(offsets):
        first = index * FRAMES_PER_ACQUISITION
        start = 0 if index == 0 else int(round((lead + first * fmt.frame_len + TIMING_OFFSET)
                                                * period))
        per_sample[start:] = offset / SPS
        relock = start + int(round(RELOCK_DELAY_FRAMES * fmt.frame_len * period))
        acquisitions.append(dict(offset=float(offset), first_frame=first, change=start,
                                 relock=relock if index else 0))
    phase = 2 * np.pi * np.cumsum(per_sample) + 0.4
    turned = clean * np.exp(1j * phase)
    noise_rng = np.random.default_rng(args.seed + 1)
    adc_i, adc_q, _ = waveform.apply_channel(turned, SPS, waveform.Channel(esn0_db=ESN0_DB),
                                             noise_rng)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), adc_i, adc_q, args.lanes)
    for item in acquisitions:
        print("  acquisition from frame %2d: offset %+.4f turn per symbol" % (
            item["first_frame"], item["offset"]), flush=True)

    # Write the script with a RELOCK after each change
    script = toplib.Script()
    script.add("memory", "mem.hex")
    script.read(toplib.BASE_FSC + toplib.SEC_STAT, "fsc_status_reset")
    toplib.configure(script, setup)
    script.read(toplib.BASE_FSC + toplib.SEC_STAT, "fsc_status_configured")
    script.add("backpressure", 100, 512)
    script.add("watch", "%04x" % (toplib.BASE_FSC + toplib.SEC_STAT))
    script.add("poll", 512)
    script.add("play", "adc.hex")
    for index, item in enumerate(acquisitions):
        if index:
            script.add("at", item["relock"] // args.lanes, "relock_%d" % index)
            script.write(toplib.BASE_FSC + toplib.SEC_CTL, 1)
        end = int(round((lead + (item["first_frame"] + FRAMES_PER_ACQUISITION) * fmt.frame_len)
                        * period))
        script.add("at", (end - int(fmt.frame_len * period / 2)) // args.lanes,
                   "frequency_%d" % index)
        script.read(toplib.BASE_FSC + toplib.SEC_STAT + 0x000)
        script.read(toplib.BASE_FSC + toplib.SEC_STAT + 0x004)
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    layout = fmt.layout()
    labels = build["labels"].reshape(frames, fmt.frame_len)[:, layout == waveform.TYPE_DATA]
    np.save(os.path.join(args.out, "sent.npy"), labels.astype(np.int64))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(lanes=args.lanes, frames=frames, frame_len=fmt.frame_len, bits=2,
                       acquisitions=acquisitions, per_acquisition=FRAMES_PER_ACQUISITION,
                       relock_delay=RELOCK_DELAY_FRAMES, layout=[int(t) for t in layout],
                       pilot_period=fmt.pilot_len + fmt.pilot_spacing, esn0_db=ESN0_DB,
                       clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
