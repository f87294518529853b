#!/usr/bin/env python3
"""Matched-filter vectors that also drive the most negative input code."""

import os
import subprocess
import sys

# Run the mf_model generator with -32768 in the full-scale source
here = os.path.dirname(os.path.abspath(__file__))
command = [sys.executable, os.path.join(here, "..", "mf_model", "gen.py"), *sys.argv[1:], "--low", "-32768"]
sys.exit(subprocess.call(command))
