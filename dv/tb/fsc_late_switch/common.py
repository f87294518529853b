"""Frame format and cases of the late switch test."""

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
# Three pilot blocks and 9 pilot pairs a frame, too few for the pilot test, so a false candidate is
# rejected only at its check a frame later
PILOT_LEN = 4
PILOT_SPACING = 140
HEADER_END = UW_LEN + 4 * HDR_REP
CONFIRM_N = 2
LEAD = 300
FRAMES = 7
ESN0 = 40.0
FREQ = 0.003
MODE = 5
# Erase the lead and frame 0 up to the end of its header, so that the false window in the data of
# frame 0 is the first candidate and the unique word of frame 1 is queued as its backup
ERASE_LEN = LEAD + HEADER_END
# Frame 1's word is the first clean one, frame 2 holds the backup's next word and frame 3 is the
# lock frame
BACKUP_FRAME = 1
NEXT_FRAME = 2
LOCK_FRAME = 3

# Each case gives how many symbols before the end of frame 1's unique word the false window ends,
# whether the items come at full rate, and the answer of the backup measurement when the case
# fixes it. At 32 the false candidate's check window ends one symbol before frame 2 starts, so the
# switch comes after frame 2's word has begun and only the backup measurement can give the first
# fine step. The farther windows reach the 16-symbol rule of the answer: at full rate the switch
# of end84 comes 4 symbols before frame 2's word in the large build and 41 in the small one, and
# that of end96 about 16 symbols before the word in the large build.
CASES = {
    "end32": {"distance": 32, "dense": True, "answer": 1},
    "end32_rate": {"distance": 32, "dense": False, "answer": 1},
    "end48": {"distance": 48, "dense": True, "answer": 1},
    "end84": {"distance": 84, "dense": True, "answer": None},
    "end96": {"distance": 96, "dense": True, "answer": 0},
    "end32_fll": {"distance": 32, "dense": True, "answer": None, "fine_en": 0, "copy_freq": 0.02},
}
# In end32_fll the fine stage is off and the false window is sent 0.02 turn per symbol off the
# carrier, so that frame 1's word, derotated at the false candidate's frequency before the switch
# loads the backup's, must not pull in the loop frequency (0.32 turn over the half-word lag).
