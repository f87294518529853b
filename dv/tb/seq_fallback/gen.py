#!/usr/bin/env python3
"""Stimulus and expected windows for the sequencer fallback test."""

import argparse
import os
import pickle
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import bank, seq, spad  # noqa: E402

LANE_BITS = 64
CTL_W = 28

# Control bits of a stimulus clock
CTL_LOCK = 1 << 0
CTL_READY = 1 << 1
CTL_RESET = 1 << 2
CTL_PRIMARY = 1 << 3
CTL_FB_EN = 1 << 4
CTL_WRITE = 1 << 5
CTL_COMMIT = 1 << 6
PHASE_LSB = 8
PHASE_MASK = 0x3F << PHASE_LSB
CTL_LOAD = (1 << 16, 1 << 17)
CTL_INVALID = (1 << 18, 1 << 19)

HYST_PAIRS = [(1, 1), (2, 3), (3, 2), (4, 5), (7, 8), (15, 16), (31, 32), (63, 64), (100, 127),
              (128, 200), (254, 255), (255, 1)]
PAUSE = 600
DRAIN = 1500
WIDE = 0xFFFF


# Window geometry and settings of the phases

def small_geometry(cols, **kw):
    """Windows of one segment each (K1 = 2 STEP, no lead), so a window's class is its own."""
    cfg = seq.SeqConfig(qshift=4, slip_erase=2, batch=0, erase_reach=1, k1=8, lead=0, step=4,
                        frame_len=256, uw_len=32, hdr_rep=3, pilot_len=4, pilot_spacing=60,
                        cols=cols)
    for key, value in kw.items():
        setattr(cfg, key, value)
    return cfg


def reference_geometry(cols, **kw):
    cfg = seq.SeqConfig(qshift=4, slip_erase=2, batch=0, erase_reach=6, k1=48, lead=8, step=16,
                        frame_len=512, uw_len=32, hdr_rep=3, pilot_len=8, pilot_spacing=100,
                        cols=cols)
    for key, value in kw.items():
        setattr(cfg, key, value)
    return cfg


def seq_words(cfg, fb):
    """SEQ configuration words with the fallback fields and DIST_LAG."""
    words = cfg.seq_words()
    words[0] |= (fb.dist_lag & 0xFF) << 24
    words[2] = (fb.pwr_lo & 0xFFFF) | ((fb.pwr_hi & 0xFFFF) << 16)
    words[3] = ((fb.hyst_enter & 0xFF) | ((fb.hyst_exit & 0xFF) << 8)
                | ((fb.fill_mark & 0xFFFF) << 16))
    words[4] = (fb.dist_lo[0] & 0xFFFF) | ((fb.dist_hi[0] & 0xFFFF) << 16)
    words[5] = (fb.dist_lo[1] & 0xFFFF) | ((fb.dist_hi[1] & 0xFFFF) << 16)
    return words


# Networks

def scaled_image(rng, sizes, acts, input_std):
    """Bank image whose layer outputs spread over the INT8 range for inputs of a given spread."""
    layers = len(sizes) - 1
    image = spad.random_image(rng, sizes[0], sizes[-1], layers=layers, hidden=tuple(sizes[1:-1]),
                              act=0)
    std = input_std
    for index, layer in enumerate(image.layers):
        layer.act = acts[index]
        acc = 127 / np.sqrt(3) * std * np.sqrt(2 * layer.k)
        scale = int(rng.integers(20000, 65536))
        layer.shift = int(np.clip(np.round(np.log2(acc * scale / 45.0)), 0, 31))
        for r in range(spad.ROWS_MAX):
            layer.scale[r] = int(rng.integers(scale // 2, min(65535, 3 * scale // 2)))
            layer.bias_i[r] = int(rng.integers(-acc, acc))
            layer.bias_q[r] = int(rng.integers(-acc, acc))
        std = 40.0
    table = []
    for entry in range(spad.TABLE_N):
        x = 4 * entry - 128
        base = int(np.clip(np.round(90 * np.tanh(x / 60.0)), -128, 127))
        slope = int(np.clip(np.round(90 * np.tanh((x + 4) / 60.0)) - base, -128, 127))
        table.append((base & 0xFF) | ((slope & 0xFF) << 8))
    image.table = table
    return image


# Stimulus

class Builder:
    """Clocks of the stimulus, each a control word and up to LANES items."""

    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.clocks = []
        self.ctl = CTL_READY | CTL_FB_EN

    def set(self, bit, on):
        self.ctl = (self.ctl | bit) if on else (self.ctl & ~bit)

    def idle(self, count):
        for _ in range(count):
            self.clocks.append([self.ctl, []])

    def strobe(self, bits):
        self.clocks.append([self.ctl | bits, []])

    def phase(self, number):
        self.ctl = (self.ctl & ~PHASE_MASK) | (number << PHASE_LSB)

    def send(self, items, rate, locked=True):
        if locked:
            self.ctl |= CTL_LOCK
        index = 0
        while index < len(items):
            if self.rng.random() < rate:
                count = int(self.rng.integers(1, self.lanes + 1))
            else:
                count = 0
            chunk = items[index:index + count]
            index += len(chunk)
            self.clocks.append([(self.ctl | CTL_LOCK) if locked else self.ctl, chunk])

    def unlock(self, count):
        """Drop lock with a few items of noise, so the model sees the loss too."""
        self.set(CTL_LOCK, False)
        noise = []
        for n in range(count):
            noise.append(seq.Item(i=int(self.rng.integers(-30000, 30000)),
                                  q=int(self.rng.integers(-30000, 30000)), tag=False,
                                  mid=bool(n % 2), slip=0, type=seq.TYPE_DATA,
                                  pos=int(self.rng.integers(1, 200)), desc=0, lock=False))
        self.send(noise, 0.5, locked=False)

    @property
    def now(self):
        return len(self.clocks)


def sample(rng, klass):
    if klass == "in":
        mag = rng.integers(12, 41, size=2)
    elif klass == "lo":
        return int(rng.integers(-8, 9)), int(rng.integers(-8, 9))
    else:
        mag = rng.integers(100, 128, size=2)
    sign = rng.choice([-1, 1], size=2)
    return int(mag[0] * sign[0]), int(mag[1] * sign[1])


class Episode:
    """Segments of one lock episode from a frame start, one amplitude class per segment."""

    def __init__(self, cfg, frame):
        self.cfg = cfg
        self.frame = frame
        self.classes = []
        self.held = set()
        self.marks = []

    def add(self, klass, count=1, held_at=()):
        for n in range(count):
            if n in held_at:
                self.held.add(len(self.classes))
            self.classes.append(klass)

    def mark(self, kind, value):
        """Event applied before the next window, during a pause of the stream."""
        self.marks.append((len(self.classes), kind, value))

    def items(self, rng, start, stop):
        """Items of segments start to stop - 1."""
        cfg = self.cfg
        out = []
        shift = cfg.qshift
        for segment in range(start, stop):
            klass = self.classes[segment]
            tagged = int(rng.integers(0, 2 * cfg.step)) if segment in self.held else -1
            for j in range(cfg.step):
                n = segment * cfg.step + j
                pos = n % cfg.frame_len
                desc = (self.frame + n // cfg.frame_len) % seq.DESC_N
                kind = seq.symbol_type(pos, cfg)
                for mid in (False, True):
                    i, q = sample(rng, klass)
                    noise = rng.integers(-(1 << max(shift - 1, 0)) + 1, 1 << max(shift - 1, 0),
                                         size=2) if shift else (0, 0)
                    out.append(seq.Item(i=int(i * (1 << shift) + noise[0]),
                                        q=int(q * (1 << shift) + noise[1]),
                                        tag=(2 * j + mid) == tagged, mid=mid, slip=0, type=kind,
                                        pos=pos, desc=desc, lock=True))
        return out


def candidates(index, cols):
    """Windows at which an event written in a pause before window ``index`` may apply.

    The specification does not say how soon a window joins a batch once its samples are in,
    so the event may also apply to a few windows received before the pause.
    """
    return list(range(max(0, index - 2 * cols - 2), index + 2))


def play(builder, rng, episode, rate, marks_out, stall=None):
    """Send an episode with a pause at every mark, then drop lock."""
    cfg = episode.cfg
    cuts = sorted({m[0] for m in episode.marks})
    start = 0
    for cut in cuts + [len(episode.classes)]:
        builder.send(episode.items(rng, start, cut), rate)
        start = cut
        if cut == len(episode.classes):
            break
        builder.idle(PAUSE)
        for index, kind, value in episode.marks:
            if index != cut:
                continue
            if kind == "primary":
                builder.set(CTL_PRIMARY, value)
                builder.strobe(CTL_WRITE)
            elif kind == "fb_en":
                builder.set(CTL_FB_EN, value)
                builder.strobe(CTL_WRITE)
            elif kind == "load":
                builder.set(CTL_LOAD[value[0]], value[1])
            elif kind == "invalid":
                builder.set(CTL_INVALID[value[0]], value[1])
            elif kind == "stall":
                continue
            marks_out.append({"window": index, "kind": kind, "value": value, "clock": builder.now,
                              "candidates": candidates(index, cfg.cols)})
        builder.idle(PAUSE)
    builder.idle(DRAIN)
    builder.unlock(16)
    builder.idle(DRAIN)


def add_run(ep, klass, count, held):
    """A run of windows of one class with one held window of another class inside it."""
    if not held or count < 2:
        ep.add(klass, count)
        return
    ep.add(klass, count // 2)
    ep.add("in" if klass != "in" else "hi", 1, held_at={0})
    ep.add(klass, count - count // 2)


def hysteresis_episode(cfg, pair, tail, frame):
    enter, leave = pair
    ep = Episode(cfg, frame)
    ep.add("in", 3)
    if enter > 1:
        add_run(ep, "lo", enter - 1, True)
        ep.add("in")
    add_run(ep, "hi", enter, True)
    if leave > 1:
        add_run(ep, "in", leave - 1, True)
    ep.add("hi")
    add_run(ep, "in", leave, True)
    if pair == (1, 1):
        for _ in range(8):
            ep.add("lo")
            ep.add("in")
    ep.add("in", tail)
    return ep


def mixed_episode(cfg, cols, tail, frame):
    ep = Episode(cfg, frame)
    for k in range(1, cols):
        ep.add("in", cols)
        ep.add("lo", k)
        ep.add("in", cols - k)
        ep.add("in", cols - k)
        ep.add("hi", k)
    ep.add("hi", cols)
    ep.add("in", tail)
    return ep


def distance_episodes(cfg, tail, frame):
    first = Episode(cfg, frame)
    first.add("in", 40)
    first.add("in", 60, held_at={10, 33})
    first.add("in", 40)
    first.add("lo", 20 + tail)
    second = Episode(cfg, frame + 8)
    second.add("in", 24)
    second.mark("fb_en", 0)
    second.add("lo", 12)
    second.add("in", 6)
    second.mark("fb_en", 1)
    second.add("lo", 12)
    second.mark("fb_en", 0)
    second.add("lo", 6)
    second.add("in", 6)
    second.mark("fb_en", 1)
    second.add("in", tail)
    return first, second


def distance_means(first, second):
    """Per-symbol distance of each bank for every window of the two episodes."""
    means = []
    for n in range(len(first.classes)):
        if 40 <= n < 100:
            means.append((900, 500))
        elif n >= 140:
            means.append((3000, 3000))
        else:
            means.append((200, 200))
    return means, [(200, 200)] * len(second.classes)


def bank_episode(cfg, cols, tail, frame):
    ep = Episode(cfg, frame)
    ep.add("in", 16)
    ep.mark("primary", 1)
    ep.add("in", 16)
    ep.mark("invalid", (0, 1))
    ep.add("hi", 2)
    ep.add("lo", 8)
    ep.add("in", 10)
    ep.mark("primary", 0)
    ep.add("in", 8)
    ep.mark("invalid", (0, 0))
    ep.add("in", 8)
    ep.mark("load", (0, 1))
    ep.add("lo", 8)
    ep.add("in", 4)
    ep.mark("primary", 0)
    ep.add("in", 3 * cols)
    ep.mark("load", (0, 0))
    ep.add("lo", 8)
    ep.add("in", 4)
    ep.mark("invalid", (1, 1))
    ep.add("in", 8)
    ep.mark("invalid", (0, 1))
    ep.add("in", 2 * cols + 3)
    ep.mark("invalid", (0, 0))
    ep.add("in", 8)
    ep.mark("invalid", (1, 0))
    ep.add("in", 8)
    ep.mark("stall", 0)
    ep.add("in", 40)
    ep.add("in", tail)
    return ep


def reference_episode(rng, cfg, count, tail, frame):
    ep = Episode(cfg, frame)
    while len(ep.classes) < count:
        klass = ["in", "in", "lo", "hi"][int(rng.integers(0, 4))]
        run = int(rng.integers(1, 7))
        ep.add(klass, run, held_at={0} if rng.random() < 0.15 else ())
    ep.add("in", tail)
    return ep


# Model

def episode_windows(items, cfg, networks):
    """Windows of the episodes that the items make, with both banks' outputs."""
    out = []
    for episode, window_list in seq.expected_stream(items, cfg, networks):
        out.append({"lost": episode.lost, "real": episode.real,
                    "windows": [{"tags": seq.tag_entries(w, cfg),
                                 "inputs": [complex(v) for v in w.inputs],
                                 "held": bool(np.any(w.tags)),
                                 "erase": [bool(e) for e in w.erase],
                                 "values": {b: [complex(v) for v in w.values[b]] for b in w.values},
                                 "discarded": w.discarded, "index": w.index}
                                for w in window_list]})
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    cols = 4 * lanes
    rng = np.random.default_rng(args.seed * 7919 + lanes)
    builder = Builder(rng, lanes)
    rate = 0.5
    tail = 2 * cols + 2
    phases = []

    def add_phase(name, cfg, fb, images, episodes, means=None, stall=None):
        phases.append({"name": name, "cfg": cfg, "fb": fb, "images": images, "episodes": episodes,
                       "means": means, "stall": stall})

    small = small_geometry(cols)
    sizes_small = [small.k1, 32, 32, small.step]
    print("gen: building phases for %d lanes" % lanes)

    # Hysteresis counts on the power metric
    for pair in HYST_PAIRS:
        fb = bank.FallbackConfig(hyst_enter=pair[0], hyst_exit=pair[1], fill_mark=WIDE)
        images = [scaled_image(rng, [8, 4], [0], 30.0), scaled_image(rng, [8, 4], [0], 30.0)]
        add_phase("hysteresis %d/%d" % pair, small, fb, images,
                  [hysteresis_episode(small, pair, tail, 3)])

    # Mixed batches of every split, with the fill mark out of reach and then always passed
    for mark in (WIDE, 0):
        fb = bank.FallbackConfig(hyst_enter=1, hyst_exit=1, fill_mark=mark)
        images = [scaled_image(rng, sizes_small, [1, 2, 0], 30.0),
                  scaled_image(rng, [8, 4], [0], 30.0)]
        add_phase("mixed batches, fill mark %d" % mark, small, fb, images,
                  [mixed_episode(small, cols, tail, 5)])

    # Decision distance with a short lag, loss of lock in fallback and FB_EN
    cfg = small_geometry(cols, batch=4)
    fb = bank.FallbackConfig(hyst_enter=2, hyst_exit=2, fill_mark=WIDE, dist_lo=(100, 50),
                             dist_hi=(400, 2000), dist_lag=5)
    first, second = distance_episodes(cfg, 10, 2)
    images = [scaled_image(rng, [8, 4], [0], 30.0), scaled_image(rng, [8, 4], [1], 30.0)]
    add_phase("decision distance", cfg, fb, images, [first, second],
              means=distance_means(first, second))

    # Bank rules: swaps, refusals, loads, invalid banks, no usable bank, swap in a stall
    fb = bank.FallbackConfig(hyst_enter=1, hyst_exit=2, fill_mark=WIDE)
    images = [scaled_image(rng, [8, 4], [2], 30.0), scaled_image(rng, [8, 4], [0], 30.0)]
    add_phase("bank rules", small, fb, images, [bank_episode(small, cols, tail, 7)], stall=True)

    # Reference pair, three layers against one, mark out of reach and always passed
    ref = reference_geometry(cols)
    for mark in (WIDE, 0):
        fb = bank.FallbackConfig(hyst_enter=2, hyst_exit=3, fill_mark=mark)
        images = [scaled_image(rng, [48, 32, 32, 16], [1, 2, 0], 30.0),
                  scaled_image(rng, [48, 16], [0], 30.0)]
        add_phase("reference pair, fill mark %d" % mark, ref, fb, images,
                  [reference_episode(rng, ref, 6 * cols + 20, tail, 1)])

    # Play the phases, each after a commit while the sequencer is idle
    builder.set(CTL_RESET, True)
    builder.idle(12)
    builder.set(CTL_RESET, False)
    builder.idle(20)
    expected = {"lanes": lanes, "cols": cols, "phases": []}
    dist_rows = []
    for number, phase in enumerate(phases):
        builder.phase(number)
        builder.strobe(CTL_COMMIT)
        builder.idle(40)
        start = builder.now
        marks = []
        items = []
        for episode_index, ep in enumerate(phase["episodes"]):
            first_clock = builder.now
            stall = None
            if phase["stall"] and episode_index == 0:
                stall = True
            known = len(marks)
            play_episode(builder, rng, ep, rate, marks, items, stall)
            for mark in marks[known:]:
                mark["episode"] = episode_index
            print("gen: phase %d (%s) episode %d, %d windows, clocks %d to %d"
                  % (number, phase["name"], episode_index, len(ep.classes), first_clock,
                     builder.now))
        networks = {b: spad.to_network(phase["images"][b]) for b in range(2)}
        episodes = episode_windows(items, phase["cfg"], networks)
        for episode_index, episode in enumerate(episodes):
            means = None
            if phase["means"] is not None and episode_index < len(phase["means"]):
                means = phase["means"][episode_index]
            for w in episode["windows"]:
                index = w["index"]
                pair = means[index] if means is not None and index < len(means) else (10, 10)
                dist_rows.append(pair)
        expected["phases"].append({"name": phase["name"], "cfg": phase["cfg"], "fb": phase["fb"],
                                   "marks": marks, "episodes": episodes, "start": start,
                                   "end": builder.now})
    builder.idle(200)

    # Write the stimulus
    os.makedirs(args.out, exist_ok=True)
    width = LANE_BITS * lanes + 4 + CTL_W
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for ctl, chunk in builder.clocks:
            word = (ctl << (LANE_BITS * lanes + 4)) | (len(chunk) << (LANE_BITS * lanes))
            for lane, item in enumerate(chunk):
                fields = ((item.i & 0xFFFF) | ((item.q & 0xFFFF) << 16)
                          | ((item.pos & 0xFFFF) << 32)
                          | (int(item.tag) << 48) | (int(item.mid) << 49) | (item.slip << 50)
                          | (item.type << 52) | (item.desc << 54))
                word |= fields << (LANE_BITS * lane)
            handle.write("%0*x\n" % ((width + 3) // 4, word))
    with open(os.path.join(args.out, "stim_len.txt"), "w") as handle:
        handle.write("%d\n" % len(builder.clocks))
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        for phase in phases:
            cfg = phase["cfg"]
            words = [cfg.frame_len, cfg.uw_len, cfg.hdr_rep, cfg.pilot_len, cfg.pilot_spacing]
            words += seq_words(cfg, phase["fb"])
            words += [0] * (16 - len(words))
            for value in words:
                handle.write("%08x\n" % value)
    with open(os.path.join(args.out, "banks.hex"), "w") as handle:
        for phase in phases:
            for b in range(2):
                for beat in spad.write(phase["images"][b]):
                    handle.write("%032x\n" % beat)
    with open(os.path.join(args.out, "dist.hex"), "w") as handle:
        for mean0, mean1 in dist_rows:
            handle.write("%08x\n" % ((mean1 << 16) | mean0))
    with open(os.path.join(args.out, "phases.txt"), "w") as handle:
        handle.write("%d %d\n" % (len(phases), len(dist_rows)))
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: %d phases, %d clocks, %d windows"
          % (len(phases), len(builder.clocks), len(dist_rows)))


def play_episode(builder, rng, ep, rate, marks, items, stall):
    """Play one episode and collect its items, with an optional stall and swap."""
    start = len(builder.clocks)
    if stall:
        stall_at = None
        for index, kind, value in ep.marks:
            if kind == "stall":
                stall_at = index
        ep.marks = [m for m in ep.marks if m[1] != "stall"]
        play_stalled(builder, rng, ep, rate, marks, stall_at)
    else:
        play(builder, rng, ep, rate, marks)
    for ctl, chunk in builder.clocks[start:]:
        items.extend(chunk)


def play_stalled(builder, rng, ep, rate, marks, stall_at):
    """Like play(), with the output held back over a swap to bank 0 at window stall_at."""
    cfg = ep.cfg
    cuts = sorted({m[0] for m in ep.marks})
    before = Episode(ep.cfg, ep.frame)
    before.classes = ep.classes[:stall_at]
    before.held = {h for h in ep.held if h < stall_at}
    before.marks = ep.marks
    start = 0
    for cut in cuts + [stall_at]:
        builder.send(ep.items(rng, start, cut), rate)
        start = cut
        if cut == stall_at:
            break
        builder.idle(PAUSE)
        for index, kind, value in ep.marks:
            if index != cut:
                continue
            if kind == "primary":
                builder.set(CTL_PRIMARY, value)
                builder.strobe(CTL_WRITE)
            elif kind == "load":
                builder.set(CTL_LOAD[value[0]], value[1])
            elif kind == "invalid":
                builder.set(CTL_INVALID[value[0]], value[1])
            marks.append({"window": index, "kind": kind, "value": value, "clock": builder.now,
                          "candidates": candidates(index, cfg.cols)})
        builder.idle(PAUSE)

    # Hold the output back and keep the stream going slowly across the swap
    builder.set(CTL_READY, False)
    half = 20
    builder.send(ep.items(rng, stall_at, stall_at + half), 0.15)
    sent = stall_at + half
    builder.set(CTL_PRIMARY, False)
    builder.strobe(CTL_WRITE)
    marks.append({"window": sent, "kind": "primary", "value": 0, "clock": builder.now,
                  "candidates": list(range(stall_at, sent + 3)), "stalled": True})
    builder.send(ep.items(rng, sent, sent + half), 0.15)
    builder.idle(400)
    builder.set(CTL_READY, True)
    builder.send(ep.items(rng, sent + half, len(ep.classes)), rate)
    builder.idle(DRAIN)
    builder.unlock(16)
    builder.idle(DRAIN)
    assert cfg.step * 2 * 2 * half < 1024


if __name__ == "__main__":
    main()
