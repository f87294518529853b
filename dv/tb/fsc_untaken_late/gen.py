#!/usr/bin/env python3
"""Stimulus of the untaken-frame test, reports held back past the header decision."""

import os
import runpy
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_untaken"))

if __name__ == "__main__":
    runpy.run_path(os.path.join(HERE, "..", "fsc_untaken", "gen.py"), run_name="__main__")
