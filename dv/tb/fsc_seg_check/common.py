"""Scenario of the carrier segment check test, shared by its generator and checker."""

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
SEG_THRESH = 0x0C00
LEAD = 300
OFFSET_MAX = 0.02
# Frames of clean tracking, then one carrier event per frame
CHECK_FROM = 3
CLEAN_FRAMES = 5
EVENT_FRAMES = 30
# Events: phase step, quarter-turn cycle slip, frequency step
PHASE_STEP_MIN = 20.0
PHASE_STEP_MAX = 80.0
FREQ_STEP_MIN = 0.00005
FREQ_STEP_MAX = 0.00025
# Offsets of the events inside their data run advance by this stride
OFFSET_STRIDE = 53
