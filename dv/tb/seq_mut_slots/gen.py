#!/usr/bin/env python3
"""Reference network at the full input rate, with a one-layer network in the other bank."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402


def fallback_net(cfg, rng):
    weights_i = np.zeros((cfg.k1, 32), dtype=np.int64)
    weights_q = np.zeros((cfg.k1, 32), dtype=np.int64)
    weights_i[:, :cfg.step] = rng.integers(-127, 128, size=(cfg.k1, cfg.step))
    weights_q[:, :cfg.step] = rng.integers(-127, 128, size=(cfg.k1, cfg.step))
    return [dict(k=cfg.k1, n=cfg.step, act=0, shift=int(rng.integers(10, 13)), first=0,
                 w=weights_i, wq=weights_q, bias_i=rng.integers(-4000, 4000, size=32),
                 bias_q=rng.integers(-4000, 4000, size=32), scale=rng.integers(1, 64, size=32))]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 100 * args.lanes)

    # Build two frames of the reference network
    cfg = seqlib.Config(args.lanes, frame_len=1024, pilot_spacing=240, net="reference")
    episode = seqlib.make_episode(cfg, rng, 2, first_frame=0)
    layers = seqlib.network(cfg, rng)

    # Load a one-layer network of its own into bank 1
    fallback = fallback_net(cfg, rng)
    banks = seqlib.fallback_banks(cfg, episode)
    rows = seqlib.expected(cfg, [episode], layers, nets=[layers, fallback], banks=[banks])
    print("gen: scenario slots, %d symbols, layers %s, %d of %d windows on bank 1"
          % (len(rows), [(layer["k"], layer["n"]) for layer in layers], sum(banks), len(banks)))

    # Send the frames back to back
    lines = seqlib.idle_lines(cfg, 10, 0)
    lines += seqlib.pack_items(cfg, rng, episode.items, 1, full_rate=True)
    lines += seqlib.idle_lines(cfg, 50, 0)

    os.makedirs(args.out, exist_ok=True)
    seqlib.write_run(os.path.join(args.out, "slots"), cfg, lines, layers, rows, fb_layers=fallback)
    with open(os.path.join(args.out, "scenarios.txt"), "w") as handle:
        handle.write("slots\n")


if __name__ == "__main__":
    main()
