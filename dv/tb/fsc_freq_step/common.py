"""Scenario of the carrier frequency step test, shared by its generator and checker."""

UW_LEN = 32
UW_PATTERN = 0xF3C2A64B
HDR_REP = 5
FRAME_LEN = 1312
PILOT_LEN = 16
PILOT_SPACING = 400
CONFIRM_N = 2
# Random QPSK data passes a quarter of the squared energy about once a frame with a 32-symbol
# unique word, so the threshold is raised to a half
ACCEPT_FRAC = 0x8000
LEAD = 300
ESN0_DB = 10.0
# Frames at the first offset, then frames at the second one under the old lock
BEFORE_FRAMES = 6
AFTER_FRAMES = 3
CHECK_FROM = 3
OFFSET_MAX = 0.08
STEP_MIN = 0.01
STEP_MAX = 0.16
