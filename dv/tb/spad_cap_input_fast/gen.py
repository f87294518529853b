#!/usr/bin/env python3
"""Script and vectors of input-window capture near the top rate of the large build."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "spad_cap_input"))

import gen as base  # noqa: E402

if __name__ == "__main__":
    sys.exit(base.main(sps=2.2, frames=14, backpressure=False))
