"""Scenario of the untaken-frame test, shared by its generator and checker."""

FRAME_LEN = 1024
FRAMES = 60
LEAD = 300
CONFIRM_N = 2
# The sequencer stand-in takes no frame from the UNTAKEN_FROM-th frame start in lock for
# UNTAKEN_FRAMES frame starts, which is more than the descriptor table holds
UNTAKEN_FROM = 3
UNTAKEN_FRAMES = 40
TAIL_FRAMES = 6
