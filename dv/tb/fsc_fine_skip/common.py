"""Frame format and segments of the test of timing skips at the centres of the unique-word pair."""

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 8
# One complete pilot block a frame, starting at 344, so the unique-word pair completes the second
# fine step alone
PILOT_SPACING = 300
FIRST_PILOT = UW_LEN + 4 * HDR_REP + PILOT_SPACING
CONFIRM_N = 2
LEAD = 300
FRAMES = 6
ESN0 = 40.0
# A large offset, so that a centre phase taken a symbol off moves the second step by 0.009 turn
# per pilot period
FREQ = 0.01
SPS = 2.42
# A skip in the middle of the unique word leaves the correlator about a tenth of the squared
# energy, so the threshold is lowered to a sixteenth for the check of frame 1's word. The lead is
# erased, so the first clean window is that of frame 0's word.
ACCEPT_FRAC = 0x1000
ACCEPT_MARGIN = 1.25
# The unique word of frame 1 completes the first fine step and forms the unique-word pair with
# the pilot block of frame 1. Its centre is the midpoint item after position 15, and the centre of
# the block is the midpoint item after position FIRST_PILOT + 3. Each segment skips one symbol
# of frame 1: the one before the word's centre (no centre item, no pair), the one after it (the
# centre item is kept), the one before that (the centre item carries the skip), or the one
# before the block's centre (the block is short and forms no pair).
SKIP_FRAME = 1
SEGMENTS = (("uw_before", UW_LEN // 2 - 1), ("uw_after", UW_LEN // 2),
            ("uw_onto", UW_LEN // 2 - 2), ("pilot_before", FIRST_PILOT + (PILOT_LEN - 1) // 2))
# Frame in which the stage ends: the frame of the skip when the pair is formed, otherwise the
# next one, whose unique word forms the pair
END_FRAME = {"uw_before": 2, "uw_after": 1, "uw_onto": 1, "pilot_before": 2}
# Loop frequency bound after the stage, in turns per pilot period, well below the error of a
# centre taken half a symbol off
FREQ_TOL = 0.0015
