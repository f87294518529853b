"""Scenario of the unique-word length test, shared by its generator and checker."""

LEAD = 300
FRAME_LEN = 1024
FRAMES = 8
CONFIRM_N = 2
COMMIT_FRAME = 4
COMMIT_POS = 500
UW_LEN = 64
UW_STEP = 16
# Stimulus operation bits of the harness: reset, commit and commit with a layout change
OP_RESET = 1
OP_COMMIT = 16
OP_LAYOUT = 32
