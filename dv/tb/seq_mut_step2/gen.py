#!/usr/bin/env python3
"""Windows of two symbols in batches of three, with a backlog of batches when the episode ends."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402

# Step, batch, output readiness in percent, frames per episode and the output stall in clocks
SCENARIOS = (("s2_b3", 2, 3, 100, 1, 300, 400),)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 200 * args.lanes)
    names = []

    for name, step, batch, ready, frames, stall_at, stall_len in SCENARIOS:
        # Build one episode whose window count is not a multiple of the batch
        cfg = seqlib.Config(args.lanes, k1=8, lead=0, step=step, frame_len=256, pilot_len=4,
                            pilot_spacing=60, qshift=4, reach=1, batch=batch, ready_pct=ready,
                            stall_at=stall_at, stall_len=stall_len, dist_lag=255)
        episode = seqlib.make_episode(cfg, rng, frames, first_frame=1)
        layers = seqlib.network(cfg, rng)
        rows = seqlib.expected(cfg, [episode], layers)
        windows = frames * cfg.frame_len // cfg.step
        print("gen: scenario %s, %d windows, last batch of %d, stall of %d clocks at %d"
              % (name, windows, windows % cfg.batch, stall_len, stall_at))

        # Send the frames at the full rate, then drop lock
        lines = seqlib.idle_lines(cfg, 10, 0)
        lines += seqlib.pack_items(cfg, rng, episode.items, 1, full_rate=True)
        lines += seqlib.idle_lines(cfg, 50, 0)
        seqlib.write_run(os.path.join(args.out, name), cfg, lines, layers, rows)
        names.append(name)

    with open(os.path.join(args.out, "scenarios.txt"), "w") as handle:
        handle.write("".join(name + "\n" for name in names))


if __name__ == "__main__":
    main()
