#!/usr/bin/env python3
"""Vectors and script of the pilot layout frequency test, case one8b."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_pilots_generator():
    """The pilot layout frequency test's generator, which holds this case too."""
    spec = importlib.util.spec_from_file_location(
        "freq_pilots_gen", os.path.join(HERE, "..", "top_freq_pilots", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_pilots_generator().main())
