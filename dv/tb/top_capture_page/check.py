#!/usr/bin/env python3
"""Check the pages, commit status, LLRs and hard decisions of the top-level page change test."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402

if __name__ == "__main__":
    sys.exit(caplib.check_page_capture(__doc__))
