"""Scenarios of the acquisition-after-rejection test, shared by its generator and checker."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
from relock import Scenario  # noqa: E402

# The dropout ends 16 symbols into the unique word, and the false run lies at data 10 to 41 of
# that frame, so the flywheel that the run places starts its frames at position 54, 23 symbols
# after the end of each later unique word
SCENARIOS = [
    Scenario(uw_len=32, confirm_n=confirm_n, runs=(10,), erase_end=16, sps=sps, point=point)
    for confirm_n, sps, point in ((2, 2.18, 0), (2, 2.42, 1), (1, 2.3, 2), (3, 2.3, 3))
]
