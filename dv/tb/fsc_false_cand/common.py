"""Scenarios of the false-candidate test, shared by its generator and checker."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
from relock import Scenario  # noqa: E402

UW_LENS = {"uw32": 32, "uw64": 64, "uw128": 128}
SPS = (2.18, 2.3, 2.42)


def scenarios(case):
    """CONFIRM_N 1 to 3 for the case's unique word, with one or two false runs in turn and the
    dropout ending at different depths into the unique word."""
    uw_len = UW_LENS[case]
    turn = list(UW_LENS).index(case)
    long_word = uw_len == 128
    out = []
    for confirm_n in (1, 2, 3):
        if (confirm_n + turn) % 2:
            runs = (10, 210) if long_word else (10, 200)
        else:
            runs = (200,) if long_word else (100,)
        erase_end = (4, uw_len // 2, uw_len)[(confirm_n - 1 + turn) % 3]
        out.append(Scenario(uw_len=uw_len, confirm_n=confirm_n, runs=runs, erase_end=erase_end,
                            sps=SPS[confirm_n - 1], point=(confirm_n + turn) % 4,
                            pilot_spacing=200 if long_word else 100))
    return out
