#!/usr/bin/env python3
"""Checks of the carrier test against the model and the waveform truth, with every block delayed."""

import os
import runpy
import sys

CARRIER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_carrier")
MIN_COLLISIONS = 100


def main():
    out = sys.argv[sys.argv.index("--out") + 1]
    with open(os.path.join(out, "collide.txt")) as handle:
        collisions = int(handle.read())
    print("%d block requests met a correlator request" % collisions, flush=True)
    if collisions < MIN_COLLISIONS:
        print("TEST FAILED: only %d collisions forced" % collisions)
        sys.exit(1)
    sys.path.insert(0, CARRIER)
    runpy.run_path(os.path.join(CARRIER, "check.py"), run_name="__main__")


if __name__ == "__main__":
    main()
