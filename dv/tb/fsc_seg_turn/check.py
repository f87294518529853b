#!/usr/bin/env python3
"""Checks of the whole-turn frequency step, the same as those of the segment check test."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_seg_check"))
import check  # noqa: E402

if __name__ == "__main__":
    check.main()
