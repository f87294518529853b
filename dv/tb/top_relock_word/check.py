#!/usr/bin/env python3
"""Check of the RELOCK test at the unique word, which is that of the pilot layout frequency test."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_pilots_check():
    """The pilot layout frequency test's check, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "freq_pilots_check", os.path.join(HERE, "..", "top_freq_pilots", "check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_pilots_check().main())
