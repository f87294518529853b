"""Scenario of the commit test, shared by its generator and checker."""

LEAD = 300
FRAME_LEN = 1024
FRAMES = 7
CONFIRM_N = 2
COMMIT_FRAME = 1
COMMIT_POS = 500
# Stimulus operation bits of the harness: commit, and commit with a layout change
OP_COMMIT = 16
OP_LAYOUT = 32
