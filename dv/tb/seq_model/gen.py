#!/usr/bin/env python3
"""Symbol-tagged T/2 stimulus and the sequencer model's expected equalized symbols."""

import argparse
import os
import pickle
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from pkd_model import seq, spad  # noqa: E402

LANE_BITS = 64
CTL_LOCK = 1
CTL_READY = 2
CTL_RESET = 4
CTL_PRIMARY = 8
CTL_PHASE = 16


def phase_configs(cols, lead):
    first = seq.SeqConfig(qshift=7, slip_erase=2, batch=0, erase_reach=255, k1=48, lead=8,
                          step=16, frame_len=512, uw_len=32, hdr_rep=3, pilot_len=8,
                          pilot_spacing=100, cols=cols)
    second = seq.SeqConfig(qshift=4, slip_erase=1, batch=3, erase_reach=6, k1=32, lead=lead,
                           step=8, frame_len=256, uw_len=40, hdr_rep=5, pilot_len=4,
                           pilot_spacing=60, cols=cols)
    return [first, second]


# Networks

def one_layer_image(rng, cfg, act):
    """One-layer bank image whose outputs spread over the INT8 range."""
    image = spad.random_image(rng, cfg.k1, cfg.step, layers=1, act=act)
    layer = image.layers[0]
    layer.first = int(rng.integers(0, 256 - cfg.k1))
    sigma = 30.0
    acc = 127 / np.sqrt(3) * sigma * np.sqrt(2 * cfg.k1)
    for r in range(spad.ROWS_MAX):
        layer.scale[r] = int(rng.integers(20000, 65536))
        layer.bias_i[r] = int(rng.integers(-acc, acc))
        layer.bias_q[r] = int(rng.integers(-acc, acc))
    layer.shift = int(np.clip(np.round(np.log2(acc * 40000 / 45.0)), 0, 31))
    if act == spad.ACT_TABLE:
        table = []
        for entry in range(spad.TABLE_N):
            x = 4 * entry - 128
            base = int(np.clip(np.round(90 * np.tanh(x / 60.0)), -128, 127))
            slope = int(np.clip(np.round(90 * np.tanh((x + 4) / 60.0)) - base, -128, 127))
            table.append((base & 0xFF) | ((slope & 0xFF) << 8))
        image.table = table
    return image


# Stream

class Source:
    """Transmitted symbols of consecutive frames with positions and descriptors."""

    def __init__(self, cfg, frame, pos):
        self.cfg = cfg
        self.frame = frame
        self.pos = pos

    def take(self):
        out = (self.pos, self.frame % seq.DESC_N)
        self.pos += 1
        if self.pos == self.cfg.frame_len:
            self.pos = 0
            self.frame += 1
        return out


class Stream:
    def __init__(self, rng, lanes):
        self.rng = rng
        self.lanes = lanes
        self.clocks = []
        self.items = []

    def sample(self, cfg):
        rng = self.rng
        roll = rng.random()
        if roll < 0.02:
            return int(rng.choice([-32768, 32767, -32767, 32766]))
        scale = 1 << cfg.qshift
        if roll < 0.06 and cfg.qshift:
            return int(np.clip(rng.integers(-120, 120) * scale + scale // 2, -32768, 32767))
        return int(np.clip(np.round(rng.normal(0, 30 * scale)), -32768, 32767))

    def symbols(self, source, count, slips, tag_rate, quiet_head=48, quiet_tail=12,
                forced=()):
        """Sent symbols (pos, desc, slip) with random and forced slips at window edges."""
        cfg = source.cfg
        out = []
        skip_next = False
        gap = 0
        forced = list(forced)
        for n in range(count):
            pos, desc = source.take()
            gap += 1
            quiet = n < quiet_head or n >= count - quiet_tail
            if skip_next:
                out.append([pos, desc, seq.SLIP_SKIP])
                skip_next = False
                continue
            edge = pos % cfg.step in (0, 1, cfg.step - 1)
            want = None
            if forced and not quiet and pos == forced[0][1]:
                want = forced.pop(0)[0]
            elif slips and not quiet and gap > 2 * cfg.slip_erase + 4:
                chance = slips * (4.0 if edge else 0.3)
                if self.rng.random() < chance:
                    want = "skip" if self.rng.random() < 0.5 else "insert"
            if want == "skip":
                skip_next = True
                gap = 0
                continue
            out.append([pos, desc, seq.SLIP_NONE])
            if want == "insert":
                out.append([pos, desc, seq.SLIP_INSERT])
                gap = 0
        tags = np.zeros(2 * len(out), dtype=bool)
        n = 0
        while n < len(tags):
            if self.rng.random() < tag_rate:
                length = int(self.rng.integers(1, 7))
                tags[n:n + length] = True
                n += length
            n += 1
        items = []
        for index, (pos, desc, slip) in enumerate(out):
            kind = seq.symbol_type(pos, cfg)
            for mid in (False, True):
                items.append(seq.Item(i=self.sample(cfg), q=self.sample(cfg),
                                      tag=bool(tags[2 * index + mid]), mid=mid,
                                      slip=0 if mid else slip, type=kind, pos=pos, desc=desc,
                                      lock=True))
        return items

    def garbage(self, count):
        rng = self.rng
        items = []
        for n in range(count):
            items.append(seq.Item(i=int(rng.integers(-32768, 32768)), q=int(rng.integers(-32768, 32768)),
                                  tag=bool(rng.random() < 0.2), mid=bool(n % 2),
                                  slip=int(rng.integers(0, 3)) if n % 2 == 0 else 0,
                                  type=int(rng.integers(0, 4)), pos=int(rng.integers(0, 65536)),
                                  desc=int(rng.integers(0, 16)), lock=False))
        return items

    def pack(self, items, ctl, rate, full=None):
        """Clocks of up to LANES items, ``full`` gives the clocks that run at full rate."""
        index = 0
        while index < len(items):
            clock = len(self.clocks)
            if full is not None and full(clock):
                count = self.lanes
            elif self.rng.random() < rate:
                count = int(self.rng.integers(1, self.lanes + 1))
            else:
                count = 0
            chunk = items[index:index + count]
            index += len(chunk)
            self.clocks.append([ctl(clock), chunk])
            self.items.extend((clock, item) for item in chunk)

    def idle(self, clocks, ctl):
        for _ in range(clocks):
            self.clocks.append([ctl(len(self.clocks)), []])


def ready_pattern(rng, clocks, stall):
    ready = np.ones(clocks, dtype=bool)
    n = 0
    while n < clocks:
        if rng.random() < 0.01:
            length = int(rng.integers(1, 30))
            ready[n:n + length] = False
            n += length
        n += 1
    ready[stall[0]:stall[1]] = False
    return ready


def main(lead=8):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    cols = 4 * lanes
    rng = np.random.default_rng(args.seed * 1000 + lanes)
    configs = phase_configs(cols, lead)
    stream = Stream(rng, lanes)
    print("gen: building stimulus for %d lanes" % lanes)

    # Pick bank images
    images = []
    for phase, cfg in enumerate(configs):
        acts = [(spad.ACT_NONE, spad.ACT_RELU), (spad.ACT_TABLE, spad.ACT_NONE)][phase]
        images.append([one_layer_image(rng, cfg, act) for act in acts])

    # Phase A: lock, loss of lock mid-frame, relock, stall with a bank swap, reset under traffic
    cfg = configs[0]
    stall_len = 3000 if lanes > 1 else 4000
    marks = {}
    state = {"lock": False, "primary": 0, "phase": 0, "reset": False}

    def ctl(clock):
        value = 0
        value |= CTL_LOCK if state["lock"] else 0
        value |= CTL_RESET if state["reset"] else 0
        value |= CTL_PRIMARY if state["primary"] else 0
        value |= CTL_PHASE if state["phase"] else 0
        return value

    state["reset"] = True
    stream.idle(12, ctl)
    state["reset"] = False
    stream.pack(stream.garbage(300), ctl, 0.6)

    state["lock"] = True
    source = Source(cfg, frame=5, pos=cfg.frame_len - 40)
    forced = [("insert", 2 * cfg.step - 1), ("skip", 3 * cfg.step), ("skip", cfg.frame_len - 1),
              ("insert", cfg.frame_len - 1), ("skip", 0), ("insert", 2 * cfg.step)]
    stream.pack(stream.symbols(source, 40 + 2 * cfg.frame_len + 137, 0.008, 0.002,
                               quiet_head=60, forced=forced), ctl, 0.6)
    state["lock"] = False
    marks["loss_a"] = len(stream.clocks)
    stream.pack(stream.garbage(int(3000 * 0.5 * (lanes + 1) / 2)), ctl, 0.5)

    state["lock"] = True
    source = Source(cfg, frame=source.frame + 3, pos=300)
    start = len(stream.clocks)
    head = 700
    stall = (start + head, start + head + stall_len)
    marks["stall"] = stall
    marks["primary"] = stall[0] + 200
    total = (cfg.frame_len - 300) + int(head * 0.3 * lanes) + stall_len * lanes // 2 + 900 * lanes
    items = stream.symbols(source, total, 0.006, 0.001, quiet_tail=0)

    def ctl_swap(clock):
        if clock >= marks["primary"]:
            state["primary"] = 1
        return ctl(clock)

    stream.pack(items, ctl_swap, 0.6, full=lambda c: stall[0] - 200 <= c < stall[1])
    reset_at = len(stream.clocks) - int(300 / max(1, lanes // 2))
    reset_at = max(reset_at, stall[1] + 1200)
    if reset_at >= len(stream.clocks):
        raise SystemExit("gen: stimulus too short for the reset point")
    marks["reset"] = reset_at
    for clock in range(reset_at, reset_at + 16):
        stream.clocks[clock][0] = (stream.clocks[clock][0] | CTL_RESET | CTL_PHASE) & ~CTL_PRIMARY
    del stream.clocks[reset_at + 16:]
    items_a = [item for clock, item in stream.items if clock < reset_at]
    stream.items = []

    # Phase B: new geometry, batches of 3, short reach, loss of lock and flush
    cfg = configs[1]
    state.update(lock=True, primary=0, phase=1, reset=False)
    source = Source(cfg, frame=9, pos=100)
    forced = [("skip", cfg.frame_len - 1), ("insert", 2 * cfg.step), ("insert", 3 * cfg.step - 1),
              ("skip", 0), ("insert", cfg.frame_len - 1), ("skip", 1)]
    stream.pack(stream.symbols(source, (cfg.frame_len - 100) + 3 * cfg.frame_len + 77, 0.01,
                               0.004, quiet_head=120, forced=forced), ctl, 0.6)
    state["lock"] = False
    marks["loss_b"] = len(stream.clocks)
    stream.pack(stream.garbage(int(1500 * 0.5 * (lanes + 1) / 2)), ctl, 0.5)
    stream.idle(400, ctl)
    items_b = [item for clock, item in stream.items]

    # Apply the ready pattern
    ready = ready_pattern(rng, len(stream.clocks), stall)
    for clock, entry in enumerate(stream.clocks):
        if ready[clock]:
            entry[0] |= CTL_READY

    # Write the stimulus
    os.makedirs(args.out, exist_ok=True)
    width = LANE_BITS * lanes + 16
    with open(os.path.join(args.out, "stim.hex"), "w") as handle:
        for ctl_bits, chunk in stream.clocks:
            word = (ctl_bits << (LANE_BITS * lanes + 4)) | (len(chunk) << (LANE_BITS * lanes))
            for lane, item in enumerate(chunk):
                field = ((item.i & 0xFFFF) | ((item.q & 0xFFFF) << 16) | ((item.pos & 0xFFFF) << 32)
                         | (int(item.tag) << 48) | (int(item.mid) << 49) | (item.slip << 50)
                         | (item.type << 52) | (item.desc << 54))
                word |= field << (LANE_BITS * lane)
            handle.write("%0*x\n" % (width // 4, word))
    with open(os.path.join(args.out, "stim_len.txt"), "w") as handle:
        handle.write("%d\n" % len(stream.clocks))

    # Write the phase settings and the bank images
    with open(os.path.join(args.out, "params.hex"), "w") as handle:
        for phase, cfg in enumerate(configs):
            for value in [cfg.frame_len, cfg.uw_len, cfg.hdr_rep, cfg.pilot_len,
                          cfg.pilot_spacing] + cfg.seq_words() + [0, 0, 0, 0, 0]:
                handle.write("%08x\n" % value)
    with open(os.path.join(args.out, "banks.hex"), "w") as handle:
        for phase in range(2):
            for bank in range(2):
                for beat in spad.write(images[phase][bank]):
                    handle.write("%032x\n" % beat)

    # Run the model
    expected = {"marks": marks, "configs": configs, "lanes": lanes, "phases": []}
    for phase, items in enumerate([items_a, items_b]):
        cfg = configs[phase]
        networks = {bank: spad.to_network(images[phase][bank]) for bank in range(2)}
        episodes = []
        for episode, window_list in seq.expected_stream(items, cfg, networks):
            episodes.append({"lost": episode.lost, "real": episode.real,
                             "windows": [{"tags": seq.tag_entries(w, cfg),
                                          "values": {b: [complex(v) for v in w.values[b]]
                                                     for b in w.values},
                                          "discarded": w.discarded, "batch": w.batch,
                                          "index": w.index} for w in window_list]})
            print("gen: phase %d episode of %d symbols (%d real), %d windows, lost %s"
                  % (phase, len(episode.symbols), episode.real, len(window_list), episode.lost))
        expected["phases"].append(episodes)
    with open(os.path.join(args.out, "expected.pkl"), "wb") as handle:
        pickle.dump(expected, handle)
    print("gen: %d clocks, reset at %d, stall %d to %d" % (len(stream.clocks), marks["reset"],
                                                          stall[0], stall[1]))


if __name__ == "__main__":
    main()
