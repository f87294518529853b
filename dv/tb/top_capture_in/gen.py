#!/usr/bin/env python3
"""Script, vectors and settings of the top-level capture test of input windows."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402

# Records of 128 bytes from a base 64 bytes below a 4 KB boundary, so records cross it, and a ring
# that is no multiple of the record, so a wrap skips a 64-byte tail
RING = (0x0009_0FC0, 128 * 30 + 64)

if __name__ == "__main__":
    sys.exit(caplib.live_capture(caplib.capture.MODE_INPUT, RING, __doc__))
