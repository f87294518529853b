#!/usr/bin/env python3
"""Vectors and script of the late backup recovery test in layouts of one or two pilot blocks a
frame."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_late_backup_generator():
    """The late backup test's generator, which holds these cases too."""
    spec = importlib.util.spec_from_file_location(
        "recovery_late_backup_gen", os.path.join(HERE, "..", "top_recovery_late_backup", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_late_backup_generator().main())
