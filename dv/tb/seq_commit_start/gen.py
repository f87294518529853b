#!/usr/bin/env python3
"""A SEQ commit requested in each clock from six before to two after the clock in which the first
symbol of the first frame in lock forms on the T/2 stream, and one six after. The commit is applied,
as the register block applies it, in the clock after one in which the sequencer is idle."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402

OFFSETS = list(range(-6, 3)) + [6]
FIRST_FRAME = 5


def name_of(offset):
    return "commit_%s%d" % ("m" if offset < 0 else "p", abs(offset))


def build(offset, lanes, seed):
    """Three frames in lock with a skip and an insert inside the later two. The episode starts
    either at the first frame or, when the commit keeps it from starting there, at the second."""
    rng = np.random.default_rng(seed + 100 * lanes)
    cfg = seqlib.Config(lanes, frame_len=320, pilot_spacing=40, pilot_len=6, lead=4,
                        net="select_mid", ready_pct=80, drop_ok=1)
    frame = cfg.frame_len
    ep = seqlib.make_episode(cfg, rng, 3, first_frame=FIRST_FRAME, skips=[frame + 100],
                             inserts=[2 * frame + 60])
    late = seqlib.Episode()
    late.symbols = ep.symbols[frame:]
    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    cfg.alt_rows = seqlib.expected(cfg, [late], layers)
    lines = seqlib.garbage_lines(cfg, rng, 30, 1)
    body = seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.4)
    # The first symbol forms in the clock of its midpoint item
    formed = next(n for n, (_, _, chunk) in enumerate(body)
                  if any(item[3] == 1 and item[6] == 0 for item in chunk))
    formed += len(lines)
    cfg.commit_line = formed + offset
    lines += body
    lines += seqlib.idle_lines(cfg, 50, 0)
    return cfg, lines, layers, rows, dict(offset=offset, formed=formed)


def write(out_dir, lanes, seed, offsets):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "scenarios.txt"), "w") as handle:
        for offset in offsets:
            name = name_of(offset)
            print("gen: scenario %s" % name, flush=True)
            cfg, lines, layers, rows, extra = build(offset, lanes, seed)
            out = os.path.join(out_dir, name)
            seqlib.write_run(out, cfg, lines, layers, rows, extra)
            seqlib.write_rows(os.path.join(out, "expect1.txt"), cfg.alt_rows)
            handle.write(name + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    write(args.out, args.lanes, args.seed, OFFSETS)


if __name__ == "__main__":
    main()
