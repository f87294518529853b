#!/usr/bin/env python3
"""The restart test at a fixed rate, clock offset, timing phase and restart point per build."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# Small build at 2.13 and large build at 3.05 samples per symbol, both about 420 ppm, with the
# KI_SHIFT of 21 that the top-level tests program. The waveform seeds are those of the runs in which
# the wrong decisions were first seen.
RUNS = {
    1: dict(sps=2.13, ppm=416.6541, timing_offset=0.1211, restart_frames=1.1929, seed=211),
    4: dict(sps=3.048438292370907, ppm=421.17089882410204, timing_offset=0.1808310874680119,
            restart_frames=1.3941796432387241, seed=106),
}


def load_generator():
    """The restart test's generator, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location("restart_gen",
                                                  os.path.join(HERE, "..", "top_restart", "gen.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


if __name__ == "__main__":
    sys.exit(load_generator().main(runs=RUNS))
