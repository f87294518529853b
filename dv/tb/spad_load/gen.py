#!/usr/bin/env python3
"""Images for the loader test: good images next to 4 KB boundaries and one per image-check rule."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "spad_common"))
import spadimg  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    # Good images first: reference, full-size and fallback networks
    images = [
        ("reference network", 0x00FC0, 48, 16, spadimg.OK,
         spadimg.image(rng, spadimg.network(rng, 48, 16, 3))),
        ("four layers of 64 and 32", 0x06040, 64, 32, spadimg.OK,
         spadimg.image(rng, [(64, 32), (32, 32), (32, 32), (32, 32)])),
        ("one-layer fallback", 0x0BF80, 48, 16, spadimg.OK,
         spadimg.image(rng, spadimg.network(rng, 48, 16, 1))),
    ]

    # One faulty image per rule
    for index, (name, beats, expect) in enumerate(spadimg.faulty_images(rng, 48, 16)):
        images.append((name, 0x11000 + 0x5040 * index, 48, 16, expect, beats))
    spadimg.write(args.out, images, rng)
    print("wrote %d images" % len(images))


if __name__ == "__main__":
    main()
