"""Layouts and cases of the fine frequency test with few pilot blocks a frame."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
from relock import Scenario  # noqa: E402

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 8
# Two complete pilot blocks a frame (starts 244 and 452) and one (start 344)
SPACING = {"two": 200, "one": 300, "acc_two": 200, "acc_one": 300}
CONFIRM_N = 2
SPS = 2.42
# Acquisitions at 10 dB from reset, each at its own carrier offset
ACC_RUNS = {"acc_two": 6, "acc_one": 12}
ACC_ESN0 = 10.0
ACC_FREQ = 0.005
ACC_FRAMES = 5
ACC_LEAD = 300
# Random QPSK data pass a quarter of the squared energy about once in ten frames with a 32-symbol
# unique word, so the acquisitions at 10 dB raise the threshold to a half, as the fine frequency
# test does
ACC_ACCEPT_FRAC = 0x8000


def period(case):
    return SPACING[case] + PILOT_LEN


def scenario(case):
    """Lock from reset, then a 2,000-symbol dropout that ends four symbols into the unique word
    of frame 8, so that the first clean unique word is that of frame 9."""
    return Scenario(uw_len=UW_LEN, confirm_n=CONFIRM_N, runs=(), erase_end=4, sps=SPS,
                    pilot_spacing=SPACING[case])
