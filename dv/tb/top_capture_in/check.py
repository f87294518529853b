#!/usr/bin/env python3
"""Check the records, ring rules, counters and LLRs of the top-level input capture test."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402

if __name__ == "__main__":
    sys.exit(caplib.check_live_capture(__doc__))
