#!/usr/bin/env python3
"""Timing slips on and next to the first symbol of a frame, where the sequencer finds the frame
start: in a tentative frame and in lock, while it drains after a loss of lock, and right after a
frame that it dropped for lack of room."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402

SCENARIOS = ["tent_skip", "lock_last", "drain_skip", "dropped_skip", "dropped_last"]
FRAME_LEN = 320


def config(lanes, **changes):
    """The bench waits for the sequencer to go idle, so a lost frame shows in the check."""
    fields = dict(frame_len=FRAME_LEN, pilot_spacing=40, pilot_len=6, lead=4, net="select_mid",
                  ready_pct=80, drop_ok=1)
    fields.update(changes)
    return seqlib.Config(lanes, **fields)


def skip_last(ep, frame):
    """Mark the first item of a frame as a skip of the last symbol of the frame before it."""
    for k, item in enumerate(ep.items):
        if item[3] == 0 and item[6] == 0 and item[7] == frame % 16:
            ep.items[k] = item[:4] + (seqlib.SKIP,) + item[5:]
            return
    raise ValueError("frame %d has no first item" % frame)


def tent_skip(lanes, rng):
    """A tentative frame whose first symbol is skipped, lock declared in it, and in lock a skip of
    a frame's last symbol, skips of the symbols before and after a frame start and an insert that
    repeats a frame's first symbol."""
    cfg = config(lanes)
    frame = cfg.frame_len
    ep = seqlib.make_episode(cfg, rng, 5, first_frame=6,
                             skips=[0, 2 * frame - 1, 3 * frame - 2, 3 * frame],
                             inserts=[4 * frame])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 0)
    body = seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.4)
    # Lock is declared a little after the unique word, about where the frame unit declares it
    count = cfg.uw_len + 20
    lines += [(n, 2, chunk) for n, _, chunk in body[:count]] + body[count:]
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(kind=0)


def lock_last(lanes, rng):
    """An episode that starts in lock on a first item that carries the skip of the last symbol of
    the frame before, so the missing symbol is not the episode's."""
    cfg = config(lanes)
    ep = seqlib.make_episode(cfg, rng, 3, first_frame=11, skips=[cfg.frame_len + 5],
                             inserts=[2 * cfg.frame_len])
    skip_last(ep, 11)
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(kind=0)


def drain_skip(lanes, rng):
    """Lock falls in mid-frame and returns while the output is stalled, so frames start in lock
    while the sequencer drains, the first with its first symbol skipped, the next with the last
    symbol before it skipped and the third with its first symbol repeated. Then a new episode that
    starts with a skipped first symbol."""
    cfg = config(lanes)
    frame = cfg.frame_len
    lost_at = frame + 137
    first = seqlib.make_episode(cfg, rng, 2, first_frame=9, lost_at=lost_at, inserts=[200])
    drained = seqlib.make_episode(cfg, rng, 3, first_frame=12, skips=[0, frame - 1],
                                  inserts=[2 * frame])
    second = seqlib.make_episode(cfg, rng, 2, first_frame=3, skips=[0, 150])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [first, second], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    lines += seqlib.pack_items(cfg, rng, first.items, 1, idle_prob=0.4)
    lines += seqlib.garbage_lines(cfg, rng, 20, 0)
    stall_at = len(lines)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, drained.items, 1, idle_prob=0.4)
    cfg.stall_at = stall_at
    cfg.stall_len = len(lines) - stall_at + 200
    lines += seqlib.garbage_lines(cfg, rng, 3000, 0)
    lines += seqlib.garbage_lines(cfg, rng, 20, 1)
    lines += seqlib.pack_items(cfg, rng, second.items, 1, idle_prob=0.4)
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(kind=1, lost_at=lost_at, first_count=len(first.symbols),
                                          untaken_first=12, untaken_count=3)


def _dropped(lanes, rng, last):
    """Frames in lock through an output stall that fills the record queues, each frame after the
    first opening with a skip, of its own first symbol or of the last symbol before it."""
    # No neighbour erasure, so a repair next to a dropped frame erases only its own placeholder
    cfg = config(lanes, slip_erase=0)
    frame = cfg.frame_len
    frames = 12
    skips = [k * frame - (1 if last else 0) for k in range(1, frames)]
    ep = seqlib.make_episode(cfg, rng, frames, first_frame=2, skips=skips,
                             inserts=[3 * frame + 60])
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    body = seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.4)
    per_frame = len(body) // frames
    cfg.stall_at = 30 + per_frame
    cfg.stall_len = 6 * per_frame
    lines += body
    lines += seqlib.idle_lines(cfg, 50, 0)
    cfg.episode = ep
    return cfg, lines, layers, rows, dict(kind=2, frames=frames)


def dropped_skip(lanes, rng):
    """Every frame after the first opens with its first symbol skipped."""
    return _dropped(lanes, rng, False)


def dropped_last(lanes, rng):
    """Every frame after the first opens with a skip of the last symbol of the frame before."""
    return _dropped(lanes, rng, True)


def build(name, lanes, seed):
    rng = np.random.default_rng(seed + 100 * lanes + 1000 * SCENARIOS.index(name))
    return globals()[name](lanes, rng)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "scenarios.txt"), "w") as handle:
        for name in SCENARIOS:
            print("gen: scenario %s" % name, flush=True)
            cfg, lines, layers, rows, extra = build(name, args.lanes, args.seed)
            seqlib.write_run(os.path.join(args.out, name), cfg, lines, layers, rows, extra)
            handle.write(name + "\n")


if __name__ == "__main__":
    main()
