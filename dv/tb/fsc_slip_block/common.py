"""Scenario of the block-end slip test, shared by its generator and checker."""

FRAME_LEN = 472
UW_LEN = 32
HDR_REP = 3
PILOT_LEN = 8
PILOT_SPACING = 100
HALF = 16
LEAD = 300
CONFIRM_N = 2
ESN0_DB = 40.0
FREQ = 0.002

# Last position of each block kind that the slips meet: the unique word, the header, the first
# pilot block and the pilot block that the frame end cuts to 4 symbols
LAST = {"uw": UW_LEN - 1, "header": UW_LEN + 4 * HDR_REP - 1, "pilot": 151, "cut": FRAME_LEN - 1}

# Slips of one event, as offsets from the last position, one event per frame
EVENTS = [
    ("insert after the last", [(0, "insert")]),
    ("skip over the last", [(0, "skip")]),
    ("two inserts after the last", [(0, "insert"), (0, "insert")]),
    ("skip onto the last, insert after it", [(-1, "skip"), (0, "insert")]),
    ("insert after the last, skip after it", [(0, "insert"), (1, "skip")]),
    ("insert before the last", [(-1, "insert")]),
]
# Lock comes in frame CONFIRM_N, or a frame later after a false candidate in the lead-in
FIRST_EVENT_FRAME = CONFIRM_N + 2
# The events run twice, with one more insert between the two runs, so that in the large build each
# event meets both lane alignments of the last item and the item after it
SECOND_RUN_FRAME = FIRST_EVENT_FRAME + len(EVENTS) + 1
FLIP = (SECOND_RUN_FRAME - 1, 300)
FRAMES = SECOND_RUN_FRAME + len(EVENTS) + 2
MODES = [0, 1, 2, 4, 5, 6, 8, 9, 10, 12, 13, 14, 0, 5, 10, 1, 6, 9, 2]
CHECK_FRAMES = range(FIRST_EVENT_FRAME, FRAMES - 1)


def event_frames():
    """Frame of each event run and the event in it."""
    frames = []
    for run in (FIRST_EVENT_FRAME, SECOND_RUN_FRAME):
        for number, event in enumerate(EVENTS):
            frames.append((run + number, event))
    return frames


def slips():
    """Slips of one segment as (symbol index, kind)."""
    out = []
    for frame, (_, offsets) in event_frames():
        for last in LAST.values():
            for offset, kind in offsets:
                out.append((LEAD + frame * FRAME_LEN + last + offset, kind))
    out.append((LEAD + FLIP[0] * FRAME_LEN + FLIP[1], "insert"))
    return sorted(out)
