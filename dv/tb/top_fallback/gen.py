#!/usr/bin/env python3
"""Script, vectors and thresholds of the top-level fallback test."""

import argparse
import os
import pickle
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import capture, chain, dmap, network, waveform  # noqa: E402

# Full rate: 600 Mbaud large and 150 Mbaud small, 2.133 samples per symbol
SPS = 1.28e9 / 600e6
FORMAT = dict(frame_len=512, uw_len=64, hdr_rep=3, pilot_len=16, pilot_spacing=128)
FRAMES = 30
IMAGE = (0x0001_0000, 0x0002_0000)
RING = (0x0008_0000, 128 * 100)
# The small build captures input windows, so the model sees each captured window's power. At 600
# Mbaud input capture drops most windows, so the large build captures output symbols instead.
CAPTURE_MODE = {1: 1, 4: 2}
RECORD = {1: 48, 2: 16}
LEVEL_STEP = (9.0, 10.5, 0.35)
DISTORTION = (12.0, 13.2, 9.0)
# Level swing of run B, frames and the two amplitude gains, one drawn per window step
CHATTER = (18.0, 30.0, 0.6, 1.6)
SWAP_FRAME = 15.0
# Longest tready-low run the specification tolerates at 600 Mbaud (large build). It states none for
# the small build, whose window store is a quarter of the size, so the small build uses a quarter.
STALL = {4: 512, 1: 128}
# Fill mark of both runs, its reset value
FILL_MARK = 768
RELOCK_FRAME = 18.0
RUN_A = dict(hyst_enter=3, hyst_exit=4)
RUN_B = dict(hyst_enter=1, hyst_exit=1)


def impair(wave, fmt, lanes, rng):
    """Apply the level step and the distortion step to the ADC samples."""
    period = wave["period"]
    lead = wave["lead_symbols"]
    adc = wave["adc_i"] + 1j * wave["adc_q"]

    def span(first, last):
        a = int((lead + first * fmt.frame_len) * period)
        b = int((lead + last * fmt.frame_len) * period)
        return a, b

    a, b = span(LEVEL_STEP[0], LEVEL_STEP[1])
    adc[a:b] *= LEVEL_STEP[2]
    a, b = span(CHATTER[0], CHATTER[1])
    step = int(16 * period)
    for start in range(a, b, step):
        adc[start:start + step] *= CHATTER[2] if rng.random() < 0.5 else CHATTER[3]
    a, b = span(DISTORTION[0], DISTORTION[1])
    sigma2 = SPS * 10.0 ** (-DISTORTION[2] / 10.0)
    rms = 400.0
    adc[a:b] += rms * np.sqrt(sigma2 / 2.0) * (rng.normal(size=b - a) + 1j * rng.normal(size=b - a))
    wave["adc_i"] = np.clip(np.round(adc.real), waveform.ADC_MIN, waveform.ADC_MAX).astype(np.int64)
    wave["adc_q"] = np.clip(np.round(adc.imag), waveform.ADC_MIN, waveform.ADC_MAX).astype(np.int64)


def window_distance(setup, net, windows, first, count):
    """Mean per-symbol distance of the network's QPSK outputs over some windows."""
    layout = setup.fmt.layout()
    outputs = network.forward(net, windows[first:first + count])
    totals = counts = 0
    for w, row in enumerate(outputs):
        base = ((first + w) * 16) % len(layout)
        symbols = [(int(v.real), int(v.imag), False, int(layout[base + j]))
                   for j, v in enumerate(row)]
        total, count, _ = dmap.window_report(symbols, setup.page, 0, 0)
        totals += total
        counts += count
    return totals / max(counts, 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    started = time.time()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed * 17 + lanes)
    fmt = waveform.FrameFormat(**FORMAT)
    setup = caplib.Setup(lanes, SPS, fmt, fe_fields=dict(IMP_EN=0, DROP_EN=0))

    # Networks: reference shape in bank 0, linear fallback in bank 1
    print("gen: fitting the networks at %.3f samples per symbol" % SPS, flush=True)
    linear, train = caplib.fit_linear(setup, args.seed + 100)
    fallback, _ = caplib.fit_linear(setup, args.seed + 300)
    nets = {0: caplib.composite(linear), 1: fallback}

    # Waveform with the level and distortion steps
    modes = [0] * FRAMES
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, SPS, 0.25, args.seed, channel=channel, symbol_ppm=40.0,
                             timing_offset=0.3)
    wave["period"] = SPS / (1.0 + 40e-6)
    wave["timing_offset"] = 0.3
    impair(wave, fmt, lanes, rng)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    caplib.write_memory(args.out, [(IMAGE[0], nets[0]), (IMAGE[1], nets[1])])

    # Thresholds from the chain model
    model = chain.run(wave, setup.chain_config())
    per_frame = fmt.frame_len // 16
    windows = model["windows"]
    power = np.mean(np.abs(windows) ** 2, axis=1)
    normal = np.median(power[7 * per_frame:9 * per_frame])
    stepped = np.median(power[int(9.2 * per_frame):int(10.3 * per_frame)])
    clean = window_distance(setup, nets[0], windows, 7 * per_frame, per_frame)
    noisy = window_distance(setup, nets[0], windows, int(12.2 * per_frame), per_frame)
    dist_hi0 = int(np.sqrt(clean * noisy))
    # Run B swings the level around the power range edge, window by window
    edge = int(normal)
    print("gen: window power %.0f, %.0f in the level step; distance %.0f clean, %.0f distorted, "
          "DIST_HI0 %d; range edge %d" % (normal, stepped, clean, noisy, dist_hi0, edge),
          flush=True)
    if stepped > normal / 4 or noisy < 2 * clean:
        print("TEST FAILED: the steps do not leave the ranges in the model")
        return 1
    run_a = dict(RUN_A, pwr_lo=int(normal / 4), pwr_hi=min(0xFFFF, int(4 * normal)),
                 dist_lo0=0, dist_hi0=dist_hi0, dist_lo1=0, dist_hi1=0xFFFF, fill_mark=FILL_MARK)
    run_b = dict(RUN_B, pwr_lo=edge, pwr_hi=0xFFFF, dist_lo0=0, dist_hi0=0xFFFF, dist_lo1=0,
                 dist_hi1=0xFFFF, fill_mark=FILL_MARK)

    with open(os.path.join(args.out, "expected.txt"), "w") as handle:
        layout = fmt.layout()
        count = int(np.count_nonzero(layout == waveform.TYPE_DATA))
        for frame, mode in enumerate(wave["modes"]):
            labels = wave["labels"][frame * fmt.frame_len:(frame + 1) * fmt.frame_len]
            handle.write("frame %d %d %d\n" % (mode, count, 2))
            for label in labels[layout == waveform.TYPE_DATA]:
                handle.write("%x\n" % label)

    frame_clocks = fmt.frame_len * SPS / lanes
    lead_clocks = wave["lead_symbols"] * SPS / lanes

    def at_frame(frame, name):
        s.at(int(lead_clocks + frame * frame_clocks), name)

    def seq_fields(values):
        for name, key in (("HYST_ENTER", "hyst_enter"), ("HYST_EXIT", "hyst_exit"),
                          ("PWR_LO", "pwr_lo"), ("PWR_HI", "pwr_hi"), ("DIST_LO0", "dist_lo0"),
                          ("DIST_HI0", "dist_hi0"), ("DIST_LO1", "dist_lo1"),
                          ("DIST_HI1", "dist_hi1"), ("FILL_MARK", "fill_mark")):
            s.seq(name, values[key])

    # Script
    s = caplib.Script()
    s.add("memory", "mem.hex")
    s.add("expected", "expected.txt")
    caplib.configure_chain(s, setup)
    s.say("SEQ group: a DIST_LAG not above the batch size is refused")
    s.seq("QSHIFT", setup.qshift)
    s.seq("DIST_LAG", 4 * lanes)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 8 << 16, 0xF << 16, "dist_lag_refused")
    s.write(caplib.A_CST, 0xF << 16)
    s.seq("DIST_LAG", 48)
    seq_fields(run_a)
    s.spad("CAP_BASE", RING[0])
    s.spad("CAP_SIZE", RING[1])
    s.spad("CAP_MODE", CAPTURE_MODE[lanes])
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "no_commit_refused")
    s.say("a swap to the invalid bank 1 is refused")
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.write(caplib.A_SEQ_CTL, 0x3)
    s.add("wait", 20)
    s.expect(caplib.A_SEQ_STATUS, 0, 1 << 4, "primary_now_kept")
    s.expect(caplib.A_SEQ_CTL, 0x3, 0x3, "primary_reads_back")
    s.expect(caplib.BASE_CNT + 4 * caplib.COUNTERS.index("SWAP_REFUSED"), 1, 0xFFFFFFFF,
             "swap_refused_counted")
    s.expect(caplib.A_IRQ_STATUS, 1 << caplib.IRQ["SWAP_REFUSED"], 1 << caplib.IRQ["SWAP_REFUSED"],
             "swap_refused_irq")
    s.write(caplib.A_SEQ_CTL, 0x2)
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[1], 1, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE[0], 0, caplib.LOAD_REFUSED_PRIMARY)
    s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
    s.counters("start")

    s.say("run A: level step, distortion step, swap while the FEC model holds tready low")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(RECORD[CAPTURE_MODE[lanes]]))
    s.add("poll", 100)
    s.add("backpressure", 100, STALL[lanes])
    s.add("memtiming", 6, 100, 100)
    s.add("play", "adc.hex")
    at_frame(7.5, "agc_freeze")
    s.field(caplib.A_FE_CTL, 2, 1, 1)
    at_frame(SWAP_FRAME, "swap_in_stall")
    s.add("hold", STALL[lanes])
    s.add("wait", STALL[lanes] // 2)
    s.say("swap to bank 1")
    s.write(caplib.A_SEQ_CTL, 0x3)
    at_frame(SWAP_FRAME + 1.5, "swap_back")
    s.say("swap to bank 0")
    s.write(caplib.A_SEQ_CTL, 0x2)

    # Write run B's shadows in service, then drop lock so that the commit applies at once
    seq_fields(run_b)
    at_frame(RELOCK_FRAME, "relock")
    s.read(caplib.A_CAP_SEQ, "cap_seq_a")
    s.read(caplib.A_SEQ_STATUS, "status_a")
    s.read(caplib.A_IRQ_STATUS, "irq_a")
    s.add("serve")
    s.write(caplib.BASE_FSC + caplib.SEC_CTL, 1)
    s.commit(caplib.SEQ)
    s.counters("run_a")
    # Restart both noise-variance blocks, so that run B's estimates follow its own pilots alone
    s.write(caplib.BASE_DMAP + caplib.SEC_CTL, 1)
    s.write(caplib.A_CAP_RD, 0)
    s.say("run B: chatter at the power range edge with counts of one")
    s.add("capture", "%x" % RING[0], "%x" % RING[1], "%x" % capture.record_length(RECORD[CAPTURE_MODE[lanes]]))
    s.add("drain", 20000)
    s.add("serve")
    s.read(caplib.A_CAP_SEQ, "cap_seq_b")
    s.read(caplib.A_SEQ_STATUS, "status_b")
    s.counters("run_b")
    s.save(os.path.join(args.out, "script.txt"))

    expected = {"lanes": lanes, "fmt": FORMAT, "sps": SPS, "nets": nets, "runs": [run_a, run_b],
                "sent": caplib.sent_labels(fmt, wave), "level_step": LEVEL_STEP,
                "distortion": DISTORTION, "capture_mode": CAPTURE_MODE[lanes],
                "fe": setup.fe_fields, "qshift": setup.qshift}
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: %d ADC clocks, script of %d lines, generated in %.1f s"
          % (clocks, len(s.lines), time.time() - started))
    return 0


if __name__ == "__main__":
    sys.exit(main())
