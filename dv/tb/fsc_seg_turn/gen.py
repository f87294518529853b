#!/usr/bin/env python3
"""A frequency step of a whole turn per pilot period under lock, which no pilot block sees."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_seg_check"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(whole_turn=True)
