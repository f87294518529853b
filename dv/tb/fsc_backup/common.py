"""Frame format and cases of the backup-candidate test."""

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 8
PILOT_SPACING = 100
LEAD = 300
FRAMES = 7
ESN0 = 30.0
FREQ = 0.003
# Erase the lead and frame 0 up to the end of its header, so that the first unique word the
# correlator receives clean is that of frame 1
ERASE_LEN = LEAD + UW_LEN + 4 * HDR_REP

# Frame 0 positions at which a run of 32 data symbols copies the unique word on a QPSK point, in
# the data between the pilot blocks (blocks start at 144, 252, 360 and 468). A copy at 476 ends
# 36 symbols before the unique word of frame 1, so that word is taken after frame 2 has begun.
RUN_AT = {
    "one": (152,),
    "two": (152, 260),
    "four": (60, 152, 260, 368),
    "close": (476,),
    "one_c1": (152,),
    "close_c1": (476,),
}
# Copies rejected by the pilot test before their unique-word check. The last of four copies is taken
# only after the third is rejected, too late to sum 12 pilot pairs before its check.
EARLY = {"one": 1, "two": 2, "four": 3, "close": 1, "one_c1": 1, "close_c1": 1}
CONFIRM = {"one": 2, "two": 2, "four": 2, "close": 2, "one_c1": 1, "close_c1": 1}

# Frames in which lock is declared, the first frame delivered and the first one delivered without
# erasure. Lock comes in frame CONFIRM_N of the acquisition of frame 1's unique word. Every copy is
# rejected at its second pilot block, the first that holds 8 pilot pairs, before its next frame
# begins, so the unique word of frame 1 is taken a whole frame ahead of its next frame. At
# CONFIRM_N 1 the fine stage ends only in the lock frame.
EXPECT = {
    "one": (3, 3, 3),
    "two": (3, 3, 3),
    "four": (3, 3, 3),
    "close": (3, 3, 3),
    "one_c1": (2, 2, 3),
    "close_c1": (2, 2, 3),
}
