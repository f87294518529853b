"""Runs of the capture rerun test: geometry, ring, reader, write timing and errors of each"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
from caplib import capture  # noqa: E402

A_FRAME_LEN = caplib.BASE_FSC + 0x014
IMAGE_BASE = 0x0010_0000
IMAGE_GAP = 0x8000
SRC_AREA = 0x0040_0000
SRC_GAP = 0x1_0000
RING_AREA = 0x0100_0000
RING_GAP = 0x4000

# Words every poll reads after STATUS: SPAD_STAT, then CAP_WRITTEN, CAP_DROP and CAP_ERR
WATCH = (caplib.A_SPAD_STATUS,) + tuple(caplib.BASE_CNT + 4 * caplib.COUNTERS.index(name)
                                        for name in ("CAP_WRITTEN", "CAP_DROP", "CAP_ERR"))

# Write channel timing profiles: awready %, wready %, response latency min and max, data first
TIMING = {
    "plain": (70, 70, 4, 40, 0),
    "slow_aw": (5, 100, 1, 60, 1),
    "back_to_back": (100, 100, 0, 1, 1),
    "slow_b": (100, 100, 100, 300, 1),
    "mixed": (30, 50, 1, 80, 1),
    "aw_first": (100, 20, 0, 8, 0),
    "aw_starved": (1, 100, 0, 4, 1),
}
# Reader: poll period in clocks, clocks the reader is held after the start, held for the whole run
READERS = {
    "fast": (16, 0, False),
    "quick": (64, 0, False),
    "slow": (700, 0, False),
    "late": (32, 6000, False),
    "held": (32, 0, True),
}


def window_of(trace, name):
    """Clocks of the begin and end marks of a run or play."""
    begin = end = None
    for clock, text in trace["marks"]:
        if text == "run %s begin" % name:
            begin = clock
        elif text == "run %s end" % name:
            end = clock
    return begin, end


def placements(size, length, count, start):
    """Offsets of count records placed from write position start, with room for every one."""
    out = []
    position = start
    for _ in range(count):
        at = position if position + length <= size else 0
        out.append(at)
        position = (at + length) % size
    return out


class Run:
    """One memory-sourced run, started after a SEQ commit or on the ring of the run before."""

    def __init__(self, name, k1, step, count, ring, src_base, reader, timing, commit=True,
                 errors=()):
        self.name = name
        self.k1 = k1
        self.step = step
        self.count = count
        self.ring = ring
        self.src_base = src_base
        self.reader = reader
        self.timing = timing
        self.commit = commit
        self.errors = list(errors)
        self.bank = None
        self.geometry = (k1, step)
        self.samples = None

    @property
    def length(self):
        return capture.record_length(self.step)

    def windows(self):
        return capture.source_windows(self.samples, self.count, self.k1, self.step)

    def describe(self):
        return ("%s: K1 %d STEP %d R %d, %d windows, ring %d at 0x%x, reader %s, timing %s%s%s"
                % (self.name, self.k1, self.step, self.length, self.count, self.ring[1],
                   self.ring[0], self.reader, self.timing, "" if self.commit else ", no commit",
                   ", errors %s" % [(hex(a), hex(b), r) for a, b, r in self.errors]
                   if self.errors else ""))
