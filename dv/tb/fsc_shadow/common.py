"""Frame format and cases of the backup measurement test."""

FRAME_LEN = 512
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 4
PILOT_SPACING = 140
HEADER_END = UW_LEN + 4 * HDR_REP
LEAD = 300
FRAMES = 6
ESN0 = 40.0
FREQ = 0.003
# The false copies turn this much faster than the carrier, so that their coarse angle differs
COPY_FREQ = 0.02
# Erase the lead and frame 0 up to the end of its header, so that the first unique word the
# correlator receives clean is that of frame 1
ERASE_LEN = LEAD + HEADER_END

# Each case gives the positions of its copies of the unique word, as (frame, position of the first
# symbol), the switches to backups in order, each as (frame, position) of the taken backup's last
# symbol and whether its measurement is usable, and the erasures and slips of the stream. A copy at
# frame 0 position 480 ends 32 symbols before the unique word of frame 1 ends, so its check window
# ends one symbol before frame 2 starts and the switch to frame 1's word comes after frame 2's word
# has begun.
CASES = {
    "late": {"runs": [(0, 480)], "switches": [(1, UW_LEN - 1, True)]},
    # Symbols of frame 2's header erased
    "erase": {"runs": [(0, 480)], "switches": [(1, UW_LEN - 1, True)],
              "erase": [(2, 33, 1), (2, 40, 2)]},
    # A symbol of frame 2's unique word erased, so the correlator rejects that word at its check
    # and the unit returns to search before the measurement is complete
    "reject": {"runs": [(0, 480)], "switches": [(1, UW_LEN - 1, False)],
               "erase": [(2, 5, 1)]},
    # A skip and an insert between the backup and its next unique word
    "slip_before": {"runs": [(0, 480)], "switches": [(1, UW_LEN - 1, True)],
                    "slips": [(1, 300, "skip"), (1, 400, "insert")]},
    # A skip in frame 2's header
    "slip_span": {"runs": [(0, 480)], "switches": [(1, UW_LEN - 1, False)],
                  "slips": [(2, 38, "skip")]},
    # A copy early in frame 0 is rejected at its check while the next copy's window is a frame
    # ahead, so that switch is answered at once without a measurement. The next copy ends 42
    # symbols before the unique word of frame 1 ends, and the switch to that word comes late.
    "retarget": {"runs": [(0, 60), (0, 470)],
                 "switches": [(0, 501, False), (1, UW_LEN - 1, True)]},
    # A copy after the unique word of frame 1 is the only backup while that word confirms, and the
    # check in frame 2 empties the queue before the copy's next window comes
    "clear": {"runs": [(1, 200)], "switches": []},
}
