#!/usr/bin/env python3
"""Case end32_fll of the late switch test, kept apart as a known issue."""

import os
import runpy
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_late_switch"))
runpy.run_path(os.path.join(HERE, "..", "fsc_late_switch", "check.py"), run_name="__main__")
