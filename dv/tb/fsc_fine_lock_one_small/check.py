#!/usr/bin/env python3
"""The check of the lock frame test with one complete pilot block a frame, small build."""

import os
import runpy

HERE = os.path.dirname(os.path.abspath(__file__))

if __name__ == "__main__":
    runpy.run_path(os.path.join(HERE, "..", "fsc_fine_lock_one", "check.py"), run_name="__main__")
