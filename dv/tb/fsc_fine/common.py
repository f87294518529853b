"""Scenario of the fine frequency test, shared by its generator and checker."""

UW_LEN = 32
UW_PATTERN = 0xF3C2A64B
HDR_REP = 5
FRAME_LEN = 2048
PILOT_LEN = 16
PILOT_SPACING = 400
CONFIRM_N = 2
# Random QPSK data passes a quarter of the squared energy about once a frame with a 32-symbol
# unique word, so the threshold is raised to a half
ACCEPT_FRAC = 0x8000
LEAD = 300
FRAMES = 6
CHECK_FROM = 3
LOW_ESN0 = 10.0
LOW_RUNS = 24
HIGH_ESN0 = 30.0
HIGH_RUNS = 2
FREQ_RANGE = 0.24
# Acquisitions started by RELOCK one and a quarter frames after a change of offset, while the
# old lock still runs
RELOCK_PAIRS = 4
RELOCK_FRAMES = 8
RELOCK_AT = 1.25
RELOCK_LOCK_FRAME = 4
RELOCK_CHECK_FROM = 5
CHUNK = 32
