#!/usr/bin/env python3
"""Check input-window capture near the top rate, where some records must be dropped whole."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "spad_cap_input"))

import check as base  # noqa: E402

if __name__ == "__main__":
    sys.exit(base.main(min_pairs=20, want_drops=True, compare_llr=False))
