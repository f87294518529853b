#!/usr/bin/env python3
"""Stimulus for the streaming test: full rate, every decimated rate, page swaps, tags, reset."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mf_common"))
import mfsim  # noqa: E402

HOP = mfsim.HOP
FULL_BLOCKS = 20
SWAP_AFTER = 4
RATE_BLOCKS = 2
RANDOM_BLOCKS = 4
TAIL_BLOCKS = 2
AFTER_RESET_BLOCKS = 6
SEGMENT_TAGS = [(50, 10), (100, 20)]
FILTERS = [(0.35, 4), (0.05, 8), (0.35, 4), (0.2, 2)]


def tag_word(delay, span):
    return delay | (span << 8)


def make_tags(rng, count):
    tags = (rng.random(count) < 0.004).astype(int)
    start = rng.integers(count // 4, count // 2)
    tags[start:start + 5] = 1
    return tags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lanes = args.lanes
    rng = np.random.default_rng(args.seed)
    taps = [mfsim.rrc_taps(a, s) for a, s in FILTERS]
    stim = mfsim.Stim(lanes)

    # Segment one: swaps at full rate, then every decimated rate and random counts
    rates = [(lanes, 1)] + [(lanes, 2 ** k) for k in range(1, 5)]
    total = (FULL_BLOCKS + RATE_BLOCKS * 4 + RANDOM_BLOCKS + TAIL_BLOCKS) * HOP
    x1 = mfsim.shaped_qpsk(rng, 0.2, 4, total, 4096)
    t1 = make_tags(rng, total)
    stim.reset()
    stim.config(tag_word(*SEGMENT_TAGS[0]))
    stim.load(taps[0])
    stim.commit()
    stim.wait(300)
    pos = 0
    full = FULL_BLOCKS * HOP
    print("gen: %d samples at full rate, swap queued after %d blocks" % (full, SWAP_AFTER))
    first = SWAP_AFTER * HOP
    stim.beats(x1[pos:pos + first], t1[pos:pos + first], mfsim.counts_for_rate(lanes, lanes, 1, first))
    pos += first
    stim.load(taps[1])
    stim.commit()
    rest = full - first
    stim.beats(x1[pos:pos + rest], t1[pos:pos + rest], mfsim.counts_for_rate(lanes, lanes, 1, rest))
    pos += rest
    for num, den in rates[1:]:
        count = RATE_BLOCKS * HOP
        print("gen: %d samples at %d/%d per clock" % (count, num, den))
        stim.beats(x1[pos:pos + count], t1[pos:pos + count], mfsim.counts_for_rate(lanes, num, den, count))
        pos += count
    count = RANDOM_BLOCKS * HOP
    print("gen: %d samples at random counts with a swap back" % count)
    stim.load(taps[2])
    stim.commit()
    counts = []
    left = count
    while left:
        cnt = int(min(rng.integers(0, lanes + 1), left))
        counts.append(cnt)
        left -= cnt
    stim.beats(x1[pos:pos + count], t1[pos:pos + count], counts)
    pos += count
    count = TAIL_BLOCKS * HOP
    print("gen: %d samples at full rate, then reset under traffic" % count)
    stim.beats(x1[pos:pos + count], t1[pos:pos + count], mfsim.counts_for_rate(lanes, lanes, 1, count))
    pos += count

    # Segment two: fresh start after the reset with other tag settings
    count = AFTER_RESET_BLOCKS * HOP
    x2 = mfsim.shaped_qpsk(rng, 0.2, 2, count, 4096)
    t2 = make_tags(rng, count)
    stim.reset()
    stim.config(tag_word(*SEGMENT_TAGS[1]))
    stim.load(taps[3])
    stim.commit()
    stim.wait(300)
    stim.clear()
    stim.wait(4)
    stim.beats(x2, t2, mfsim.counts_for_rate(lanes, lanes, 1, count))
    stim.end(200 + 3 * 256 // lanes)
    stim.write(os.path.join(args.out, "stim.txt"))
    np.savez(os.path.join(args.out, "stream.npz"), x1=x1, t1=t1, x2=x2, t2=t2, full=full)
    print("gen: wrote stim.txt")


if __name__ == "__main__":
    main()
