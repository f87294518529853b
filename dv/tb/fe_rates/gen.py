#!/usr/bin/env python3
"""Front-end loops scaled by the halfband stages: short-shift step responses, and APSK at low rates"""

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from pkd_model import common, fe, waveform  # noqa: E402

# Step responses from reset at short shifts, one per stage setting (7 acts as 4)
STEP_STAGES = (0, 1, 3, 7)
STEP_CFG = fe.config(DC_SHIFT=9, IQ_SHIFT=6, AGC_SHIFT=4, PWR_SHIFT=8, RELEARN=16, IMP_EN=0)
STEP_BASE = 6144
STEP_NOISE = 300.0
STEP_DC = (400.0, -300.0)
STEP_IQ_GAIN = 1.25
STEP_IQ_PHASE_DEG = 10.0
BURST_EXTRA = 256
TAIL_BASE = 512

# Modulated runs at the reset settings, with the stages that bring the filter input to 8 samples
# per symbol and the loop states loaded with their settled values, and one run at 128 samples per
# symbol with no stages that shows the wander of unscaled loops
APSK_RUNS = ((16.0, waveform.MOD_16APSK, 1), (32.0, waveform.MOD_32APSK, 2),
             (64.0, waveform.MOD_16APSK, 3), (128.0, waveform.MOD_32APSK, 4),
             (128.0, waveform.MOD_32APSK, 0))
APSK_BASE = 8192
APSK_RMS = 400.0
APSK_ESN0_DB = 30.0
APSK_DC = (40.0, -30.0)
APSK_IQ_GAIN = 1.06
APSK_IQ_PHASE_DEG = 3.0
# A carrier offset of 0.01 cycles per symbol turns the unique word and pilots, as before carrier
# acquisition, so they add no fixed offset
APSK_FREQ = 0.01
APSK_FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)

RESET_CLOCKS = 4
GAP_RATE = 0.05


def impair(s_i, s_q, dc, gain, phase_deg):
    angle = np.radians(phase_deg)
    a_i = s_i + dc[0]
    a_q = gain * (np.cos(angle) * s_q + np.sin(angle) * s_i) + dc[1]
    return a_i, a_q


def settled_states(dc, gain, phase_deg):
    angle = np.radians(phase_deg)
    dc_i, dc_q = fe.settled_dc(*dc)
    return dict(dc_i=dc_i, dc_q=dc_q, iq_gain=int(round((1 << 30) / (gain * np.cos(angle)))),
                iq_phase=int(round(-(1 << 30) * np.tan(angle))))


def to_adc(a_i, a_q):
    return (np.clip(np.round(a_i), -2048, 2047).astype(np.int64),
            np.clip(np.round(a_q), -2048, 2047).astype(np.int64))


def step_section(rng, stages):
    scale = min(stages, fe.STAGES_MAX)
    loop = STEP_BASE << scale
    burst = (4 * STEP_CFG["RELEARN"] << scale) + BURST_EXTRA
    tail = TAIL_BASE << scale
    count = loop + burst + tail
    s_i = rng.normal(0, STEP_NOISE / np.sqrt(2), count)
    s_q = rng.normal(0, STEP_NOISE / np.sqrt(2), count)
    a_i, a_q = impair(s_i, s_q, STEP_DC, STEP_IQ_GAIN, STEP_IQ_PHASE_DEG)
    a_i[loop:loop + burst] = rng.choice([-2047.0, 2047.0], burst)
    a_q[loop:loop + burst] = rng.choice([-2047.0, 2047.0], burst)
    adc_i, adc_q = to_adc(a_i, a_q)
    meta = dict(kind="step", stages=stages, scale=scale, cfg=STEP_CFG, loop=loop,
                burst=[loop, loop + burst], settled=settled_states(STEP_DC, STEP_IQ_GAIN,
                                                                   STEP_IQ_PHASE_DEG))
    return adc_i, adc_q, meta, None


def apsk_section(rng, seed, sps, modulation, stages):
    cfg = fe.config()
    count = APSK_BASE << stages
    fmt = waveform.FrameFormat(**APSK_FORMAT)
    frames = int(np.ceil(count / sps / fmt.frame_len)) + 1
    mode = list(fmt.mode_table).index(modulation)
    angle = np.radians(APSK_IQ_PHASE_DEG)
    channel = waveform.Channel(esn0_db=APSK_ESN0_DB, freq=APSK_FREQ / sps, phase=0.4,
                               dc=complex(*APSK_DC), iq_gain=APSK_IQ_GAIN - 1.0, iq_phase=angle,
                               rms=APSK_RMS)
    wave = waveform.generate(fmt, [mode] * frames, sps, 0.25, seed, channel=channel)
    adc_i = wave["adc_i"][:count]
    adc_q = wave["adc_q"][:count]

    # Settled loop states, with the AGC gain and power from the corrected input
    settled = settled_states(APSK_DC, APSK_IQ_GAIN, APSK_IQ_PHASE_DEG)
    e_i = 16.0 * adc_i - settled["dc_i"] / 65536.0
    e_q = 16.0 * adc_q - settled["dc_q"] / 65536.0
    y_q = (settled["iq_gain"] * e_q + settled["iq_phase"] * e_i) / float(1 << 30)
    power = float(np.mean(e_i ** 2 + y_q ** 2))
    gain = np.sqrt(cfg["AGC_TARGET"] * 65536.0 / power)
    settled["agc_gain"] = int(round(gain * (1 << 24)))
    settled["agc_pwr"] = int(round(power))
    meta = dict(kind="apsk", stages=stages, scale=stages, cfg=cfg, sps=sps, modulation=modulation,
                settled=settled, rms=APSK_RMS, unscaled=sps / (1 << stages) > 8.0)
    return adc_i, adc_q, meta, settled


def load_words(settled):
    """Control words that load every loop state."""
    words = [0] * fe.CTL_WORDS
    words[0] = (1 << fe.CTL_DC_LOAD) | (1 << fe.CTL_IQ_LOAD) | (1 << fe.CTL_AGC_LOAD)
    for index, name in enumerate(("dc_i", "dc_q", "iq_gain", "iq_phase", "agc_gain", "agc_pwr")):
        words[index + 1] = settled[name] & 0xFFFFFFFF
    return words


def run_model(lanes, meta, adc_i, adc_q, settled):
    """Loop states after every output group and the group of the first relearn event."""
    model = fe.FrontEnd(lanes, meta["cfg"], stages=meta["stages"])
    if settled is not None:
        model.load(**settled)
    groups = len(adc_i) // lanes
    states = np.zeros((groups, 6), np.int64)
    relearn = -1
    names = ("DC_I", "DC_Q", "IQ_GAIN", "IQ_PHASE", "AGC_GAIN", "AGC_PWR")
    for group in range(groups):
        _, _, _, events = model.step(adc_i[group * lanes:(group + 1) * lanes],
                                     adc_q[group * lanes:(group + 1) * lanes])
        if events["relearn"] and relearn < 0:
            relearn = group
        current = model.states()
        states[group] = [current[name] for name in names]
    return states, relearn


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    started = time.time()
    os.makedirs(args.out, exist_ok=True)

    # Build every section and run the model on it
    sections = []
    for stages in STEP_STAGES:
        sections.append(step_section(rng, stages))
    for index, (sps, modulation, stages) in enumerate(APSK_RUNS):
        sections.append(apsk_section(rng, args.seed + 10 + index, sps, modulation, stages))
    metas = []
    for number, (adc_i, adc_q, meta, settled) in enumerate(sections):
        count = len(adc_i) // lanes * lanes
        states, relearn = run_model(lanes, meta, adc_i[:count], adc_q[:count], settled)
        np.save(os.path.join(args.out, "model_%d.npy" % number), states)
        meta["relearn_group"] = relearn
        meta["groups"] = count // lanes
        metas.append(meta)
        print("section %d: %s, %d stages, %d samples, model done after %.0f s" % (
            number, meta["kind"], meta["stages"], count, time.time() - started), flush=True)

    # Clock schedule, a reset and a load before each section, with random gaps
    cfg_words = []
    ctl_words = []
    digits = common.hex_digits(12 * lanes)
    clock = 0
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        for number, (adc_i, adc_q, meta, settled) in enumerate(sections):
            cfg_words.append(fe.pack_config(meta["cfg"]))
            ctl_words.append(load_words(settled) if settled is not None else [0] * fe.CTL_WORDS)
            for _ in range(RESET_CLOCKS):
                handle.write("0 0 0 %x %0*x %0*x\n" % (number, digits, 0, digits, 0))
                clock += 1
            handle.write("1 0 %x %x %0*x %0*x\n" % (1 if settled is not None else 0, number,
                                                    digits, 0, digits, 0))
            clock += 1
            handle.write("1 0 0 %x %0*x %0*x\n" % (number, digits, 0, digits, 0))
            clock += 1
            group_clock = []
            data_i = adc_i[:meta["groups"] * lanes].reshape(-1, lanes)
            data_q = adc_q[:meta["groups"] * lanes].reshape(-1, lanes)
            group = 0
            while group < meta["groups"]:
                if rng.random() < GAP_RATE:
                    handle.write("1 0 0 %x %0*x %0*x\n" % (number, digits, 0, digits, 0))
                else:
                    handle.write("1 1 0 %x %0*x %0*x\n" % (
                        number, digits, common.pack_lanes(data_i[group], 12), digits,
                        common.pack_lanes(data_q[group], 12)))
                    group_clock.append(clock)
                    group += 1
                clock += 1
            for _ in range(32):
                handle.write("1 0 0 %x %0*x %0*x\n" % (number, digits, 0, digits, 0))
                clock += 1
            meta["first_clock"] = group_clock[0]
            meta["last_clock"] = clock
    with open(os.path.join(args.out, "cfg.hex"), "w") as handle:
        for words in cfg_words:
            handle.write("".join(common.to_hex(word, 32) for word in reversed(words)) + "\n")
    with open(os.path.join(args.out, "ctl.hex"), "w") as handle:
        for words in ctl_words:
            handle.write("".join(common.to_hex(word, 32) for word in reversed(words)) + "\n")
    with open(os.path.join(args.out, "stages.hex"), "w") as handle:
        for meta in metas:
            handle.write("%02x\n" % meta["stages"])
    with open(os.path.join(args.out, "info.json"), "w") as handle:
        json.dump({"lanes": lanes, "sections": metas, "clocks": clock}, handle)
    print("wrote %d clocks in %d sections in %.0f s" % (clock, len(sections), time.time() - started),
          flush=True)


if __name__ == "__main__":
    main()
