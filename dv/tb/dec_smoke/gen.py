#!/usr/bin/env python3
"""Decimation smoke vectors and the expected output of every stage count."""

import argparse
import os

import numpy as np

TAPS = [-10, 0, 69, 0, -277, 0, 1242, 2048, 1242, 0, -277, 0, 69, 0, -10]
HISTORY = len(TAPS) - 1


def halfband(values, tags):
    """One stage: output m is formed when input 2m + 1 arrives."""
    padded = [0] * HISTORY + list(values)
    padded_tags = [1] * HISTORY + list(tags)
    out, out_tags = [], []
    for newest in range(HISTORY + 1, len(padded), 2):
        acc = sum(TAPS[k] * padded[newest - k] for k in range(len(TAPS)))
        out.append(max(-32768, min(32767, (acc + 2048) >> 12)))
        out_tags.append(int(any(padded_tags[newest - HISTORY:newest + 1])))
    return out, out_tags


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lanes = args.lanes

    # Draw a band-limited signal with full-scale bursts and sparse tags
    print("gen: input stream", flush=True)
    total = 4096
    noise = rng.normal(0, 6000, size=(total, 2))
    kernel = np.ones(4) / 2
    shaped = np.stack([np.convolve(noise[:, c], kernel, mode="same") for c in range(2)], 1)
    shaped[1000:1040] = np.sign(shaped[1000:1040]) * 40000
    values = np.clip(np.round(shaped), -32768, 32767).astype(int)
    tags = (rng.random(total) < 0.004).astype(int)
    tags[2000:2010] = 1

    with open(os.path.join(args.out, "dec_in.txt"), "w") as handle:
        index = 0
        while index < total:
            if rng.random() < 0.3:
                handle.write("0" + " 0 0 0" * lanes + "\n")
                continue
            handle.write("1" + "".join(
                f" {values[index + l, 0]} {values[index + l, 1]} {tags[index + l]}"
                for l in range(lanes)) + "\n")
            index += lanes

    # Run the chain once per stage count
    for stages in range(5):
        out_i, out_q, out_tags = list(values[:, 0]), list(values[:, 1]), list(tags)
        for _ in range(stages):
            out_i, new_tags = halfband(out_i, out_tags)
            out_q, _ = halfband(out_q, out_tags)
            out_tags = new_tags
        with open(os.path.join(args.out, f"dec_out_{stages}.txt"), "w") as handle:
            handle.write("".join(f"{i} {q} {t}\n" for i, q, t in zip(out_i, out_q, out_tags)))
        print(f"gen: {stages} stages, {len(out_i)} outputs, {sum(out_tags)} tagged", flush=True)


if __name__ == "__main__":
    main()
