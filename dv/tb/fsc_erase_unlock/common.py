"""Scenario of the erased-mark test, shared by its generator and checker."""

LEAD = 300
FRAMES = 38
# Frames apart of the events, enough to regain lock in between
EVENT_FRAMES = (4, 10, 16, 22, 28, 34)
# Each event as (name, frame whose header is erased relative to the event frame, or None, frame
# position of the event, relative to the event frame)
EVENTS = (
    ("erased header, mid-frame", 0, 600),
    ("erased header, just after the header", 0, 80),
    ("erased header, at the frame end", 0, 1000),
    ("erased header of the frame before", -1, 2),
    ("clean header not yet decided", None, 80),
    ("at the frame start", None, -1),
)
OP_RELOCK = 0x2
OP_STR_UNLOCK = 0x4
OP_IDLE = 0x40
STR_LOW_CLOCKS = 200
IDLE_CLOCKS = 300
CASES = ("relock", "str_fall", "idle")


def mode_of(frame):
    """Header mode of each frame, different from the frame before."""
    return (5 * frame + 1) % 16
