#!/usr/bin/env python3
"""Demapper vectors and expected LLR beats from the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from pkd_model import dmap  # noqa: E402
from pkd_model import waveform  # noqa: E402

OP_BEAT = 0x01
OP_PAGE = 0x02
OP_DESC = 0x03
OP_SEED = 0x04
OP_CTL = 0x05
OP_QUIET = 0x06
OP_STAT = 0x07
OP_RESET = 0x08
OP_READY = 0x09
OP_FULLRATE = 0x0A
OP_WAIT_OUT = 0x0B
OP_END = 0xFF

CMD_BITS = 520
EXP_BITS = 168
DIST_BITS = 32
READY_RANDOM = 0
READY_ALWAYS = 1
READY_HEAVY = 2


class Writer:
    """Command stream for the testbench and the model run beside it."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.cmds = []
        self.expected = []
        self.dists = []
        self.pages = [dmap.page_from_words(dmap.CFG_RESET)] * 2
        self.descriptors = [dmap.Descriptor(0, 0, 0, 0) for _ in range(16)]
        self.model = dmap.Demapper(lanes, self.pages, self.descriptors)
        self.frame_number = 0
        self.beats = 0
        self.segment_beats = 0

    def cmd(self, op, payload=0):
        self.cmds.append((op << 512) | payload)

    # Configuration

    def page(self, index, value):
        self.pages[index] = value
        self.cmd(OP_PAGE, index | (value << 8) | (self.segment_beats << 488))

    def seed(self, value):
        self.quiet()
        self.model.noise.seed(value)
        self.cmd(OP_SEED, value)

    def control(self, value):
        self.quiet()
        if value & 1:
            self.model.noise.clear()
        self.model.noise.hold = bool(value & 2)
        self.cmd(OP_CTL, value)

    def quiet(self, clocks=24):
        self.cmd(OP_QUIET, clocks)

    def stat(self):
        self.quiet()
        self.cmd(OP_STAT, self.model.noise.status())

    def ready(self, mode, stall=0):
        self.cmd(OP_READY, mode | (stall << 8))

    def fullrate(self, on):
        self.cmd(OP_FULLRATE, int(on))

    def wait_out(self):
        self.cmd(OP_WAIT_OUT, self.segment_beats)

    def reset(self):
        self.cmd(OP_RESET)
        self.expected.append(1 << 167)
        self.dists.append(1 << 31)
        self.model = dmap.Demapper(self.lanes, self.pages, self.descriptors)
        self.segment_beats = 0

    # Traffic

    def frame(self, fmt, mode, page_index, window, banks, style, erase_rate, gap_rate,
              cut=None):
        """One frame as windows of beats. cut stops it after that many beats."""
        page = self.pages[page_index]
        modulation = dmap.modulation_of_mode(page, mode)
        index = self.frame_number % 16
        desc = dmap.Descriptor(self.frame_number, mode, modulation, page_index)
        self.descriptors[index] = desc
        self.cmd(OP_DESC, index | (desc.pack() << 8))
        self.frame_number += 1

        layout = fmt.layout()
        count = len(layout)
        assert count % window == 0
        symbols = self.symbols(page, modulation, layout, style)
        erase = self.rng.random(count) < erase_rate
        bank = int(self.rng.integers(0, 2))
        sent = 0
        for start in range(0, count, window):
            if self.rng.random() < banks:
                bank ^= 1
            for first in range(start, start + window, self.lanes):
                last = min(first + self.lanes, start + window)
                items = []
                for n in range(first, last):
                    items.append(dmap.Item(
                        int(symbols[n].real), int(symbols[n].imag), bool(erase[n]),
                        int(layout[n]), index, bank, n == 0, n == count - 1,
                        n == start + window - 1))
                if cut is not None and sent == cut:
                    return
                self.beat(items, gap_rate)
                sent += 1

    def symbols(self, page, modulation, layout, style):
        count = len(layout)
        rng = self.rng
        if style == "uniform":
            out = rng.integers(-128, 128, count) + 1j * rng.integers(-128, 128, count)
        else:
            coords = dmap.points(page, modulation)
            pick = rng.integers(0, len(coords), count)
            sigma = {"near": 3.0, "noisy": 12.0, "edge": 0.0}[style]
            x = np.array([coords[p][0] for p in pick]) / 2.0 + rng.normal(0, sigma, count)
            y = np.array([coords[p][1] for p in pick]) / 2.0 + rng.normal(0, sigma, count)
            if style == "edge":
                x = np.where(rng.random(count) < 0.5, -128, 127)
                y = np.where(rng.random(count) < 0.5, -128, 127)
            out = np.clip(np.round(x), -128, 127) + 1j * np.clip(np.round(y), -128, 127)
        amp = dmap.field(page, "PILOT_AMP")
        pilots = layout == waveform.TYPE_PILOT
        noise = rng.normal(0, 6.0, (2, count))
        pilot_i = np.clip(np.round(amp + noise[0]), -128, 127)
        pilot_q = np.clip(np.round(noise[1]), -128, 127)
        out[pilots] = pilot_i[pilots] + 1j * pilot_q[pilots]
        return out

    def beat(self, items, gap_rate):
        gap = int(self.rng.integers(1, 6)) if self.rng.random() < gap_rate else 0
        payload = len(items)
        for lane, it in enumerate(items):
            payload |= (it.i & 0xFF) << (8 + 8 * lane)
            payload |= (it.q & 0xFF) << (40 + 8 * lane)
            payload |= int(it.erase) << (72 + lane)
            payload |= it.kind << (76 + 2 * lane)
            payload |= it.desc << (84 + 4 * lane)
            payload |= it.bank << (100 + lane)
            payload |= int(it.fstart) << (104 + lane)
            payload |= int(it.flast) << (108 + lane)
            payload |= int(it.wlast) << (112 + lane)
        payload |= gap << 120
        out, report = self.model.beat(items)
        payload |= int(report is not None) << 128
        self.cmd(OP_BEAT, payload)
        for entry in out:
            word = (entry["data"] | (entry["user"] << 144) | (int(entry["last"]) << 157)
                    | (entry["page"] << 158) | (entry["erased"] << 160))
            self.expected.append(word)
            self.segment_beats += 1
        if report is not None:
            if len(report) != 3:
                raise SystemExit("the demapper model gives no (sum, count, bank) window report")
            total, count, bank = report
            self.dists.append(total | (count << 24) | (bank << 30))
        self.beats += 1


# Pages and frame layouts

def random_page(rng, permuted=True):
    page = 0
    for name, (_, width) in dmap.FIELDS.items():
        page = dmap.set_field(page, name, int(rng.integers(0, 1 << width)))
    page = dmap.set_field(page, "LLR_SCALE", int(rng.integers(8, 256)))
    for modulation, count in enumerate(dmap.MOD_POINTS):
        if permuted:
            values = [int(v) for v in rng.permutation(count)]
        else:
            values = [int(v) for v in rng.integers(0, count, count)]
        page = dmap.set_labels(page, modulation, values)
    return page


def layouts():
    """Frame formats with data lengths on and off a multiple of four."""
    short = waveform.FrameFormat(frame_len=256, uw_len=32, hdr_rep=1, pilot_len=4,
                                 pilot_spacing=48)
    odd = waveform.FrameFormat(frame_len=270, uw_len=33, hdr_rep=3, pilot_len=6,
                               pilot_spacing=61)
    pilot_end = waveform.FrameFormat(frame_len=288, uw_len=32, hdr_rep=1, pilot_len=8,
                                     pilot_spacing=56)
    return [(short, 16), (odd, 18), (pilot_end, 32)]


def write_hex(path, words, bits):
    digits = (bits + 3) // 4
    with open(path, "w") as handle:
        for word in words:
            handle.write("%0*x\n" % (digits, word))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 1000 * args.lanes)
    w = Writer(args.lanes, rng)
    formats = layouts()
    for fmt, window in formats:
        fmt.check()
        data = fmt.data_count()
        print("layout %d symbols, %d data (mod 4 = %d), window %d, ends on %s"
              % (fmt.frame_len, data, data % 4, window,
                 "pilot" if fmt.layout()[-1] == waveform.TYPE_PILOT else "data"))

    # Pages with permuted labels, all modulations
    print("phase 1: four modulations, random backpressure")
    page0 = w.pages[0]
    for modulation, count in enumerate(dmap.MOD_POINTS):
        page0 = dmap.set_labels(page0, modulation, [int(v) for v in rng.permutation(count)])
    w.page(0, page0)
    w.page(1, random_page(rng))
    w.ready(READY_RANDOM)
    w.seed(900)
    w.stat()
    for number in range(8):
        fmt, window = formats[number % 3]
        w.frame(fmt, number % 4, 0, window, 0.3, ["near", "noisy", "uniform"][number % 3],
                0.05, 0.2)
    w.stat()

    # Saturation at both ends with held variances
    print("phase 2: saturation, held variance, scale extremes")
    w.control(3)
    w.seed(1)
    w.stat()
    for number in range(4):
        fmt, window = formats[number % 3]
        w.frame(fmt, 3 - number, 0, window, 0.5, "edge", 0.02, 0.1)
    w.quiet()
    w.control(3)
    w.seed(65535)
    for number in range(2):
        fmt, window = formats[number]
        w.frame(fmt, number, 0, window, 0.5, "uniform", 0.02, 0.1)
    w.wait_out()
    extreme = dmap.set_field(random_page(rng, permuted=False), "LLR_SCALE", 0)
    w.page(1, extreme)
    fmt, window = formats[0]
    w.frame(fmt, 2, 1, window, 0.5, "noisy", 0.05, 0.1)
    w.wait_out()
    w.page(1, dmap.set_field(extreme, "LLR_SCALE", 255))
    w.control(1)
    w.seed(37)
    for number in range(4):
        fmt, window = formats[number % 3]
        w.frame(fmt, number, 1, window, 0.5, "noisy", 0.05, 0.1)
    w.stat()
    w.control(0)

    # Page change while the old page's frames are in flight
    print("phase 3: constellation and mode table change under backpressure")
    w.ready(READY_HEAVY)
    w.wait_out()
    for round_index in range(4):
        old = round_index % 2
        new = old ^ 1
        for number in range(3):
            fmt, window = formats[(round_index + number) % 3]
            w.frame(fmt, int(rng.integers(0, 16)), old, window, 0.3, "noisy", 0.05, 0.3)
        w.ready(READY_HEAVY, stall=300)
        w.page(new, random_page(rng, permuted=round_index != 2))
        for number in range(2):
            fmt, window = formats[number]
            w.frame(fmt, int(rng.integers(0, 16)), new, window, 0.3, "near", 0.05, 0.3)
        w.wait_out()
    w.stat()

    # Full rate with the port always ready
    print("phase 4: full rate")
    w.ready(READY_ALWAYS)
    w.wait_out()
    w.quiet()
    w.fullrate(True)
    for number in range(3):
        fmt, window = formats[number]
        w.frame(fmt, number, 0, window, 0.2, "noisy", 0.02, 0.0)
    w.fullrate(False)

    # Reset in the middle of a frame
    print("phase 5: reset under traffic")
    w.ready(READY_RANDOM)
    fmt, window = formats[1]
    w.frame(fmt, 3, 0, window, 0.3, "noisy", 0.05, 0.1)
    w.frame(fmt, 2, 0, window, 0.3, "noisy", 0.05, 0.1, cut=20)
    w.reset()
    w.stat()
    w.seed(400)
    for number in range(4):
        fmt, window = formats[number % 3]
        w.frame(fmt, number, number % 2, window, 0.3, "noisy", 0.05, 0.2)
    w.stat()
    w.wait_out()
    w.cmd(OP_END)

    os.makedirs(args.out, exist_ok=True)
    write_hex(os.path.join(args.out, "cmd.hex"), w.cmds, CMD_BITS)
    write_hex(os.path.join(args.out, "exp.hex"), w.expected, EXP_BITS)
    write_hex(os.path.join(args.out, "dist.hex"), w.dists, DIST_BITS)
    with open(os.path.join(args.out, "sizes.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (len(w.cmds), len(w.expected), len(w.dists)))
    print("wrote %d commands, %d input beats, %d LLR beats, %d distance reports"
          % (len(w.cmds), w.beats, len(w.expected), len(w.dists)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
