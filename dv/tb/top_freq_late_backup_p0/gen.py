#!/usr/bin/env python3
"""Vectors and script of the late backup frequency test without pilots."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_late_backup_generator():
    """The late backup frequency test's generator, which holds this case too."""
    spec = importlib.util.spec_from_file_location(
        "freq_late_backup_gen", os.path.join(HERE, "..", "top_freq_late_backup", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_late_backup_generator().main())
