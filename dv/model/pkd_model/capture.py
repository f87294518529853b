"""Capture ring and memory-sourced stream model"""

import dataclasses

import numpy as np

LINE = 64
HEADER_BYTES = 16
BEAT_BYTES = 16
PAGE = 4096
BURST_BOUNDARY = 256

MODE_OFF = 0
MODE_INPUT = 1
MODE_OUTPUT = 2

SRC_NONE = 0
SRC_DONE = 1
SRC_DONE_ERRORS = 2
SRC_REFUSED = 3


def record_length(count):
    """Bytes of a record of ``count`` samples or symbols, whole 64-byte lines."""
    return LINE * -(-(HEADER_BYTES + 2 * count) // LINE)


def _byte(value):
    return int(value) & 0xFF


@dataclasses.dataclass
class Record:
    sequence: int
    frame: int
    window: int
    mode: int
    bank: int
    erased: bool
    values: list

    def pack(self):
        """Bytes of the record as the ring holds them."""
        out = bytearray(record_length(len(self.values)))
        out[0:4] = (self.sequence & 0xFFFFFFFF).to_bytes(4, "little")
        out[4:6] = (self.frame & 0xFFFF).to_bytes(2, "little")
        out[6] = self.window & 0xFF
        out[7] = (self.mode & 3) | ((self.bank & 1) << 2) | (int(bool(self.erased)) << 3)
        for n, value in enumerate(self.values):
            value = complex(value)
            out[HEADER_BYTES + 2 * n] = _byte(round(value.real))
            out[HEADER_BYTES + 2 * n + 1] = _byte(round(value.imag))
        return bytes(out)


def _signed8(value):
    return value - 256 if value >= 128 else value


def parse(data, count):
    """Record fields from its bytes, ``count`` samples or symbols."""
    at = HEADER_BYTES
    values = [complex(_signed8(data[at + 2 * n]), _signed8(data[at + 2 * n + 1]))
              for n in range(count)]
    return Record(sequence=int.from_bytes(data[0:4], "little"),
                  frame=int.from_bytes(data[4:6], "little"), window=data[6], mode=data[7] & 3,
                  bank=(data[7] >> 2) & 1, erased=bool((data[7] >> 3) & 1), values=values)


def padding_clean(data, count):
    """True when bytes 8 to 15, the high nibble of byte 7 and the tail padding are zero."""
    if any(data[8:HEADER_BYTES]) or data[7] & 0xF0:
        return False
    return not any(data[HEADER_BYTES + 2 * count:])


def output_record(sequence, frame, window, bank, outputs, erase, placeholder=False):
    """Output-mode record of a window: its STEP symbols, erased ones written as zero."""
    erase = [True] * len(outputs) if placeholder else [bool(e) for e in erase]
    values = [0j if e else complex(v) for v, e in zip(outputs, erase)]
    return Record(sequence=sequence, frame=frame, window=window, mode=MODE_OUTPUT, bank=bank,
                  erased=any(erase), values=values)


class Ring:
    """Placement, publication and drops of the capture ring.

    ``offer()`` places a record at its write start against the CAP_RD value of that clock,
    ``respond()`` publishes it when its last write response returns.
    """

    def __init__(self, size, length):
        self.size = size
        self.length = length
        self.position = 0
        self.pointer = 0
        self.sequence = 0
        self.stopped = False
        self.written = 0
        self.dropped = 0
        self.errors = 0

    def fits(self, read):
        """Offset at which the next record goes, or None when the ring has no room.

        A ring shorter than two records never has room.
        """
        size, length, position = self.size, self.length, self.position
        if size < 2 * length:
            return None
        gap = (read - position) % size or size
        if position + length <= size:
            return position if length < gap else None
        return 0 if size - position + length < gap else None

    def offer(self, read, buffered=True):
        """Next record: its sequence number and offset, or None for the offset when dropped."""
        number = self.sequence
        self.sequence = (self.sequence + 1) & 0xFFFFFFFF
        if self.stopped or not buffered:
            self.dropped += 1
            return number, None
        offset = self.fits(read)
        if offset is None:
            self.dropped += 1
            return number, None
        self.position = (offset + self.length) % self.size
        return number, offset

    def respond(self, offset, okay):
        """Last write response of a record written at ``offset``."""
        if self.stopped:
            self.dropped += 1
            return
        if not okay:
            self.errors += 1
            self.stopped = True
            return
        self.pointer = (offset + self.length) % self.size
        self.written += 1

    def commit(self):
        self.position = 0
        self.pointer = 0
        self.sequence = 0
        self.stopped = False


def record_bursts(address, length):
    """Write bursts (address, beats) of one record: one, or two at a 4 KB boundary."""
    out = []
    end = address + length
    while address < end:
        stop = min(end, (address // PAGE + 1) * PAGE)
        out.append((address, (stop - address) // BEAT_BYTES))
        address = stop
    return out


# Memory-sourced stream

def source_windows(stream, count, k1, step):
    """Windows of a memory-sourced run from its sample stream."""
    return [list(stream[2 * step * w:2 * step * w + k1]) for w in range(count)]


def stream_beats(stream):
    """128-bit beats of a sample stream, eight samples each, I in the low byte."""
    beats = []
    for start in range(0, len(stream), 8):
        word = 0
        for n, value in enumerate(stream[start:start + 8]):
            value = complex(value)
            word |= (_byte(round(value.real)) | (_byte(round(value.imag)) << 8)) << (16 * n)
        beats.append(word)
    return beats


def source_bursts(base, samples):
    """Read bursts (address, beats) of a stream, each ending at a 256-byte boundary."""
    out = []
    address = base
    end = base + BEAT_BYTES * -(-2 * samples // BEAT_BYTES)
    while address < end:
        stop = min(end, (address // BURST_BOUNDARY + 1) * BURST_BOUNDARY)
        out.append((address, (stop - address) // BEAT_BYTES))
        address = stop
    return out


def erased_by_burst(base, burst, count, k1, step):
    """Windows that take a sample from the burst (address, beats)."""
    first = (burst[0] - base) // 2
    last = first + 8 * burst[1] - 1
    return [w for w in range(count)
            if 2 * step * w <= last and 2 * step * w + k1 - 1 >= first]
