"""Scenario of the slip test, shared by its generator and checker."""

import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
from pkd_model import waveform as wf  # noqa: E402

FRAME_LEN = 512
HDR_REP = 3
PILOT_LEN = 8
PILOT_SPACING = 100
LEAD = 40
ESN0 = 40.0
FREQ = 0.0005
CONFIRM_N = 2
MISS_N = 3
# Modes 0 to 2 of the mode table are QPSK, 8PSK and 16APSK
MODES = (0, 1, 2)
UW_PATTERN = 0x1EE69D58_F3C2A64B
# One slip per frame from frame CONFIRM_N + 1 on: an insert after, or a skip over, the last
# position of the unique word, the header or a pilot block
SLIPS = [("insert", "uw", 0), ("skip", "uw", 0), ("insert", "header", 0), ("skip", "header", 0),
         ("insert", "pilot", 0), ("skip", "pilot", 1), ("insert", "uw", 0), ("skip", "uw", 0),
         ("insert", "header", 0), ("skip", "header", 0), ("insert", "pilot", 2),
         ("skip", "pilot", 3)]
FIRST_SLIP_FRAME = CONFIRM_N + 1
FRAMES = FIRST_SLIP_FRAME + len(SLIPS) + 1
# Send one frame past the checked ones. A block's verdict comes about 25 clocks after its last item
# arrives, which in the large build is later than the end of the frame, and the reset that starts
# the next segment would cut the verdict of the last pilot block.
SENT_FRAMES = FRAMES + 1


@dataclasses.dataclass
class Segment:
    uw_len: int
    sps: float


# Items per clock of 2.72, 2.18 and 2.42 ADC samples per symbol at one sample per clock and lane
SEGMENTS = [Segment(32, 2.72), Segment(32, 2.18), Segment(64, 2.42)]


def frame_format(segment):
    return fsclib.default_format(frame_len=FRAME_LEN, uw_len=segment.uw_len, uw_pattern=UW_PATTERN,
                                 hdr_rep=HDR_REP, pilot_len=PILOT_LEN, pilot_spacing=PILOT_SPACING)


def pilot_blocks(fmt):
    """Start and end of every pilot block of a frame."""
    layout = fmt.layout()
    edges = np.diff(np.concatenate([[0], (layout == wf.TYPE_PILOT).astype(int), [0]]))
    return list(zip(np.nonzero(edges == 1)[0], np.nonzero(edges == -1)[0]))


def slip_position(fmt, target, block):
    """Last frame position of the unique word, the header or a pilot block."""
    if target == "uw":
        return fmt.uw_len - 1
    if target == "header":
        return fmt.uw_len + 4 * fmt.hdr_rep - 1
    return int(pilot_blocks(fmt)[block][1]) - 1


def frame_modes():
    return [MODES[frame % len(MODES)] for frame in range(SENT_FRAMES)]
