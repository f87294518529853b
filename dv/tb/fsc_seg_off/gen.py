#!/usr/bin/env python3
"""Carrier events with a pilot layout for which the segment check is off."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsc_seg_check"))
sys.path.insert(0, HERE)
import gen  # noqa: E402
from layout import apply_layout  # noqa: E402

if __name__ == "__main__":
    apply_layout(gen)
    gen.main()
