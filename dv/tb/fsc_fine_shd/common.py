"""Frame format and segments of the test of the backup measurement ports of the fine stage."""

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 8
# Two complete pilot blocks a frame, starting at 244 and 452
PILOT_SPACING = 200
CONFIRM_N = 2
LEAD = 300
FRAMES = 7
ESN0 = 30.0
FREQ = 0.003
MODE = 5
# Erase the lead and frame 0 up to the end of its header, so that a copy of the unique word in the
# data of frame 0 is the first candidate and the unique word of frame 1 becomes its backup
ERASE_LEN = LEAD + UW_LEN + 4 * HDR_REP
COPY_AT = 476
# The copy's own flywheel places its pilot blocks at these positions of frame 1, which are sent as
# pilot symbols so that the copy passes the pilot test and is rejected only at its unique word, a
# frame later. Frame 2 has then begun when the backup is taken.
COPY_PILOTS = (208, 416)
# The backup's measurement derotates the word and header of frame 2 at the offset plus this
# error, so that its first step differs from the one the main path would measure
SHD_ERROR = 1.5e-4
SHD_FRAME = 2
# Segments: the answer is not forced, forced with ok 0, forced with ok 1, forced with ok 1 after
# the first pilot block of its frame has left the CORDIC, so that its word pairs with no block, and
# an answer with ok 1 whose requests are still in the CORDIC when the bench forces a second coarse
# load of a switch, which is answered with ok 1 a few clocks later, and forced with ok 1 at
# FINE_UW 1, where the first step also takes the main path's next frame
SEGMENTS = (("main", 0, 0), ("ok0", 1, 0), ("ok1", 1, 1), ("ok1_late", 1, 1), ("ok1_reload", 1, 1),
            ("ok1_uw1", 1, 1))
FINE_UW = {"main": 0, "ok0": 0, "ok1": 0, "ok1_uw1": 1, "ok1_late": 0, "ok1_reload": 0}
LATE = ("ok1_late",)
# The first answer of this segment derotates the word at the offset minus SHD_ERROR, and only the
# second one, at the offset plus SHD_ERROR, may give the first step
RELOAD = ("ok1_reload",)
# Clocks from the coarse load of the switch to the answer, or from the result of the first pilot
# block after it for a late answer
ANSWER_DELAY = 8
LATE_DELAY = 2
LOCK_FRAME = 3
# First frame of each segment whose header is decided after the fine stage ended, and the frame in
# which the stage ends. A late answer leaves its frame without a pair, so the next frame, the lock
# frame, completes the second step.
CLEAN_FRAME = {"main": 4, "ok0": 4, "ok1": 3, "ok1_uw1": 4, "ok1_late": 4, "ok1_reload": 3}
END_FRAME = {"main": 3, "ok0": 3, "ok1": 2, "ok1_uw1": 3, "ok1_late": 3, "ok1_reload": 2}
