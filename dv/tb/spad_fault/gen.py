#!/usr/bin/env python3
"""Images for the fault test: two good images."""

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

    # Reference network and a full-size network
    images = [
        ("reference network", 0x00FC0, 48, 16, spadimg.OK,
         spadimg.image(rng, spadimg.network(rng, 48, 16, 3))),
        ("four layers of 64 and 32", 0x08040, 64, 32, spadimg.OK,
         spadimg.image(rng, [(64, 32), (32, 32), (32, 32), (32, 32)])),
    ]
    spadimg.write(args.out, images, rng)
    print("wrote %d images" % len(images))


if __name__ == "__main__":
    main()
