#!/usr/bin/env python3
"""The acquisitions at 10 dB of the fine frequency test with few pilot blocks, with one complete
block a frame."""

import os
import runpy
import sys

FEW = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_fine_few")
CASE = "acc_one"

if __name__ == "__main__":
    sys.path.insert(0, FEW)
    sys.argv += ["--case", CASE]
    runpy.run_path(os.path.join(FEW, "gen.py"), run_name="__main__")
