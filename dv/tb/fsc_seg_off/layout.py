"""Pilot layouts of the segment-off test, one per case."""

import sys

# A period of 2,016 symbols is past the limit of both builds (768 small, 1,792 large)
LAYOUTS = {"long": dict(FRAME_LEN=4352, PILOT_LEN=16, PILOT_SPACING=2000),
           "short": dict(FRAME_LEN=1312, PILOT_LEN=1, PILOT_SPACING=400)}
EVENT_FRAMES = 6


def take_case():
    """Remove the case from the command line, so the shared generator runs at its default Es/N0."""
    for k, word in enumerate(sys.argv):
        if word == "--case" and k + 1 < len(sys.argv):
            case = sys.argv[k + 1]
            del sys.argv[k:k + 2]
            return case
        if word.startswith("--case="):
            del sys.argv[k]
            return word.split("=", 1)[1]
    return "long"


def apply_layout(module):
    """Set the layout of the case in a generator or checker module of the segment check test."""
    case = take_case()
    print("layout %s: %s" % (case, LAYOUTS[case]), flush=True)
    for name, value in LAYOUTS[case].items():
        setattr(module, name, value)
    if hasattr(module, "EVENT_FRAMES"):
        module.EVENT_FRAMES = EVENT_FRAMES
