#!/usr/bin/env python3
"""Framed 8PSK to 32APSK at roll-off 0.05 and 10 dB, at the reset lock settings."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "str_lock"))
import gen as lock_gen  # noqa: E402

# data mode, roll-off, Es/N0 in dB, samples per symbol, clock offset in ppm, input pattern
RUNS = [
    (1, 0.05, 10.0, 3.0, -100, "random"),
    (2, 0.05, 10.0, 2.13, 100, "full"),
    (3, 0.05, 10.0, 4.0, -100, "random"),
    (3, 0.05, 10.0, 2.13, 100, "full"),
]

if __name__ == "__main__":
    lock_gen.generate(RUNS, 0)
