#!/usr/bin/env python3
"""Matched-filter stream, coefficient loads and expected output from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import mf  # noqa: E402
from pkd_model import waveform  # noqa: E402

CTL_NONE = 0
CTL_ADDR = 1
CTL_DATA = 2


class Stream:
    """Clock lines for the testbench, with the model's view of samples and pages."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.lines = []
        self.expected = []
        self.switches = []
        self.reset_segment(0x4040)

    def reset_segment(self, cfg):
        self.x = []
        self.tags = []
        self.page_changes = []
        self.pages = []
        self.samples = 0
        self.last_count = 0
        self.cfg = cfg

    def line(self, values=(), tags=(), ctl=CTL_NONE, addr=0, data=0, commit=False):
        word = len(values)
        for k, value in enumerate(values):
            word |= (int(value.real) & 0xFFFF) << (4 + 16 * k)
            word |= (int(value.imag) & 0xFFFF) << (68 + 16 * k)
            word |= int(tags[k]) << (132 + k)
        word |= ctl << 136 | addr << 138 | data << 146 | int(commit) << 178
        self.lines.append(word)
        self.x += list(values)
        self.tags += list(tags)
        self.samples += len(values)

    def load(self, coef_re, coef_im, signal, commit_wait=0):
        """Write a page while samples flow, then request the commit mid-block."""
        self.emit(signal, ctl=CTL_ADDR, addr=0)
        for m in range(mf.N):
            data = (int(coef_re[m]) & 0xFFFF) | ((int(coef_im[m]) & 0xFFFF) << 16)
            self.emit(signal, ctl=CTL_DATA, data=data)
        for _ in range(commit_wait):
            self.emit(signal)
        while not 4 <= self.samples % mf.HOP <= 100:
            self.emit(signal)
        switch = self.samples // mf.HOP + 1
        self.emit(signal, commit=True)
        self.pages.append((coef_re, coef_im))
        self.page_changes.append(switch)
        self.switches.append(switch)

    def initial(self, coef_re, coef_im):
        """Write a page and commit it before any sample."""
        self.line(ctl=CTL_ADDR, addr=0)
        for m in range(mf.N):
            data = (int(coef_re[m]) & 0xFFFF) | ((int(coef_im[m]) & 0xFFFF) << 16)
            self.line(ctl=CTL_DATA, data=data)
        self.line(commit=True)
        self.pages.append((coef_re, coef_im))
        self.page_changes.append(0)
        self.switches.append(0)

    def beat(self, signal):
        rate = signal["rate"]
        if rate == "full":
            count = self.lanes
        else:
            count = int(self.rng.integers(0, self.lanes + 1))
        values = [signal["next"]() for _ in range(count)]
        tags = list(self.rng.random(count) < signal["tag_rate"])
        return values, tags

    def emit(self, signal, **ctl):
        values, tags = self.beat(signal)
        self.line(values, tags, **ctl)

    def run(self, signal, samples):
        target = self.samples + samples
        while self.samples < target:
            self.emit(signal)

    def close(self, marker):
        """Model the segment and append its expected outputs."""
        if marker:
            self.expected.append(1 << 35)
        x = np.array(self.x, dtype=complex)
        changes = self.page_changes

        def page_of_block(b):
            return max(k for k, start in enumerate(changes) if start <= b)

        y_re, y_im, y_tag = mf.run(x.real.astype(np.int64), x.imag.astype(np.int64), self.tags,
                                   self.pages, page_of_block, self.cfg & 0xFF, (self.cfg >> 8) & 0x7F)
        for re, im, tag in zip(y_re, y_im, y_tag):
            self.expected.append((int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16) | (int(tag) << 32))
        return len(y_re)


# Most negative input code, which the corner test drives; see the known-issues list
LOW = -32767


def source(rng, kind, tag_rate, rate):
    state = {"symbols": None, "index": 0}
    if kind == "rrc":
        symbols = (rng.choice([-1, 1], 3200) + 1j * rng.choice([-1, 1], 3200)) / np.sqrt(2)
        shaped = waveform.shape(symbols, 4.0, 0.35, 12000) * 4096
        data = np.round(shaped.real) + 1j * np.round(shaped.imag)
    else:
        data = rng.choice([LOW, 32767, 0, 12000], 12000) + 1j * rng.choice([LOW, 32767, -5000], 12000)

    def next_value():
        value = data[state["index"] % len(data)]
        state["index"] += 1
        return value

    return {"next": next_value, "tag_rate": tag_rate, "rate": rate}


def rrc_coefficients(beta, sps):
    taps = waveform.rrc_taps(beta, sps, 128 / sps)[:mf.TAPS_MAX]
    return mf.coefficients(taps / np.sum(taps))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--low", type=int, default=-32767)
    args = parser.parse_args()
    global LOW
    LOW = args.low
    rng = np.random.default_rng(args.seed + 5 * args.lanes)
    st = Stream(args.lanes, rng)

    rrc_a = rrc_coefficients(0.35, 4.0)
    rrc_b = rrc_coefficients(0.05, 2.0)
    wild = (rng.integers(-32768, 32768, mf.N), rng.integers(-32768, 32768, mf.N))
    taps = rng.normal(0, 0.05, mf.TAPS_MAX)
    random_taps = mf.coefficients(taps)

    print("segment 1: RRC page, full and random rates, two page swaps mid-stream, reset")
    st.initial(*rrc_a)
    st.run(source(rng, "rrc", 0.002, "full"), 6 * mf.HOP)
    st.load(*random_taps, source(rng, "rrc", 0.01, "random"))
    st.run(source(rng, "rrc", 0.0, "full"), 6 * mf.HOP)
    st.load(*wild, source(rng, "wild", 0.0, "full"))
    st.run(source(rng, "wild", 0.003, "random"), 5 * mf.HOP)
    st.load(*rrc_b, source(rng, "rrc", 0.0, "full"))
    st.run(source(rng, "rrc", 0.0, "random"), 4 * mf.HOP + 77)
    kept = st.close(False)
    print("  %d samples, %d outputs, switches at blocks %s" % (st.samples, kept, st.switches))

    print("segment 2: after reset, tag window C=40 S=20")
    st.lines.append((1 << 191) | (0x1428 << 146))
    st.reset_segment(0x1428)
    switches = len(st.switches)
    st.initial(*rrc_b)
    st.run(source(rng, "rrc", 0.01, "random"), 5 * mf.HOP)
    st.load(*rrc_a, source(rng, "rrc", 0.005, "full"))
    st.run(source(rng, "rrc", 0.005, "full"), 5 * mf.HOP)
    kept = st.close(True)
    print("  %d samples, %d outputs, switches at blocks %s" % (st.samples, kept, st.switches[switches:]))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "in.hex"), "w") as handle:
        for word in st.lines:
            handle.write("%048x\n" % word)
    with open(os.path.join(args.out, "exp.hex"), "w") as handle:
        for word in st.expected:
            handle.write("%09x\n" % word)
    with open(os.path.join(args.out, "switch.hex"), "w") as handle:
        for block in st.switches:
            handle.write("%04x\n" % block)
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(st.lines), len(st.expected), len(st.switches)))
    print("wrote %d clock lines, %d expected samples" % (len(st.lines), len(st.expected)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
