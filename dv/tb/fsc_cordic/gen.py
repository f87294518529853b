#!/usr/bin/env python3
"""Stimulus of the carrier test, run here with forced CORDIC collisions."""

import os
import runpy
import sys

CARRIER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_carrier")
sys.path.insert(0, CARRIER)
runpy.run_path(os.path.join(CARRIER, "gen.py"), run_name="__main__")
