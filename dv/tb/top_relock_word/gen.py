#!/usr/bin/env python3
"""Vectors and script of the RELOCK test at the unique word: acquisitions as in the pilot layout
frequency test, each RELOCK written a swept number of clocks after the last unique-word item of a
frame leaves timing recovery."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# Each case: samples per symbol, PILOT_LEN and PILOT_SPACING, the complete pilot blocks that the
# layout gives a 512-symbol frame, and whether the offsets alternate a whole turn per pilot period
# apart in place of the spread of the pilot layout frequency test
CASES = {
    "two8": dict(sps=2.26, pilot_len=8, pilot_spacing=200, complete=2),
    "cut8": dict(sps=2.78, pilot_len=8, pilot_spacing=150, complete=2),
    "turn8": dict(sps=2.42, pilot_len=8, pilot_spacing=200, complete=2, turn=True),
}
# Clocks from the last unique-word item leaving timing recovery to the RELOCK of acquisitions 1 to
# 30, which covers the clocks in which the frame unit judges the word three times over, because
# that clock varies by a clock or two with the word's place against the clock (chain latency
# table)
SWEEP = list(range(6, 16)) * 3


def load_pilots_generator():
    """The pilot layout frequency test's generator, which writes these runs too."""
    spec = importlib.util.spec_from_file_location(
        "freq_pilots_gen", os.path.join(HERE, "..", "top_freq_pilots", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_pilots_generator().main(CASES, SWEEP))
