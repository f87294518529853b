#!/usr/bin/env python3
"""On-time items without their midpoint, as timing recovery leaves them at RESTART."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "seq_common"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import seqlib  # noqa: E402
from pkd_model import seq  # noqa: E402

FIRST_FRAME = 5


def configs(lanes, reach):
    """Bench settings and the same settings for the sequencer model."""
    bench = seqlib.Config(lanes, frame_len=256, uw_len=32, hdr_rep=3, pilot_len=4, pilot_spacing=60,
                          slip_erase=2, reach=reach)
    model = seq.SeqConfig(qshift=bench.qshift, slip_erase=bench.slip_erase, batch=bench.batch,
                          erase_reach=reach, k1=bench.k1, lead=bench.lead, step=bench.step,
                          frame_len=bench.frame_len, uw_len=bench.uw_len, hdr_rep=bench.hdr_rep,
                          pilot_len=bench.pilot_len, pilot_spacing=bench.pilot_spacing,
                          cols=bench.cols)
    return bench, model


class Stream:
    """Items with the positions that the frame unit's flywheel gives them, packed into clocks.

    The flywheel counts every on-time item, two for a skip and none for an insert, and a midpoint
    item carries the position of the on-time item before it. The on-time sample of position p
    quantizes to p - 128 in I, so an output symbol of the on-time selection network names its
    position."""

    def __init__(self, rng, lanes, cfg):
        self.rng = rng
        self.lanes = lanes
        self.cfg = cfg
        self.next_abs = 0
        self.last = (0, 0, seq.TYPE_UW)
        self.queue = []
        self.clocks = []
        self.lock = False
        self.lanes_hit = set()

    def _position(self, slip):
        if slip == seq.SLIP_SKIP:
            absolute = self.next_abs + 1
            self.next_abs += 2
        elif slip == seq.SLIP_INSERT:
            absolute = self.next_abs - 1
        else:
            absolute = self.next_abs
            self.next_abs += 1
        pos = absolute % self.cfg.frame_len
        desc = (FIRST_FRAME + absolute // self.cfg.frame_len) % seq.DESC_N
        self.last = (pos, desc, seq.symbol_type(pos, self.cfg))
        return self.last

    def _item(self, mid, slip=seq.SLIP_NONE, tag=False):
        if mid:
            pos, desc, kind = self.last
            value = int(self.rng.integers(-30000, 30000))
        else:
            pos, desc, kind = self._position(slip)
            value = ((pos % 256) - 128) << self.cfg.qshift
        return seq.Item(i=value, q=int(self.rng.integers(-30000, 30000)), tag=tag, mid=mid,
                        slip=slip if not mid else seq.SLIP_NONE, type=kind, pos=pos, desc=desc,
                        lock=False)

    def symbols(self, count, tag_rate=0.002):
        for _ in range(count):
            self.queue.append(self._item(False, tag=bool(self.rng.random() < tag_rate)))
            self.queue.append(self._item(True, tag=bool(self.rng.random() < tag_rate)))

    def skip(self):
        self.queue.append(self._item(False, seq.SLIP_SKIP))
        self.queue.append(self._item(True))

    def insert(self):
        self.queue.append(self._item(False, seq.SLIP_INSERT))
        self.queue.append(self._item(True))

    def extra_mid(self):
        """A midpoint item after a complete symbol, which forms nothing."""
        self.queue.append(self._item(True))

    def until_pos(self, pos):
        """Whole symbols up to the one before frame position pos."""
        count = (pos - self.next_abs) % self.cfg.frame_len
        self.symbols(count)

    def orphan(self, lane, slip=seq.SLIP_NONE, gap=1, gap_locks=None, after=None):
        """An on-time item that ends its run as the last item of a clock in the given lane, then
        gap clocks without items (their lock levels) and the lock level from the next clock on."""
        item = self._item(False, slip)
        item.orphan = dict(lane=lane, gap=gap, gap_locks=gap_locks, after=after)
        self.queue.append(item)

    def set_lock(self, level, idle=0, follow=0):
        """Flush the queue and change the lock level, then give idle clocks and follow symbols."""
        self.flush()
        self.lock = level
        for _ in range(idle):
            self._clock([])
        self.symbols(follow)
        self.flush()

    def _clock(self, items):
        lock = self.lock
        if items:
            items[0].lock_before = self.clocks[-1][0] if self.clocks else False
        for item in items:
            item.lock = lock
        self.clocks.append((lock, items))

    def flush(self, idle_prob=0.3):
        """Pack the queued items into clocks of up to LANES items."""
        queue = self.queue
        self.queue = []
        full_next = False
        while queue:
            ahead = next((k for k, it in enumerate(queue[:2 * self.lanes])
                          if getattr(it, "orphan", None)), None)
            if ahead is not None:
                lane = min(queue[ahead].orphan["lane"], ahead)
                if ahead > lane:
                    count = min(self.lanes, ahead - lane)
                    self._clock(queue[:count])
                    queue = queue[count:]
                    continue
                orphan = queue[ahead].orphan
                self.lanes_hit.add(ahead)
                self._clock(queue[:ahead + 1])
                queue = queue[ahead + 1:]
                locks = orphan["gap_locks"] or [self.lock] * orphan["gap"]
                for level in locks:
                    self.lock = level
                    self._clock([])
                if orphan["after"] is not None:
                    self.lock = orphan["after"]
                full_next = True
                continue
            if full_next:
                count = self.lanes
                full_next = False
            elif self.rng.random() < idle_prob:
                count = 0
            else:
                count = int(self.rng.integers(1, self.lanes + 1))
            self._clock(queue[:count])
            queue = queue[count:]

    def items(self):
        return [item for _, clock in self.clocks for item in clock]

    def alone(self):
        """On-time items whose next item is on-time too."""
        items = self.items()
        return sum(1 for a, b in zip(items, items[1:]) if not a.mid and not b.mid)

    def lines(self):
        out = []
        for lock, clock in self.clocks:
            out.append((len(clock), int(lock),
                        [(it.i, it.q, int(it.tag), int(it.mid), it.slip, it.type, it.pos, it.desc)
                         for it in clock]))
        return out


def expected_rows(bench, model, items, layers):
    """Output symbols of every episode from the sequencer model, in the bench's row format."""
    rows = []
    for episode in seq.repair(items, model):
        frame = -1
        for window in seq.windows(episode, model):
            xi = np.array([int(v.real) for v in window.inputs], dtype=np.int64)
            xq = np.array([int(v.imag) for v in window.inputs], dtype=np.int64)
            yi, yq = seqlib.run_network(layers, xi, xq)
            for j in range(model.step):
                symbol = episode.symbols[model.step * window.index + j]
                frame += symbol.pos == 0
                rows.append(dict(i=int(yi[j]), q=int(yq[j]), erase=int(window.erase[j]),
                                 type=symbol.type, desc=symbol.desc, fstart=int(symbol.pos == 0),
                                 flast=int(symbol.pos == model.frame_len - 1),
                                 wlast=int(j == model.step - 1), frame=frame, pos=symbol.pos,
                                 place=int(symbol.placeholder), window=window.index, bank=0))
    return rows


def self_check(rows):
    """Every clean symbol of the model names its own position."""
    for row in rows:
        if not row["erase"] and (row["i"] + 128) % 256 != row["pos"] % 256:
            raise SystemExit("gen: model symbol at position %d carries position %d"
                             % (row["pos"], (row["i"] + 128) % 256))


def restart(lanes, rng, reach):
    """Runs that end on an on-time item at every lane, one after another, at frame edges, with
    slips and with midpoints that follow no on-time item, inside one lock episode."""
    bench, model = configs(lanes, reach)
    stream = Stream(rng, lanes, model)
    stream.symbols(300)
    stream.set_lock(True, idle=4)
    stream.until_pos(0)
    stream.symbols(70)
    targets = []
    for k in range(2 * lanes + 4):
        targets.append(k % lanes)
    for n, lane in enumerate(targets):
        stream.symbols(int(rng.integers(20, 40)))
        stream.orphan(lane, gap=1 + n % 3)
    stream.symbols(25)
    # Several in a row, as RESTART written in consecutive runs
    for lane in range(3):
        stream.orphan(lane % lanes)
    stream.symbols(30)
    # The last symbol of a frame and the first symbol of the next one
    stream.until_pos(model.frame_len - 1)
    stream.orphan(lanes - 1)
    stream.symbols(40)
    stream.until_pos(0)
    stream.orphan(0, gap=2)
    stream.symbols(50)
    # Slips on and after the item without midpoint
    stream.orphan(lanes - 1, slip=seq.SLIP_SKIP)
    stream.symbols(30)
    stream.orphan(0)
    stream.skip()
    stream.symbols(30)
    stream.orphan(lanes - 1, slip=seq.SLIP_INSERT)
    stream.symbols(30)
    stream.insert()
    stream.orphan(0)
    stream.symbols(30)
    # Midpoints with no on-time item before them
    for _ in range(6):
        stream.symbols(int(rng.integers(5, 25)))
        stream.extra_mid()
    stream.orphan(0)
    stream.extra_mid()
    stream.symbols(40)
    # An input stop shorter than the idle timeout right after the run's last item
    stream.orphan(lanes - 1, gap=300)
    stream.symbols(60)
    stream.until_pos(100)
    stream.set_lock(False, idle=200, follow=20)
    return bench, model, stream


def restart_lock(lanes, rng, reach):
    """Lock falls and rises in the clocks around an on-time item without its midpoint."""
    bench, model = configs(lanes, reach)
    stream = Stream(rng, lanes, model)

    # Lock falls in the clock of the next run's first item, after the item has formed
    stream.symbols(40)
    stream.set_lock(True, idle=4)
    stream.until_pos(0)
    stream.symbols(model.frame_len + 90)
    stream.orphan(lanes - 1, gap=2, after=False)
    stream.symbols(60)
    stream.set_lock(False, idle=2500)

    # Lock falls in the clock without items before the next run
    stream.set_lock(True, idle=4)
    stream.until_pos(0)
    stream.symbols(120)
    stream.orphan(0, gap=2, gap_locks=[True, False], after=False)
    stream.symbols(60)
    stream.set_lock(False, idle=2500)

    # Lock falls while a frame's first on-time item waits, the input stopped
    stream.set_lock(True, idle=4)
    stream.until_pos(0)
    stream.symbols(model.frame_len)
    stream.orphan(lanes - 1, gap=40, gap_locks=[True] * 20 + [False] * 20, after=False)
    stream.symbols(60)
    stream.set_lock(False, idle=2500)

    # Lock rises in the clock before a first on-time item that has no midpoint, which starts the
    # episode
    stream.until_pos(model.frame_len - 30)
    stream.symbols(30)
    stream.flush()
    stream.orphan(lanes - 1, gap=2, gap_locks=[False, True], after=True)
    stream.symbols(model.frame_len + 50)
    stream.set_lock(False, idle=2500)

    # Lock rises with the next run's first item, so that frame is not taken and the next one is
    stream.until_pos(0)
    stream.orphan(0, gap=3, after=True)
    stream.symbols(2 * model.frame_len + 20)
    stream.set_lock(False, idle=200, follow=20)
    return bench, model, stream


SCENARIOS = {
    "wide": lambda lanes, rng: restart(lanes, rng, 255),
    "local": lambda lanes, rng: restart(lanes, rng, 0),
    "lock": lambda lanes, rng: restart_lock(lanes, rng, 1),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "scenarios.txt"), "w") as handle:
        for k, (name, build) in enumerate(SCENARIOS.items()):
            rng = np.random.default_rng(args.seed + 100 * args.lanes + 1000 * k)
            print("gen: scenario %s" % name)
            bench, model, stream = build(args.lanes, rng)
            layers = seqlib.network(bench, rng)
            rows = expected_rows(bench, model, stream.items(), layers)
            self_check(rows)
            if name != "lock" and stream.lanes_hit != set(range(args.lanes)):
                raise SystemExit("gen: items without midpoint only in lanes %s"
                                 % sorted(stream.lanes_hit))
            episodes = seq.repair(stream.items(), model)
            print("gen: %d on-time items without midpoint, runs ending in lanes %s"
                  % (stream.alone(), sorted(stream.lanes_hit)))
            for episode in episodes:
                print("gen: episode of %d symbols, %d received, first frame descriptor %d"
                      % (len(episode.symbols), episode.real, episode.symbols[0].desc))
            seqlib.write_run(os.path.join(args.out, name), bench, stream.lines(), layers, rows,
                             dict(alone=stream.alone()))
            handle.write(name + "\n")


if __name__ == "__main__":
    main()
