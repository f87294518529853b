"""Scenario of the descriptor drop test, shared by its generator and checker."""

FRAME_LEN = 1024
FRAMES = 60
LEAD = 300
CONFIRM_N = 2
# Frames are freed this many clocks after their descriptor pulse, and not at all from the
# STALL_FROM-th frame start in lock for STALL_FRAMES frame starts, which wraps the table twice
DONE_DELAY = 600
STALL_FROM = 3
STALL_FRAMES = 40
TAIL_FRAMES = 6
