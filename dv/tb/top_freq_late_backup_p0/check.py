#!/usr/bin/env python3
"""Check of the late backup frequency test without pilots."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_late_backup_check():
    """The late backup frequency test's check, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "freq_late_backup_check", os.path.join(HERE, "..", "top_freq_late_backup", "check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_late_backup_check().main())
