#!/usr/bin/env python3
"""Framed QPSK to 16APSK at 10 dB at both ends of the supported clock offset ranges, at the reset
lock settings."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_lock"))
import gen as lock_gen  # noqa: E402

# Supported symbol-clock offset in ppm, both signs, at every roll-off and from roll-off 0.2 up
OFFSET = 100
OFFSET_WIDE = 500

# data mode, roll-off, Es/N0 in dB, samples per symbol, clock offset in ppm, input pattern
RUNS = [
    (0, 0.05, 10.0, 4.0, -OFFSET, "random"),
    (0, 0.05, 10.0, 4.0, OFFSET, "random"),
    (0, 0.05, 10.0, 2.13, -OFFSET, "full"),
    (0, 0.05, 10.0, 2.13, OFFSET, "full"),
    (1, 0.05, 10.0, 3.0, -OFFSET, "random"),
    (1, 0.05, 10.0, 3.0, OFFSET, "random"),
    (0, 0.20, 10.0, 2.13, -OFFSET_WIDE, "full"),
    (0, 0.20, 10.0, 2.13, OFFSET_WIDE, "full"),
    (2, 0.35, 10.0, 3.0, -OFFSET_WIDE, "random"),
    (2, 0.35, 10.0, 3.0, OFFSET_WIDE, "random"),
]

if __name__ == "__main__":
    lock_gen.generate(RUNS, 0, by_offset=True)
