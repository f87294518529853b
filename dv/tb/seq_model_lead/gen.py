#!/usr/bin/env python3
"""Sequencer model stimulus with a second-phase LEAD above STEP."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "seq_model"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(lead=12)
