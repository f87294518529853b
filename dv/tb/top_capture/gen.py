#!/usr/bin/env python3
"""Script, vectors and settings of the top-level capture test of output symbols."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402

# A ring of whole 64-byte records, so the records never cross 4 KB and the ring never skips a tail
RING = (0x0008_0FC0, 64 * 40)

if __name__ == "__main__":
    sys.exit(caplib.live_capture(caplib.capture.MODE_OUTPUT, RING, __doc__))
