#!/usr/bin/env python3
"""Vectors of the schedule test with input capture on, the same as the schedule test's own."""

import os
import runpy
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

if __name__ == "__main__":
    print("gen: vectors of the schedule test, input capture forced on in the bench", flush=True)
    sys.argv[0] = os.path.join(HERE, "..", "seq_sched", "gen.py")
    runpy.run_path(sys.argv[0], run_name="__main__")
