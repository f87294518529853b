#!/usr/bin/env python3
"""Check of the late backup recovery test."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def load_false_uw_check():
    """The false unique-word test's check, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "recovery_false_uw_check", os.path.join(HERE, "..", "top_recovery_false_uw", "check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    return load_false_uw_check().main()


if __name__ == "__main__":
    sys.exit(main())
