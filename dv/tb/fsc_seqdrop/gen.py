#!/usr/bin/env python3
"""Frames marked dropped by the frame unit, with timing skips at both of their edges."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_common"))
import seqlib  # noqa: E402

SLIP_DROP = 3
FIRST_FRAME = 5
FRAMES = 6
FRAME_LEN = 384
# Frames 7 and 9 are dropped. The last symbols of frames 6 and 7 are skipped, so one skip is
# carried by the first item of a dropped frame and one by the first item after it.
DROPPED = (7, 9)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed + 100 * args.lanes)
    cfg = seqlib.Config(args.lanes, frame_len=FRAME_LEN, pilot_spacing=48, slip_erase=0)
    edge = [(f - FIRST_FRAME + 1) * FRAME_LEN - 1 for f in (6, 7)]
    skips = edge + [FRAME_LEN // 2 + 3, 4 * FRAME_LEN + 200, 5 * FRAME_LEN + 111]
    inserts = [FRAME_LEN + 100, 3 * FRAME_LEN + 50, 4 * FRAME_LEN + 7]
    print("gen: frames %d to %d, %s dropped, skips at %s, inserts after %s"
          % (FIRST_FRAME, FIRST_FRAME + FRAMES - 1, list(DROPPED), skips, inserts))
    ep = seqlib.make_episode(cfg, rng, FRAMES, first_frame=FIRST_FRAME, skips=skips,
                             inserts=inserts)

    # Mark every item of the dropped frames, as the frame unit does, and remove their symbols
    marked = 0
    items = []
    for item in ep.items:
        if item[7] in [f % 16 for f in DROPPED]:
            item = item[:4] + (SLIP_DROP,) + item[5:]
            marked += 1
        items.append(item)
    ep.items = items
    ep.symbols = [s for s in ep.symbols if s["frame"] not in DROPPED]
    print("gen: %d items marked dropped, %d symbols kept" % (marked, len(ep.symbols)))

    layers = seqlib.network(cfg, rng)
    rows = seqlib.expected(cfg, [ep], layers)
    lines = seqlib.garbage_lines(cfg, rng, 20, 0)
    lines += seqlib.garbage_lines(cfg, rng, 10, 1)
    lines += seqlib.pack_items(cfg, rng, ep.items, 1, idle_prob=0.3)
    lines += seqlib.idle_lines(cfg, 50, 0)
    out = os.path.join(args.out, "drop")
    seqlib.write_run(out, cfg, lines, layers, rows)
    with open(os.path.join(args.out, "scenarios.txt"), "w") as f:
        f.write("drop\n")


if __name__ == "__main__":
    main()
