#!/usr/bin/env python3
"""Script, vectors and settings of the top-level page change test with output capture."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402

# A ring of 128 whole 64-byte records, so the reader never lets it fill
RING = (0x000A_0000, 64 * 128)

if __name__ == "__main__":
    sys.exit(caplib.page_capture(RING, __doc__))
