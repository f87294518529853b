#!/usr/bin/env python3
"""Checks of the untaken-frame test with every report after its frame's descriptor pulse."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_untaken"))
import check  # noqa: E402

if __name__ == "__main__":
    check.main(late=True)
