#!/usr/bin/env python3
"""Vectors and script of the pilot layout frequency test: acquisitions at 10 dB Es/N0 on carrier
offsets up to 0.005 turn per symbol, with frames of one or two complete pilot blocks."""

import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_common"))

import toplib  # noqa: E402
from toplib import frame_model, network, waveform  # noqa: E402

BETA = 0.25
SYMBOL_PPM = 20.0
ESN0_DB = 10.0
# QPSK entries of the reset mode table, so the header still numbers the frames
MODES = (0, 4, 8, 12)
UW_LEN = 32
FRAME_LEN = 512
HDR_REP = 3
LEAD = 64
# Acquisitions per run, the first from reset, on offsets spread evenly over +/-OFFSET_MAX turn
# per symbol and jittered within their own share of that range
ACQUISITIONS = 16
OFFSET_MAX = 0.005
# Frames of the first acquisition, which waits for timing lock, and of every later one. Each later
# offset starts at a frame start and a RELOCK follows half a frame later, so that the search takes
# the unique word of the next frame, whose symbols all carry the new offset.
FIRST_FRAMES = 12
FRAMES_PER_ACQUISITION = 8
RELOCK_DELAY_FRAMES = 0.5
# Frames added to the last acquisition, so that frames delivered whole come before the frame that
# the idle flush completes and place it in the sent stream
TAIL_FRAMES = 4
POLL_CLOCKS = 64
BACKPRESSURE_RUN = {1: 64, 4: 256}
A_FSC_STAT = toplib.BASE_FSC + toplib.SEC_STAT
A_FSC_FREQ = toplib.BASE_FSC + toplib.SEC_STAT + 0x004
MODEL_TRIALS = 400

# Each case: samples per symbol, PILOT_LEN and PILOT_SPACING, and the complete pilot blocks that
# the layout gives a 512-symbol frame with a 32-symbol unique word and HDR_REP 3
CASES = {
    "one8a": dict(sps=2.42, pilot_len=8, pilot_spacing=300, complete=1),
    "one8b": dict(sps=2.18, pilot_len=8, pilot_spacing=300, complete=1),
    "two8a": dict(sps=2.26, pilot_len=8, pilot_spacing=200, complete=2),
    "two8b": dict(sps=2.70, pilot_len=8, pilot_spacing=200, complete=2),
    "one16": dict(sps=2.62, pilot_len=16, pilot_spacing=300, complete=1),
    "cut16": dict(sps=2.34, pilot_len=16, pilot_spacing=220, complete=1),
    "cut8": dict(sps=2.78, pilot_len=8, pilot_spacing=150, complete=2),
}


def model_errors(fmt, rng, trials=MODEL_TRIALS):
    """Frequency error after each step of the fine stage of the frame sync model, in turns per
    pilot period, on noisy symbols at offsets within the test's range. The second is NaN where
    the stage ends without its second step."""
    cfg = frame_model.Config(uw_pattern=fmt.uw_pattern, uw_len=fmt.uw_len, hdr_rep=fmt.hdr_rep,
                             frame_len=fmt.frame_len, pilot_len=fmt.pilot_len,
                             pilot_spacing=fmt.pilot_spacing)
    sigma = np.sqrt(10.0 ** (-ESN0_DB / 10.0) / 2.0)
    period = fmt.pilot_len + fmt.pilot_spacing
    first_errors, second_errors = [], []
    for _ in range(trials):
        offset = rng.uniform(-OFFSET_MAX, OFFSET_MAX)
        symbols = waveform.build_frames(fmt, [MODES[0]] * 6, rng)["symbols"]
        k = np.arange(len(symbols))
        y = symbols * np.exp(2j * np.pi * offset * k) + sigma * (
            rng.normal(size=len(k)) + 1j * rng.normal(size=len(k)))
        coarse = frame_model.coarse_frequency(cfg, y[:fmt.uw_len])
        y = y * np.exp(-2j * np.pi * coarse * k)
        items = [y[n * fmt.frame_len:(n + 1) * fmt.frame_len] for n in range(1, 6)]
        first, second = frame_model.fine_frequency(cfg, items, [MODES[0]] * 5)
        first_errors.append((coarse + first - offset) * period)
        second_errors.append(np.nan if second is None else
                             (coarse + first + second - offset) * period)
    return np.array(first_errors), np.array(second_errors)


def main():
    args = toplib.parse_args(__doc__)
    started = time.time()
    case = CASES[args.case]
    sps = case["sps"]
    fmt = waveform.FrameFormat(frame_len=FRAME_LEN, uw_len=UW_LEN, hdr_rep=HDR_REP,
                               pilot_len=case["pilot_len"], pilot_spacing=case["pilot_spacing"],
                               mode_table=waveform.FrameFormat().mode_table)
    setup = toplib.Setup(lanes=args.lanes, sps=sps, beta=BETA, fmt=fmt)
    period = sps / (1.0 + SYMBOL_PPM * 1e-6)
    pilot_period = fmt.pilot_len + fmt.pilot_spacing
    rng = np.random.default_rng(6000 + args.seed)
    timing_offset = float(rng.uniform(0.0, 1.0))
    layout = fmt.layout()
    pilot = np.diff(np.concatenate([[0], (layout == waveform.TYPE_PILOT).astype(int), [0]]))
    blocks = [(int(s), int(e - s)) for s, e in zip(np.flatnonzero(pilot == 1),
                                                   np.flatnonzero(pilot == -1))]
    complete = len([b for b in blocks if b[1] == fmt.pilot_len])
    frames = FIRST_FRAMES + FRAMES_PER_ACQUISITION * (ACQUISITIONS - 1) + TAIL_FRAMES + 2
    print("%s: %.1f Mbaud, %.4f samples per symbol, %d acquisitions over %d frames of %d symbols, "
          "PILOT_LEN %d, PILOT_SPACING %d, pilot blocks at %s, %d complete, QPSK at %.0f dB" % (
              args.case, toplib.symbol_rate(sps, args.lanes), sps, ACQUISITIONS, frames,
              fmt.frame_len, fmt.pilot_len, fmt.pilot_spacing,
              ", ".join("%d (%d)" % b for b in blocks), complete, ESN0_DB), flush=True)
    if complete != case["complete"]:
        return toplib.fail("the layout gives %d complete pilot blocks, the case needs %d" % (
            complete, case["complete"]))

    # Scale the pass-through network on a clean probe
    modes = [MODES[n % len(MODES)] for n in range(frames)]
    probe = waveform.generate(fmt, modes[:8], sps, BETA, args.seed + 50,
                              channel=waveform.Channel(esn0_db=30.0), symbol_ppm=SYMBOL_PPM,
                              timing_offset=timing_offset)
    probe["period"] = period
    probe["timing_offset"] = timing_offset
    amplitude = toplib.on_time_pilot_amplitude(probe, setup)
    toplib.write_image(args.out, network.reference_network(amplitude))
    print("  pilot amplitude %.1f INT8 steps" % amplitude, flush=True)

    # Report the fine stage of the frame sync model on the same layout and Es/N0
    first, second = model_errors(fmt, np.random.default_rng(args.seed + 3))
    done = ~np.isnan(second)
    print("  model: after the first fine step %.3f turn per pilot period rms, %.0f%% beyond 1/16; "
          "second step taken in %d of %d trials%s" % (
              np.sqrt(np.mean(first ** 2)), 100.0 * np.mean(np.abs(first) > 1.0 / 16), done.sum(),
              len(second), ", then %.4f rms, %d beyond 1/16" % (
                  np.sqrt(np.mean(second[done] ** 2)),
                  np.count_nonzero(np.abs(second[done]) > 1.0 / 16)) if done.any() else ""),
          flush=True)

    # Draw the offsets and place them from frame starts, each followed by a RELOCK
    offsets = np.linspace(-OFFSET_MAX, OFFSET_MAX, ACQUISITIONS)
    offsets = offsets + rng.uniform(-0.4, 0.4, ACQUISITIONS) * (2 * OFFSET_MAX / ACQUISITIONS)
    offsets = rng.permutation(np.clip(offsets, -OFFSET_MAX, OFFSET_MAX))

    def frame_sample(index):
        return (LEAD + index * fmt.frame_len + timing_offset) * period

    acquisitions = []
    for index, offset in enumerate(offsets):
        first_frame = 0 if index == 0 else FIRST_FRAMES + FRAMES_PER_ACQUISITION * (index - 1)
        change = 0 if index == 0 else int(round(frame_sample(first_frame)))
        relock = 0 if index == 0 else int(round(frame_sample(first_frame
                                                             + RELOCK_DELAY_FRAMES)))
        acquisitions.append(dict(offset=float(offset), first_frame=first_frame, change=change,
                                 relock=relock))
        print("  acquisition %2d from frame %3d: offset %+.5f turn per symbol, %+.3f turn per "
              "pilot period" % (index, first_frame, offset, offset * pilot_period), flush=True)

    # Shape the frames, then turn the carrier at a piecewise constant, phase-continuous offset
    build = waveform.build_frames(fmt, modes, np.random.default_rng(args.seed))
    lead_symbols = np.exp(1j * np.pi / 4) * (1 - 2 * rng.integers(0, 2, LEAD))
    symbols = np.concatenate([lead_symbols, build["symbols"]])
    samples = int(np.ceil(len(symbols) * period))
    clean = waveform.shape(symbols, sps, BETA, samples, symbol_ppm=SYMBOL_PPM,
                           timing_offset=timing_offset)
    per_sample = np.zeros(samples)
    for item in acquisitions:
        per_sample[item["change"]:] = item["offset"] / period
    phase = 2 * np.pi * np.cumsum(per_sample) + 0.4
    noise_rng = np.random.default_rng(args.seed + 1)
    adc_i, adc_q, _ = waveform.apply_channel(clean * np.exp(1j * phase), sps,
                                             waveform.Channel(esn0_db=ESN0_DB), noise_rng)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), adc_i, adc_q, args.lanes)
    print("  %d ADC samples, %d clocks" % (len(adc_i), clocks), flush=True)

    # Write the script, polling the frame unit's STAT and FREQ words
    script = toplib.Script()
    script.add("memory", "mem.hex")
    toplib.configure(script, setup, banks=1)
    script.add("backpressure", 100, BACKPRESSURE_RUN[args.lanes])
    script.add("watch", "%04x" % A_FSC_STAT)
    script.add("watch", "%04x" % A_FSC_FREQ)
    script.add("poll", POLL_CLOCKS)
    script.add("play", "adc.hex")
    for index, item in enumerate(acquisitions[1:], 1):
        script.at(item["relock"] // args.lanes, "relock_%d" % index)
        script.write(toplib.BASE_FSC + toplib.SEC_CTL, 1)
    script.add("drain", 30000)
    script.add("counters")
    script.save(os.path.join(args.out, "script.txt"))

    labels = build["labels"].reshape(frames, fmt.frame_len)[:, layout == waveform.TYPE_DATA]
    np.save(os.path.join(args.out, "sent.npy"), labels.astype(np.int64))
    with open(os.path.join(args.out, "setup.json"), "w") as handle:
        json.dump(dict(case=args.case, lanes=args.lanes, sps=sps, frames=frames,
                       frame_len=fmt.frame_len, bits=2, lead=LEAD, period=period,
                       timing_offset=timing_offset, acquisitions=acquisitions,
                       pilot_period=pilot_period, blocks=blocks, esn0_db=ESN0_DB,
                       layout=[int(t) for t in layout], clocks=clocks), handle)
    print("generated in %.1f s" % (time.time() - started), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
