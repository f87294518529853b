#!/usr/bin/env python3
"""Carrier events with a pilot layout for which the segment check is off."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SEG_CHECK = os.path.join(HERE, "..", "fsc_seg_check")
sys.path.insert(0, SEG_CHECK)
from layout import apply_layout  # noqa: E402


def load_generator():
    """The segment check test's generator, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location("seg_check_gen", os.path.join(SEG_CHECK, "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    generator = load_generator()
    apply_layout(generator)
    generator.main()
