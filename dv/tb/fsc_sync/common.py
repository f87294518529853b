"""Scenario of the frames test, shared by its generator and checker."""

HDR_REP = 5
HDR_ERRORS = (HDR_REP - 1) // 2
NOISE_FRAMES = 20
INJECT_AT = 10000
MODES = [0, 3, 0, 3, 1, 2, 5, 10, 15, 3, 0, 3]
LEAD = 300
FRAME_LEN = 1024
SLIP_FRAMES = 11


def slip_symbol(frame, pos):
    return LEAD + frame * FRAME_LEN + pos


SLIPS = [(slip_symbol(3, 500), "skip"), (slip_symbol(4, 700), "insert"),
         (slip_symbol(5, 305), "skip"), (slip_symbol(6, 70), "insert"),
         (slip_symbol(7, 30), "skip")]
ERASE = [(slip_symbol(8, 200), 1500)]
# The erasure covers the unique word and header of frame 9, whose mode differs from frame 8's
HDR_ERASED_FRAME = 9
SLIP_MODES = [3] * HDR_ERASED_FRAME + [6] * (SLIP_FRAMES - HDR_ERASED_FRAME)
PAGE1_TABLE = [3, 2, 1, 0] * 4
FLIP_FRAMES = (6, 9)
EDGE = 0.24
KILL_FROM = 5
MISS_N = 3
