#!/usr/bin/env python3
"""Register commit, interrupt and counter script, built by the register-map generator"""

import importlib.util
import os

HERE = os.path.dirname(os.path.abspath(__file__))
SPEC = importlib.util.spec_from_file_location("regs_gen", os.path.join(HERE, "..", "regs_basic",
                                                                       "gen.py"))
GENERATOR = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(GENERATOR)

if __name__ == "__main__":
    GENERATOR.main("commit")
