"""Scenario of the input-idle test, shared by its generator and checker."""

FRAMES_BEFORE = 5
FRAMES_AFTER = 6
# A pause without items shorter than the timeout, in the third frame
SHORT_AT_FRAME = 2
SHORT_CLOCKS = 700
# The input-idle pause, in the fifth frame, and the clocks of it without idle
LONG_AT_FRAME = 4
LONG_QUIET = 1024
LONG_IDLE = 3000
OP_IDLE = 0x40
