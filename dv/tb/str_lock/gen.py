#!/usr/bin/env python3
"""Framed QPSK to 32APSK over roll-offs and sample rates, and noise alone, at the reset lock
settings."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "str_common"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import strlib  # noqa: E402
from pkd_model import waveform  # noqa: E402

FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
MODE_NAMES = {0: "qpsk", 1: "8psk", 2: "16apsk", 3: "32apsk"}

# data mode, roll-off, Es/N0 in dB, samples per symbol, clock offset in ppm, input pattern
RUNS = [
    (0, 0.05, 10.0, 4.0, 100, "random"),
    (0, 0.20, 10.0, 2.13, -100, "full"),
    (0, 0.35, 10.0, 8.0, 100, "sparse"),
    (0, 0.05, 13.0, 4.0, -100, "random"),
    (1, 0.20, 10.0, 3.0, -100, "random"),
    (1, 0.35, 10.0, 4.0, 100, "full"),
    (2, 0.05, 16.0, 2.13, 100, "full"),
    (2, 0.20, 10.0, 4.0, -100, "random"),
    (2, 0.35, 10.0, 3.0, 100, "random"),
    (3, 0.05, 20.0, 4.0, -100, "random"),
    (3, 0.20, 10.0, 8.0, 100, "sparse"),
    (3, 0.35, 10.0, 2.13, -100, "full"),
    (3, 0.35, 10.0, 4.0, 100, "random"),
    (3, 0.35, 20.0, 4.0, -100, "random"),
]
SYMBOLS = 10240
# Frames appended to every run from a second generator, so the first 10,240 symbols and the noise run
# keep their draws, and an average of 2^LOCK_AVG spans still leaves enough decisions after lock
EXTRA_SYMBOLS = 2560
NOISE_SPANS = 520
NOISE_SPS = 2.13


def framed(rng, count, mode):
    fmt = waveform.FrameFormat(**FORMAT)
    frames = -(-count // fmt.frame_len)
    wave = waveform.build_frames(fmt, [mode] * frames, rng)
    symbols = wave["symbols"][:count]
    return symbols / np.sqrt(np.mean(np.abs(symbols) ** 2))


def filtered_noise(rng, n, beta, sps):
    """Complex noise through the matched root-raised-cosine filter, 8192 rms."""
    taps = waveform.rrc_taps(beta, sps, 16)
    white = rng.standard_normal(n + len(taps)) + 1j * rng.standard_normal(n + len(taps))
    out = np.convolve(white, taps, mode="valid")[:n]
    out *= 8192.0 / np.sqrt(np.mean(np.abs(out) ** 2))
    i = np.clip(np.round(out.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(out.imag), -32768, 32767).astype(np.int64)
    return i, q


def begin(stim, rng, name, sps):
    step, recip = strlib.step_for(sps)
    kp, ki = strlib.gains_for(sps)
    values = strlib.cfg_values(step=step, recip=recip, kp_shift=kp, ki_shift=ki,
                               phase_init=int(rng.integers(0, 1 << 16)))
    stim.idle(48)
    stim.mark(name)
    stim.cfg(strlib.cfg_words(**values))
    stim.idle(4)
    stim.ctl(strlib.CTL_RESTART)
    stim.idle(4)
    return values


def generate(runs, noise_spans, by_offset=False):
    """Stimulus of the runs. With by_offset, names carry the clock offset and the check counts
    slip marks after lock."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    extra_rng = np.random.default_rng(args.seed + 1000)
    # Draw the clock pattern apart from the waveform, so both builds see one waveform
    pattern_rng = np.random.default_rng(args.seed + 2000)
    stim = strlib.Stim(os.path.join(args.out, "stim.txt"), args.lanes)
    meta = []
    stim.idle(8)
    for mode, beta, esn0, sps, ppm, pattern in runs:
        name = "%s_b%03d_%gdB_%gsps" % (MODE_NAMES[mode], round(100 * beta), esn0, sps)
        if by_offset:
            name += "_%+dppm" % ppm
        period = sps / (1.0 + ppm * 1e-6)
        offset = float(rng.uniform(0, sps)) + 16 * sps
        symbols = framed(rng, SYMBOLS, mode)
        n = int((SYMBOLS - 24) * period)
        i, q = strlib.matched_signal(symbols, n, period, offset, beta=beta, esn0_db=esn0, rng=rng)
        values = begin(stim, rng, name, sps)
        print("gen: %s, %+d ppm, %d samples, %s input" % (name, ppm, n, pattern), flush=True)
        stim.samples(i, q, np.zeros(n, dtype=int),
                     strlib.counts_for(n, args.lanes, pattern_rng, pattern))

        # Continue the same waveform with the appended frames
        longer = np.concatenate([symbols, framed(extra_rng, EXTRA_SYMBOLS, mode)])
        n_all = int((SYMBOLS + EXTRA_SYMBOLS - 24) * period)
        i, q = strlib.matched_signal(longer, n_all, period, offset, beta=beta, esn0_db=esn0,
                                     rng=extra_rng)
        stim.samples(i[n:], q[n:], np.zeros(n_all - n, dtype=int),
                     strlib.counts_for(n_all - n, args.lanes, pattern_rng, pattern))
        meta.append(dict(name=name, kind="signal", mode=MODE_NAMES[mode], beta=beta, esn0=esn0,
                         sps=sps, lock_on=values["lock_on"], lock_off=values["lock_off"],
                         lock_span=values["lock_span"], lock_avg=values["lock_avg"],
                         slips_checked=by_offset))
    if noise_spans:
        values = strlib.cfg_values()
        n = int(noise_spans * (1 << values["lock_span"]) * NOISE_SPS)
        i, q = filtered_noise(rng, n, 0.2, NOISE_SPS)
        values = begin(stim, rng, "noise", NOISE_SPS)
        print("gen: noise alone, %d samples" % n, flush=True)
        stim.samples(i, q, np.zeros(n, dtype=int),
                     strlib.counts_for(n, args.lanes, pattern_rng, "full"))
        meta.append(dict(name="noise", kind="noise", beta=0.2, sps=NOISE_SPS,
                         lock_on=values["lock_on"], lock_off=values["lock_off"],
                         lock_span=values["lock_span"], lock_avg=values["lock_avg"]))
    stim.idle(48)
    stim.mark("end")
    stim.close()
    strlib.save_json(os.path.join(args.out, "meta.json"), meta)
    print("gen: %d clocks written" % stim.clocks)


if __name__ == "__main__":
    generate(RUNS, NOISE_SPANS)
